/* Access unit decoding into header and CTU records */
#include <stdlib.h>
#include <string.h>
#include "nm_pic.h"

typedef struct {
    slice_t sh;
    int err;
    int nal_type, tid;
    size_t nal_off, nal_len;
    uint8_t *rbsp;
    uint32_t *raw_pos;
    size_t rbsp_len;
    int have_addr;
} seg_t;

static void put(uint64_t *w, int lsb, int width, int64_t v)
{
    uint64_t m = width >= 64 ? ~0ull : ((1ull << width) - 1);
    *w |= ((uint64_t)v & m) << lsb;
}

static void emit(words_t *out, uint64_t *w, size_t n)
{
    size_t i;
    w[0] |= (uint64_t)(n - 1) << 8;
    for (i = 0; i < n; i++)
        words_push(out, w[i]);
}

/* Date the CTU-section words written since the last call with the picture's bin count */
static void job_date(job_t *job)
{
    while (job->ctu_bins.n < job->ctu.n)
        words_push(&job->ctu_bins, job->bins);
}

dec_t *dec_new(void)
{
    dec_t *d = calloc(1, sizeof *d);
    d->max_w = 8192;
    d->max_h = 4320;
    d->first_pic = 1;
    return d;
}

void dec_free(dec_t *d)
{
    int i;
    if (!d)
        return;
    for (i = 0; i < 16; i++)
        free(d->sps[i]);
    for (i = 0; i < 64; i++)
        free(d->pps[i]);
    free(d);
}

void job_free(job_t *j)
{
    free(j->hdr.w);
    free(j->ctu.w);
    free(j->ctu_bins.w);
    memset(j, 0, sizeof *j);
}

/* Picture order count (H.265 8.3.1) */
static int32_t poc_compute(dec_t *d, const sps_t *s, const slice_t *sh, int nal_type,
                           int tid, int *no_rasl)
{
    int32_t max_lsb = 1 << (s->log2_max_poc_lsb_minus4 + 4), msb;
    int32_t prev_lsb, prev_msb, lsb = (int32_t)sh->poc_lsb, poc;
    int irap = nal_type >= 16 && nal_type <= 23;
    *no_rasl = 0;
    if (irap)
        *no_rasl = (nal_type >= 16 && nal_type <= 20) || d->first_pic || d->after_eos;
    if (irap && *no_rasl) {
        msb = 0;
    } else {
        prev_lsb = d->prev_tid0_poc & (max_lsb - 1);
        prev_msb = d->prev_tid0_poc - prev_lsb;
        if (lsb < prev_lsb && prev_lsb - lsb >= max_lsb / 2)
            msb = prev_msb + max_lsb;
        else if (lsb > prev_lsb && lsb - prev_lsb > max_lsb / 2)
            msb = prev_msb - max_lsb;
        else
            msb = prev_msb;
    }
    poc = msb + lsb;
    if (tid == 0 && !(nal_type >= 6 && nal_type <= 9) &&
        !(nal_type <= 14 && (nal_type & 1) == 0))
        d->prev_tid0_poc = poc;
    d->first_pic = 0;
    d->after_eos = 0;
    return poc;
}

/* Picture record */
static void rec_picture(words_t *o, const sps_t *s, const pps_t *p, int nal_type,
                        int tid, int32_t poc, int no_rasl)
{
    uint64_t w[5] = {0, 0, 0, 0, 0};
    int pcm = s->pcm;
    put(&w[0], 0, 8, REC_PICTURE);
    put(&w[0], 20, 14, s->width);
    put(&w[0], 34, 13, s->height);
    put(&w[0], 47, 3, s->log2_ctb);
    put(&w[0], 50, 3, s->log2_min_cb);
    put(&w[0], 53, 3, s->log2_min_tb);
    put(&w[0], 56, 3, s->log2_max_tb);
    put(&w[0], 59, 3, s->max_th_intra);
    put(&w[1], 0, 3, s->max_th_inter);
    put(&w[1], 3, 4, s->bit_depth_y);
    put(&w[1], 7, 4, s->bit_depth_c);
    put(&w[1], 11, 1, s->amp);
    put(&w[1], 12, 1, s->sao);
    put(&w[1], 13, 1, pcm);
    if (pcm) {
        put(&w[1], 14, 4, s->pcm_bd_y_minus1 + 1);
        put(&w[1], 18, 4, s->pcm_bd_c_minus1 + 1);
        put(&w[1], 22, 3, s->log2_min_pcm_minus3 + 3);
        put(&w[1], 25, 3, s->log2_min_pcm_minus3 + 3 + s->log2_diff_pcm);
        put(&w[1], 28, 1, s->pcm_lf_disabled);
    }
    put(&w[1], 29, 1, s->scaling_enabled);
    put(&w[1], 30, 1, s->strong_intra);
    put(&w[1], 31, 1, p->tq_bypass);
    put(&w[1], 32, 1, p->sdh);
    put(&w[1], 33, 1, p->ts_enabled);
    put(&w[1], 34, 1, p->cu_qp_delta_enabled);
    put(&w[1], 35, 2, p->diff_cu_qp_delta_depth);
    put(&w[1], 37, 1, p->constrained_intra);
    put(&w[1], 38, 1, p->tiles);
    put(&w[1], 39, 1, p->sync);
    put(&w[1], 40, 5, p->tile_cols_minus1);
    put(&w[1], 45, 5, p->tile_rows_minus1);
    put(&w[1], 50, 1, p->lf_across_tiles);
    put(&w[1], 51, 1, p->lf_across_slices);
    put(&w[1], 52, 1, s->tmvp);
    put(&w[1], 53, 1, p->weighted_pred);
    put(&w[1], 54, 1, p->weighted_bipred);
    put(&w[1], 55, 1, p->lists_mod_present);
    put(&w[1], 56, 3, p->log2_pml_minus2);
    put(&w[1], 59, 1, p->dbk_override_enabled);
    put(&w[1], 60, 1, p->dbk_disabled);
    put(&w[1], 61, 1, p->cabac_init_present);
    put(&w[2], 0, 10, s->pic_w_ctb);
    put(&w[2], 10, 9, s->pic_h_ctb);
    put(&w[2], 19, 18, s->pic_size_ctb);
    put(&w[2], 37, 2, s->chroma_format_idc);
    put(&w[2], 39, 1, s->range_flags[RANGE_TS_CONTEXT]);
    put(&w[2], 40, 1, s->range_flags[RANGE_IMPLICIT_RDPCM]);
    put(&w[2], 41, 1, s->range_flags[RANGE_EXPLICIT_RDPCM]);
    put(&w[2], 42, 2, p->log2_max_ts_minus2);
    put(&w[2], 44, 1, s->range_flags[RANGE_PERSISTENT_RICE]);
    put(&w[2], 45, 1, s->range_flags[RANGE_BYPASS_ALIGNMENT]);
    put(&w[2], 46, 6, nal_type);
    put(&w[2], 52, 3, tid);
    put(&w[2], 55, 4, p->id & 15);
    put(&w[2], 59, 2, p->id >> 4);
    put(&w[2], 61, 3, p->sps_id & 7);
    put(&w[3], 0, 32, poc);
    put(&w[3], 32, 7, 26 + p->init_qp_minus26);
    put(&w[3], 39, 5, p->cb_qp_offset);
    put(&w[3], 44, 5, p->cr_qp_offset);
    put(&w[3], 49, 4, p->beta_div2);
    put(&w[3], 53, 4, p->tc_div2);
    put(&w[3], 57, 4, p->ref_l0_default_minus1);
    put(&w[4], 0, 4, p->ref_l1_default_minus1);
    put(&w[4], 4, 1, no_rasl);
    put(&w[4], 6, 1, s->range_flags[RANGE_TS_ROTATION]);
    put(&w[4], 7, 1, s->range_flags[RANGE_INTRA_SMOOTHING_OFF]);
    emit(o, w, 5);
}

static void rec_tiles(words_t *o, const pic_t *P)
{
    uint64_t w[20];
    int vals[80], n = 0, i, nc = P->p->tile_cols_minus1 + 1, nr = P->p->tile_rows_minus1 + 1;
    memset(w, 0, sizeof w);
    put(&w[0], 0, 8, REC_TILES);
    put(&w[0], 20, 5, nc - 1);
    put(&w[0], 25, 5, nr - 1);
    for (i = 0; i <= nc; i++)
        vals[n++] = P->col_bd[i];
    for (i = 0; i <= nr; i++)
        vals[n++] = P->row_bd[i];
    for (i = 0; i < n; i++)
        put(&w[1 + i / 4], 16 * (i % 4), 16, vals[i]);
    emit(o, w, (size_t)(1 + (n + 3) / 4));
}

static void rec_scaling(words_t *o, const scl_t *sc)
{
    uint64_t w[126];
    int size_id, m, i, n = 0;
    memset(w, 0, sizeof w);
    put(&w[0], 0, 8, REC_SCALING);
    for (size_id = 0; size_id < 4; size_id++)
        for (m = 0; m < 6; m += size_id == 3 ? 3 : 1)
            for (i = 0; i < (size_id ? 64 : 16); i++, n++)
                put(&w[1 + n / 8], 8 * (n % 8), 8, sc->list[size_id][m][i]);
    for (size_id = 2; size_id < 4; size_id++)
        for (m = 0; m < 6; m += size_id == 3 ? 3 : 1, n++)
            put(&w[1 + n / 8], 8 * (n % 8), 8, sc->dc[size_id][m]);
    emit(o, w, (size_t)(1 + (n + 7) / 8));
}

/* Slice segment record with entry points and back-end fields */
static void rec_slice(words_t *o, const seg_t *g, int index, const pic_t *P, uint64_t addr,
                      int32_t poc)
{
    const slice_t *sh = &g->sh;
    const sps_t *s = P->s;
    words_t w = {0};
    uint64_t x;
    size_t i;
    uint32_t data_raw = g->raw_pos[sh->data_bit / 8];
    int bad = g->err != 0;
    int j;
    for (j = 0; j < 4; j++)
        words_push(&w, 0);
    put(&w.w[0], 0, 8, REC_SLICE);
    put(&w.w[0], 20, 18, sh->address);
    put(&w.w[0], 38, 1, sh->dependent);
    put(&w.w[2], 0, 40, addr + g->nal_off + g->nal_len);
    put(&w.w[2], 40, 10, index);
    if (bad) {
        put(&w.w[0], 63, 1, 1);
        put(&w.w[1], 40, 8, g->err);
        if (!g->have_addr) {
            w.w[0] &= ~(((1ull << 19) - 1) << 20);
            put(&w.w[0], 20, 18, ALL_ONES18);
        }
        w.w[0] |= 3ull << 8;
        for (i = 0; i < w.n; i++)
            words_push(o, w.w[i]);
        free(w.w);
        return;
    }
    put(&w.w[0], 39, 2, sh->slice_type);
    put(&w.w[0], 41, 1, sh->sao_luma);
    put(&w.w[0], 42, 1, sh->sao_chroma);
    put(&w.w[0], 43, 7, sh->slice_qp);
    put(&w.w[0], 50, 1, sh->cabac_init_flag);
    put(&w.w[0], 51, 3, sh->max_merge);
    if (sh->slice_type != 2)
        put(&w.w[0], 54, 4, sh->num_ref_l0_minus1);
    if (sh->slice_type == 0)
        put(&w.w[0], 58, 4, sh->num_ref_l1_minus1);
    put(&w.w[0], 62, 1, sh->mvd_l1_zero);
    put(&w.w[1], 0, 40, addr + g->nal_off + data_raw);
    put(&w.w[1], 48, 16, sh->num_entry);
    put(&w.w[2], 50, 1, sh->tmvp);
    put(&w.w[2], 51, 1, sh->dbk_disabled);
    put(&w.w[2], 52, 4, sh->beta_div2);
    put(&w.w[2], 56, 4, sh->tc_div2);
    put(&w.w[2], 60, 1, sh->lf_across);
    put(&w.w[2], 61, 1, sh->col_from_l0);
    put(&w.w[3], 0, 18, sh->slice_addr);
    put(&w.w[3], 18, 18, P->rs2ts[sh->address]);
    put(&w.w[3], 36, 5, sh->cb_qp);
    put(&w.w[3], 41, 5, sh->cr_qp);
    put(&w.w[3], 46, 4, sh->col_ref_idx);

    /* Entry points */
    {
        uint32_t sum = 0;
        for (i = 0; i < sh->num_entry; i++) {
            sum += sh->entry_minus1[i] + 1;
            if (i % 2 == 0)
                words_push(&w, sum);
            else
                w.w[w.n - 1] |= (uint64_t)sum << 32;
        }
    }

    /* Back-end fields: reference picture set */
    {
        int32_t vals[80];
        int nv = 0, nb = 0, na = 0, nf = 0, nlc = 0, nlf = 0, k;
        int32_t lt_curr[33], lt_foll[33];
        int lt_curr_f[33], lt_foll_f[33];
        int32_t max_lsb = 1 << (s->log2_max_poc_lsb_minus4 + 4);
        int32_t before[16], after[16], foll[32];
        uint32_t cycle = 0;
        uint64_t b0 = 0;
        for (k = 0; k < sh->st.num_neg; k++) {
            if (sh->st.u0[k])
                before[nb++] = poc + sh->st.dpoc0[k];
            else
                foll[nf++] = poc + sh->st.dpoc0[k];
        }
        for (k = 0; k < sh->st.num_pos; k++) {
            if (sh->st.u1[k])
                after[na++] = poc + sh->st.dpoc1[k];
            else
                foll[nf++] = poc + sh->st.dpoc1[k];
        }
        for (k = 0; k < sh->num_lt_sps + sh->num_lt_pics; k++) {
            int32_t lsb = k < sh->num_lt_sps ? (int32_t)s->lt_lsb_sps[sh->lt_idx_sps[k]]
                                             : (int32_t)sh->poc_lsb_lt[k];
            int used = k < sh->num_lt_sps ? s->lt_used_sps[sh->lt_idx_sps[k]] : sh->used_lt[k];
            int32_t v = lsb;
            if (k == 0 || k == sh->num_lt_sps)
                cycle = sh->msb_cycle[k];
            else
                cycle += sh->msb_cycle[k];
            if (sh->msb_present[k])
                v += poc - (int32_t)cycle * max_lsb - (poc & (max_lsb - 1));
            if (used) {
                lt_curr[nlc] = v;
                lt_curr_f[nlc++] = sh->msb_present[k];
            } else {
                lt_foll[nlf] = v;
                lt_foll_f[nlf++] = sh->msb_present[k];
            }
        }
        put(&b0, 0, 5, nb);
        put(&b0, 5, 5, na);
        put(&b0, 10, 5, nf);
        put(&b0, 15, 5, nlc);
        put(&b0, 20, 5, nlf);
        put(&b0, 25, 1, sh->mod_l0);
        put(&b0, 26, 1, sh->mod_l1);
        put(&b0, 27, 1, sh->pwt_present);
        if (sh->pwt_present) {
            put(&b0, 28, 4, sh->luma_denom);
            put(&b0, 32, 4, sh->luma_denom + sh->chroma_denom_delta);
        }
        words_push(&w, b0);
        for (k = 0; k < nb; k++)
            vals[nv++] = before[k];
        for (k = 0; k < na; k++)
            vals[nv++] = after[k];
        for (k = 0; k < nf; k++)
            vals[nv++] = foll[k];
        for (k = 0; k < nlc; k++) {
            vals[nv++] = lt_curr[k];
            vals[nv++] = (int32_t)((uint32_t)lt_curr_f[k] << 31);
        }
        for (k = 0; k < nlf; k++) {
            vals[nv++] = lt_foll[k];
            vals[nv++] = (int32_t)((uint32_t)lt_foll_f[k] << 31);
        }
        for (k = 0; k < nv; k++) {
            if (k % 2 == 0)
                words_push(&w, (uint32_t)vals[k]);
            else
                w.w[w.n - 1] |= (uint64_t)(uint32_t)vals[k] << 32;
        }
    }

    /* Back-end fields: list modification entries */
    {
        uint8_t ent[32];
        int ne = 0, k;
        if (sh->mod_l0)
            for (k = 0; k <= sh->num_ref_l0_minus1; k++)
                ent[ne++] = (uint8_t)sh->list_entry_l0[k];
        if (sh->mod_l1)
            for (k = 0; k <= sh->num_ref_l1_minus1; k++)
                ent[ne++] = (uint8_t)sh->list_entry_l1[k];
        for (k = 0; k < ne; k++) {
            if (k % 8 == 0)
                words_push(&w, 0);
            w.w[w.n - 1] |= (uint64_t)ent[k] << (8 * (k % 8));
        }
    }

    /* Back-end fields: weighted prediction table */
    if (sh->pwt_present) {
        int l, k, c, nl = sh->slice_type == 0 ? 2 : 1;
        int ld = sh->luma_denom, cd = sh->luma_denom + sh->chroma_denom_delta;
        for (l = 0; l < nl; l++) {
            int nr = l ? sh->num_ref_l1_minus1 : sh->num_ref_l0_minus1;
            for (k = 0; k <= nr; k++) {
                x = 0;
                put(&x, 0, 16, (1 << ld) + sh->dlw[l][k]);
                put(&x, 16, 16, sh->lo[l][k]);
                for (c = 0; c < 2; c++) {
                    int cw = (1 << cd) + sh->dcw[l][k][c];
                    int off = sh->dco[l][k][c] - ((128 * cw) >> cd) + 128;
                    off = off < -128 ? -128 : off > 127 ? 127 : off;
                    put(&x, 32 + 8 * c, 8, cw);
                    put(&x, 48 + 8 * c, 8, off);
                }
                words_push(&w, x);
            }
        }
    }
    w.w[0] |= (uint64_t)(w.n - 1) << 8;
    for (i = 0; i < w.n; i++)
        words_push(o, w.w[i]);
    free(w.w);
}

static void rec_slice_end(words_t *o, int index, int status, uint32_t first, uint32_t last,
                          uint32_t err)
{
    uint64_t w[2] = {0, 0};
    put(&w[0], 0, 8, REC_SLICE_END);
    put(&w[0], 20, 10, index);
    put(&w[0], 30, 8, status);
    put(&w[1], 0, 18, first);
    put(&w[1], 18, 18, last);
    put(&w[1], 36, 18, err);
    emit(o, w, 2);
}

static void rec_ctu_end(words_t *o, uint32_t rs, int status)
{
    uint64_t w = 0;
    put(&w, 0, 8, REC_CTU_END);
    put(&w, 20, 18, rs);
    put(&w, 38, 8, status);
    emit(o, &w, 1);
}

static void job_error(job_t *job, int code, uint32_t ctu)
{
    if (!job->error) {
        job->error = code;
        job->err_ctu = ctu;
    }
}

/* Substream boundaries in RBSP bytes from the entry points */
static int substreams(const seg_t *g, size_t **start, size_t **end)
{
    const slice_t *sh = &g->sh;
    int n = (int)sh->num_entry + 1, k;
    size_t data = sh->data_bit / 8, r = data;
    uint64_t raw = g->raw_pos[data];
    *start = malloc(sizeof(size_t) * (size_t)n);
    *end = malloc(sizeof(size_t) * (size_t)n);
    (*start)[0] = data;
    for (k = 1; k < n; k++) {
        raw += (uint64_t)sh->entry_minus1[k - 1] + 1;
        while (r < g->rbsp_len && g->raw_pos[r] < raw)
            r++;
        (*start)[k] = r;
        (*end)[k - 1] = r;
    }
    (*end)[n - 1] = g->rbsp_len;
    return n;
}

int dec_job(dec_t *d, const uint8_t *buf, size_t n, uint64_t addr, job_t *job)
{
    seg_t *segs = NULL;
    int nseg = 0, capseg = 0, hdr_err = 0, i;
    int nrec, unit_seg = 0, err_seg = -1;
    size_t pos = 0;
    const sps_t *asps = NULL;
    sps_t active_sps, pic_sps;
    pps_t active_pps, pic_pps;
    const sps_t *cur_sps = NULL;
    const pps_t *cur_pps = NULL;
    const pps_t *apps = NULL;
    sps_t *sps_copy = NULL;
    pps_t *pps_copy = NULL;
    pic_t *P = NULL;
    int32_t poc = 0;
    int no_rasl = 0, pic_nal_type = 0, pic_tid = 0;
    uint32_t hdr_err_ctu = 0xFFFFFFFFu;
    memset(job, 0, sizeof *job);
    job->err_ctu = 0xFFFFFFFFu;

    /* Scan NAL units */
    while (pos + 3 <= n) {
        size_t sc = pos, start, end, nxt, rl;
        int type, layer, tid;
        bs_t b;
        uint8_t *rbsp;
        uint32_t *rpos;
        /* Note the segments parsed before the unit that failed the job */
        if (hdr_err && err_seg < 0)
            err_seg = unit_seg;
        unit_seg = nseg;
        while (sc + 3 <= n && !(buf[sc] == 0 && buf[sc + 1] == 0 && buf[sc + 2] == 1))
            sc++;
        if (sc + 3 > n)
            break;
        start = sc + 3;
        nxt = start;
        while (nxt + 3 <= n && !(buf[nxt] == 0 && buf[nxt + 1] == 0 && buf[nxt + 2] == 1))
            nxt++;
        if (nxt + 3 > n)
            nxt = n;
        end = nxt;
        while (end > start && buf[end - 1] == 0)
            end--;
        pos = nxt;
        rbsp = malloc(end - start + 8);
        rpos = malloc(sizeof(uint32_t) * (end - start + 8));
        rl = nal_unescape(buf + start, end - start, rbsp, rpos);
        memset(&b, 0, sizeof b);
        b.buf = rbsp;
        b.nbits = rl * 8;
        b.tr = d->htrace;
        if (rl < 2) {
            if (!hdr_err)
                hdr_err = ERR_HDR_TRUNC;
            free(rbsp);
            free(rpos);
            continue;
        }
        type = (rbsp[0] >> 1) & 0x3F;
        if (d->htrace)
            fprintf(d->htrace, "NAL %d\n", type);
        bs_u(&b, 1, 0, "forbidden_zero_bit");
        bs_u(&b, 6, 0, "nal_unit_type");
        layer = (int)bs_u(&b, 6, 0, "nuh_layer_id");
        tid = (int)bs_u(&b, 3, 0, "nuh_temporal_id_plus1") - 1;
        if (layer > 0) {
            free(rbsp);
            free(rpos);
            continue;
        }
        if (type == 32) {
            hdr_vps(&b);
        } else if (type == 33) {
            sps_t *s = calloc(1, sizeof *s);
            int e = hdr_sps(&b, s);

            /* A cut SPS fails the job and leaves its slot invalid */
            if (b.pos > b.nbits) {
                e = ERR_HDR_PARAM;
                if (!hdr_err)
                    hdr_err = ERR_HDR_TRUNC;
            }
            s->valid = 1;
            s->error = e;
            if (s->id >= 0 && s->id < 16) {
                free(d->sps[s->id]);
                d->sps[s->id] = s;
            } else {
                free(s);
            }
        } else if (type == 34) {
            pps_t *p = calloc(1, sizeof *p);
            int e = hdr_pps(&b, p);

            /* A cut PPS fails the job and leaves its slot invalid */
            if (b.pos > b.nbits) {
                e = ERR_HDR_PARAM;
                if (!hdr_err)
                    hdr_err = ERR_HDR_TRUNC;
            }
            p->valid = 1;
            p->error = e;
            if (p->id >= 0 && p->id < 64) {
                free(d->pps[p->id]);
                d->pps[p->id] = p;
            } else {
                free(p);
            }
        } else if (type == 36) {
            d->after_eos = 1;
        } else if (type <= 9 || (type >= 16 && type <= 21)) {
            seg_t *g;
            const sps_t *s2 = NULL;
            const pps_t *p2 = NULL;
            const slice_t *prev = NULL;
            int e, k;
            if (nseg == capseg) {
                capseg = capseg ? capseg * 2 : 16;
                segs = realloc(segs, sizeof(seg_t) * (size_t)capseg);
            }
            g = &segs[nseg];
            memset(g, 0, sizeof *g);
            for (k = nseg - 1; k >= 0; k--)
                if (!segs[k].sh.dependent) {
                    prev = segs[k].err ? NULL : &segs[k].sh;
                    break;
                }
            s2 = cur_sps;
            p2 = cur_pps;
            hdr_slice(&b, &g->sh, type, d, prev, apps ? apps->id : -1, &s2, &p2, &e);
            /* A header that needs bits past its NAL end is cut, not illegal */
            if (e == ERR_HDR_SLICE && b.pos > b.nbits)
                e = ERR_HDR_TRUNC;
            g->err = e;
            g->nal_type = type;
            g->tid = tid;
            g->nal_off = start;
            g->nal_len = end - start;
            g->rbsp = rbsp;
            g->raw_pos = rpos;
            g->rbsp_len = rl;
            g->have_addr = g->sh.addr_known;

            /* Mark the segment bad when its data or last substream starts at or past the NAL end */
            if (!e) {
                uint64_t data_raw = rpos[g->sh.data_bit / 8];
                uint64_t last_raw = data_raw;
                for (k = 0; k < (int)g->sh.num_entry; k++)
                    last_raw += (uint64_t)g->sh.entry_minus1[k] + 1;
                if (data_raw >= g->nal_len || last_raw >= g->nal_len)
                    g->err = ERR_HDR_SLICE;
            }
            if (e && e != ERR_HDR_SLICE) {
                if (!hdr_err)
                    hdr_err = e;
            }
            if (g->sh.first_slice && nseg > 0 && !hdr_err)
                hdr_err = ERR_HDR_TWO_PICS;
            /* The first segment that found its parameter sets fixes the picture's, even if
               the rest of its header failed, so a picture of bad segments is still dispatched */
            /* Later segments of a picture keep its sets when a unit of the same id arrives
               between them, as the header path does */
            if ((!e || e == ERR_HDR_SLICE) && p2 && g->sh.first_slice) {
                pic_sps = *s2;
                pic_pps = *p2;
                cur_sps = &pic_sps;
                cur_pps = &pic_pps;
            }
            if ((!e || e == ERR_HDR_SLICE) && p2 && !asps) {
                active_sps = *s2;
                active_pps = *p2;
                asps = &active_sps;
                apps = &active_pps;
            }
            nseg++;
            continue;
        }
        free(rbsp);
        free(rpos);
    }

    if (hdr_err && err_seg < 0)
        err_seg = unit_seg;
    if (!hdr_err && nseg == 0)
        hdr_err = ERR_HDR_NO_SLICE;
    if (!hdr_err && !asps)
        hdr_err = segs[0].err ? segs[0].err : ERR_HDR_PARAM;
    if (!hdr_err && ((int)asps->width > d->max_w || (int)asps->height > d->max_h))
        hdr_err = ERR_HDR_SIZE;
    if (!hdr_err && (apps->tile_cols_minus1 >= 20 || apps->tile_rows_minus1 >= 22))
        hdr_err = ERR_HDR_UNSUP;
    if (!hdr_err && (apps->tile_cols_minus1 >= asps->pic_w_ctb ||
                     apps->tile_rows_minus1 >= asps->pic_h_ctb))
        hdr_err = ERR_HDR_PARAM;

    /* Explicit tile sizes must leave every last column and row at least one CTB */
    if (!hdr_err) {
        int col_bd[33], row_bd[33];
        tiles_derive(asps, apps, col_bd, row_bd);
        for (i = 0; i <= apps->tile_cols_minus1; i++)
            if (col_bd[i + 1] <= col_bd[i])
                hdr_err = ERR_HDR_PARAM;
        for (i = 0; i <= apps->tile_rows_minus1; i++)
            if (row_bd[i + 1] <= row_bd[i])
                hdr_err = ERR_HDR_PARAM;
    }
    /* A unit that fails the job after a good first segment leaves the header records
       of the segments before it, which the header path has written by then */
    nrec = nseg;
    if (hdr_err) {
        job->error = hdr_err;
        job->err_ctu = 0xFFFFFFFFu;
        job->dispatched = 0;
        if (err_seg <= 0 || !asps || !apps)
            goto done;
        nrec = err_seg;
    }

    /* Freeze the active parameter sets for this picture */
    sps_copy = malloc(sizeof *sps_copy);
    pps_copy = malloc(sizeof *pps_copy);
    *sps_copy = *asps;
    *pps_copy = *apps;
    P = pic_new(sps_copy, pps_copy);
    P->cab.tr = d->trace;
    P->rec = &job->ctu;
    P->rec_bins = &job->ctu_bins;
    {
        seg_t *f = NULL;
        /* The first independent segment whose header reached its POC LSB, even if it failed later */
        for (i = 0; i < nrec; i++)
            if ((!segs[i].err || segs[i].err == ERR_HDR_SLICE) && !segs[i].sh.dependent &&
                segs[i].sh.poc_known) {
                f = &segs[i];
                break;
            }
        if (f) {
            pic_nal_type = f->nal_type;
            pic_tid = f->tid;
            poc = poc_compute(d, sps_copy, &f->sh, f->nal_type, f->tid, &no_rasl);
        } else {
            pic_nal_type = segs[0].nal_type;
            pic_tid = segs[0].tid;
        }
    }

    /* Header section */
    /* A picture whose first segment is dependent carries no POC in its record */
    if (segs[0].sh.dependent)
        rec_picture(&job->hdr, sps_copy, pps_copy, pic_nal_type, pic_tid, 0, 0);
    else
        rec_picture(&job->hdr, sps_copy, pps_copy, pic_nal_type, pic_tid, poc, no_rasl);
    rec_tiles(&job->hdr, P);
    if (sps_copy->scaling_enabled)
        rec_scaling(&job->hdr, pps_copy->scaling_present ? &pps_copy->scl : &sps_copy->scl);
    for (i = 0; i < nrec; i++)
        rec_slice(&job->hdr, &segs[i], i, P, addr, poc);
    if (hdr_err)
        goto done;
    hdr_err_ctu = job->err_ctu;
    (void)hdr_err_ctu;

    /* CTU section */
    {
        int expected = 0, aborted = 0, abort_ts = -1, failed_prev = 0;
        int pic_status = 0, first_missing_ts = -1;
        int total = sps_copy->pic_size_ctb;
        uint8_t *decoded = calloc((size_t)total, 1);
        job->dispatched = 1;
        job->slices = nseg;
        for (i = 0; i < nseg; i++) {
            seg_t *g = &segs[i];
            slice_t *sh = &g->sh;
            job_date(job);
            /* A bad segment's address may lie past the picture, and then it names no CTU */
            int inside = g->have_addr && sh->address < (uint32_t)total;
            int ts = (int)P->rs2ts[g->err && !inside ? 0 : sh->address];
            uint32_t first = g->have_addr ? sh->address : ALL_ONES18;
            int status = 0, last_ctu = -1;
            uint32_t err_ctu = ALL_ONES18;
            /* A bad segment's error counts at its place in segment order */
            if (g->err) {
                status = g->err;
                err_ctu = inside ? first : ALL_ONES18;
                rec_slice_end(&job->ctu, i, status, first, ALL_ONES18, err_ctu);
                job_error(job, status, inside ? sh->address : 0xFFFFFFFFu);
                if (!pic_status)
                    pic_status = status;
                failed_prev = 1;
                aborted = 1;
                if (inside && ts > abort_ts)
                    abort_ts = ts;
                continue;
            }
            if (sh->dependent && failed_prev) {
                status = ERR_DEP_SKIPPED;
            } else if (aborted) {
                if (sh->dependent)
                    status = ERR_DEP_SKIPPED;
                else if (ts <= abort_ts)
                    status = ERR_SLICE_ADDR;
            } else if (ts < expected) {
                status = ERR_SLICE_ADDR;
            } else if (ts > expected) {
                if (first_missing_ts < 0)
                    first_missing_ts = expected;
                if (!pic_status)
                    pic_status = ERR_MISSING_CTU;
                job_error(job, ERR_MISSING_CTU, (uint32_t)P->ts2rs[expected]);
                if (sh->dependent)
                    status = ERR_DEP_SKIPPED;
            }
            if (!status && sh->dependent && !P->cab.dep_valid)
                status = ERR_DEP_SKIPPED;
            if (status) {
                rec_slice_end(&job->ctu, i, status, first, ALL_ONES18, first);
                job_error(job, status, first);
                if (!pic_status)
                    pic_status = status;
                failed_prev = 1;
                if (!aborted || ts > abort_ts)
                    abort_ts = ts > expected - 1 ? ts : expected - 1;
                aborted = 1;
                P->cab.dep_valid = 0;
                continue;
            }

            /* Decode the segment */
            {
                size_t *ss, *se;
                int nsub = substreams(g, &ss, &se), e;
                P->rbsp = g->rbsp;
                P->sub_start = ss;
                P->sub_end = se;
                P->nsub = nsub;
                /* Only a good next record limits the walk */
                P->limit_ts = total;
                if (i + 1 < nseg && !segs[i + 1].err) {
                    int nts = P->rs2ts[segs[i + 1].sh.address];
                    if (nts > ts)
                        P->limit_ts = nts;
                }
                P->cab.bins = 0;
                P->bins_base = job->bins;
                e = seg_walk(P, sh, i, ts, &last_ctu);
                job->bins += P->cab.bins;
                free(ss);
                free(se);
                if (e) {
                    rec_ctu_end(&job->ctu, (uint32_t)P->err_ctu, e);
                    rec_slice_end(&job->ctu, i, e, first,
                                  last_ctu < 0 ? ALL_ONES18 : (uint32_t)last_ctu,
                                  (uint32_t)P->err_ctu);
                    job_error(job, e, (uint32_t)P->err_ctu);
                    if (!pic_status)
                        pic_status = e;

                    /* Count the aborted segment as decoded up to the error CTU */
                    {
                        int t;
                        for (t = ts; P->err_ctu >= 0 && t <= (int)P->rs2ts[P->err_ctu] && t < total; t++)
                            decoded[t] = 1;
                    }
                    failed_prev = 1;
                    aborted = 1;
                    abort_ts = ts;
                    P->cab.dep_valid = 0;
                } else {
                    int t;
                    rec_slice_end(&job->ctu, i, 0, first, (uint32_t)last_ctu, ALL_ONES18);
                    for (t = ts; t <= P->ctb_ts; t++)
                        decoded[t] = 1;
                    expected = P->ctb_ts + 1;
                    failed_prev = 0;
                    aborted = 0;
                }
            }
        }

        /* Picture end */
        {
            int t, first_undec = -1;
            uint64_t w = 0;
            for (t = 0; t < total; t++)
                if (!decoded[t]) {
                    first_undec = t;
                    break;
                }
            if (first_undec >= 0 && !pic_status) {
                pic_status = ERR_MISSING_CTU;
                job_error(job, ERR_MISSING_CTU, (uint32_t)P->ts2rs[first_undec]);
            }
            put(&w, 0, 8, REC_PICTURE_END);
            put(&w, 20, 8, pic_status);
            put(&w, 28, 18, first_undec < 0 ? ALL_ONES18 : (uint32_t)P->ts2rs[first_undec]);
            job_date(job);
            emit(&job->ctu, &w, 1);
            job_date(job);
        }
        {
            size_t q = 0;
            while (q < job->ctu.n) {
                uint64_t h = job->ctu.w[q];
                if ((h & 0xFF) == REC_CTU)
                    job->ctus++;
                q += 1 + ((h >> 8) & 0xFFF);
            }
        }
        free(decoded);
    }

done:
    if (P) {
        job->rice_max = P->rice_max;
        job->stat_max = P->stat_max;
        job->rice_high_starts = P->rice_high_starts;
        job->aligned_groups = P->aligned_groups;
    }
    for (i = 0; i < nseg; i++) {
        free(segs[i].rbsp);
        free(segs[i].raw_pos);
    }
    free(segs);
    pic_free(P);
    free(sps_copy);
    free(pps_copy);
    return job->error;
}
