/* Random-syntax encoder */
#include <stdlib.h>
#include <string.h>
#include "nm_pic.h"

FILE *enc_trace;

void encp_defaults(encp_t *p)
{
    memset(p, 0, sizeof *p);
    p->seed = 1;
    p->width = 208;
    p->height = 120;
    p->log2_ctb = 5;
    p->log2_min_cb = 3;
    p->log2_min_tb = 2;
    p->log2_max_tb = 5;
    p->max_th_intra = 1;
    p->max_th_inter = 1;
    p->tile_cols = p->tile_rows = 1;
    p->uniform = 1;
    p->slices = 1;
    p->sdh = 1;
    p->density = 30;
    p->qp = 30;
    p->bitdepth = 8;
    p->chroma = 1;
    p->frames = 1;
    p->sao = 1;
}

static int clampi(int v, int lo, int hi)
{
    return v < lo ? lo : v > hi ? hi : v;
}

/* Draw every stream parameter from the seed */
static void randomize(encp_t *p, uint64_t *r)
{
    int ctb, min_cb;
    p->log2_ctb = rng_range(r, 4, 6);
    p->log2_min_cb = rng_range(r, 3, p->log2_ctb);
    p->log2_min_tb = rng_range(r, 2, p->log2_min_cb - 1 < 4 ? p->log2_min_cb - 1 : 4);
    p->log2_max_tb = rng_range(r, p->log2_min_tb, p->log2_ctb < 5 ? p->log2_ctb : 5);
    p->max_th_intra = rng_range(r, 0, p->log2_ctb - p->log2_min_tb);
    p->max_th_inter = rng_range(r, 0, p->log2_ctb - p->log2_min_tb);
    ctb = 1 << p->log2_ctb;
    min_cb = 1 << p->log2_min_cb;
    p->width = min_cb * rng_range(r, 1, (ctb * 5) / min_cb);
    p->height = min_cb * rng_range(r, 1, (ctb * 4) / min_cb);
    if (rng_pct(r, 8))
        p->width = min_cb * rng_range(r, 1, ctb / min_cb);
    {
        int wc = (p->width + ctb - 1) / ctb, hc = (p->height + ctb - 1) / ctb;
        p->tile_cols = rng_pct(r, 40) ? rng_range(r, 1, wc < 4 ? wc : 4) : 1;
        p->tile_rows = rng_pct(r, 40) ? rng_range(r, 1, hc < 4 ? hc : 4) : 1;
    }
    p->uniform = rng_pct(r, 50);
    /* Main profile of version 1 excludes tiles together with wavefronts */
    p->wpp = p->tile_cols * p->tile_rows == 1 && rng_pct(r, 55);
    p->slices = rng_pct(r, 50) ? 1 : rng_range(r, 2, 6);
    p->dep_slices = rng_pct(r, 50);
    p->pcm = rng_pct(r, 35);
    p->tskip = rng_pct(r, 50);
    p->scaling = rng_pct(r, 40);
    p->tq_bypass = rng_pct(r, 25);
    p->sdh = rng_pct(r, 70);
    p->cu_qp_delta = rng_pct(r, 50);
    p->density = rng_range(r, 3, 90);
    p->qp = rng_range(r, 0, 51);
    p->bitdepth = rng_pct(r, 30) ? 10 : 8;
    if (p->bitdepth == 10 && rng_pct(r, 20))
        p->qp = rng_range(r, -12, 51);
    p->frames = rng_range(r, 1, 2);
    p->sao = rng_pct(r, 70);
    p->escapes = rng_pct(r, 20);
    p->zero_words = rng_pct(r, 20);
    p->amp = rng_pct(r, 50);
    p->inter = rng_pct(r, 50);
    if (p->inter)
        p->frames = rng_range(r, 2, 3);
    p->epb_start = rng_pct(r, 20);
}

/* Draw the chroma format, the bit depths and the range extensions on top of the rest */
static void randomize_format(encp_t *p, uint64_t *r)
{
    static const int depths[3] = {8, 10, 12};
    p->chroma = rng_range(r, 1, 3);
    p->bitdepth = depths[rng_range(r, 0, 2)];
    p->range_ext = rng_pct(r, 30);
    if (rng_pct(r, 20))
        p->qp = rng_range(r, -6 * (p->bitdepth - 8), 51);
}

static void gen_scaling(scl_t *s, uint64_t *r)
{
    int size_id, m, i;
    memset(s, 0, sizeof *s);
    for (size_id = 0; size_id < 4; size_id++) {
        int step = size_id == 3 ? 3 : 1;
        for (m = 0; m < 6; m += step) {
            int n = size_id == 0 ? 16 : 64, prev = 8;
            s->pred_mode_flag[size_id][m] = rng_pct(r, 60);
            if (!s->pred_mode_flag[size_id][m]) {
                s->pred_matrix_delta[size_id][m] = (uint32_t)rng_range(r, 0, m / step);
                continue;
            }
            if (size_id > 1) {
                int dc = rng_range(r, 1, 255);
                s->dc_minus8[size_id][m] = dc - 8;
                prev = dc;
            }
            for (i = 0; i < n; i++) {
                int target = rng_pct(r, 70) ? clampi(prev + rng_range(r, -6, 6), 1, 255)
                                            : rng_range(r, 1, 255);
                int d = target - prev;
                if (d > 127)
                    d -= 256;
                if (d < -128)
                    d += 256;
                s->delta[size_id][m][i] = d;
                prev = target;
            }
        }
    }
}

static int chroma_bitdepth(const encp_t *p)
{
    return p->bitdepth_c ? p->bitdepth_c : p->bitdepth;
}

/* Any transform-skip tool, which writes both range extensions */
static int ts_tools(const encp_t *p)
{
    return p->ts_rotation || p->ts_context || p->implicit_rdpcm || p->explicit_rdpcm ||
           p->intra_smoothing_off || p->ts_max_log2 || p->random_ts_tools;
}

/* Draw the transform-skip tools from a generator of their own, so the other draws of the
   seed stay as they are */
static void randomize_ts_tools(encp_t *p)
{
    uint64_t r = p->seed * 0x9E3779B97F4A7C15ull + 0x5DEECE66Dull;
    int top = p->log2_max_tb < 5 ? p->log2_max_tb : 5;
    p->ts_rotation = rng_pct(&r, 50);
    p->ts_context = rng_pct(&r, 50);
    p->implicit_rdpcm = rng_pct(&r, 50);
    p->explicit_rdpcm = rng_pct(&r, 50);
    p->intra_smoothing_off = rng_pct(&r, 50);
    p->ts_max_log2 = rng_pct(&r, 60) ? rng_range(&r, 2, top < 2 ? 2 : top) : 0;
    if (p->ts_max_log2 || rng_pct(&r, 50))
        p->tskip = 1;
    if (rng_pct(&r, 30))
        p->tq_bypass = 1;
}

/* Draw persistent Rice adaptation from a generator of its own, so a stream that draws it off
   is the stream made without the draw. A stream that draws it on gets large levels in a
   share of its coefficients half of the time, unless --large-levels sets the share. */
static void randomize_rice(encp_t *p)
{
    uint64_t r = p->seed * 0xD1B54A32D192ED03ull + 0x632BE59BD9B4E019ull;
    p->persistent_rice = rng_pct(&r, 50);
    if (p->persistent_rice && !p->large_levels && rng_pct(&r, 50))
        p->large_levels = rng_range(&r, 1, 40);
}

/* Draw bypass alignment from a generator of its own, after every other draw, so a stream that
   draws it off is the stream made without the draw */
static void randomize_align(encp_t *p)
{
    uint64_t r = p->seed * 0xA0761D6478BD642Full + 0xE7037ED1A0B428DBull;
    p->bypass_align = rng_pct(&r, 50);
}

/* Main or Main 10, or the format range extensions profile with its constraint flags */
static void gen_ptl(ptl_t *t, const encp_t *p)
{
    int bitdepth = p->bitdepth > chroma_bitdepth(p) ? p->bitdepth : chroma_bitdepth(p);
    memset(t, 0, sizeof *t);
    if (p->chroma == 1 && bitdepth <= 10 && !p->range_ext && !ts_tools(p) &&
        !p->persistent_rice && !p->bypass_align) {
        t->profile_idc = bitdepth > 8 ? 2 : 1;
        t->compat = (1u << (31 - t->profile_idc)) | (bitdepth > 8 ? 0 : (1u << (31 - 2)));
    } else {
        /* Pick the smallest profile of H.265 Table A.2 that holds the stream: Main 4:4:4,
           4:4:4 10 or 4:4:4 12, Main 4:2:2 10, Main 4:2:2 12 or Main 12. The flags
           general_max_12bit to general_lower_bit_rate are the top nine of the 43 bits. */
        int max10 = bitdepth <= 10, max8 = 0, max422 = 1, max420 = 0;
        if (p->chroma == 3) {
            max8 = bitdepth <= 8;
            max422 = 0;
        } else if (!max10 && p->chroma <= 1) {
            max420 = 1;
        }
        t->profile_idc = 4;
        t->compat = 1u << (31 - 4);
        t->reserved43_hi = (1u << 10) | ((uint32_t)max10 << 9) | ((uint32_t)max8 << 8) |
                           ((uint32_t)max422 << 7) | ((uint32_t)max420 << 6) | (1u << 2);
    }
    t->progressive = 1;
    t->frame_only = 1;
    t->level_idc = 120;
}

/* Bit-reversed compatibility flags are written from bit 0 of the word */
static uint32_t compat_order(uint32_t c)
{
    uint32_t r = 0;
    int j;
    for (j = 0; j < 32; j++)
        if (c & (1u << (31 - j)))
            r |= 1u << j;
    return r;
}

static void nal_header(bytes_t *rb, int type)
{
    bytes_push(rb, (uint8_t)(type << 1));
    bytes_push(rb, 1);
}

static void put_nal(bytes_t *out, const uint8_t *rbsp, size_t n, int long_sc)
{
    int zeros = 0;
    if (long_sc)
        bytes_push(out, 0);
    bytes_push(out, 0);
    bytes_push(out, 0);
    bytes_push(out, 1);
    nal_escape_append(out, rbsp, n, &zeros);
    if (n && rbsp[n - 1] == 0)
        bytes_push(out, 3);
}

static void write_vps(bytes_t *out, const encp_t *p)
{
    bytes_t rb = {0};
    bs_t b;
    ptl_t t;
    int j;
    memset(&b, 0, sizeof b);
    b.wr = 1;
    b.out = &rb;
    nal_header(&rb, 32);
    b.pos = 16;
    gen_ptl(&t, p);
    bs_u(&b, 4, 0, "vps_video_parameter_set_id");
    bs_u(&b, 1, 1, "vps_base_layer_internal_flag");
    bs_u(&b, 1, 1, "vps_base_layer_available_flag");
    bs_u(&b, 6, 0, "vps_max_layers_minus1");
    bs_u(&b, 3, 0, "vps_max_sub_layers_minus1");
    bs_u(&b, 1, 1, "vps_temporal_id_nesting_flag");
    bs_u(&b, 16, 0xFFFF, "vps_reserved_0xffff_16bits");
    bs_u(&b, 2, 0, "general_profile_space");
    bs_u(&b, 1, 0, "general_tier_flag");
    bs_u(&b, 5, (uint32_t)t.profile_idc, "general_profile_idc");
    for (j = 0; j < 32; j++)
        bs_u(&b, 1, (compat_order(t.compat) >> j) & 1, "flag");
    bs_u(&b, 1, 1, "progressive");
    bs_u(&b, 1, 0, "interlaced");
    bs_u(&b, 1, 0, "non_packed");
    bs_u(&b, 1, 1, "frame_only");
    bs_u(&b, 11, t.reserved43_hi, "res");
    bs_u(&b, 32, 0, "res");
    bs_u(&b, 1, 0, "inbld");
    bs_u(&b, 8, (uint32_t)t.level_idc, "level");
    bs_u(&b, 1, 1, "vps_sub_layer_ordering_info_present_flag");
    bs_ue(&b, 1, "vps_max_dec_pic_buffering_minus1");
    bs_ue(&b, 0, "vps_max_num_reorder_pics");
    bs_ue(&b, 0, "vps_max_latency_increase_plus1");
    bs_u(&b, 6, 0, "vps_max_layer_id");
    bs_ue(&b, 0, "vps_num_layer_sets_minus1");
    bs_u(&b, 1, 0, "vps_timing_info_present_flag");
    bs_u(&b, 1, 0, "vps_extension_flag");
    bs_trailing(&b);
    put_nal(out, rb.b, rb.n, 1);
    free(rb.b);
}

/* Fill the SPS fields from the parameters */
static void make_sps(sps_t *s, const encp_t *p, uint64_t *r)
{
    memset(s, 0, sizeof *s);
    s->valid = 1;
    gen_ptl(&s->ptl, p);
    s->ptl.compat = compat_order(s->ptl.compat);
    s->nesting = 1;
    s->id = rng_range(r, 0, 15);
    s->chroma_format_idc = p->chroma;
    s->sep_colour = p->separate_planes;
    s->width = (uint32_t)p->width;
    s->height = (uint32_t)p->height;
    s->conf_win = rng_pct(r, 20);
    if (s->conf_win) {
        s->conf_r = rng_range(r, 0, 2);
        s->conf_b = rng_range(r, 0, 2);
    }
    s->bd_luma_minus8 = p->bitdepth - 8;
    s->bd_chroma_minus8 = chroma_bitdepth(p) - 8;
    s->log2_max_poc_lsb_minus4 = rng_range(r, 0, 4);
    s->sub_order_present = 1;
    s->max_dec_minus1[0] = 1;
    s->max_lat_plus1[0] = (uint32_t)rng_range(r, 0, 3);
    s->log2_min_cb_minus3 = p->log2_min_cb - 3;
    s->log2_diff_cb = p->log2_ctb - p->log2_min_cb;
    s->log2_min_tb_minus2 = p->log2_min_tb - 2;
    s->log2_diff_tb = p->log2_max_tb - p->log2_min_tb;
    s->max_th_inter = p->max_th_inter;
    s->max_th_intra = p->max_th_intra;
    s->scaling_enabled = p->scaling;
    if (p->scaling) {
        s->scaling_present = rng_pct(r, 50);
        if (s->scaling_present)
            gen_scaling(&s->scl, r);
    }
    s->amp = p->amp;
    s->sao = p->sao;
    s->pcm = p->pcm;
    if (p->pcm) {
        int lo = rng_range(r, p->log2_min_cb > 3 ? p->log2_min_cb : 3, 5);
        if (lo > p->log2_ctb)
            lo = p->log2_ctb;
        if (lo < p->log2_min_cb)
            lo = p->log2_min_cb;
        if (lo > 5)
            lo = 5;
        s->pcm_bd_y_minus1 = rng_range(r, 0, p->bitdepth - 1);
        s->pcm_bd_c_minus1 = rng_range(r, 0, chroma_bitdepth(p) - 1);
        s->log2_min_pcm_minus3 = lo - 3;
        s->log2_diff_pcm = rng_range(r, 0, (p->log2_ctb < 5 ? p->log2_ctb : 5) - lo);

        /* Apply the PCM sizes and bit depths that were given */
        if (p->pcm_min) {
            s->log2_min_pcm_minus3 = p->pcm_min - 3;
            s->log2_diff_pcm = (p->pcm_max ? p->pcm_max : p->pcm_min) - p->pcm_min;
        }
        if (p->pcm_bits_luma)
            s->pcm_bd_y_minus1 = p->pcm_bits_luma - 1;
        if (p->pcm_bits_chroma)
            s->pcm_bd_c_minus1 = p->pcm_bits_chroma - 1;
        s->pcm_lf_disabled = rng_pct(r, 50);
    }
    s->num_st_rps = rng_range(r, 1, 3);
    {
        int i;
        for (i = 0; i < s->num_st_rps; i++) {
            strps_t *t = &s->st[i];
            if (i > 0 && rng_pct(r, 60)) {
                /* Predict {-1} from the set before with deltaRps -1 */
                t->inter_pred = 1;
                t->delta_rps_sign = 1;
                t->abs_delta_rps_minus1 = 0;
                t->used_by_curr[0] = 0;
                t->use_delta[0] = 0;
                t->used_by_curr[1] = (uint8_t)rng_pct(r, 50);
                t->use_delta[1] = 1;
                if (s->st[i - 1].num_neg != 1 || s->st[i - 1].num_pos != 0) {
                    t->inter_pred = 0;
                }
            }
            if (!t->inter_pred) {
                t->num_negative = 1;
                t->num_positive = 0;
                t->dpoc_s0_minus1[0] = 0;
                t->used_s0[0] = (uint8_t)rng_pct(r, 50);
            }
            strps_derive(t, s->st, i);
        }
    }
    s->lt_present = rng_pct(r, 20);
    s->tmvp = rng_pct(r, 50);
    s->strong_intra = rng_pct(r, 50);
    s->vui_present = rng_pct(r, 40);
    if (s->vui_present) {
        vui_t *v = &s->vui;
        v->aspect_present = rng_pct(r, 50);
        v->aspect_idc = rng_pct(r, 30) ? 255 : 1;
        v->sar_w = 4;
        v->sar_h = 3;
        v->signal_present = rng_pct(r, 50);
        v->video_format = 5;
        v->colour_present = rng_pct(r, 50);
        v->primaries = v->transfer = v->matrix = 1;
        v->timing = rng_pct(r, 60);
        v->units_in_tick = 1;
        v->time_scale = 25;
        v->hrd_present = v->timing && rng_pct(r, 50);
        v->hrd.nal = 1;
        v->hrd.bit_rate_scale = 2;
        v->hrd.cpb_size_scale = 3;
        v->hrd.init_cpb_len_minus1 = 23;
        v->hrd.au_cpb_len_minus1 = 23;
        v->hrd.dpb_out_len_minus1 = 23;
        v->hrd.fixed_general[0] = 1;
        v->hrd.br[0][0][0] = 10000;
        v->hrd.cs[0][0][0] = 20000;
        v->restriction = rng_pct(r, 40);
        v->min_spatial_seg = 0;
        v->max_bytes_denom = 2;
        v->max_bits_denom = 1;
        v->log2_mv_h = 15;
        v->log2_mv_v = 15;
    }
    if (p->range_ext || p->range_tool) {
        s->ext_present = 1;
        s->ext_range = 1;
    }
    if (p->range_tool >= 1 && p->range_tool <= 9)
        s->range_flags[p->range_tool - 1] = p->range_tool != 9 || !p->align_twin;
    if (ts_tools(p)) {
        s->ext_present = 1;
        s->ext_range = 1;
        s->range_flags[RANGE_TS_ROTATION] = p->ts_rotation;
        s->range_flags[RANGE_TS_CONTEXT] = p->ts_context;
        s->range_flags[RANGE_IMPLICIT_RDPCM] = p->implicit_rdpcm;
        s->range_flags[RANGE_EXPLICIT_RDPCM] = p->explicit_rdpcm;
        s->range_flags[RANGE_INTRA_SMOOTHING_OFF] = p->intra_smoothing_off;
    }
    if (p->persistent_rice) {
        s->ext_present = 1;
        s->ext_range = 1;
        s->range_flags[RANGE_PERSISTENT_RICE] = !p->rice_twin;
    }
    if (p->bypass_align) {
        s->ext_present = 1;
        s->ext_range = 1;
        s->range_flags[RANGE_BYPASS_ALIGNMENT] = !p->align_twin;
    }
    sps_derive(s);
}

static void make_pps(pps_t *q, const sps_t *s, const encp_t *p, uint64_t *r)
{
    int i;
    memset(q, 0, sizeof *q);
    q->valid = 1;
    q->id = rng_range(r, 0, 63);
    q->sps_id = s->id;
    q->dep_slices = p->dep_slices;
    q->output_flag_present = rng_pct(r, 20);
    q->extra_bits = rng_pct(r, 20) ? rng_range(r, 1, 2) : 0;
    q->sdh = p->sdh;
    q->cabac_init_present = rng_pct(r, 30);
    q->ref_l0_default_minus1 = rng_range(r, 0, 2);
    q->ref_l1_default_minus1 = rng_range(r, 0, 2);
    q->init_qp_minus26 = clampi(p->qp - 26 + rng_range(r, -5, 5), -26 - 6 * (p->bitdepth - 8), 25);
    q->constrained_intra = rng_pct(r, 20);
    q->ts_enabled = p->tskip;
    q->cu_qp_delta_enabled = p->cu_qp_delta;
    if (p->cu_qp_delta)
        q->diff_cu_qp_delta_depth = rng_range(r, 0, p->log2_ctb - p->log2_min_cb);
    q->cb_qp_offset = rng_range(r, -12, 12);
    q->cr_qp_offset = rng_range(r, -12, 12);
    q->slice_chroma_qp_present = rng_pct(r, 30);
    q->weighted_pred = rng_pct(r, 20);
    q->weighted_bipred = rng_pct(r, 20);
    q->tq_bypass = p->tq_bypass;
    q->tiles = p->tile_cols > 1 || p->tile_rows > 1;
    q->sync = p->wpp;
    q->uniform = 1;
    q->lf_across_tiles = 1;
    if (q->tiles) {
        q->tile_cols_minus1 = p->tile_cols - 1;
        q->tile_rows_minus1 = p->tile_rows - 1;
        q->uniform = p->uniform;
        if (!q->uniform) {
            int left = s->pic_w_ctb;
            for (i = 0; i < q->tile_cols_minus1; i++) {
                int w = rng_range(r, 1, left - (q->tile_cols_minus1 - i));
                q->col_w_minus1[i] = (uint32_t)(w - 1);
                left -= w;
            }
            left = s->pic_h_ctb;
            for (i = 0; i < q->tile_rows_minus1; i++) {
                int h = rng_range(r, 1, left - (q->tile_rows_minus1 - i));
                q->row_h_minus1[i] = (uint32_t)(h - 1);
                left -= h;
            }
        }
        q->lf_across_tiles = rng_pct(r, 50);
    }
    q->lf_across_slices = rng_pct(r, 50);
    q->dbk_control = rng_pct(r, 40);
    if (q->dbk_control) {
        q->dbk_override_enabled = rng_pct(r, 50);
        q->dbk_disabled = rng_pct(r, 30);
        if (!q->dbk_disabled) {
            q->beta_div2 = rng_range(r, -6, 6);
            q->tc_div2 = rng_range(r, -6, 6);
        }
    }
    if (s->scaling_enabled && rng_pct(r, 40)) {
        q->scaling_present = 1;
        gen_scaling(&q->scl, r);
    }
    q->lists_mod_present = rng_pct(r, 20);
    q->log2_pml_minus2 = rng_range(r, 0, p->log2_ctb - 2);
    q->sh_ext_present = rng_pct(r, 15);
    if (p->range_ext || p->range_tool) {
        q->ext_present = 1;
        q->ext_range = 1;
    }

    /* Turn one PPS range extension tool on */
    if (p->range_tool == 10) {
        q->ts_enabled = 1;
        q->log2_max_ts_minus2 = 1;
    }
    if (ts_tools(p)) {
        q->ext_present = 1;
        q->ext_range = 1;
    }
    if (p->ts_max_log2) {
        q->ts_enabled = 1;
        q->log2_max_ts_minus2 = p->ts_max_log2 - 2;
    }
    q->cross_component = p->range_tool == 11;
    q->chroma_qp_lists = p->range_tool == 12;
    q->sao_scale_luma = p->range_tool == 13;
    q->sao_scale_chroma = p->range_tool == 14;
}

/* Write a parameter set through the shared syntax walker */
static void write_ps(bytes_t *out, int type, sps_t *s, pps_t *q)
{
    bytes_t rb = {0};
    bs_t b;
    memset(&b, 0, sizeof b);
    b.wr = 1;
    b.out = &rb;
    nal_header(&rb, type);
    b.pos = 16;
    if (type == 33)
        hdr_sps(&b, s);
    else
        hdr_pps(&b, q);
    put_nal(out, rb.b, rb.n, 1);
    free(rb.b);
}

/* Turn an intra slice header into a P or B slice referencing the previous picture */
static void make_inter(slice_t *sh, const sps_t *s, const pps_t *q, uint64_t *r)
{
    int l, i, j;
    strps_t tmp[65];
    sh->slice_type = rng_range(r, 0, 1);
    sh->st_sps_flag = 0;
    memset(&sh->st, 0, sizeof sh->st);
    sh->st.num_negative = 1;
    sh->st.used_s0[0] = 1;
    memcpy(tmp, s->st, sizeof(strps_t) * (size_t)s->num_st_rps);
    tmp[s->num_st_rps] = sh->st;
    strps_derive(&tmp[s->num_st_rps], tmp, s->num_st_rps);
    sh->st = tmp[s->num_st_rps];
    sh->override_flag = rng_pct(r, 50);
    sh->num_ref_l0_minus1 = sh->override_flag ? rng_range(r, 0, 2) : q->ref_l0_default_minus1;
    sh->num_ref_l1_minus1 = sh->override_flag && sh->slice_type == 0 ? rng_range(r, 0, 2)
                                                                     : q->ref_l1_default_minus1;
    sh->mvd_l1_zero = sh->slice_type == 0 && rng_pct(r, 40);
    sh->cabac_init_flag = q->cabac_init_present && rng_pct(r, 50);
    if (sh->tmvp) {
        sh->col_from_l0 = sh->slice_type == 0 ? rng_pct(r, 50) : 1;
        sh->col_ref_idx = rng_range(r, 0, sh->col_from_l0 ? sh->num_ref_l0_minus1
                                                          : sh->num_ref_l1_minus1);
    }
    if ((q->weighted_pred && sh->slice_type == 1) || (q->weighted_bipred && sh->slice_type == 0)) {
        sh->luma_denom = rng_range(r, 0, 7);
        sh->chroma_denom_delta = rng_range(r, -sh->luma_denom, 7 - sh->luma_denom);
        for (l = 0; l < (sh->slice_type == 0 ? 2 : 1); l++) {
            int nr = l ? sh->num_ref_l1_minus1 : sh->num_ref_l0_minus1;
            for (i = 0; i <= nr; i++) {
                sh->lw_flag[l][i] = (uint8_t)rng_pct(r, 50);
                sh->cw_flag[l][i] = (uint8_t)rng_pct(r, 50);
                sh->dlw[l][i] = sh->lw_flag[l][i] ? rng_range(r, -20, 20) : 0;
                sh->lo[l][i] = sh->lw_flag[l][i] ? rng_range(r, -20, 20) : 0;
                for (j = 0; j < 2; j++) {
                    sh->dcw[l][i][j] = sh->cw_flag[l][i] ? rng_range(r, -20, 20) : 0;
                    sh->dco[l][i][j] = sh->cw_flag[l][i] ? rng_range(r, -60, 60) : 0;
                }
            }
        }
    }
    sh->five_minus_max_merge = rng_range(r, 0, 4);
    sh->max_merge = 5 - sh->five_minus_max_merge;
}

/* Segment plan: start and end tile-scan addresses and dependency */
typedef struct {
    int start, end, dependent;
} plan_t;

static int plan_segments(pic_t *P, const encp_t *p, uint64_t *r, plan_t *plan)
{
    const sps_t *s = P->s;
    int n = s->pic_size_ctb, ts = 0, ns = 0;
    int avg = n / (p->slices > 0 ? p->slices : 1);
    int slice_start = 0, slice_row_locked = 0, slice_whole_tiles = 0;
    if (avg < 1)
        avg = 1;

    /* Use the explicit tile-scan starts as they were given */
    if (p->seg_count > 0) {
        for (ns = 0; ns < p->seg_count; ns++) {
            plan[ns].start = p->seg_start[ns];
            plan[ns].end = ns + 1 < p->seg_count ? p->seg_start[ns + 1] : n;
            plan[ns].dependent = p->seg_dep[ns];
        }
        return ns;
    }

    /* Split the tiles into groups of whole tiles, one segment each */
    if (p->tile_groups > 0) {
        int tiles = (P->p->tile_cols_minus1 + 1) * (P->p->tile_rows_minus1 + 1);
        int groups = p->tile_groups < tiles ? p->tile_groups : tiles;
        for (ns = 0; ns < groups; ns++) {
            int first = ns * tiles / groups, last = (ns + 1) * tiles / groups;
            plan[ns].start = 0;
            while (plan[ns].start < n && P->tile_ts[plan[ns].start] < first)
                plan[ns].start++;
            plan[ns].end = plan[ns].start;
            while (plan[ns].end < n && P->tile_ts[plan[ns].end] < last)
                plan[ns].end++;
            plan[ns].dependent = ns > 0 && p->dep_slices && rng_pct(r, 50);
        }
        return ns;
    }
    while (ts < n) {
        int tile = P->tile_ts[ts], tile_end = ts, end, whole = 0;
        int tstart = ts;
        while (tile_end < n && P->tile_ts[tile_end] == tile)
            tile_end++;
        while (tstart > 0 && P->tile_ts[tstart - 1] == tile)
            tstart--;
        if (!p->segment_ctus && ts == tstart && P->p->tiles && rng_pct(r, 50)) {
            int m = rng_range(r, 1, 3);
            end = tile_end;
            while (--m > 0 && end < n) {
                int t2 = P->tile_ts[end];
                while (end < n && P->tile_ts[end] == t2)
                    end++;
            }
            whole = 1;
        } else if (p->segment_ctus > 0 && ts == tstart && ts + p->segment_ctus > tile_end) {
            /* Whole tiles up to the segment length, at least one */
            end = tile_end;
            while (end < n) {
                int t2 = P->tile_ts[end], next = end;
                while (next < n && P->tile_ts[next] == t2)
                    next++;
                if (next > ts + p->segment_ctus)
                    break;
                end = next;
            }
            whole = 1;
        } else {
            int len = p->segment_ctus > 0 ? p->segment_ctus
                      : p->slices <= 1 ? n : rng_range(r, 1, 2 * avg);
            end = ts + len;
            if (end > tile_end)
                end = tile_end;
            whole = ts == tstart && end == tile_end;
        }
        if (P->p->sync) {
            int rs = P->ts2rs[ts], x = rs % s->pic_w_ctb;
            int col = P->col_bd[tile % (P->p->tile_cols_minus1 + 1)];
            int w = P->col_bd[tile % (P->p->tile_cols_minus1 + 1) + 1] - col;
            if (x != col && !whole) {
                int row_end = ts + (w - (x - col));
                if (end > row_end)
                    end = row_end;
            }
        }
        plan[ns].start = ts;
        plan[ns].end = end;
        plan[ns].dependent = 0;
        if (ns > 0 && p->dep_slices && rng_pct(r, 50)) {
            int same_tile = P->tile_ts[ts] == P->tile_ts[plan[ns - 1].start] && !whole &&
                            !slice_whole_tiles;
            int ok = same_tile || (whole && slice_whole_tiles);
            if (ok && slice_row_locked) {
                int rs0 = P->ts2rs[slice_start], rs1 = P->ts2rs[end - 1];
                ok = rs0 / s->pic_w_ctb == rs1 / s->pic_w_ctb;
            }
            plan[ns].dependent = ok;
        }
        if (!plan[ns].dependent) {
            int rs = P->ts2rs[ts], x = rs % s->pic_w_ctb;
            int col = P->col_bd[tile % (P->p->tile_cols_minus1 + 1)];
            slice_start = ts;
            slice_row_locked = P->p->sync && x != col;
            slice_whole_tiles = whole;
        }
        ns++;
        ts = end;
    }
    return ns;
}

int enc_stream(const encp_t *params, bytes_t *out)
{
    encp_t p = *params;
    uint64_t rng = p.seed * 0x2545F4914F6CDD1Dull + 7;
    sps_t *s = calloc(1, sizeof *s);
    pps_t *q = calloc(1, sizeof *q);
    int f;
    int pcm_top;
    align_planted_count = 0;
    align_planted_ctu = -1;
    if (p.width < 0) {
        randomize(&p, &rng);
        if (p.random_format)
            randomize_format(&p, &rng);
    }

    /* Pick the largest transform that fits the CTB */
    if (p.log2_max_tb > p.log2_ctb && p.log2_ctb >= p.log2_min_tb)
        p.log2_max_tb = p.log2_ctb;
    if (p.random_ts_tools)
        randomize_ts_tools(&p);
    if (p.random_rice)
        randomize_rice(&p);
    if (p.random_align)
        randomize_align(&p);
    pcm_top = p.log2_ctb < 5 ? p.log2_ctb : 5;
    if (p.width <= 0 || p.height <= 0 || (p.width % (1 << p.log2_min_cb)) ||
        (p.height % (1 << p.log2_min_cb)) || p.log2_min_tb >= p.log2_min_cb ||
        p.log2_max_tb > p.log2_ctb || p.log2_max_tb > 5 || p.log2_min_cb > p.log2_ctb ||
        (p.pcm_min && (p.pcm_min < (p.log2_min_cb < 5 ? p.log2_min_cb : 5) ||
                       p.pcm_min > pcm_top || p.pcm_max > pcm_top ||
                       (p.pcm_max && p.pcm_max < p.pcm_min))) ||
        p.pcm_bits_luma > p.bitdepth || p.pcm_bits_chroma > chroma_bitdepth(&p) ||
        p.chroma < 0 || p.chroma > 3 || p.bitdepth < 8 || p.bitdepth > 16 ||
        chroma_bitdepth(&p) < 8 || chroma_bitdepth(&p) > 16 ||
        (p.separate_planes && p.chroma != 3) || (p.no_residual && p.inter) ||
        (p.ts_max_log2 && (p.ts_max_log2 < 2 || p.ts_max_log2 > 7))) {
        free(s);
        free(q);
        return -1;
    }
    make_sps(s, &p, &rng);
    {
        int ctb = 1 << p.log2_ctb;
        int wc = (p.width + ctb - 1) / ctb, hc = (p.height + ctb - 1) / ctb;
        if (p.tile_cols > wc)
            p.tile_cols = wc;
        if (p.tile_rows > hc)
            p.tile_rows = hc;
        if (p.tile_cols < 1)
            p.tile_cols = 1;
        if (p.tile_rows < 1)
            p.tile_rows = 1;
    }
    make_pps(q, s, &p, &rng);
    write_vps(out, &p);
    write_ps(out, 33, s, NULL);
    write_ps(out, 34, NULL, q);

    for (f = 0; f < p.frames; f++) {
        pic_t *P = pic_new(s, q);
        plan_t *plan = malloc(sizeof(plan_t) * (size_t)(s->pic_size_ctb + 1));
        int nseg, i, nal_type = f == 0 ? (rng_pct(&rng, 50) ? 19 : 20) : 1;
        slice_t indep;
        memset(&indep, 0, sizeof indep);
        nseg = plan_segments(P, &p, &rng, plan);
        P->enc = 1;
        P->rng = &rng;
        P->ep = &p;
        P->cab.tr = enc_trace;
        P->max_subs = s->pic_size_ctb + 1;
        P->subs = calloc((size_t)P->max_subs, sizeof(bytes_t));
        P->rec = calloc(1, sizeof(words_t));
        if (enc_trace)
            fprintf(enc_trace, "# job %d\n", f);
        for (i = 0; i < nseg; i++) {
            slice_t *sh = calloc(1, sizeof *sh);
            bytes_t rb = {0};
            bs_t b;
            int last, k, e, nsub, zeros = 0;
            const sps_t *sp = s;
            const pps_t *pp = q;
            size_t *esc_len;
            uint32_t maxlen = 0;
            bytes_t data = {0};
            if (plan[i].dependent) {
                *sh = indep;
                sh->dependent = 1;
            } else {
                sh->slice_type = 2;
                sh->pic_output = 1;
                for (k = 0; k < q->extra_bits; k++)
                    sh->reserved_flags[k] = rng_pct(&rng, 50);
                sh->poc_lsb = (uint32_t)f & ((1u << (s->log2_max_poc_lsb_minus4 + 4)) - 1);
                if (nal_type == 1) {
                    sh->st_sps_flag = rng_pct(&rng, 60);
                    if (sh->st_sps_flag) {
                        sh->st_idx = rng_range(&rng, 0, s->num_st_rps - 1);
                        sh->st = s->st[sh->st_idx];
                    } else {
                        sh->st.num_negative = 1;
                        sh->st.used_s0[0] = (uint8_t)rng_pct(&rng, 50);
                        {
                            strps_t tmp[65];
                            memcpy(tmp, s->st, sizeof(strps_t) * (size_t)s->num_st_rps);
                            tmp[s->num_st_rps] = sh->st;
                            strps_derive(&tmp[s->num_st_rps], tmp, s->num_st_rps);
                            sh->st = tmp[s->num_st_rps];
                        }
                    }
                    sh->tmvp = s->tmvp && rng_pct(&rng, 50);
                }
                if (s->sao) {
                    sh->sao_luma = rng_pct(&rng, 70);
                    sh->sao_chroma = rng_pct(&rng, 70);
                }
                sh->slice_qp = clampi(p.qp, -6 * s->bd_luma_minus8, 51);
                sh->qp_delta = sh->slice_qp - 26 - q->init_qp_minus26;
                if (q->slice_chroma_qp_present) {
                    sh->cb_qp = clampi(rng_range(&rng, -12, 12), -12 - q->cb_qp_offset,
                                       12 - q->cb_qp_offset);
                    sh->cr_qp = clampi(rng_range(&rng, -12, 12), -12 - q->cr_qp_offset,
                                       12 - q->cr_qp_offset);
                }
                sh->dbk_disabled = q->dbk_disabled;
                sh->beta_div2 = q->beta_div2;
                sh->tc_div2 = q->tc_div2;
                if (q->dbk_override_enabled) {
                    sh->dbk_override = rng_pct(&rng, 50);
                    if (sh->dbk_override) {
                        sh->dbk_disabled = rng_pct(&rng, 50);
                        if (!sh->dbk_disabled) {
                            sh->beta_div2 = rng_range(&rng, -6, 6);
                            sh->tc_div2 = rng_range(&rng, -6, 6);
                        }
                    }
                }
                sh->lf_across = q->lf_across_slices;
                if (q->lf_across_slices && (sh->sao_luma || sh->sao_chroma || !sh->dbk_disabled))
                    sh->lf_across = rng_pct(&rng, 50);
                sh->max_merge = 5;
                sh->col_from_l0 = 1;
                if (p.inter && nal_type == 1)
                    make_inter(sh, s, q, &rng);
            }
            sh->first_slice = plan[i].start == 0;
            sh->pps_id = q->id;
            sh->address = (uint32_t)P->ts2rs[plan[i].start];
            if (!plan[i].dependent)
                sh->slice_addr = sh->address;
            sh->dependent = plan[i].dependent;

            /* Slice data */
            for (k = 0; k < P->max_subs; k++)
                P->subs[k].n = 0;
            P->end_ts = plan[i].end;
            P->limit_ts = s->pic_size_ctb;
            P->zero_words = p.zero_words && rng_pct(&rng, 50) ? rng_range(&rng, 1, 3) : 0;
            e = seg_walk(P, sh, i, plan[i].start, &last);
            if (e) {
                fprintf(stderr, "nelmodel: encoder walk failed with 0x%02x\n", e);
                exit(3);
            }
            nsub = P->sub + 1;
            esc_len = calloc((size_t)nsub, sizeof(size_t));
            for (k = 0; k < nsub; k++) {
                size_t before = data.n;
                nal_escape_append(&data, P->subs[k].b, P->subs[k].n, &zeros);
                esc_len[k] = data.n - before;
            }
            if (data.n && P->subs[nsub - 1].n && P->subs[nsub - 1].b[P->subs[nsub - 1].n - 1] == 0)
                bytes_push(&data, 3);
            sh->num_entry = (uint32_t)(nsub - 1);
            for (k = 0; k + 1 < nsub; k++) {
                sh->entry_minus1[k] = (uint32_t)esc_len[k] - 1;
                if (sh->entry_minus1[k] > maxlen)
                    maxlen = sh->entry_minus1[k];
            }
            sh->offset_len_minus1 = 0;
            while ((maxlen >> (sh->offset_len_minus1 + 1)) != 0)
                sh->offset_len_minus1++;
            if (rng_pct(&rng, 20) && sh->offset_len_minus1 < 31)
                sh->offset_len_minus1 += (uint32_t)rng_range(&rng, 1, 31 - (int)sh->offset_len_minus1 < 4 ? 31 - (int)sh->offset_len_minus1 : 4);
            if (q->sh_ext_present) {
                sh->ext_len = (uint32_t)rng_range(&rng, 0, 3);
                for (k = 0; k < (int)sh->ext_len; k++)
                    sh->ext_data[k] = (uint8_t)rng_range(&rng, 0, 255);
            }

            /* Header and NAL unit */
            memset(&b, 0, sizeof b);
            b.wr = 1;
            b.out = &rb;
            nal_header(&rb, nal_type);
            b.pos = 16;
            hdr_slice(&b, sh, nal_type, NULL, &indep, -1, &sp, &pp, &e);
            bs_flush_writer(&b);
            {
                int z = 0;
                if (i == 0 || rng_pct(&rng, 50))
                    bytes_push(out, 0);
                bytes_push(out, 0);
                bytes_push(out, 0);
                bytes_push(out, 1);
                nal_escape_append(out, rb.b, rb.n, &z);
                bytes_append(out, data.b, data.n);
            }
            if (!plan[i].dependent)
                indep = *sh;
            free(rb.b);
            free(data.b);
            free(esc_len);
            free(sh);
        }
        for (i = 0; i < P->max_subs; i++)
            free(P->subs[i].b);
        free(P->subs);
        free(P->rec->w);
        free(P->rec);
        free(plan);
        pic_free(P);
    }
    free(s);
    free(q);
    return 0;
}
