/* CABAC stream generator for the bin pipeline unit test */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

/* Operations and constants of the project interface */
enum { OP_NONE, OP_REG, OP_BYP, OP_TRM, OP_RAW, OP_INIT, OP_AINIT,
       OP_WPP_SAVE, OP_WPP_LOAD, OP_DEP_SAVE, OP_DEP_LOAD };
enum { TRM_EOS, TRM_SUBSET, TRM_PCM };
enum { ERR_NONE = 0x00, ERR_OVERRUN = 0x01, ERR_EARLY_END = 0x02, ERR_PCM_ALIGN = 0x0C,
       ERR_ALIGN_OFFSET = 0x0E };
enum { CASE_RANDOM, CASE_PERF_REG, CASE_PERF_BYP, CASE_OVERRUN, CASE_EARLY_SUBSET,
       CASE_EARLY_EOS, CASE_PCM_ALIGN, CASE_SUBSET_AT_END, CASE_PCM_AT_END, CASE_ALIGN_RANDOM,
       CASE_ALIGN_PERF, CASE_ALIGN_OFFSET, CASE_ALIGN_STARVED, CASE_ALIGN_OVERRUN, CASE_COLD_RESET,
       CASE_COLD_LOAD, CASE_KINDS };
#define NUM_CTX 161

/* rangeTabLps, ITU-T H.265 (04/2013), Table 9-46 */
static const uint8_t lps_table[64][4] = {
  {128,176,208,240},{128,167,197,227},{128,158,187,216},{123,150,178,205},
  {116,142,169,195},{111,135,160,185},{105,128,152,175},{100,122,144,166},
  {95,116,137,158},{90,110,130,150},{85,104,123,142},{81,99,117,135},
  {77,94,111,128},{73,89,105,122},{69,85,100,116},{66,80,95,110},
  {62,76,90,104},{59,72,86,99},{56,69,81,94},{53,65,77,89},
  {51,62,73,85},{48,59,69,80},{46,56,66,76},{43,53,63,72},
  {41,50,59,69},{39,48,56,65},{37,45,54,62},{35,43,51,59},
  {33,41,48,56},{32,39,46,53},{30,37,43,50},{29,35,41,48},
  {27,33,39,45},{26,31,37,43},{24,30,35,41},{23,28,33,39},
  {22,27,32,37},{21,26,30,35},{20,24,29,33},{19,23,27,31},
  {18,22,26,30},{17,21,25,28},{16,20,23,27},{15,19,22,25},
  {14,18,21,24},{14,17,20,23},{13,16,19,22},{12,15,18,21},
  {12,14,17,20},{11,14,16,19},{11,13,15,18},{10,12,15,17},
  {10,12,14,16},{9,11,13,15},{9,11,12,14},{8,10,12,14},
  {8,9,11,13},{7,9,11,12},{7,9,10,12},{7,8,10,11},
  {6,8,9,11},{6,7,9,10},{6,7,8,9},{2,2,2,2}};

/* transIdxLps, ITU-T H.265 (04/2013), Table 9-47 */
static const uint8_t next_lps[64] = {
  0,0,1,2,2,4,4,5,6,7,8,9,9,11,11,12,13,13,15,15,16,16,18,18,19,19,21,21,
  22,22,23,24,24,25,26,26,27,27,28,29,29,30,30,30,31,32,32,33,33,33,34,34,
  35,35,35,36,36,36,37,37,37,38,38,63};

/* Init values per syntax element, ITU-T H.265, Tables 9-5 to 9-37.
 * Each row lists initType 0, 1 and 2 in turn; 0 marks a type that has no
 * value for that element (never decoded there). */
typedef struct { int base, count; const uint8_t *v[3]; } element_t;
#define V(...) (const uint8_t[]){__VA_ARGS__}
static const element_t elements[] = {
  {0, 1, {V(153), V(153), V(153)}},                         /* sao_merge */
  {1, 1, {V(200), V(185), V(160)}},                         /* sao_type_idx */
  {2, 3, {V(139,141,157), V(107,139,126), V(107,139,126)}}, /* split_cu_flag */
  {5, 1, {V(154), V(154), V(154)}},                         /* cu_transquant_bypass_flag */
  {6, 3, {0, V(197,185,201), V(197,185,201)}},              /* cu_skip_flag */
  {9, 1, {0, V(149), V(134)}},                              /* pred_mode_flag */
  {10, 1, {V(184), V(154), V(154)}},                        /* part_mode bin 0 */
  {11, 3, {0, V(139,154,154), V(139,154,154)}},             /* part_mode bins 1 to 3 */
  {14, 1, {V(184), V(154), V(183)}},                        /* prev_intra_luma_pred_flag */
  {15, 1, {V(63), V(152), V(152)}},                         /* intra_chroma_pred_mode */
  {16, 1, {0, V(79), V(79)}},                               /* rqt_root_cbf */
  {17, 1, {0, V(110), V(154)}},                             /* merge_flag */
  {18, 1, {0, V(122), V(137)}},                             /* merge_idx */
  {19, 5, {0, V(95,79,63,31,31), V(95,79,63,31,31)}},       /* inter_pred_idc */
  {24, 2, {0, V(153,153), V(153,153)}},                     /* ref_idx */
  {26, 1, {0, V(168), V(168)}},                             /* mvp_lx_flag */
  {27, 3, {V(153,138,138), V(124,138,94), V(224,167,122)}}, /* split_transform_flag */
  {30, 2, {V(111,141), V(153,111), V(153,111)}},            /* cbf_luma */
  {32, 4, {V(94,138,182,154), V(149,107,167,154), V(149,92,167,154)}}, /* cbf_cb, cbf_cr */
  {36, 1, {0, V(140), V(169)}},                             /* abs_mvd_greater0_flag */
  {37, 1, {0, V(198), V(198)}},                             /* abs_mvd_greater1_flag */
  {38, 2, {V(154,154), V(154,154), V(154,154)}},            /* cu_qp_delta_abs */
  {40, 2, {V(139,139), V(139,139), V(139,139)}},            /* transform_skip_flag */
  {42, 18, {V(110,110,124,125,140,153,125,127,140,109,111,143,127,111,79,108,123,63),
            V(125,110,94,110,95,79,125,111,110,78,110,111,111,95,94,108,123,108),
            V(125,110,124,110,95,94,125,111,111,79,125,126,111,111,79,108,123,93)}},
  {60, 18, {V(110,110,124,125,140,153,125,127,140,109,111,143,127,111,79,108,123,63),
            V(125,110,94,110,95,79,125,111,110,78,110,111,111,95,94,108,123,108),
            V(125,110,124,110,95,94,125,111,111,79,125,126,111,111,79,108,123,93)}},
  {78, 4, {V(91,171,134,141), V(121,140,61,154), V(121,140,61,154)}}, /* coded_sub_block_flag */
  {82, 42, {V(111,111,125,110,110,94,124,108,124,107,125,141,179,153,125,107,125,141,179,153,125,
              107,125,141,179,153,125,140,139,182,182,152,136,152,136,153,136,139,111,136,139,111),
            V(155,154,139,153,139,123,123,63,153,166,183,140,136,153,154,166,183,140,136,153,154,
              166,183,140,136,153,154,170,153,123,123,107,121,107,121,167,151,183,140,151,183,140),
            V(170,154,139,153,139,123,123,63,124,166,183,140,136,153,154,166,183,140,136,153,154,
              166,183,140,136,153,154,170,153,138,138,122,121,122,121,167,151,183,140,151,183,140)}},
  {124, 24, {V(140,92,137,138,140,152,138,139,153,74,149,92,139,107,122,152,140,179,166,182,140,227,122,197),
             V(154,196,196,167,154,152,167,182,182,134,149,136,153,121,136,137,169,194,166,167,154,167,137,182),
             V(154,196,167,167,154,152,167,182,182,134,149,136,153,121,136,122,169,208,166,167,154,152,167,182)}},
  {148, 6, {V(138,153,136,167,152,152), V(107,167,91,122,107,167), V(107,167,91,107,107,167)}},
  {154, 1, {V(154), V(154), V(154)}},                       /* cbf_cb, cbf_cr ctxInc 4 (4:4:4) */
  {155, 2, {V(141,111), V(140,140), V(140,140)}},           /* sig_coeff_flag, transform skip context */
  {157, 2, {V(139,139), V(139,139), V(139,139)}},           /* explicit_rdpcm_flag */
  {159, 2, {V(139,139), V(139,139), V(139,139)}},           /* explicit_rdpcm_dir_flag */
};

/* Random numbers */
static uint64_t rng_state;
static uint32_t rnd(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return (uint32_t)(rng_state >> 16);
}
static int rnd_range(int lo, int hi) { return lo + (int)(rnd() % (uint32_t)(hi - lo + 1)); }
static int chance(int percent) { return (int)(rnd() % 100) < percent; }

/* Context models */
typedef struct { int p, mps; } ctx_t;
static ctx_t work[NUM_CTX], wpp_store[NUM_CTX], dep_store[NUM_CTX];
static int wpp_saved, dep_saved;

static void init_contexts(int qp, int init_type) {
  int qpc = qp < 0 ? 0 : (qp > 51 ? 51 : qp);
  for (int i = 0; i < NUM_CTX; i++) { work[i].p = 0; work[i].mps = 0; }
  int covered = 0;
  for (size_t e = 0; e < sizeof elements / sizeof elements[0]; e++) {
    for (int j = 0; j < elements[e].count; j++) {
      const uint8_t *row = elements[e].v[init_type];
      int value = row ? row[j] : 154;
      int m = (value >> 4) * 5 - 45;
      int n = ((value & 15) << 3) - 16;
      int pre = ((m * qpc) >> 4) + n;
      if (pre < 1) pre = 1;
      if (pre > 126) pre = 126;
      int idx = elements[e].base + j;
      work[idx].mps = pre <= 63 ? 0 : 1;
      work[idx].p = work[idx].mps ? pre - 64 : 63 - pre;
      covered++;
    }
  }
  if (covered != NUM_CTX) { fprintf(stderr, "init table covers %d contexts\n", covered); exit(2); }
}

/* Substream bit buffer */
#define MAX_BITS (1 << 20)
static uint8_t bitbuf[MAX_BITS];
static long nbits;
static void write_bit(int b) {
  if (nbits >= MAX_BITS) { fprintf(stderr, "bit buffer overflow\n"); exit(2); }
  bitbuf[nbits++] = (uint8_t)(b & 1);
}
static void write_bits(uint32_t value, int n) {
  for (int i = n - 1; i >= 0; i--) write_bit((int)(value >> i) & 1);
}

/* Arithmetic encoder, ITU-T H.265, 9.3.5 */
static uint32_t low, range_enc;
static int first_bit, outstanding;
static long dpos; /* bits the 9-bit decoder has read in this substream */

static void put_bit(int b) {
  if (first_bit) first_bit = 0; else write_bit(b);
  while (outstanding > 0) { write_bit(1 - b); outstanding--; }
}
static int renorm_e(void) {
  int shifts = 0;
  while (range_enc < 256) {
    if (low < 256) put_bit(0);
    else if (low >= 512) { low -= 512; put_bit(1); }
    else { low -= 256; outstanding++; }
    range_enc <<= 1;
    low <<= 1;
    shifts++;
  }
  return shifts;
}
static void enc_start(void) {
  low = 0; range_enc = 510; first_bit = 1; outstanding = 0;
  dpos += 9;
}
static void encode_decision(int idx, int bin) {
  ctx_t *c = &work[idx];
  uint32_t lps = lps_table[c->p][(range_enc >> 6) & 3];
  range_enc -= lps;
  if (bin != c->mps) {
    low += range_enc;
    range_enc = lps;
    if (c->p == 0) c->mps = 1 - c->mps;
    c->p = next_lps[c->p];
  } else if (c->p < 62) {
    c->p++;
  }
  dpos += renorm_e();
}
static void encode_bypass(int bin) {
  low <<= 1;
  if (bin) low += range_enc;
  if (low >= 1024) { put_bit(1); low -= 1024; }
  else if (low < 512) put_bit(0);
  else { low -= 512; outstanding++; }
  dpos += 1;
}
static void encode_flush(void) {
  range_enc = 2;
  renorm_e();
  put_bit((int)(low >> 9) & 1);
  write_bits(((low >> 7) & 3) | 1, 2);
}
static void encode_terminate(int bin) {
  range_enc -= 2;
  if (bin) {
    low += range_enc;
    encode_flush();
    if (nbits != dpos) { fprintf(stderr, "flush at bit %ld, decoder at %ld\n", nbits, dpos); exit(2); }
  } else {
    dpos += renorm_e();
  }
}
static int pad_zero_bits(void) {
  int pad = 0;
  while (nbits % 8) { write_bit(0); pad++; }
  dpos = nbits;
  return pad;
}

/* Output */
typedef struct {
  int kind, ctx, n, count, qp, itype, err, case_id, ckind;
  uint32_t val;
  int alt_kind, alt_ctx, alt_n;
  int align, alt_align;
  long dstart, dend;
} op_t;
#define MAX_OPS 200000
static op_t ops[MAX_OPS];
static int nops;
static FILE *ops_file, *bytes_file;
static int case_id, case_kind, case_qp, case_itype;
static long total_bytes, case_first_op;

static op_t *add_op(int kind, int ctx, int n, int count, uint32_t val) {
  if (nops >= MAX_OPS) { fprintf(stderr, "too many operations\n"); exit(2); }
  op_t *o = &ops[nops++];
  memset(o, 0, sizeof *o);
  o->kind = kind; o->ctx = ctx; o->n = n; o->count = count; o->val = val;
  o->qp = case_qp; o->itype = case_itype; o->case_id = case_id; o->ckind = case_kind;
  o->dstart = dpos;
  /* The candidate for the other bin value, never taken by a correct core */
  int pick = rnd_range(0, 9);
  if (pick < 5) { o->alt_kind = OP_REG; o->alt_ctx = chance(50) ? ctx : rnd_range(0, NUM_CTX - 1); }
  else if (pick < 7) { o->alt_kind = OP_BYP; o->alt_n = rnd_range(1, 4); }
  else if (pick < 8) { o->alt_kind = OP_TRM; o->alt_ctx = rnd_range(0, 2); }
  else { o->alt_kind = OP_NONE; o->alt_n = rnd_range(0, 2); }
  /* An aligned bypass candidate that is never taken still loads the multiples of 256 */
  if (case_kind >= CASE_ALIGN_RANDOM && o->alt_kind == OP_BYP) o->alt_align = chance(50);
  return o;
}

static void emit_bytes(int extra_mode, int seg_end) {
  /* extra_mode: 0 none, 1 zero words, 2 random bytes, 3 zero words then a nonzero byte */
  if (extra_mode == 1 || extra_mode == 3) {
    int words = rnd_range(1, 6);
    for (int i = 0; i < words * 16; i++) write_bit(0);
  }
  if (extra_mode == 2) {
    int count = rnd_range(1, 3);
    for (int i = 0; i < count; i++) write_bits(rnd() & 0xFF, 8);
  }
  if (extra_mode == 3) write_bits((uint32_t)rnd_range(1, 255), 8);
  long nbytes = nbits / 8;
  for (long i = 0; i < nbytes; i++) {
    int value = 0;
    for (int b = 0; b < 8; b++) value = (value << 1) | bitbuf[i * 8 + b];
    int last = (i == nbytes - 1);
    fprintf(bytes_file, "B %02x %d %d %d\n", value, last, last && seg_end, case_id);
    total_bytes++;
  }
  nbits = 0;
  dpos = 0;
}

/* Operations that also run the encoder */
static void op_init(void) { add_op(OP_INIT, 0, 0, 0, 0); init_contexts(case_qp, case_itype); enc_start(); ops[nops-1].dend = dpos; }
static void op_ainit(void) { add_op(OP_AINIT, 0, 0, 0, 0); enc_start(); ops[nops-1].dend = dpos; }
static void op_reg(int idx, int bin) { op_t *o = add_op(OP_REG, idx, 0, 0, (uint32_t)bin); encode_decision(idx, bin); o->dend = dpos; }
static int perf_mode;
static void op_byp(int count) {
  uint32_t bits = rnd() & ((1u << count) - 1);
  op_t *o = add_op(OP_BYP, 0, perf_mode ? 4 : rnd_range(1, 4), count, bits);
  for (int i = count - 1; i >= 0; i--) encode_bypass((int)(bits >> i) & 1);
  o->dend = dpos;
}

/* Aligned bypass bins: the range is set to 256 and low is kept, ITU-T H.265, 9.3.4.3 */
static long aligned_ops, repeated_aligns, long_aligns, damaged_aligns;
static op_t *align_start(int count) {
  uint32_t mask = count >= 32 ? 0xFFFFFFFFu : (1u << count) - 1;
  uint32_t bits = rnd() & mask;
  op_t *o = add_op(OP_BYP, 0, perf_mode ? 4 : rnd_range(1, 4), count, bits);
  o->align = 1;
  aligned_ops++;
  if (range_enc == 256) repeated_aligns++;
  if (count > 16) long_aligns++;
  return o;
}
static void op_byp_align(int count) {
  op_t *o = align_start(count);
  range_enc = 256;
  for (int i = count - 1; i >= 0; i--) encode_bypass((int)(o->val >> i) & 1);
  o->dend = dpos;
}
static void op_trm(int kind, int bin) { op_t *o = add_op(OP_TRM, kind, 0, 0, (uint32_t)bin); encode_terminate(bin); o->dend = dpos; }
static void op_raw(int n) {
  uint32_t value = rnd() & ((1u << n) - 1);
  op_t *o = add_op(OP_RAW, n - 1, 0, n, value);
  write_bits(value, n);
  dpos += n;
  o->dend = dpos;
}
static void op_none(void) { add_op(OP_NONE, 0, rnd_range(0, 2), 0, 0); }
static void op_copy(int kind) {
  add_op(kind, 0, 0, 0, 0);
  if (kind == OP_WPP_SAVE) { memcpy(wpp_store, work, sizeof work); wpp_saved = 1; }
  if (kind == OP_DEP_SAVE) { memcpy(dep_store, work, sizeof work); dep_saved = 1; }
  if (kind == OP_WPP_LOAD) memcpy(work, wpp_store, sizeof work);
  if (kind == OP_DEP_LOAD) memcpy(work, dep_store, sizeof work);
}

static int last_ctx;
static void random_reg(int ctx_spread, int mps_percent) {
  int idx = chance(30) ? last_ctx : rnd_range(0, ctx_spread - 1);
  last_ctx = idx;
  int bin = chance(mps_percent) ? work[idx].mps : 1 - work[idx].mps;
  op_reg(idx, bin);
}

/* One substream body of random operations */
static void random_body(int count, int allow_structure) {
  for (int i = 0; i < count; i++) {
    int pick = rnd_range(0, 99);
    if (pick < 45) random_reg(NUM_CTX, 70);
    else if (pick < 65) op_byp(rnd_range(1, 16));
    else if (pick < 73) op_none();
    else if (pick < 76) op_trm(rnd_range(0, 2), 0);
    else if (pick < 78 && allow_structure) {
      op_trm(TRM_PCM, 1);
      pad_zero_bits();
      int samples = rnd_range(1, 6);
      for (int s = 0; s < samples; s++) op_raw(rnd_range(1, 16));
      op_ainit();
    } else if (pick < 80 && allow_structure) {
      op_trm(TRM_SUBSET, 1);
      pad_zero_bits();
      emit_bytes(0, 0);
      int how = rnd_range(0, 3);
      if (how == 0 || (how == 1 && !wpp_saved) || (how == 2 && !dep_saved)) op_init();
      else if (how == 1) { op_copy(OP_WPP_LOAD); op_ainit(); }
      else if (how == 2) { op_copy(OP_DEP_LOAD); op_ainit(); }
      else op_ainit();
    } else if (pick < 83 && allow_structure) op_copy(OP_WPP_SAVE);
    else if (pick < 85 && allow_structure) op_copy(OP_DEP_SAVE);
    else if (pick < 86 && wpp_saved) op_copy(OP_WPP_LOAD);
    else if (pick < 87 && dep_saved) op_copy(OP_DEP_LOAD);
    else random_reg(24, 85);
  }
}

/* Sub-block tails: greater1 flags, then the aligned signs and remaining levels in up to
 * three operations, some of them as long as an escape code */
static void align_group(void) {
  int flags = rnd_range(0, 3);
  for (int i = 0; i < flags; i++) random_reg(NUM_CTX, 70);
  int parts = rnd_range(1, 3);
  for (int p = 0; p < parts; p++) op_byp_align(chance(15) ? rnd_range(17, 32) : rnd_range(1, 16));
}

/* Mix aligned groups into the operations of random_body */
static void random_align_body(int count, int allow_structure) {
  for (int i = 0; i < count; i++) {
    int pick = rnd_range(0, 99);
    if (pick < 30) align_group();
    else if (pick < 38) op_byp_align(rnd_range(1, 16));
    else random_body(1, allow_structure);
  }
}

static void begin_case(int kind) {
  perf_mode = (kind == CASE_PERF_REG || kind == CASE_PERF_BYP || kind == CASE_ALIGN_PERF);
  case_id++;
  case_kind = kind;
  case_qp = rnd_range(-12, 57);
  case_itype = rnd_range(0, 2);
  case_first_op = nops;
  nbits = 0;
  dpos = 0;
}

static void end_segment(int extra_mode) {
  op_trm(TRM_EOS, 1);
  pad_zero_bits();
  emit_bytes(extra_mode, 1);
}

/* Cut the substream so that operation k needs bits past its end */
static int make_overrun(void) {
  int tries = 0;
  while (tries++ < 200) {
    int k = (int)case_first_op + rnd_range(0, nops - (int)case_first_op - 2);
    op_t *o = &ops[k];
    if (o->kind == OP_TRM && o->val == 1) continue;
    if (o->dend <= o->dstart) continue;
    long lo = (o->dstart + 7) / 8;
    long hi = (o->dend + 7) / 8 - 1;
    if (lo < 1) lo = 1;
    if (lo > hi) continue;
    long cut = lo + (long)(rnd() % (uint32_t)(hi - lo + 1));
    o->err = ERR_OVERRUN;
    nops = k + 1;
    nbits = cut * 8;
    emit_bytes(0, 1);
    return 1;
  }
  return 0;
}

static void gen_case(int kind) {
  begin_case(kind);
  op_init();
  switch (kind) {
    case CASE_RANDOM:
      random_body(rnd_range(40, 400), 1);
      end_segment(chance(30) ? 1 : 0);
      break;
    case CASE_PERF_REG:
      for (int i = 0; i < 3000; i++) random_reg(32, 85);
      end_segment(0);
      break;
    case CASE_PERF_BYP:
      for (int i = 0; i < 300; i++) { random_reg(32, 85); op_byp(16); }
      end_segment(0);
      break;
    case CASE_EARLY_SUBSET:
      random_body(rnd_range(1, 60), 0);
      op_trm(TRM_SUBSET, 1);
      ops[nops - 1].err = ERR_EARLY_END;
      pad_zero_bits();
      emit_bytes(2, 1);
      break;
    case CASE_EARLY_EOS:
      random_body(rnd_range(1, 60), 0);
      op_trm(TRM_EOS, 1);
      ops[nops - 1].err = ERR_EARLY_END;
      pad_zero_bits();
      emit_bytes(3, 1);
      break;
    case CASE_PCM_ALIGN:
      random_body(rnd_range(1, 60), 0);
      op_trm(TRM_PCM, 1);
      if (nbits % 8 == 0) {
        /* No alignment bits to spoil: land the case normally instead */
        pad_zero_bits();
        op_raw(8);
        op_ainit();
        end_segment(0);
      } else {
        ops[nops - 1].err = ERR_PCM_ALIGN;
        int pad = 8 - (int)(nbits % 8);
        int spoil = rnd_range(0, pad - 1);
        for (int i = 0; i < pad; i++) write_bit(i == spoil);
        emit_bytes(0, 1);
      }
      break;
    case CASE_SUBSET_AT_END:
      random_body(rnd_range(1, 60), 0);
      op_trm(TRM_SUBSET, 1);
      ops[nops - 1].err = ERR_EARLY_END;
      pad_zero_bits();
      emit_bytes(0, 1);
      break;
    case CASE_ALIGN_RANDOM:
      random_align_body(rnd_range(40, 300), 1);
      end_segment(chance(30) ? 1 : 0);
      break;
    case CASE_ALIGN_STARVED:
      random_align_body(rnd_range(20, 120), 1);
      end_segment(0);
      break;
    case CASE_ALIGN_PERF:
      for (int i = 0; i < 300; i++) { random_reg(32, 85); op_byp_align(16); }
      end_segment(0);
      break;
    case CASE_ALIGN_OFFSET: {
      /* Leave a range above 257, so that an interval above the lowest 256 remains */
      random_align_body(rnd_range(0, 40), 0);
      int tries = 0;
      do random_reg(NUM_CTX, 70); while (range_enc < 258 && ++tries < 200);
      if (range_enc < 258) { end_segment(0); break; }
      if (chance(30)) { if (chance(50)) op_byp(rnd_range(1, 8)); else op_none(); }
      /* Code a value in that upper interval, which no alignment may find */
      op_t *o = align_start(rnd_range(1, 16));
      o->err = ERR_ALIGN_OFFSET;
      damaged_aligns++;
      low += 256;
      encode_flush();
      pad_zero_bits();
      emit_bytes(0, 1);
      break;
    }
    case CASE_PCM_AT_END: {
      /* The last sample ends on the last bit of the substream, so only the AINIT overruns */
      random_body(rnd_range(1, 60), 0);
      op_trm(TRM_PCM, 1);
      pad_zero_bits();
      int samples = rnd_range(0, 5);
      int total = 0;
      for (int s = 0; s < samples; s++) {
        int width = rnd_range(1, 16);
        op_raw(width);
        total += width;
      }
      op_raw((total % 8) ? 8 - total % 8 : rnd_range(0, 1) ? 8 : 16);
      op_ainit();
      ops[nops - 1].err = ERR_OVERRUN;
      emit_bytes(0, 1);
      break;
    }
  }
}

/* Load both saved sets right after a reset, with no save before, then save and load again.
 * The testbench resets the core at the single operation of the first case, which clears both
 * saved sets to state 0. */
static void gen_cold_load(void) {
  begin_case(CASE_COLD_RESET);
  op_none();

  begin_case(CASE_COLD_LOAD);
  memset(wpp_store, 0, sizeof wpp_store);
  memset(dep_store, 0, sizeof dep_store);
  wpp_saved = 1;
  dep_saved = 1;
  op_copy(OP_WPP_LOAD);
  op_copy(OP_DEP_LOAD);
  op_ainit();

  /* Decode from the loaded states, then copy the changed set both ways */
  for (int i = 0; i < 40; i++) random_reg(NUM_CTX, 70);
  op_copy(OP_WPP_SAVE);
  random_body(rnd_range(20, 60), 0);
  op_copy(OP_DEP_SAVE);
  random_body(rnd_range(20, 60), 0);
  op_copy(OP_WPP_LOAD);
  random_body(rnd_range(20, 60), 0);
  op_copy(OP_DEP_LOAD);
  random_body(rnd_range(20, 60), 0);
  end_segment(0);
}

int main(int argc, char **argv) {
  if (argc < 4) { fprintf(stderr, "usage: bin_gen SEED CASES OUTDIR\n"); return 2; }
  rng_state = 0x9E3779B97F4A7C15ull ^ (uint64_t)strtoull(argv[1], 0, 0) * 0x100000001B3ull;
  if (!rng_state) rng_state = 1;
  int cases = atoi(argv[2]);
  char path[4096];
  snprintf(path, sizeof path, "%s/bytes.txt", argv[3]);
  bytes_file = fopen(path, "w");
  if (!bytes_file) { perror(path); return 2; }

  /* Fixed cases first, then a random mix */
  int plan[CASE_KINDS * 4 + 4096];
  int nplan = 0;
  plan[nplan++] = CASE_PERF_REG;
  plan[nplan++] = CASE_PERF_BYP;
  plan[nplan++] = CASE_PCM_AT_END;
  for (int i = 0; i < cases && nplan < (int)(sizeof plan / sizeof plan[0]); i++) {
    int pick = rnd_range(0, 99);
    if (pick < 70) plan[nplan++] = CASE_RANDOM;
    else if (pick < 80) plan[nplan++] = CASE_OVERRUN;
    else if (pick < 85) plan[nplan++] = CASE_EARLY_SUBSET;
    else if (pick < 90) plan[nplan++] = CASE_EARLY_EOS;
    else if (pick < 93) plan[nplan++] = CASE_PCM_ALIGN;
    else if (pick < 96) plan[nplan++] = CASE_PCM_AT_END;
    else plan[nplan++] = CASE_SUBSET_AT_END;
  }

  for (int i = 0; i < nplan; i++) {
    if (plan[i] == CASE_OVERRUN) {
      /* Encode a plain segment, then cut it before one operation ends */
      begin_case(CASE_OVERRUN);
      op_init();
      random_body(rnd_range(1, 40), 0);
      op_trm(TRM_EOS, 1);
      if (!make_overrun()) { pad_zero_bits(); emit_bytes(0, 1); }
    } else {
      gen_case(plan[i]);
    }
  }

  /* Append the aligned cases, drawn after the others so that those stay as they were */
  int plain_cases = case_id;
  nplan = 0;
  plan[nplan++] = CASE_ALIGN_PERF;
  plan[nplan++] = CASE_ALIGN_OFFSET;
  plan[nplan++] = CASE_ALIGN_STARVED;
  for (int i = 0; i < cases / 4 && nplan < (int)(sizeof plan / sizeof plan[0]); i++) {
    int pick = rnd_range(0, 99);
    if (pick < 50) plan[nplan++] = CASE_ALIGN_RANDOM;
    else if (pick < 65) plan[nplan++] = CASE_ALIGN_STARVED;
    else if (pick < 85) plan[nplan++] = CASE_ALIGN_OFFSET;
    else plan[nplan++] = CASE_ALIGN_OVERRUN;
  }
  for (int i = 0; i < nplan; i++) {
    if (plan[i] == CASE_ALIGN_OVERRUN) {
      begin_case(CASE_ALIGN_OVERRUN);
      op_init();
      random_align_body(rnd_range(1, 30), 0);
      op_trm(TRM_EOS, 1);
      if (!make_overrun()) { pad_zero_bits(); emit_bytes(0, 1); }
    } else {
      gen_case(plan[i]);
    }
  }

  /* Append the loads after reset, so that the earlier cases stay as they were */
  int align_cases = case_id - plain_cases;
  gen_cold_load();

  snprintf(path, sizeof path, "%s/ops.txt", argv[3]);
  ops_file = fopen(path, "w");
  if (!ops_file) { perror(path); return 2; }
  for (int i = 0; i < nops; i++) {
    op_t *o = &ops[i];
    fprintf(ops_file, "O %d %d %d %d %x %d %d %d %d %d %d %d %d %d %d\n", o->kind, o->ctx, o->n,
            o->count, o->val, o->alt_kind, o->alt_ctx, o->alt_n, o->qp & 0x7F, o->itype, o->err,
            o->case_id, o->ckind, o->align, o->alt_align);
  }
  fclose(ops_file);
  fclose(bytes_file);
  printf("bin_gen: seed %s, %d cases, %d operations, %ld bytes\n", argv[1], case_id, nops, total_bytes);
  printf("bin_gen: %d aligned cases, %ld aligned operations, %ld at range 256 already, %ld longer than 16 bins, "
         "%ld with ivlOffset of 256 or more\n", align_cases, aligned_ops, repeated_aligns,
         long_aligns, damaged_aligns);
  return 0;
}
