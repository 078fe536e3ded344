/* Nellore-CABAC reference model */
#ifndef NM_H
#define NM_H

#include <stdint.h>
#include <stdio.h>
#include <stddef.h>
#include <setjmp.h>

/* sps_range_extension() flags in syntax order */
#define RANGE_TS_ROTATION 0
#define RANGE_TS_CONTEXT 1
#define RANGE_IMPLICIT_RDPCM 2
#define RANGE_EXPLICIT_RDPCM 3
#define RANGE_EXTENDED_PRECISION 4
#define RANGE_INTRA_SMOOTHING_OFF 5
#define RANGE_HIGH_PRECISION 6
#define RANGE_PERSISTENT_RICE 7
#define RANGE_BYPASS_ALIGNMENT 8

/* Record types */
#define REC_PICTURE 0x01
#define REC_SCALING 0x02
#define REC_TILES 0x03
#define REC_SLICE 0x04
#define REC_CTU 0x10
#define REC_CU 0x11
#define REC_PU 0x12
#define REC_TU 0x13
#define REC_COEF 0x14
#define REC_PCM 0x15
#define REC_CTU_END 0x16
#define REC_SLICE_END 0x17
#define REC_PICTURE_END 0x18

/* Error codes */
#define ERR_NONE 0x00
#define ERR_OVERRUN 0x01
#define ERR_EARLY_END 0x02
#define ERR_QP_DELTA 0x03
#define ERR_LEVEL_RANGE 0x04
#define ERR_MVD_RANGE 0x05
#define ERR_PREFIX_LIMIT 0x06
#define ERR_SLICE_ADDR 0x07
#define ERR_END_MISSING 0x08
#define ERR_SUBSET_BIT 0x09
#define ERR_MISSING_CTU 0x0A
#define ERR_DEP_SKIPPED 0x0B
#define ERR_PCM_ALIGN 0x0C
#define ERR_SYNTAX 0x0D
#define ERR_ALIGN_OFFSET 0x0E
#define ERR_HDR_SLICE 0x10
#define ERR_HDR_PARAM 0x11
#define ERR_HDR_NO_SPS 0x12
#define ERR_HDR_NO_PPS 0x13
#define ERR_HDR_UNSUP 0x14
#define ERR_HDR_SIZE 0x15
#define ERR_HDR_NO_SLICE 0x16
#define ERR_HDR_TWO_PICS 0x17
#define ERR_HDR_TRUNC 0x18

/* Context store layout (rtl/include/nel_defs.vh) */
#define CTX_SAO_MERGE 0
#define CTX_SAO_TYPE 1
#define CTX_SPLIT_CU 2
#define CTX_TQ_BYPASS 5
#define CTX_SKIP 6
#define CTX_PRED_MODE 9
#define CTX_PART_MODE 10
#define CTX_PREV_INTRA 14
#define CTX_CHROMA_PRED 15
#define CTX_RQT_ROOT_CBF 16
#define CTX_MERGE_FLAG 17
#define CTX_MERGE_IDX 18
#define CTX_INTER_PRED 19
#define CTX_REF_IDX 24
#define CTX_MVP_FLAG 26
#define CTX_SPLIT_TR 27
#define CTX_CBF_LUMA 30
#define CTX_CBF_CHROMA 32
#define CTX_MVD_GT0 36
#define CTX_MVD_GT1 37
#define CTX_QP_DELTA 38
#define CTX_TS 40
#define CTX_LAST_X 42
#define CTX_LAST_Y 60
#define CTX_CSBF 78
#define CTX_SIG 82
#define CTX_GT1 124
#define CTX_GT2 148
#define CTX_CBF_CHROMA4 154
#define CTX_SIG_TS 155
#define CTX_RDPCM 157
#define CTX_RDPCM_DIR 159
#define CTX_COUNT 161

#define TRM_EOS 0
#define TRM_SUBSET 1
#define TRM_PCM 2

#define ALL_ONES18 0x3FFFFu

/* Growable word and byte buffers */
typedef struct {
    uint64_t *w;
    size_t n, cap;
} words_t;

typedef struct {
    uint8_t *b;
    size_t n, cap;
} bytes_t;

void words_push(words_t *v, uint64_t x);
void bytes_push(bytes_t *v, uint8_t x);
void bytes_append(bytes_t *v, const uint8_t *p, size_t n);

/* Header bit reader and writer with syntax trace */
typedef struct {
    int wr;
    const uint8_t *buf;
    size_t nbits;
    size_t pos;
    bytes_t *out;
    uint32_t acc;
    int accn;
    int err;
    FILE *tr;
} bs_t;

uint32_t bs_u(bs_t *b, int n, uint32_t v, const char *fmt, ...);
uint32_t bs_ue(bs_t *b, uint32_t v, const char *fmt, ...);
int32_t bs_se(bs_t *b, int32_t v, const char *fmt, ...);
size_t bs_tell(const bs_t *b);
int bs_aligned(const bs_t *b);
int bs_more_rbsp(const bs_t *b);
void bs_trailing(bs_t *b);
int bs_align(bs_t *b);
void bs_flush_writer(bs_t *b);

/* Short-term reference picture set, syntax and derived */
typedef struct {
    int inter_pred, delta_idx_minus1, delta_rps_sign, abs_delta_rps_minus1;
    uint8_t used_by_curr[33], use_delta[33];
    int num_negative, num_positive;
    uint32_t dpoc_s0_minus1[16], dpoc_s1_minus1[16];
    uint8_t used_s0[16], used_s1[16];
    /* derived */
    int num_neg, num_pos, num_delta;
    int32_t dpoc0[16], dpoc1[16];
    uint8_t u0[16], u1[16];
} strps_t;

typedef struct {
    int num_units_in_tick_present;
    int nal, vcl, sub_pic, tick_divisor_minus2, du_cpb_len_minus1, sub_pic_in_pt,
        dpb_du_len_minus1, bit_rate_scale, cpb_size_scale, cpb_size_du_scale,
        init_cpb_len_minus1, au_cpb_len_minus1, dpb_out_len_minus1;
    uint8_t fixed_general[8], fixed_cvs[8], low_delay[8];
    uint32_t elem_dur_minus1[8], cpb_cnt_minus1[8];
    uint32_t br[2][8][32], cs[2][8][32], csdu[2][8][32], brdu[2][8][32];
    uint8_t cbr[2][8][32];
} hrd_t;

typedef struct {
    int profile_space, tier, profile_idc;
    uint32_t compat;
    int progressive, interlaced, non_packed, frame_only;
    uint32_t reserved43_hi, reserved43_lo, inbld;
    int level_idc;
    uint8_t sub_profile_present[8], sub_level_present[8];
    int sub_profile_space[8], sub_tier[8], sub_profile_idc[8];
    uint32_t sub_compat[8];
    int sub_flags[8][4];
    uint32_t sub_res_hi[8], sub_res_lo[8], sub_inbld[8];
    int sub_level_idc[8];
} ptl_t;

typedef struct {
    int aspect_present, aspect_idc, sar_w, sar_h;
    int overscan_present, overscan_appropriate;
    int signal_present, video_format, full_range, colour_present, primaries, transfer, matrix;
    int chroma_loc_present, loc_top, loc_bottom;
    int neutral_chroma, field_seq, frame_field_info;
    int ddw, ddw_l, ddw_r, ddw_t, ddw_b;
    int timing, poc_prop, hrd_present;
    uint32_t units_in_tick, time_scale, ticks_poc_minus1;
    int restriction, tiles_fixed, mv_over_bound, restricted_lists;
    uint32_t min_spatial_seg, max_bytes_denom, max_bits_denom, log2_mv_h, log2_mv_v;
    hrd_t hrd;
} vui_t;

typedef struct {
    int pred_mode_flag[4][6];
    uint32_t pred_matrix_delta[4][6];
    int32_t dc_minus8[4][6];
    int32_t delta[4][6][64];
    /* derived, coded order */
    uint8_t list[4][6][64];
    uint8_t dc[4][6];
} scl_t;

typedef struct {
    int valid, id, vps_id, max_sub_minus1, nesting;
    ptl_t ptl;
    int chroma_format_idc, sep_colour;
    uint32_t width, height;
    int conf_win, conf_l, conf_r, conf_t, conf_b;
    int bd_luma_minus8, bd_chroma_minus8, log2_max_poc_lsb_minus4;
    int sub_order_present;
    uint32_t max_dec_minus1[8], max_reorder[8], max_lat_plus1[8];
    int log2_min_cb_minus3, log2_diff_cb, log2_min_tb_minus2, log2_diff_tb;
    int max_th_inter, max_th_intra;
    int scaling_enabled, scaling_present;
    scl_t scl;
    int amp, sao, pcm, pcm_bd_y_minus1, pcm_bd_c_minus1, log2_min_pcm_minus3, log2_diff_pcm,
        pcm_lf_disabled;
    int num_st_rps;
    strps_t st[65];
    int lt_present, num_lt_sps;
    uint32_t lt_lsb_sps[33];
    uint8_t lt_used_sps[33];
    int tmvp, strong_intra;
    int vui_present;
    vui_t vui;
    int ext_present, ext_range, ext_multilayer, ext_3d, ext_scc, ext_4bits;
    /* sps_range_extension() flags in syntax order, indexed by RANGE_* */
    int range_flags[9];
    /* derived */
    int sub_width, sub_height;
    int bit_depth_y, bit_depth_c, log2_min_cb, log2_ctb, log2_min_tb, log2_max_tb;
    int pic_w_ctb, pic_h_ctb, pic_size_ctb;
    int error;
} sps_t;

typedef struct {
    int valid, id, sps_id;
    int dep_slices, output_flag_present, extra_bits, sdh, cabac_init_present;
    int ref_l0_default_minus1, ref_l1_default_minus1, init_qp_minus26;
    int constrained_intra, ts_enabled, cu_qp_delta_enabled, diff_cu_qp_delta_depth;
    int cb_qp_offset, cr_qp_offset, slice_chroma_qp_present, weighted_pred, weighted_bipred;
    int tq_bypass, tiles, sync;
    int tile_cols_minus1, tile_rows_minus1, uniform;
    uint32_t col_w_minus1[32], row_h_minus1[32];
    int lf_across_tiles, lf_across_slices;
    int dbk_control, dbk_override_enabled, dbk_disabled, beta_div2, tc_div2;
    int scaling_present;
    scl_t scl;
    int lists_mod_present, log2_pml_minus2, sh_ext_present;
    int ext_present, ext_range, ext_multilayer, ext_3d, ext_scc, ext_4bits;
    /* pps_range_extension() */
    int log2_max_ts_minus2, cross_component, chroma_qp_lists, sao_scale_luma, sao_scale_chroma;
    int error;
} pps_t;

typedef struct {
    int first_slice, no_output_prior, pps_id, dependent;
    uint32_t address;
    int reserved_flags[8];
    int slice_type, pic_output, colour_plane;
    uint32_t poc_lsb;
    int st_sps_flag, st_idx;
    strps_t st;
    int num_lt_sps, num_lt_pics;
    uint32_t lt_idx_sps[33], poc_lsb_lt[33];
    uint8_t used_lt[33], msb_present[33];
    uint32_t msb_cycle[33];
    int tmvp, sao_luma, sao_chroma;
    int override_flag, num_ref_l0_minus1, num_ref_l1_minus1;
    int mod_l0, mod_l1;
    uint32_t list_entry_l0[16], list_entry_l1[16];
    int mvd_l1_zero, cabac_init_flag, col_from_l0, col_ref_idx;
    int luma_denom, chroma_denom_delta;
    uint8_t lw_flag[2][16], cw_flag[2][16];
    int32_t dlw[2][16], lo[2][16], dcw[2][16][2], dco[2][16][2];
    int five_minus_max_merge;
    int qp_delta, cb_qp, cr_qp;
    int dbk_override, dbk_disabled, beta_div2, tc_div2, lf_across;
    uint32_t num_entry, offset_len_minus1;
    uint32_t entry_minus1[1100];
    uint32_t ext_len;
    uint8_t ext_data[256];
    /* derived */
    int slice_qp, max_merge, num_pic_total_curr;
    uint32_t slice_addr;
    int pwt_present;
    int poc_known;
    int addr_known;
    size_t data_bit;
} slice_t;

/* Per-picture job output */
typedef struct {
    words_t hdr;
    words_t ctu;
    /* Picture bin count at the time each CTU-section word was written */
    words_t ctu_bins;
    int error;
    uint32_t err_ctu;
    uint64_t bins;
    int slices, ctus;
    int dispatched;
    /* Rice parameter use: largest cRiceParam of a code, largest StatCoeff, and sub-blocks
       whose first code starts above 4 */
    int rice_max, stat_max;
    uint64_t rice_high_starts;
    /* Sign groups decoded after a bypass alignment */
    uint64_t aligned_groups;
} job_t;

/* Decoder state kept across access units */
typedef struct {
    sps_t *sps[16];
    pps_t *pps[64];
    int max_w, max_h;
    uint64_t base;
    FILE *trace;
    FILE *htrace;
    int first_pic;
    int after_eos;
    int32_t prev_tid0_poc;
    int check_landing;
    int landing_failures;
} dec_t;

/* Arithmetic engine, decoding or encoding */
typedef struct {
    int enc;
    /* decoder */
    const uint8_t *data;
    size_t end_bit, pos;
    uint32_t range, offset;
    /* encoder */
    bytes_t *out;
    uint32_t low;
    int outstanding, first_bit;
    uint32_t acc;
    int accn;
    uint8_t st[CTX_COUNT], mps[CTX_COUNT];
    uint8_t wpp_st[CTX_COUNT], wpp_mps[CTX_COUNT];
    uint8_t dep_st[CTX_COUNT], dep_mps[CTX_COUNT];
    /* StatCoeff of persistent Rice adaptation, kept with each context set */
    uint8_t stat[4], wpp_stat[4], dep_stat[4];
    int dep_valid;
    uint64_t bins;
    FILE *tr;
    jmp_buf *jb;
    int err;
} cab_t;

/* Encoder knobs */
typedef struct {
    uint64_t seed;
    int width, height, log2_ctb, log2_min_cb, log2_min_tb, log2_max_tb;
    int max_th_intra, max_th_inter;
    int tile_cols, tile_rows, uniform;
    int wpp, slices, dep_slices, pcm, tskip, scaling, tq_bypass, sdh, cu_qp_delta;
    int density, qp, bitdepth, frames, sao, amp, escapes, zero_words, cabac_init;
    /* chroma_format_idc, chroma bit depth (0 follows luma), range extensions with every tool off */
    int chroma, bitdepth_c, range_ext;
    /* --random also draws the three above */
    int random_format;
    /* transform-skip range-extension tools; ts_max_log2 is Log2MaxTransformSkipSize, 0 when
       not given */
    int ts_rotation, ts_context, implicit_rdpcm, explicit_rdpcm, intra_smoothing_off, ts_max_log2;
    /* draw the six tools above from a generator of their own */
    int random_ts_tools;
    /* damage: turn on range extension tool N, 1 to 9 in the SPS, 10 to 14 in the PPS */
    int range_tool;
    /* damage: separate_colour_plane_flag in a 4:4:4 SPS */
    int separate_planes;
    /* damage: CuQpDeltaVal of the first quantization group of every picture, when nonzero */
    int qp_delta_over;
    int inter;
    int epb_start, pcm_min, pcm_max, pcm_bits_luma, pcm_bits_chroma;
    /* segment layout: whole-tile groups, or explicit tile-scan starts */
    int tile_groups, seg_count;
    int seg_start[64];
    uint8_t seg_dep[64];
    /* damage: segment index plus one whose end flag is cleared, or set early at the first
       CTU of substream end_early_sub */
    int end_clear, end_early, end_early_sub;
    /* damage: magnitude range of escape levels, when escape_hi is nonzero */
    int escape_lo, escape_hi;
    /* damage: segment index plus one whose first remaining-level code at a Rice parameter of 3
       or more gets a 31-one prefix and a level whose low 32 bits are small */
    int wrap_level;
    int segment_ctus;
    /* persistent_rice_adaptation_enabled_flag, or drawn from a generator of its own */
    int persistent_rice, random_rice;
    /* write that flag as 0, with the rest of the stream as drawn */
    int rice_twin;
    /* percentage of nonzero coefficients drawn from the large level range */
    int large_levels;
    /* cabac_bypass_alignment_enabled_flag, or drawn from a generator of its own */
    int bypass_align, random_align;
    /* write that flag as 0, with the rest of the stream as drawn */
    int align_twin;
    /* damage: segment index plus one whose first aligned group starts at an offset of 256 or
       more */
    int align_offset;
    /* every coded block flag 0 in intra pictures, so no transform block is coded */
    int no_residual;
} encp_t;

/* Rare syntax seen by the slice data walker, for cover points */
typedef struct {
    uint64_t escape_at[4], escape_two_groups, escape_longest, sign_hidden;
    /* transform-skip tools: skipped blocks above 4x4, explicit RDPCM flags coded and set,
       sub-blocks that keep every sign under implicit or explicit RDPCM although their
       scan distance would hide one, and transform-skip sig_coeff_flag bins */
    uint64_t ts_large, rdpcm_coded, rdpcm_set, sign_kept_implicit, sign_kept_explicit, sig_ts_bins;
} walk_stats_t;
extern walk_stats_t walk_stats;

/* Damaged remaining-level codes planted by the encoder (--wrap-level) */
extern int wrap_planted_count;

/* Aligned groups planted with an offset of 256 or more (--align-offset), and the CTU address
   of the first */
extern int align_planted_count, align_planted_ctu;

/* Tables */
extern const uint8_t tab_lps[64][4];
extern const uint8_t tab_trans_lps[64];
extern const uint8_t tab_init[3][CTX_COUNT];
extern const uint8_t tab_default_intra[64];
extern const uint8_t tab_default_inter[64];

/* Random source */
uint64_t rng_next(uint64_t *s);
int rng_range(uint64_t *s, int lo, int hi);
int rng_pct(uint64_t *s, int pct);

/* Headers */
int hdr_vps(bs_t *b);
int hdr_sps(bs_t *b, sps_t *s);
int hdr_pps(bs_t *b, pps_t *p);
int hdr_slice(bs_t *b, slice_t *sh, int nal_type, dec_t *d, const slice_t *prev_indep,
              int pic_pps_id, const sps_t **sps_out, const pps_t **pps_out, int *err);
void scl_defaults(scl_t *s);
void strps_derive(strps_t *rps, const strps_t *all, int idx);
void sps_derive(sps_t *s);
void tiles_derive(const sps_t *s, const pps_t *p, int *col_bd, int *row_bd);

/* NAL helpers */
size_t nal_unescape(const uint8_t *raw, size_t n, uint8_t *rbsp, uint32_t *raw_pos);
void nal_escape_append(bytes_t *out, const uint8_t *rbsp, size_t n, int *zeros);
size_t au_split(const uint8_t *buf, size_t n, size_t *starts, size_t max);

/* Slice data walker */
typedef struct pic_s pic_t;
struct encp_s;

/* Decoder */
dec_t *dec_new(void);
void dec_free(dec_t *d);
int dec_job(dec_t *d, const uint8_t *buf, size_t n, uint64_t addr, job_t *job);
void job_free(job_t *j);

/* Encoder */
int enc_stream(const encp_t *p, bytes_t *out);
void encp_defaults(encp_t *p);

#endif
