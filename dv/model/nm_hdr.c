/* Parameter sets and slice segment headers */
#include <stdarg.h>
#include <stdlib.h>
#include <string.h>
#include "nm.h"

/* Buffers */
void words_push(words_t *v, uint64_t x)
{
    if (v->n == v->cap) {
        v->cap = v->cap ? v->cap * 2 : 256;
        v->w = realloc(v->w, v->cap * sizeof(uint64_t));
    }
    v->w[v->n++] = x;
}

void bytes_push(bytes_t *v, uint8_t x)
{
    if (v->n == v->cap) {
        v->cap = v->cap ? v->cap * 2 : 1024;
        v->b = realloc(v->b, v->cap);
    }
    v->b[v->n++] = x;
}

void bytes_append(bytes_t *v, const uint8_t *p, size_t n)
{
    size_t i;
    for (i = 0; i < n; i++)
        bytes_push(v, p[i]);
}

/* Bit access */
static uint32_t bs_raw(bs_t *b, int n, uint32_t v)
{
    int i;
    uint32_t r = 0;
    if (b->wr) {
        for (i = n - 1; i >= 0; i--) {
            b->acc = (b->acc << 1) | ((v >> i) & 1);
            if (++b->accn == 8) {
                bytes_push(b->out, (uint8_t)b->acc);
                b->acc = 0;
                b->accn = 0;
            }
            b->pos++;
        }
        return v;
    }
    for (i = 0; i < n; i++) {
        uint32_t bit = 0;
        if (b->pos < b->nbits)
            bit = (b->buf[b->pos >> 3] >> (7 - (b->pos & 7))) & 1;
        else
            b->err = 1;
        b->pos++;
        r = (r << 1) | bit;
    }
    return r;
}

static void bs_trace(bs_t *b, size_t pos, const char *fmt, va_list ap, long long v)
{
    char name[128];
    if (!b->tr)
        return;
    vsnprintf(name, sizeof name, fmt, ap);
    fprintf(b->tr, "%zu %s = %lld\n", pos, name, v);
}

uint32_t bs_u(bs_t *b, int n, uint32_t v, const char *fmt, ...)
{
    va_list ap;
    size_t pos = b->pos;
    uint32_t r = 0;
    if (n > 0)
        r = bs_raw(b, n, v);
    if (b->tr) {
        va_start(ap, fmt);
        bs_trace(b, pos, fmt, ap, r);
        va_end(ap);
    }
    return r;
}

static uint32_t bs_ue_raw(bs_t *b, uint32_t v)
{
    int lz = 0;
    if (b->wr) {
        uint64_t x = (uint64_t)v + 1;
        int len = 0;
        while ((x >> len) > 1)
            len++;
        bs_raw(b, len, 0);
        bs_raw(b, 1, 1);
        if (len)
            bs_raw(b, len, (uint32_t)(x & ((1ull << len) - 1)));
        return v;
    }
    while (!bs_raw(b, 1, 0)) {
        if (++lz > 31 || b->err) {
            b->err = 1;
            return 0;
        }
    }
    if (lz == 0)
        return 0;
    return (uint32_t)(((1ull << lz) - 1) + bs_raw(b, lz, 0));
}

uint32_t bs_ue(bs_t *b, uint32_t v, const char *fmt, ...)
{
    va_list ap;
    size_t pos = b->pos;
    uint32_t r = bs_ue_raw(b, v);
    if (b->tr) {
        va_start(ap, fmt);
        bs_trace(b, pos, fmt, ap, r);
        va_end(ap);
    }
    return r;
}

int32_t bs_se(bs_t *b, int32_t v, const char *fmt, ...)
{
    va_list ap;
    size_t pos = b->pos;
    uint32_t k = v > 0 ? (uint32_t)(2 * (int64_t)v - 1) : (uint32_t)(-2 * (int64_t)v);
    uint32_t r = bs_ue_raw(b, k);
    int32_t s = (r & 1) ? (int32_t)((r + 1) / 2) : -(int32_t)(r / 2);
    if (b->tr) {
        va_start(ap, fmt);
        bs_trace(b, pos, fmt, ap, s);
        va_end(ap);
    }
    return s;
}

size_t bs_tell(const bs_t *b)
{
    return b->pos;
}

int bs_aligned(const bs_t *b)
{
    return (b->pos & 7) == 0;
}

int bs_more_rbsp(const bs_t *b)
{
    size_t last = b->nbits;
    while (last > 0 && !((b->buf[(last - 1) >> 3] >> (7 - ((last - 1) & 7))) & 1))
        last--;
    return b->pos + 1 < last;
}

void bs_trailing(bs_t *b)
{
    bs_u(b, 1, 1, "rbsp_stop_one_bit");
    while (!bs_aligned(b))
        bs_u(b, 1, 0, "rbsp_alignment_zero_bit");
}

/* byte_alignment(); returns nonzero when a read bit breaks its fixed value */
int bs_align(bs_t *b)
{
    int bad = bs_u(b, 1, 1, "alignment_bit_equal_to_one") != 1;
    while (!bs_aligned(b))
        bad |= bs_u(b, 1, 0, "alignment_bit_equal_to_zero") != 0;
    return bad;
}

void bs_flush_writer(bs_t *b)
{
    while (b->accn)
        bs_raw(b, 1, 0);
}

#define DFLT(lhs, v)      \
    do {                  \
        if (!b->wr)       \
            (lhs) = (v);  \
    } while (0)

static int ceil_log2(uint32_t v)
{
    int n = 0;
    while ((1u << n) < v)
        n++;
    return n;
}

/* Profile, tier and level */
static void hdr_ptl(bs_t *b, ptl_t *p, int max_sub)
{
    int i, j;
    p->profile_space = bs_u(b, 2, p->profile_space, "general_profile_space");
    p->tier = bs_u(b, 1, p->tier, "general_tier_flag");
    p->profile_idc = bs_u(b, 5, p->profile_idc, "general_profile_idc");
    for (j = 0; j < 32; j++) {
        uint32_t f = bs_u(b, 1, (p->compat >> j) & 1, "general_profile_compatibility_flag[%d]", j);
        p->compat = (p->compat & ~(1u << j)) | (f << j);
    }
    p->progressive = bs_u(b, 1, p->progressive, "general_progressive_source_flag");
    p->interlaced = bs_u(b, 1, p->interlaced, "general_interlaced_source_flag");
    p->non_packed = bs_u(b, 1, p->non_packed, "general_non_packed_constraint_flag");
    p->frame_only = bs_u(b, 1, p->frame_only, "general_frame_only_constraint_flag");
    p->reserved43_hi = bs_u(b, 11, p->reserved43_hi, "general_reserved_zero_43bits_hi");
    p->reserved43_lo = bs_u(b, 32, p->reserved43_lo, "general_reserved_zero_43bits_lo");
    p->inbld = bs_u(b, 1, p->inbld, "general_inbld_flag");
    p->level_idc = bs_u(b, 8, p->level_idc, "general_level_idc");
    for (i = 0; i < max_sub; i++) {
        p->sub_profile_present[i] =
            bs_u(b, 1, p->sub_profile_present[i], "sub_layer_profile_present_flag[%d]", i);
        p->sub_level_present[i] =
            bs_u(b, 1, p->sub_level_present[i], "sub_layer_level_present_flag[%d]", i);
    }
    if (max_sub > 0)
        for (i = max_sub; i < 8; i++)
            bs_u(b, 2, 0, "reserved_zero_2bits[%d]", i);
    for (i = 0; i < max_sub; i++) {
        if (p->sub_profile_present[i]) {
            p->sub_profile_space[i] =
                bs_u(b, 2, p->sub_profile_space[i], "sub_layer_profile_space[%d]", i);
            p->sub_tier[i] = bs_u(b, 1, p->sub_tier[i], "sub_layer_tier_flag[%d]", i);
            p->sub_profile_idc[i] =
                bs_u(b, 5, p->sub_profile_idc[i], "sub_layer_profile_idc[%d]", i);
            for (j = 0; j < 32; j++) {
                uint32_t f = bs_u(b, 1, (p->sub_compat[i] >> j) & 1,
                                  "sub_layer_profile_compatibility_flag[%d][%d]", i, j);
                p->sub_compat[i] = (p->sub_compat[i] & ~(1u << j)) | (f << j);
            }
            p->sub_flags[i][0] =
                bs_u(b, 1, p->sub_flags[i][0], "sub_layer_progressive_source_flag[%d]", i);
            p->sub_flags[i][1] =
                bs_u(b, 1, p->sub_flags[i][1], "sub_layer_interlaced_source_flag[%d]", i);
            p->sub_flags[i][2] =
                bs_u(b, 1, p->sub_flags[i][2], "sub_layer_non_packed_constraint_flag[%d]", i);
            p->sub_flags[i][3] =
                bs_u(b, 1, p->sub_flags[i][3], "sub_layer_frame_only_constraint_flag[%d]", i);
            p->sub_res_hi[i] = bs_u(b, 11, p->sub_res_hi[i], "sub_layer_reserved_hi[%d]", i);
            p->sub_res_lo[i] = bs_u(b, 32, p->sub_res_lo[i], "sub_layer_reserved_lo[%d]", i);
            p->sub_inbld[i] = bs_u(b, 1, p->sub_inbld[i], "sub_layer_inbld_flag[%d]", i);
        }
        if (p->sub_level_present[i])
            p->sub_level_idc[i] = bs_u(b, 8, p->sub_level_idc[i], "sub_layer_level_idc[%d]", i);
    }
}

/* HRD parameters (Annex E) */
static void hdr_sub_hrd(bs_t *b, hrd_t *h, int k, int i)
{
    uint32_t j;
    for (j = 0; j <= h->cpb_cnt_minus1[i] && j < 32; j++) {
        h->br[k][i][j] = bs_ue(b, h->br[k][i][j], "bit_rate_value_minus1[%u]", j);
        h->cs[k][i][j] = bs_ue(b, h->cs[k][i][j], "cpb_size_value_minus1[%u]", j);
        if (h->sub_pic) {
            h->csdu[k][i][j] = bs_ue(b, h->csdu[k][i][j], "cpb_size_du_value_minus1[%u]", j);
            h->brdu[k][i][j] = bs_ue(b, h->brdu[k][i][j], "bit_rate_du_value_minus1[%u]", j);
        }
        h->cbr[k][i][j] = bs_u(b, 1, h->cbr[k][i][j], "cbr_flag[%u]", j);
    }
}

static int hdr_hrd(bs_t *b, hrd_t *h, int common, int max_sub)
{
    int i;
    if (common) {
        h->nal = bs_u(b, 1, h->nal, "nal_hrd_parameters_present_flag");
        h->vcl = bs_u(b, 1, h->vcl, "vcl_hrd_parameters_present_flag");
        if (h->nal || h->vcl) {
            h->sub_pic = bs_u(b, 1, h->sub_pic, "sub_pic_hrd_params_present_flag");
            if (h->sub_pic) {
                h->tick_divisor_minus2 = bs_u(b, 8, h->tick_divisor_minus2, "tick_divisor_minus2");
                h->du_cpb_len_minus1 = bs_u(b, 5, h->du_cpb_len_minus1,
                                            "du_cpb_removal_delay_increment_length_minus1");
                h->sub_pic_in_pt =
                    bs_u(b, 1, h->sub_pic_in_pt, "sub_pic_cpb_params_in_pic_timing_sei_flag");
                h->dpb_du_len_minus1 =
                    bs_u(b, 5, h->dpb_du_len_minus1, "dpb_output_delay_du_length_minus1");
            }
            h->bit_rate_scale = bs_u(b, 4, h->bit_rate_scale, "bit_rate_scale");
            h->cpb_size_scale = bs_u(b, 4, h->cpb_size_scale, "cpb_size_scale");
            if (h->sub_pic)
                h->cpb_size_du_scale = bs_u(b, 4, h->cpb_size_du_scale, "cpb_size_du_scale");
            h->init_cpb_len_minus1 =
                bs_u(b, 5, h->init_cpb_len_minus1, "initial_cpb_removal_delay_length_minus1");
            h->au_cpb_len_minus1 =
                bs_u(b, 5, h->au_cpb_len_minus1, "au_cpb_removal_delay_length_minus1");
            h->dpb_out_len_minus1 =
                bs_u(b, 5, h->dpb_out_len_minus1, "dpb_output_delay_length_minus1");
        }
    }
    for (i = 0; i <= max_sub; i++) {
        h->fixed_general[i] =
            bs_u(b, 1, h->fixed_general[i], "fixed_pic_rate_general_flag[%d]", i);
        if (!h->fixed_general[i])
            h->fixed_cvs[i] = bs_u(b, 1, h->fixed_cvs[i], "fixed_pic_rate_within_cvs_flag[%d]", i);
        else
            h->fixed_cvs[i] = 1;
        if (h->fixed_cvs[i]) {
            h->elem_dur_minus1[i] =
                bs_ue(b, h->elem_dur_minus1[i], "elemental_duration_in_tc_minus1[%d]", i);
            h->low_delay[i] = 0;
        } else {
            h->low_delay[i] = bs_u(b, 1, h->low_delay[i], "low_delay_hrd_flag[%d]", i);
        }
        if (!h->low_delay[i])
            h->cpb_cnt_minus1[i] = bs_ue(b, h->cpb_cnt_minus1[i], "cpb_cnt_minus1[%d]", i);
        else
            h->cpb_cnt_minus1[i] = 0;
        if (h->cpb_cnt_minus1[i] > 31)
            return -1;
        if (h->nal)
            hdr_sub_hrd(b, h, 0, i);
        if (h->vcl)
            hdr_sub_hrd(b, h, 1, i);
    }
    return 0;
}

/* Video parameter set, parsed for the syntax trace only */
int hdr_vps(bs_t *b)
{
    static ptl_t ptl;
    static hrd_t hrd;
    uint32_t i, j, max_sub, max_layer, sets, nhrd, ordering, timing;
    uint32_t cprms = 1;
    memset(&ptl, 0, sizeof ptl);
    bs_u(b, 4, 0, "vps_video_parameter_set_id");
    bs_u(b, 1, 1, "vps_base_layer_internal_flag");
    bs_u(b, 1, 1, "vps_base_layer_available_flag");
    bs_u(b, 6, 0, "vps_max_layers_minus1");
    max_sub = bs_u(b, 3, 0, "vps_max_sub_layers_minus1");
    bs_u(b, 1, 1, "vps_temporal_id_nesting_flag");
    bs_u(b, 16, 0xFFFF, "vps_reserved_0xffff_16bits");
    hdr_ptl(b, &ptl, max_sub);
    ordering = bs_u(b, 1, 0, "vps_sub_layer_ordering_info_present_flag");
    for (i = ordering ? 0 : max_sub; i <= max_sub; i++) {
        bs_ue(b, 0, "vps_max_dec_pic_buffering_minus1[%u]", i);
        bs_ue(b, 0, "vps_max_num_reorder_pics[%u]", i);
        bs_ue(b, 0, "vps_max_latency_increase_plus1[%u]", i);
    }
    max_layer = bs_u(b, 6, 0, "vps_max_layer_id");
    sets = bs_ue(b, 0, "vps_num_layer_sets_minus1");
    if (sets > 1023)
        return -1;
    for (i = 1; i <= sets; i++)
        for (j = 0; j <= max_layer; j++)
            bs_u(b, 1, 0, "layer_id_included_flag[%u][%u]", i, j);
    timing = bs_u(b, 1, 0, "vps_timing_info_present_flag");
    if (timing) {
        bs_u(b, 32, 0, "vps_num_units_in_tick");
        bs_u(b, 32, 0, "vps_time_scale");
        if (bs_u(b, 1, 0, "vps_poc_proportional_to_timing_flag"))
            bs_ue(b, 0, "vps_num_ticks_poc_diff_one_minus1");
        nhrd = bs_ue(b, 0, "vps_num_hrd_parameters");
        if (nhrd > 1024)
            return -1;
        for (i = 0; i < nhrd; i++) {
            bs_ue(b, 0, "hrd_layer_set_idx[%u]", i);
            if (i > 0)
                cprms = bs_u(b, 1, 0, "cprms_present_flag[%u]", i);
            memset(&hrd, 0, sizeof hrd);
            if (hdr_hrd(b, &hrd, cprms, max_sub))
                return -1;
        }
    }
    if (!bs_u(b, 1, 0, "vps_extension_flag"))
        bs_trailing(b);
    return b->err ? -1 : 0;
}

/* Scaling list data and defaults */
static void scl_fill_default(scl_t *s, int size_id, int m)
{
    int i;
    for (i = 0; i < 64; i++)
        s->list[size_id][m][i] =
            size_id == 0 ? 16 : (m < 3 ? tab_default_intra[i] : tab_default_inter[i]);
    s->dc[size_id][m] = 16;
}

void scl_defaults(scl_t *s)
{
    int size_id, m;
    for (size_id = 0; size_id < 4; size_id++)
        for (m = 0; m < 6; m++)
            scl_fill_default(s, size_id, m);
}

static int hdr_scl(bs_t *b, scl_t *s)
{
    int size_id, m, i;
    for (size_id = 0; size_id < 4; size_id++) {
        for (m = 0; m < 6; m += (size_id == 3) ? 3 : 1) {
            int n = size_id == 0 ? 16 : 64;
            s->pred_mode_flag[size_id][m] = bs_u(b, 1, s->pred_mode_flag[size_id][m],
                                                 "scaling_list_pred_mode_flag[%d][%d]", size_id, m);
            if (!s->pred_mode_flag[size_id][m]) {
                uint32_t d = bs_ue(b, s->pred_matrix_delta[size_id][m],
                                   "scaling_list_pred_matrix_id_delta[%d][%d]", size_id, m);
                int step = size_id == 3 ? 3 : 1;
                s->pred_matrix_delta[size_id][m] = d;
                if (d == 0) {
                    scl_fill_default(s, size_id, m);
                } else {
                    int ref = m - (int)d * step;
                    if (ref < 0)
                        return -1;
                    memcpy(s->list[size_id][m], s->list[size_id][ref], 64);
                    s->dc[size_id][m] = s->dc[size_id][ref];
                }
            } else {
                int next = 8;
                if (size_id > 1) {
                    s->dc_minus8[size_id][m] = bs_se(b, s->dc_minus8[size_id][m],
                                                     "scaling_list_dc_coef_minus8[%d][%d]",
                                                     size_id - 2, m);
                    if (s->dc_minus8[size_id][m] < -7 || s->dc_minus8[size_id][m] > 247)
                        return -1;
                    next = s->dc_minus8[size_id][m] + 8;
                    s->dc[size_id][m] = (uint8_t)next;
                }
                for (i = 0; i < n; i++) {
                    s->delta[size_id][m][i] = bs_se(b, s->delta[size_id][m][i],
                                                    "scaling_list_delta_coeff[%d][%d][%d]",
                                                    size_id, m, i);
                    if (s->delta[size_id][m][i] < -128 || s->delta[size_id][m][i] > 127)
                        return -1;
                    next = (next + s->delta[size_id][m][i] + 256) % 256;
                    s->list[size_id][m][i] = (uint8_t)next;
                }
                if (size_id <= 1)
                    s->dc[size_id][m] = 16;
            }
        }
    }
    /* Copy the 32x32 chroma entries for completeness */
    for (m = 1; m < 6; m++) {
        if (m == 3)
            continue;
        memcpy(s->list[3][m], s->list[3][m < 3 ? 0 : 3], 64);
        s->dc[3][m] = s->dc[3][m < 3 ? 0 : 3];
    }
    return 0;
}

/* Short-term reference picture sets */
void strps_derive(strps_t *r, const strps_t *all, int idx)
{
    int i, j, n;
    if (r->inter_pred) {
        int ridx = idx - (r->delta_idx_minus1 + 1);
        const strps_t *R = &all[ridx < 0 ? 0 : ridx];
        int drps = (1 - 2 * r->delta_rps_sign) * (r->abs_delta_rps_minus1 + 1);
        i = 0;
        for (j = R->num_pos - 1; j >= 0; j--) {
            int d = R->dpoc1[j] + drps;
            if (d < 0 && r->use_delta[R->num_neg + j] && i < 16) {
                r->dpoc0[i] = d;
                r->u0[i++] = r->used_by_curr[R->num_neg + j];
            }
        }
        if (drps < 0 && r->use_delta[R->num_delta] && i < 16) {
            r->dpoc0[i] = drps;
            r->u0[i++] = r->used_by_curr[R->num_delta];
        }
        for (j = 0; j < R->num_neg; j++) {
            int d = R->dpoc0[j] + drps;
            if (d < 0 && r->use_delta[j] && i < 16) {
                r->dpoc0[i] = d;
                r->u0[i++] = r->used_by_curr[j];
            }
        }
        r->num_neg = i;
        i = 0;
        for (j = R->num_neg - 1; j >= 0; j--) {
            int d = R->dpoc0[j] + drps;
            if (d > 0 && r->use_delta[j] && i < 16) {
                r->dpoc1[i] = d;
                r->u1[i++] = r->used_by_curr[j];
            }
        }
        if (drps > 0 && r->use_delta[R->num_delta] && i < 16) {
            r->dpoc1[i] = drps;
            r->u1[i++] = r->used_by_curr[R->num_delta];
        }
        for (j = 0; j < R->num_pos; j++) {
            int d = R->dpoc1[j] + drps;
            if (d > 0 && r->use_delta[R->num_neg + j] && i < 16) {
                r->dpoc1[i] = d;
                r->u1[i++] = r->used_by_curr[R->num_neg + j];
            }
        }
        r->num_pos = i;
    } else {
        n = 0;
        r->num_neg = r->num_negative;
        r->num_pos = r->num_positive;
        for (i = 0; i < r->num_negative; i++) {
            n -= (int)r->dpoc_s0_minus1[i] + 1;
            r->dpoc0[i] = n;
            r->u0[i] = r->used_s0[i];
        }
        n = 0;
        for (i = 0; i < r->num_positive; i++) {
            n += (int)r->dpoc_s1_minus1[i] + 1;
            r->dpoc1[i] = n;
            r->u1[i] = r->used_s1[i];
        }
    }
    r->num_delta = r->num_neg + r->num_pos;
}

static int hdr_strps(bs_t *b, strps_t *all, int idx, int num_sets)
{
    strps_t *r = &all[idx];
    int i, j;
    if (idx != 0)
        r->inter_pred = bs_u(b, 1, r->inter_pred, "inter_ref_pic_set_prediction_flag");
    else
        r->inter_pred = 0;
    if (r->inter_pred) {
        const strps_t *R;
        if (idx == num_sets)
            r->delta_idx_minus1 = bs_ue(b, r->delta_idx_minus1, "delta_idx_minus1");
        else
            r->delta_idx_minus1 = 0;
        if (r->delta_idx_minus1 + 1 > idx)
            return -1;
        r->delta_rps_sign = bs_u(b, 1, r->delta_rps_sign, "delta_rps_sign");
        r->abs_delta_rps_minus1 = bs_ue(b, r->abs_delta_rps_minus1, "abs_delta_rps_minus1");
        if (r->abs_delta_rps_minus1 > 32767)
            return -1;
        R = &all[idx - (r->delta_idx_minus1 + 1)];
        for (j = 0; j <= R->num_delta; j++) {
            r->used_by_curr[j] = bs_u(b, 1, r->used_by_curr[j], "used_by_curr_pic_flag[%d]", j);
            if (!r->used_by_curr[j])
                r->use_delta[j] = bs_u(b, 1, r->use_delta[j], "use_delta_flag[%d]", j);
            else
                r->use_delta[j] = 1;
        }
    } else {
        r->num_negative = bs_ue(b, r->num_negative, "num_negative_pics");
        r->num_positive = bs_ue(b, r->num_positive, "num_positive_pics");
        if (r->num_negative > 15 || r->num_positive > 15 ||
            r->num_negative + r->num_positive > 15)
            return -1;
        for (i = 0; i < r->num_negative; i++) {
            r->dpoc_s0_minus1[i] = bs_ue(b, r->dpoc_s0_minus1[i], "delta_poc_s0_minus1[%d]", i);
            if (r->dpoc_s0_minus1[i] > 32767)
                return -1;
            r->used_s0[i] = bs_u(b, 1, r->used_s0[i], "used_by_curr_pic_s0_flag[%d]", i);
        }
        for (i = 0; i < r->num_positive; i++) {
            r->dpoc_s1_minus1[i] = bs_ue(b, r->dpoc_s1_minus1[i], "delta_poc_s1_minus1[%d]", i);
            if (r->dpoc_s1_minus1[i] > 32767)
                return -1;
            r->used_s1[i] = bs_u(b, 1, r->used_s1[i], "used_by_curr_pic_s1_flag[%d]", i);
        }
    }
    strps_derive(r, all, idx);
    if (r->num_delta > 16)
        return -1;
    return b->err ? -1 : 0;
}

/* VUI */
static int hdr_vui(bs_t *b, vui_t *v, int max_sub)
{
    v->aspect_present = bs_u(b, 1, v->aspect_present, "aspect_ratio_info_present_flag");
    if (v->aspect_present) {
        v->aspect_idc = bs_u(b, 8, v->aspect_idc, "aspect_ratio_idc");
        if (v->aspect_idc == 255) {
            v->sar_w = bs_u(b, 16, v->sar_w, "sar_width");
            v->sar_h = bs_u(b, 16, v->sar_h, "sar_height");
        }
    }
    v->overscan_present = bs_u(b, 1, v->overscan_present, "overscan_info_present_flag");
    if (v->overscan_present)
        v->overscan_appropriate = bs_u(b, 1, v->overscan_appropriate, "overscan_appropriate_flag");
    v->signal_present = bs_u(b, 1, v->signal_present, "video_signal_type_present_flag");
    if (v->signal_present) {
        v->video_format = bs_u(b, 3, v->video_format, "video_format");
        v->full_range = bs_u(b, 1, v->full_range, "video_full_range_flag");
        v->colour_present = bs_u(b, 1, v->colour_present, "colour_description_present_flag");
        if (v->colour_present) {
            v->primaries = bs_u(b, 8, v->primaries, "colour_primaries");
            v->transfer = bs_u(b, 8, v->transfer, "transfer_characteristics");
            v->matrix = bs_u(b, 8, v->matrix, "matrix_coefficients");
        }
    }
    v->chroma_loc_present = bs_u(b, 1, v->chroma_loc_present, "chroma_loc_info_present_flag");
    if (v->chroma_loc_present) {
        v->loc_top = bs_ue(b, v->loc_top, "chroma_sample_loc_type_top_field");
        v->loc_bottom = bs_ue(b, v->loc_bottom, "chroma_sample_loc_type_bottom_field");
    }
    v->neutral_chroma = bs_u(b, 1, v->neutral_chroma, "neutral_chroma_indication_flag");
    v->field_seq = bs_u(b, 1, v->field_seq, "field_seq_flag");
    v->frame_field_info = bs_u(b, 1, v->frame_field_info, "frame_field_info_present_flag");
    v->ddw = bs_u(b, 1, v->ddw, "default_display_window_flag");
    if (v->ddw) {
        v->ddw_l = bs_ue(b, v->ddw_l, "def_disp_win_left_offset");
        v->ddw_r = bs_ue(b, v->ddw_r, "def_disp_win_right_offset");
        v->ddw_t = bs_ue(b, v->ddw_t, "def_disp_win_top_offset");
        v->ddw_b = bs_ue(b, v->ddw_b, "def_disp_win_bottom_offset");
    }
    v->timing = bs_u(b, 1, v->timing, "vui_timing_info_present_flag");
    if (v->timing) {
        v->units_in_tick = bs_u(b, 32, v->units_in_tick, "vui_num_units_in_tick");
        v->time_scale = bs_u(b, 32, v->time_scale, "vui_time_scale");
        v->poc_prop = bs_u(b, 1, v->poc_prop, "vui_poc_proportional_to_timing_flag");
        if (v->poc_prop)
            v->ticks_poc_minus1 = bs_ue(b, v->ticks_poc_minus1, "vui_num_ticks_poc_diff_one_minus1");
        v->hrd_present = bs_u(b, 1, v->hrd_present, "vui_hrd_parameters_present_flag");
        if (v->hrd_present && hdr_hrd(b, &v->hrd, 1, max_sub))
            return -1;
    }
    v->restriction = bs_u(b, 1, v->restriction, "bitstream_restriction_flag");
    if (v->restriction) {
        v->tiles_fixed = bs_u(b, 1, v->tiles_fixed, "tiles_fixed_structure_flag");
        v->mv_over_bound =
            bs_u(b, 1, v->mv_over_bound, "motion_vectors_over_pic_boundaries_flag");
        v->restricted_lists = bs_u(b, 1, v->restricted_lists, "restricted_ref_pic_lists_flag");
        v->min_spatial_seg = bs_ue(b, v->min_spatial_seg, "min_spatial_segmentation_idc");
        v->max_bytes_denom = bs_ue(b, v->max_bytes_denom, "max_bytes_per_pic_denom");
        v->max_bits_denom = bs_ue(b, v->max_bits_denom, "max_bits_per_min_cu_denom");
        v->log2_mv_h = bs_ue(b, v->log2_mv_h, "log2_max_mv_length_horizontal");
        v->log2_mv_v = bs_ue(b, v->log2_mv_v, "log2_max_mv_length_vertical");
    }
    return 0;
}

void sps_derive(sps_t *s)
{
    int ctb;
    s->bit_depth_y = s->bd_luma_minus8 + 8;
    s->bit_depth_c = s->bd_chroma_minus8 + 8;
    s->sub_width = s->chroma_format_idc == 1 || s->chroma_format_idc == 2 ? 2 : 1;
    s->sub_height = s->chroma_format_idc == 1 ? 2 : 1;
    s->log2_min_cb = s->log2_min_cb_minus3 + 3;
    s->log2_ctb = s->log2_min_cb + s->log2_diff_cb;
    s->log2_min_tb = s->log2_min_tb_minus2 + 2;
    s->log2_max_tb = s->log2_min_tb + s->log2_diff_tb;
    ctb = 1 << s->log2_ctb;
    s->pic_w_ctb = (int)((s->width + ctb - 1) / ctb);
    s->pic_h_ctb = (int)((s->height + ctb - 1) / ctb);
    s->pic_size_ctb = s->pic_w_ctb * s->pic_h_ctb;
}

/* Sequence parameter set; returns an error code or 0 */
int hdr_sps(bs_t *b, sps_t *s)
{
    int i;
    s->vps_id = bs_u(b, 4, s->vps_id, "sps_video_parameter_set_id");
    s->max_sub_minus1 = bs_u(b, 3, s->max_sub_minus1, "sps_max_sub_layers_minus1");

    /* A sub-layer count out of range fails the SPS before its id is known */
    if (!b->wr && s->max_sub_minus1 > 6) {
        s->id = -1;
        return ERR_HDR_PARAM;
    }
    s->nesting = bs_u(b, 1, s->nesting, "sps_temporal_id_nesting_flag");
    hdr_ptl(b, &s->ptl, s->max_sub_minus1);
    s->id = bs_ue(b, s->id, "sps_seq_parameter_set_id");
    if (b->err) {
        s->id = -1;
        return ERR_HDR_PARAM;
    }
    if (s->id > 15 || s->max_sub_minus1 > 6)
        return ERR_HDR_PARAM;
    s->chroma_format_idc = bs_ue(b, s->chroma_format_idc, "chroma_format_idc");
    if (s->chroma_format_idc > 3)
        return ERR_HDR_PARAM;
    if (s->chroma_format_idc == 3)
        s->sep_colour = bs_u(b, 1, s->sep_colour, "separate_colour_plane_flag");
    s->width = bs_ue(b, s->width, "pic_width_in_luma_samples");
    s->height = bs_ue(b, s->height, "pic_height_in_luma_samples");
    s->conf_win = bs_u(b, 1, s->conf_win, "conformance_window_flag");
    if (s->conf_win) {
        s->conf_l = bs_ue(b, s->conf_l, "conf_win_left_offset");
        s->conf_r = bs_ue(b, s->conf_r, "conf_win_right_offset");
        s->conf_t = bs_ue(b, s->conf_t, "conf_win_top_offset");
        s->conf_b = bs_ue(b, s->conf_b, "conf_win_bottom_offset");
    }
    s->bd_luma_minus8 = bs_ue(b, s->bd_luma_minus8, "bit_depth_luma_minus8");
    s->bd_chroma_minus8 = bs_ue(b, s->bd_chroma_minus8, "bit_depth_chroma_minus8");
    s->log2_max_poc_lsb_minus4 =
        bs_ue(b, s->log2_max_poc_lsb_minus4, "log2_max_pic_order_cnt_lsb_minus4");
    if (s->log2_max_poc_lsb_minus4 > 12 || s->bd_luma_minus8 > 8 || s->bd_chroma_minus8 > 8)
        return ERR_HDR_PARAM;
    s->sub_order_present =
        bs_u(b, 1, s->sub_order_present, "sps_sub_layer_ordering_info_present_flag");
    for (i = s->sub_order_present ? 0 : s->max_sub_minus1; i <= s->max_sub_minus1; i++) {
        s->max_dec_minus1[i] = bs_ue(b, s->max_dec_minus1[i], "sps_max_dec_pic_buffering_minus1[%d]", i);
        s->max_reorder[i] = bs_ue(b, s->max_reorder[i], "sps_max_num_reorder_pics[%d]", i);
        s->max_lat_plus1[i] = bs_ue(b, s->max_lat_plus1[i], "sps_max_latency_increase_plus1[%d]", i);
    }
    s->log2_min_cb_minus3 =
        bs_ue(b, s->log2_min_cb_minus3, "log2_min_luma_coding_block_size_minus3");
    s->log2_diff_cb = bs_ue(b, s->log2_diff_cb, "log2_diff_max_min_luma_coding_block_size");
    s->log2_min_tb_minus2 =
        bs_ue(b, s->log2_min_tb_minus2, "log2_min_luma_transform_block_size_minus2");
    s->log2_diff_tb = bs_ue(b, s->log2_diff_tb, "log2_diff_max_min_luma_transform_block_size");
    s->max_th_inter = bs_ue(b, s->max_th_inter, "max_transform_hierarchy_depth_inter");
    s->max_th_intra = bs_ue(b, s->max_th_intra, "max_transform_hierarchy_depth_intra");
    if (s->log2_min_cb_minus3 > 3 || s->log2_diff_cb > 3 || s->log2_min_tb_minus2 > 3 ||
        s->log2_diff_tb > 3 || s->max_th_inter > 4 || s->max_th_intra > 4)
        return ERR_HDR_PARAM;
    sps_derive(s);
    if (s->log2_ctb > 6 || s->log2_max_tb > 5 || s->log2_min_tb >= s->log2_min_cb ||
        s->log2_max_tb > s->log2_ctb || s->max_th_inter > s->log2_ctb - s->log2_min_tb ||
        s->max_th_intra > s->log2_ctb - s->log2_min_tb)
        return ERR_HDR_PARAM;

    /* Picture size: nonzero and a multiple of MinCbSizeY (H.265 7.4.3.2.1) */
    if (s->width == 0 || s->height == 0 || (s->width & ((1u << s->log2_min_cb) - 1)) ||
        (s->height & ((1u << s->log2_min_cb) - 1)))
        return ERR_HDR_PARAM;

    /* CtbLog2SizeY below 4 is outside the Main profiles (H.265 A.3) */
    if (s->log2_ctb < 4)
        return ERR_HDR_UNSUP;
    s->scaling_enabled = bs_u(b, 1, s->scaling_enabled, "scaling_list_enabled_flag");
    scl_defaults(&s->scl);
    if (s->scaling_enabled) {
        s->scaling_present = bs_u(b, 1, s->scaling_present, "sps_scaling_list_data_present_flag");
        if (s->scaling_present && hdr_scl(b, &s->scl))
            return ERR_HDR_PARAM;
    }
    s->amp = bs_u(b, 1, s->amp, "amp_enabled_flag");
    s->sao = bs_u(b, 1, s->sao, "sample_adaptive_offset_enabled_flag");
    s->pcm = bs_u(b, 1, s->pcm, "pcm_enabled_flag");
    if (s->pcm) {
        s->pcm_bd_y_minus1 = bs_u(b, 4, s->pcm_bd_y_minus1, "pcm_sample_bit_depth_luma_minus1");
        s->pcm_bd_c_minus1 = bs_u(b, 4, s->pcm_bd_c_minus1, "pcm_sample_bit_depth_chroma_minus1");
        s->log2_min_pcm_minus3 = bs_ue(b, s->log2_min_pcm_minus3,
                                       "log2_min_pcm_luma_coding_block_size_minus3");
        s->log2_diff_pcm = bs_ue(b, s->log2_diff_pcm,
                                 "log2_diff_max_min_pcm_luma_coding_block_size");
        s->pcm_lf_disabled = bs_u(b, 1, s->pcm_lf_disabled, "pcm_loop_filter_disabled_flag");
        if (s->pcm_bd_y_minus1 + 1 > s->bit_depth_y || s->pcm_bd_c_minus1 + 1 > s->bit_depth_c)
            return ERR_HDR_PARAM;
        if (s->log2_min_pcm_minus3 + 3 < (s->log2_min_cb < 5 ? s->log2_min_cb : 5) ||
            s->log2_min_pcm_minus3 + 3 + s->log2_diff_pcm > (s->log2_ctb < 5 ? s->log2_ctb : 5))
            return ERR_HDR_PARAM;
    }
    s->num_st_rps = bs_ue(b, s->num_st_rps, "num_short_term_ref_pic_sets");
    if (s->num_st_rps > 64)
        return ERR_HDR_PARAM;
    for (i = 0; i < s->num_st_rps; i++)
        if (hdr_strps(b, s->st, i, s->num_st_rps))
            return ERR_HDR_PARAM;
    s->lt_present = bs_u(b, 1, s->lt_present, "long_term_ref_pics_present_flag");
    if (s->lt_present) {
        s->num_lt_sps = bs_ue(b, s->num_lt_sps, "num_long_term_ref_pics_sps");
        if (s->num_lt_sps > 32)
            return ERR_HDR_PARAM;
        for (i = 0; i < s->num_lt_sps; i++) {
            s->lt_lsb_sps[i] = bs_u(b, s->log2_max_poc_lsb_minus4 + 4, s->lt_lsb_sps[i],
                                    "lt_ref_pic_poc_lsb_sps[%d]", i);
            s->lt_used_sps[i] = bs_u(b, 1, s->lt_used_sps[i], "used_by_curr_pic_lt_sps_flag[%d]", i);
        }
    }
    s->tmvp = bs_u(b, 1, s->tmvp, "sps_temporal_mvp_enabled_flag");
    s->strong_intra = bs_u(b, 1, s->strong_intra, "strong_intra_smoothing_enabled_flag");
    s->vui_present = bs_u(b, 1, s->vui_present, "vui_parameters_present_flag");
    if (s->vui_present)
        if (hdr_vui(b, &s->vui, s->max_sub_minus1))
            return ERR_HDR_PARAM;
    s->ext_present = bs_u(b, 1, s->ext_present, "sps_extension_present_flag");
    if (s->ext_present) {
        s->ext_range = bs_u(b, 1, s->ext_range, "sps_range_extension_flag");
        s->ext_multilayer = bs_u(b, 1, s->ext_multilayer, "sps_multilayer_extension_flag");
        s->ext_3d = bs_u(b, 1, s->ext_3d, "sps_3d_extension_flag");
        s->ext_scc = bs_u(b, 1, s->ext_scc, "sps_scc_extension_flag");
        s->ext_4bits = bs_u(b, 4, s->ext_4bits, "sps_extension_4bits");

        /* Parse the range extension; only the transform-skip tools, persistent Rice
           adaptation and bypass alignment may be on */
        if (s->ext_range) {
            static const char *const names[9] = {
                "transform_skip_rotation_enabled_flag", "transform_skip_context_enabled_flag",
                "implicit_rdpcm_enabled_flag",          "explicit_rdpcm_enabled_flag",
                "extended_precision_processing_flag",   "intra_smoothing_disabled_flag",
                "high_precision_offsets_enabled_flag",  "persistent_rice_adaptation_enabled_flag",
                "cabac_bypass_alignment_enabled_flag"};
            int tool_on = 0;
            for (i = 0; i < 9; i++)
                s->range_flags[i] = (int)bs_u(b, 1, (uint32_t)s->range_flags[i], "%s", names[i]);
            tool_on = s->range_flags[RANGE_EXTENDED_PRECISION] | s->range_flags[RANGE_HIGH_PRECISION];
            if (tool_on && !b->wr)
                return ERR_HDR_UNSUP;
        }
        if (s->ext_scc)
            return ERR_HDR_UNSUP;
    }
    if (b->err)
        return ERR_HDR_PARAM;
    bs_trailing(b);
    if (s->chroma_format_idc == 0 || s->sep_colour || s->bit_depth_y > 12 || s->bit_depth_c > 12)
        return ERR_HDR_UNSUP;
    return 0;
}

/* Picture parameter set; returns an error code or 0 */
int hdr_pps(bs_t *b, pps_t *p)
{
    int i;
    p->id = bs_ue(b, p->id, "pps_pic_parameter_set_id");
    if (b->err) {
        p->id = -1;
        return ERR_HDR_PARAM;
    }
    p->sps_id = bs_ue(b, p->sps_id, "pps_seq_parameter_set_id");
    if (p->id > 63 || p->sps_id > 15)
        return ERR_HDR_PARAM;
    p->dep_slices = bs_u(b, 1, p->dep_slices, "dependent_slice_segments_enabled_flag");
    p->output_flag_present = bs_u(b, 1, p->output_flag_present, "output_flag_present_flag");
    p->extra_bits = bs_u(b, 3, p->extra_bits, "num_extra_slice_header_bits");
    p->sdh = bs_u(b, 1, p->sdh, "sign_data_hiding_enabled_flag");
    p->cabac_init_present = bs_u(b, 1, p->cabac_init_present, "cabac_init_present_flag");
    p->ref_l0_default_minus1 =
        bs_ue(b, p->ref_l0_default_minus1, "num_ref_idx_l0_default_active_minus1");
    p->ref_l1_default_minus1 =
        bs_ue(b, p->ref_l1_default_minus1, "num_ref_idx_l1_default_active_minus1");
    p->init_qp_minus26 = bs_se(b, p->init_qp_minus26, "init_qp_minus26");
    p->constrained_intra = bs_u(b, 1, p->constrained_intra, "constrained_intra_pred_flag");
    p->ts_enabled = bs_u(b, 1, p->ts_enabled, "transform_skip_enabled_flag");
    p->cu_qp_delta_enabled = bs_u(b, 1, p->cu_qp_delta_enabled, "cu_qp_delta_enabled_flag");
    if (p->cu_qp_delta_enabled)
        p->diff_cu_qp_delta_depth = bs_ue(b, p->diff_cu_qp_delta_depth, "diff_cu_qp_delta_depth");
    else
        p->diff_cu_qp_delta_depth = 0;
    p->cb_qp_offset = bs_se(b, p->cb_qp_offset, "pps_cb_qp_offset");
    p->cr_qp_offset = bs_se(b, p->cr_qp_offset, "pps_cr_qp_offset");
    p->slice_chroma_qp_present = bs_u(b, 1, p->slice_chroma_qp_present,
                                      "pps_slice_chroma_qp_offsets_present_flag");
    p->weighted_pred = bs_u(b, 1, p->weighted_pred, "weighted_pred_flag");
    p->weighted_bipred = bs_u(b, 1, p->weighted_bipred, "weighted_bipred_flag");
    p->tq_bypass = bs_u(b, 1, p->tq_bypass, "transquant_bypass_enabled_flag");
    p->tiles = bs_u(b, 1, p->tiles, "tiles_enabled_flag");
    p->sync = bs_u(b, 1, p->sync, "entropy_coding_sync_enabled_flag");
    if (p->ref_l0_default_minus1 > 14 || p->ref_l1_default_minus1 > 14 ||
        p->init_qp_minus26 < -(26 + 24) || p->init_qp_minus26 > 25 ||
        p->diff_cu_qp_delta_depth > 3 || p->cb_qp_offset < -12 || p->cb_qp_offset > 12 ||
        p->cr_qp_offset < -12 || p->cr_qp_offset > 12)
        return ERR_HDR_PARAM;
    /* Main and Main 10 exclude tiles together with wavefronts (H.265 A.3.2, A.3.3) */
    if (!b->wr && p->tiles && p->sync)
        return ERR_HDR_UNSUP;
    if (!b->wr || !p->tiles) {
        p->tile_cols_minus1 = p->tile_rows_minus1 = 0;
        p->uniform = 1;
        p->lf_across_tiles = 1;
    }
    if (p->tiles) {
        p->tile_cols_minus1 = bs_ue(b, p->tile_cols_minus1, "num_tile_columns_minus1");
        p->tile_rows_minus1 = bs_ue(b, p->tile_rows_minus1, "num_tile_rows_minus1");
        if (p->tile_cols_minus1 > 31 || p->tile_rows_minus1 > 31)
            return ERR_HDR_UNSUP;
        p->uniform = bs_u(b, 1, p->uniform, "uniform_spacing_flag");
        if (!p->uniform) {
            for (i = 0; i < p->tile_cols_minus1; i++)
                p->col_w_minus1[i] = bs_ue(b, p->col_w_minus1[i], "column_width_minus1[%d]", i);
            for (i = 0; i < p->tile_rows_minus1; i++)
                p->row_h_minus1[i] = bs_ue(b, p->row_h_minus1[i], "row_height_minus1[%d]", i);
        }
        p->lf_across_tiles =
            bs_u(b, 1, p->lf_across_tiles, "loop_filter_across_tiles_enabled_flag");
    }
    p->lf_across_slices = bs_u(b, 1, p->lf_across_slices,
                               "pps_loop_filter_across_slices_enabled_flag");
    p->dbk_control = bs_u(b, 1, p->dbk_control, "deblocking_filter_control_present_flag");
    if (!p->dbk_control) {
        p->dbk_override_enabled = p->dbk_disabled = p->beta_div2 = p->tc_div2 = 0;
    } else {
        p->dbk_override_enabled = bs_u(b, 1, p->dbk_override_enabled,
                                       "deblocking_filter_override_enabled_flag");
        p->dbk_disabled = bs_u(b, 1, p->dbk_disabled, "pps_deblocking_filter_disabled_flag");
        if (!p->dbk_disabled) {
            p->beta_div2 = bs_se(b, p->beta_div2, "pps_beta_offset_div2");
            p->tc_div2 = bs_se(b, p->tc_div2, "pps_tc_offset_div2");
            if (p->beta_div2 < -6 || p->beta_div2 > 6 || p->tc_div2 < -6 || p->tc_div2 > 6)
                return ERR_HDR_PARAM;
        } else {
            p->beta_div2 = p->tc_div2 = 0;
        }
    }
    p->scaling_present = bs_u(b, 1, p->scaling_present, "pps_scaling_list_data_present_flag");
    scl_defaults(&p->scl);
    if (p->scaling_present && hdr_scl(b, &p->scl))
        return ERR_HDR_PARAM;
    p->lists_mod_present = bs_u(b, 1, p->lists_mod_present, "lists_modification_present_flag");
    p->log2_pml_minus2 = bs_ue(b, p->log2_pml_minus2, "log2_parallel_merge_level_minus2");
    p->sh_ext_present = bs_u(b, 1, p->sh_ext_present,
                             "slice_segment_header_extension_present_flag");
    p->ext_present = bs_u(b, 1, p->ext_present, "pps_extension_present_flag");
    if (p->ext_present) {
        p->ext_range = bs_u(b, 1, p->ext_range, "pps_range_extension_flag");
        p->ext_multilayer = bs_u(b, 1, p->ext_multilayer, "pps_multilayer_extension_flag");
        p->ext_3d = bs_u(b, 1, p->ext_3d, "pps_3d_extension_flag");
        p->ext_scc = bs_u(b, 1, p->ext_scc, "pps_scc_extension_flag");
        p->ext_4bits = bs_u(b, 4, p->ext_4bits, "pps_extension_4bits");

        /* Parse the range extension; only the transform-skip size may be set */
        if (p->ext_range) {
            if (p->ts_enabled) {
                p->log2_max_ts_minus2 = (int)bs_ue(b, (uint32_t)p->log2_max_ts_minus2,
                                                   "log2_max_transform_skip_block_size_minus2");
                if (!b->wr && p->log2_max_ts_minus2 > 3)
                    return ERR_HDR_PARAM;
            }
            p->cross_component = (int)bs_u(b, 1, (uint32_t)p->cross_component,
                                           "cross_component_prediction_enabled_flag");
            p->chroma_qp_lists = (int)bs_u(b, 1, (uint32_t)p->chroma_qp_lists,
                                           "chroma_qp_offset_list_enabled_flag");
            if (p->chroma_qp_lists && !b->wr)
                return ERR_HDR_UNSUP;

            /* Write a one-entry list of zero offsets */
            if (p->chroma_qp_lists) {
                bs_ue(b, 0, "diff_cu_chroma_qp_offset_depth");
                bs_ue(b, 0, "chroma_qp_offset_list_len_minus1");
                bs_se(b, 0, "cb_qp_offset_list[0]");
                bs_se(b, 0, "cr_qp_offset_list[0]");
            }
            p->sao_scale_luma =
                (int)bs_ue(b, (uint32_t)p->sao_scale_luma, "log2_sao_offset_scale_luma");
            p->sao_scale_chroma =
                (int)bs_ue(b, (uint32_t)p->sao_scale_chroma, "log2_sao_offset_scale_chroma");
            if (!b->wr && (p->cross_component || p->sao_scale_luma || p->sao_scale_chroma))
                return ERR_HDR_UNSUP;
        }
        if (p->ext_scc)
            return ERR_HDR_UNSUP;
    }
    if (b->err || p->log2_pml_minus2 > 4)
        return ERR_HDR_PARAM;
    bs_trailing(b);
    return 0;
}

/* Tile boundaries in CTBs (H.265 6.5.1) */
void tiles_derive(const sps_t *s, const pps_t *p, int *col_bd, int *row_bd)
{
    int i, nc = p->tile_cols_minus1 + 1, nr = p->tile_rows_minus1 + 1;
    col_bd[0] = 0;
    row_bd[0] = 0;
    for (i = 0; i < nc; i++) {
        int w;
        if (p->uniform)
            w = ((i + 1) * s->pic_w_ctb) / nc - (i * s->pic_w_ctb) / nc;
        else if (i < nc - 1)
            w = (int)p->col_w_minus1[i] + 1;
        else
            w = s->pic_w_ctb - col_bd[i];
        col_bd[i + 1] = col_bd[i] + w;
    }
    for (i = 0; i < nr; i++) {
        int h;
        if (p->uniform)
            h = ((i + 1) * s->pic_h_ctb) / nr - (i * s->pic_h_ctb) / nr;
        else if (i < nr - 1)
            h = (int)p->row_h_minus1[i] + 1;
        else
            h = s->pic_h_ctb - row_bd[i];
        row_bd[i + 1] = row_bd[i] + h;
    }
}

/* Slice segment header; on failure *err holds the error code */
int hdr_slice(bs_t *b, slice_t *sh, int nal_type, dec_t *d, const slice_t *prev,
              int pic_pps_id, const sps_t **sps_out, const pps_t **pps_out, int *err)
{
    const sps_t *s;
    const pps_t *p;
    int i, j, n;
    *err = 0;
    sh->first_slice = bs_u(b, 1, sh->first_slice, "first_slice_segment_in_pic_flag");
    sh->addr_known = sh->first_slice;
    if (nal_type >= 16 && nal_type <= 23)
        sh->no_output_prior = bs_u(b, 1, sh->no_output_prior, "no_output_of_prior_pics_flag");
    sh->pps_id = bs_ue(b, sh->pps_id, "slice_pic_parameter_set_id");
    if (b->err || sh->pps_id > 63) {
        *err = ERR_HDR_SLICE;
        return -1;
    }

    /* A later segment that names another PPS fails here, before its slot is looked up and
       before its address, as the header path does */
    if (pic_pps_id >= 0 && !sh->first_slice && (int)sh->pps_id != pic_pps_id) {
        *err = ERR_HDR_SLICE;
        return -1;
    }
    /* A picture's later segments keep the sets that its first segment activated */
    if (d && *pps_out && !sh->first_slice && (*pps_out)->id == (int)sh->pps_id)
        p = *pps_out;
    else
        p = d ? d->pps[sh->pps_id] : *pps_out;
    if (!p || !p->valid) {
        *err = ERR_HDR_NO_PPS;
        return -1;
    }
    if (d && p == *pps_out && *sps_out)
        s = *sps_out;
    else
        s = d ? d->sps[p->sps_id] : *sps_out;
    if (!s || !s->valid) {
        *err = ERR_HDR_NO_SPS;
        return -1;
    }
    if (s->error) {
        *err = s->error;
        return -1;
    }
    if (p->error) {
        *err = p->error;
        return -1;
    }
    *sps_out = s;
    *pps_out = p;
    DFLT(sh->dependent, 0);
    DFLT(sh->address, 0);
    if (!sh->first_slice) {
        if (p->dep_slices)
            sh->dependent = bs_u(b, 1, sh->dependent, "dependent_slice_segment_flag");
        sh->address = bs_u(b, ceil_log2((uint32_t)s->pic_size_ctb), sh->address,
                           "slice_segment_address");
        sh->addr_known = 1;
        if (sh->address >= (uint32_t)s->pic_size_ctb) {
            *err = ERR_HDR_SLICE;
            return -1;
        }
    }
    if (sh->dependent) {
        uint32_t a = sh->address;
        int dep = sh->dependent, first = sh->first_slice, pid = sh->pps_id, nop = sh->no_output_prior;
        if (!prev) {
            *err = ERR_HDR_SLICE;
            return -1;
        }
        if (!b->wr)
            *sh = *prev;
        sh->address = a;
        sh->dependent = dep;
        sh->first_slice = first;
        sh->pps_id = pid;
        sh->no_output_prior = nop;
        sh->addr_known = 1;
    } else {
        for (i = 0; i < p->extra_bits; i++)
            sh->reserved_flags[i] = bs_u(b, 1, sh->reserved_flags[i], "slice_reserved_flag[%d]", i);
        sh->slice_type = bs_ue(b, sh->slice_type, "slice_type");
        if (sh->slice_type > 2) {
            *err = ERR_HDR_SLICE;
            return -1;
        }
        DFLT(sh->pic_output, 1);
        if (p->output_flag_present)
            sh->pic_output = bs_u(b, 1, sh->pic_output, "pic_output_flag");
        if (!b->wr) {
            memset(&sh->st, 0, sizeof sh->st);
            sh->num_lt_sps = sh->num_lt_pics = 0;
            sh->tmvp = 0;
            sh->poc_lsb = 0;
        }
        sh->poc_known = nal_type == 19 || nal_type == 20;
        if (nal_type != 19 && nal_type != 20) {
            sh->poc_lsb = bs_u(b, s->log2_max_poc_lsb_minus4 + 4, sh->poc_lsb,
                               "slice_pic_order_cnt_lsb");
            sh->poc_known = !b->err;
            sh->st_sps_flag = bs_u(b, 1, sh->st_sps_flag, "short_term_ref_pic_set_sps_flag");
            if (!sh->st_sps_flag) {
                strps_t tmp[65];
                memcpy(tmp, s->st, sizeof(strps_t) * (size_t)s->num_st_rps);
                tmp[s->num_st_rps] = sh->st;
                if (hdr_strps(b, tmp, s->num_st_rps, s->num_st_rps)) {
                    *err = ERR_HDR_SLICE;
                    return -1;
                }
                sh->st = tmp[s->num_st_rps];
            } else {
                if (s->num_st_rps == 0) {
                    *err = ERR_HDR_SLICE;
                    return -1;
                }
                sh->st_idx = 0;
                if (s->num_st_rps > 1)
                    sh->st_idx = bs_u(b, ceil_log2((uint32_t)s->num_st_rps), sh->st_idx,
                                      "short_term_ref_pic_set_idx");
                if (sh->st_idx >= s->num_st_rps) {
                    *err = ERR_HDR_SLICE;
                    return -1;
                }
                {
                    strps_t keep = sh->st;
                    sh->st = s->st[sh->st_idx];
                    (void)keep;
                }
            }
            if (s->lt_present) {
                if (s->num_lt_sps > 0)
                    sh->num_lt_sps = bs_ue(b, sh->num_lt_sps, "num_long_term_sps");
                sh->num_lt_pics = bs_ue(b, sh->num_lt_pics, "num_long_term_pics");
                if (sh->num_lt_sps > s->num_lt_sps || sh->num_lt_sps + sh->num_lt_pics > 32) {
                    *err = ERR_HDR_SLICE;
                    return -1;
                }
                for (i = 0; i < sh->num_lt_sps + sh->num_lt_pics; i++) {
                    if (i < sh->num_lt_sps) {
                        sh->lt_idx_sps[i] = 0;
                        if (s->num_lt_sps > 1)
                            sh->lt_idx_sps[i] = bs_u(b, ceil_log2((uint32_t)s->num_lt_sps),
                                                     sh->lt_idx_sps[i], "lt_idx_sps[%d]", i);
                        if (sh->lt_idx_sps[i] >= (uint32_t)s->num_lt_sps) {
                            *err = ERR_HDR_SLICE;
                            return -1;
                        }
                    } else {
                        sh->poc_lsb_lt[i] = bs_u(b, s->log2_max_poc_lsb_minus4 + 4,
                                                 sh->poc_lsb_lt[i], "poc_lsb_lt[%d]", i);
                        sh->used_lt[i] = bs_u(b, 1, sh->used_lt[i], "used_by_curr_pic_lt_flag[%d]", i);
                    }
                    sh->msb_present[i] =
                        bs_u(b, 1, sh->msb_present[i], "delta_poc_msb_present_flag[%d]", i);
                    if (sh->msb_present[i])
                        sh->msb_cycle[i] =
                            bs_ue(b, sh->msb_cycle[i], "delta_poc_msb_cycle_lt[%d]", i);
                    else
                        sh->msb_cycle[i] = 0;
                }
            }
            if (s->tmvp)
                sh->tmvp = bs_u(b, 1, sh->tmvp, "slice_temporal_mvp_enabled_flag");
        }
        DFLT(sh->sao_luma, 0);
        DFLT(sh->sao_chroma, 0);
        if (s->sao) {
            sh->sao_luma = bs_u(b, 1, sh->sao_luma, "slice_sao_luma_flag");
            sh->sao_chroma = bs_u(b, 1, sh->sao_chroma, "slice_sao_chroma_flag");
        }
        /* NumPicTotalCurr */
        n = 0;
        for (i = 0; i < sh->st.num_neg; i++)
            n += sh->st.u0[i];
        for (i = 0; i < sh->st.num_pos; i++)
            n += sh->st.u1[i];
        for (i = 0; i < sh->num_lt_sps + sh->num_lt_pics; i++)
            n += i < sh->num_lt_sps ? s->lt_used_sps[sh->lt_idx_sps[i]] : sh->used_lt[i];
        sh->num_pic_total_curr = n;
        if (!b->wr) {
            sh->num_ref_l0_minus1 = p->ref_l0_default_minus1;
            sh->num_ref_l1_minus1 = p->ref_l1_default_minus1;
            sh->mod_l0 = sh->mod_l1 = 0;
            sh->mvd_l1_zero = sh->cabac_init_flag = 0;
            sh->col_from_l0 = 1;
            sh->col_ref_idx = 0;
            sh->pwt_present = 0;
            sh->five_minus_max_merge = 0;
        }
        if (sh->slice_type != 2) {
            sh->override_flag =
                bs_u(b, 1, sh->override_flag, "num_ref_idx_active_override_flag");
            if (sh->override_flag) {
                sh->num_ref_l0_minus1 =
                    bs_ue(b, sh->num_ref_l0_minus1, "num_ref_idx_l0_active_minus1");
                if (sh->slice_type == 0)
                    sh->num_ref_l1_minus1 =
                        bs_ue(b, sh->num_ref_l1_minus1, "num_ref_idx_l1_active_minus1");
            }
            if (sh->num_ref_l0_minus1 > 14 || sh->num_ref_l1_minus1 > 14 || n == 0) {
                *err = ERR_HDR_SLICE;
                return -1;
            }
            if (p->lists_mod_present && n > 1) {
                int bits = ceil_log2((uint32_t)n);
                sh->mod_l0 = bs_u(b, 1, sh->mod_l0, "ref_pic_list_modification_flag_l0");
                if (sh->mod_l0)
                    for (i = 0; i <= sh->num_ref_l0_minus1; i++)
                        sh->list_entry_l0[i] =
                            bs_u(b, bits, sh->list_entry_l0[i], "list_entry_l0[%d]", i);
                if (sh->slice_type == 0) {
                    sh->mod_l1 = bs_u(b, 1, sh->mod_l1, "ref_pic_list_modification_flag_l1");
                    if (sh->mod_l1)
                        for (i = 0; i <= sh->num_ref_l1_minus1; i++)
                            sh->list_entry_l1[i] =
                                bs_u(b, bits, sh->list_entry_l1[i], "list_entry_l1[%d]", i);
                }
            }
            if (sh->slice_type == 0)
                sh->mvd_l1_zero = bs_u(b, 1, sh->mvd_l1_zero, "mvd_l1_zero_flag");
            if (p->cabac_init_present)
                sh->cabac_init_flag = bs_u(b, 1, sh->cabac_init_flag, "cabac_init_flag");
            if (sh->tmvp) {
                if (sh->slice_type == 0)
                    sh->col_from_l0 = bs_u(b, 1, sh->col_from_l0, "collocated_from_l0_flag");
                if ((sh->col_from_l0 && sh->num_ref_l0_minus1 > 0) ||
                    (!sh->col_from_l0 && sh->num_ref_l1_minus1 > 0))
                    sh->col_ref_idx = bs_ue(b, sh->col_ref_idx, "collocated_ref_idx");
                if (sh->col_ref_idx > (sh->col_from_l0 ? sh->num_ref_l0_minus1 : sh->num_ref_l1_minus1)) {
                    *err = ERR_HDR_SLICE;
                    return -1;
                }
            }
            if ((p->weighted_pred && sh->slice_type == 1) ||
                (p->weighted_bipred && sh->slice_type == 0)) {
                int l, nl = sh->slice_type == 0 ? 2 : 1;
                sh->pwt_present = 1;
                sh->luma_denom = bs_ue(b, sh->luma_denom, "luma_log2_weight_denom");
                sh->chroma_denom_delta =
                    bs_se(b, sh->chroma_denom_delta, "delta_chroma_log2_weight_denom");
                if (sh->luma_denom > 7 || sh->luma_denom + sh->chroma_denom_delta < 0 ||
                    sh->luma_denom + sh->chroma_denom_delta > 7) {
                    *err = ERR_HDR_SLICE;
                    return -1;
                }
                for (l = 0; l < nl; l++) {
                    int nr = l ? sh->num_ref_l1_minus1 : sh->num_ref_l0_minus1;
                    for (i = 0; i <= nr; i++)
                        sh->lw_flag[l][i] =
                            bs_u(b, 1, sh->lw_flag[l][i], "luma_weight_l%d_flag[%d]", l, i);
                    for (i = 0; i <= nr; i++)
                        sh->cw_flag[l][i] =
                            bs_u(b, 1, sh->cw_flag[l][i], "chroma_weight_l%d_flag[%d]", l, i);
                    for (i = 0; i <= nr; i++) {
                        if (sh->lw_flag[l][i]) {
                            sh->dlw[l][i] =
                                bs_se(b, sh->dlw[l][i], "delta_luma_weight_l%d[%d]", l, i);
                            sh->lo[l][i] = bs_se(b, sh->lo[l][i], "luma_offset_l%d[%d]", l, i);
                            if (sh->dlw[l][i] < -128 || sh->dlw[l][i] > 127 || sh->lo[l][i] < -128 ||
                                sh->lo[l][i] > 127) {
                                *err = ERR_HDR_SLICE;
                                return -1;
                            }
                        } else {
                            sh->dlw[l][i] = sh->lo[l][i] = 0;
                        }
                        for (j = 0; j < 2; j++) {
                            if (sh->cw_flag[l][i]) {
                                sh->dcw[l][i][j] = bs_se(b, sh->dcw[l][i][j],
                                                         "delta_chroma_weight_l%d[%d][%d]", l, i, j);
                                sh->dco[l][i][j] = bs_se(b, sh->dco[l][i][j],
                                                         "delta_chroma_offset_l%d[%d][%d]", l, i, j);
                                if (sh->dcw[l][i][j] < -128 || sh->dcw[l][i][j] > 127 ||
                                    sh->dco[l][i][j] < -512 || sh->dco[l][i][j] > 511) {
                                    *err = ERR_HDR_SLICE;
                                    return -1;
                                }
                            } else {
                                sh->dcw[l][i][j] = sh->dco[l][i][j] = 0;
                            }
                        }
                    }
                }
            }
            sh->five_minus_max_merge =
                bs_ue(b, sh->five_minus_max_merge, "five_minus_max_num_merge_cand");
            if (sh->five_minus_max_merge > 4) {
                *err = ERR_HDR_SLICE;
                return -1;
            }
        }
        sh->max_merge = 5 - sh->five_minus_max_merge;
        sh->qp_delta = bs_se(b, sh->qp_delta, "slice_qp_delta");
        DFLT(sh->cb_qp, 0);
        DFLT(sh->cr_qp, 0);
        if (p->slice_chroma_qp_present) {
            sh->cb_qp = bs_se(b, sh->cb_qp, "slice_cb_qp_offset");
            sh->cr_qp = bs_se(b, sh->cr_qp, "slice_cr_qp_offset");
            if (sh->cb_qp < -12 || sh->cb_qp > 12 || sh->cr_qp < -12 || sh->cr_qp > 12 ||
                p->cb_qp_offset + sh->cb_qp < -12 || p->cb_qp_offset + sh->cb_qp > 12 ||
                p->cr_qp_offset + sh->cr_qp < -12 || p->cr_qp_offset + sh->cr_qp > 12) {
                *err = ERR_HDR_SLICE;
                return -1;
            }
        }
        DFLT(sh->dbk_override, 0);
        if (p->dbk_override_enabled)
            sh->dbk_override = bs_u(b, 1, sh->dbk_override, "deblocking_filter_override_flag");
        if (!b->wr || !sh->dbk_override) {
            sh->dbk_disabled = p->dbk_disabled;
            sh->beta_div2 = p->beta_div2;
            sh->tc_div2 = p->tc_div2;
        }
        if (sh->dbk_override) {
            sh->dbk_disabled = bs_u(b, 1, sh->dbk_disabled, "slice_deblocking_filter_disabled_flag");
            if (!sh->dbk_disabled) {
                sh->beta_div2 = bs_se(b, sh->beta_div2, "slice_beta_offset_div2");
                sh->tc_div2 = bs_se(b, sh->tc_div2, "slice_tc_offset_div2");
                if (sh->beta_div2 < -6 || sh->beta_div2 > 6 || sh->tc_div2 < -6 || sh->tc_div2 > 6) {
                    *err = ERR_HDR_SLICE;
                    return -1;
                }
            }
        }
        DFLT(sh->lf_across, p->lf_across_slices);
        if (p->lf_across_slices && (sh->sao_luma || sh->sao_chroma || !sh->dbk_disabled))
            sh->lf_across = bs_u(b, 1, sh->lf_across,
                                 "slice_loop_filter_across_slices_enabled_flag");
        sh->slice_qp = 26 + p->init_qp_minus26 + sh->qp_delta;
        if (sh->slice_qp < -6 * s->bd_luma_minus8 || sh->slice_qp > 51) {
            *err = ERR_HDR_SLICE;
            return -1;
        }
    }
    if (!sh->dependent)
        sh->slice_addr = sh->address;
    DFLT(sh->num_entry, 0);
    if (p->tiles || p->sync) {
        sh->num_entry = bs_ue(b, sh->num_entry, "num_entry_point_offsets");
        uint32_t cols = p->tiles ? p->tile_cols_minus1 + 1u : 1u;
        uint32_t rows = p->sync ? (uint32_t)s->pic_h_ctb : (p->tiles ? p->tile_rows_minus1 + 1u : 1u);
        if (sh->num_entry >= cols * rows ||
            sh->num_entry >= sizeof sh->entry_minus1 / sizeof sh->entry_minus1[0]) {
            *err = ERR_HDR_SLICE;
            return -1;
        }
        if (sh->num_entry > 0) {
            sh->offset_len_minus1 = bs_ue(b, sh->offset_len_minus1, "offset_len_minus1");
            if (sh->offset_len_minus1 > 31) {
                *err = ERR_HDR_SLICE;
                return -1;
            }
            for (i = 0; i < (int)sh->num_entry; i++)
                sh->entry_minus1[i] = bs_u(b, (int)sh->offset_len_minus1 + 1, sh->entry_minus1[i],
                                           "entry_point_offset_minus1[%d]", i);
        }
    }
    if (p->sh_ext_present) {
        sh->ext_len = bs_ue(b, sh->ext_len, "slice_segment_header_extension_length");
        if (sh->ext_len > 256) {
            *err = ERR_HDR_SLICE;
            return -1;
        }
        for (i = 0; i < (int)sh->ext_len; i++)
            sh->ext_data[i] = (uint8_t)bs_u(b, 8, sh->ext_data[i],
                                            "slice_segment_header_extension_data_byte[%d]", i);
    }
    if (bs_align(b) || b->err) {
        *err = ERR_HDR_SLICE;
        return -1;
    }
    sh->data_bit = bs_tell(b);
    return 0;
}

/* Emulation prevention */
size_t nal_unescape(const uint8_t *raw, size_t n, uint8_t *rbsp, uint32_t *raw_pos)
{
    size_t i, o = 0;
    int zeros = 0;
    for (i = 0; i < n; i++) {
        if (zeros >= 2 && raw[i] == 3) {
            zeros = 0;
            continue;
        }
        rbsp[o] = raw[i];
        if (raw_pos)
            raw_pos[o] = (uint32_t)i;
        o++;
        zeros = raw[i] == 0 ? zeros + 1 : 0;
    }
    if (raw_pos)
        raw_pos[o] = (uint32_t)n;
    return o;
}

void nal_escape_append(bytes_t *out, const uint8_t *rbsp, size_t n, int *zeros)
{
    size_t i;
    for (i = 0; i < n; i++) {
        if (*zeros >= 2 && rbsp[i] <= 3) {
            bytes_push(out, 3);
            *zeros = 0;
        }
        bytes_push(out, rbsp[i]);
        *zeros = rbsp[i] == 0 ? *zeros + 1 : 0;
    }
}

/* Split a byte stream into access units at the zero run before each AU's first NAL */
size_t au_split(const uint8_t *buf, size_t n, size_t *starts, size_t max)
{
    size_t i = 0, count = 0;
    int seen_vcl = 0;
    while (i + 3 <= n) {
        size_t sc, z;
        int type, first_slice, vcl, begins = 0;
        if (!(buf[i] == 0 && buf[i + 1] == 0 && buf[i + 2] == 1)) {
            i++;
            continue;
        }
        sc = i;
        z = sc;
        while (z > 0 && buf[z - 1] == 0)
            z--;
        if (sc + 5 > n)
            break;
        type = (buf[sc + 3] >> 1) & 0x3F;
        first_slice = (buf[sc + 5] >> 7) & 1;
        vcl = type <= 9 || (type >= 16 && type <= 21);
        if (count == 0)
            begins = 1;
        else if (vcl && first_slice && seen_vcl)
            begins = 1;
        else if (((type >= 32 && type <= 35) || type == 39 || (type >= 41 && type <= 44) ||
                  (type >= 48 && type <= 55)) &&
                 seen_vcl)
            begins = 1;
        if (begins) {
            if (count < max)
                starts[count] = count == 0 ? 0 : z;
            count++;
            seen_vcl = 0;
        }
        if (vcl)
            seen_vcl = 1;
        i = sc + 3;
    }
    return count;
}
