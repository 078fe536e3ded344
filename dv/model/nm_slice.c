/* Slice segment data walker, decoding and encoding */
#include <stdlib.h>
#include <string.h>
#include "nm_pic.h"

#define MAXI(a, b) ((a) > (b) ? (a) : (b))
#define MINI(a, b) ((a) < (b) ? (a) : (b))

walk_stats_t walk_stats;
int wrap_planted_count;
int align_planted_count, align_planted_ctu = -1;

/* Encoder damage state of the segment being walked */
static int wrap_left, qp_over_left, align_offset_left;

/* Code most probable and zero bins until three zero bytes open the substream,
   so the emulation-prevention byte lands at its third byte */
#define ZERO_LEAD(P) ((P)->zero_lead && (P)->cab.out->n < 3)

static void put(uint64_t *w, int lsb, int width, int64_t v)
{
    uint64_t m = width >= 64 ? ~0ull : ((1ull << width) - 1);
    *w |= ((uint64_t)v & m) << lsb;
}

static uint64_t rec_head(int type, int extra)
{
    return (uint64_t)type | ((uint64_t)extra << 8);
}

/* Date the words written since the last call with the picture's bin count */
static void rec_date(pic_t *P)
{
    if (!P->rec_bins)
        return;
    while (P->rec_bins->n < P->rec->n)
        words_push(P->rec_bins, P->bins_base + P->cab.bins);
}

static void rec_emit(pic_t *P, const uint64_t *w, int n)
{
    int i;
    for (i = 0; i < n; i++)
        words_push(P->rec, i == 0 ? (w[0] | rec_head(0, n - 1)) : w[i]);
    rec_date(P);
}

/* Arithmetic engine */
static void cab_fail(pic_t *P, int code)
{
    P->cab.err = code;
    longjmp(*P->cab.jb, 1);
}

static int rd_bit(pic_t *P)
{
    cab_t *c = &P->cab;
    int b;
    if (c->pos >= c->end_bit)
        cab_fail(P, ERR_OVERRUN);
    b = (c->data[c->pos >> 3] >> (7 - (c->pos & 7))) & 1;
    c->pos++;
    return b;
}

static void wr_bit(cab_t *c, int b)
{
    c->acc = (c->acc << 1) | (uint32_t)(b & 1);
    if (++c->accn == 8) {
        bytes_push(c->out, (uint8_t)c->acc);
        c->acc = 0;
        c->accn = 0;
    }
}

static void put_bit(cab_t *c, int b)
{
    if (c->first_bit)
        c->first_bit = 0;
    else
        wr_bit(c, b);
    while (c->outstanding > 0) {
        wr_bit(c, 1 - b);
        c->outstanding--;
    }
}

static void renorm_e(cab_t *c)
{
    while (c->range < 256) {
        if (c->low < 256) {
            put_bit(c, 0);
        } else if (c->low >= 512) {
            c->low -= 512;
            put_bit(c, 1);
        } else {
            c->low -= 256;
            c->outstanding++;
        }
        c->range <<= 1;
        c->low <<= 1;
    }
}

static void arith_init(pic_t *P)
{
    cab_t *c = &P->cab;
    int i;
    if (c->enc) {
        c->low = 0;
        c->range = 510;
        c->first_bit = 1;
        c->outstanding = 0;
        return;
    }
    c->range = 510;
    c->offset = 0;
    for (i = 0; i < 9; i++)
        c->offset = (c->offset << 1) | (uint32_t)rd_bit(P);
    if (c->offset >= 510)
        cab_fail(P, ERR_SYNTAX);
}

static void ctx_init(pic_t *P)
{
    cab_t *c = &P->cab;
    const slice_t *sh = P->sh;
    int it = 0, i, qp = MINI(MAXI(sh->slice_qp, 0), 51);
    if (sh->slice_type == 1)
        it = sh->cabac_init_flag ? 2 : 1;
    else if (sh->slice_type == 0)
        it = sh->cabac_init_flag ? 1 : 2;
    for (i = 0; i < CTX_COUNT; i++) {
        int v = tab_init[it][i];
        int m = (v >> 4) * 5 - 45, n = ((v & 15) << 3) - 16;
        int pre = ((m * qp) >> 4) + n;
        pre = MINI(MAXI(pre, 1), 126);
        c->mps[i] = pre > 63;
        c->st[i] = (uint8_t)(c->mps[i] ? pre - 64 : 63 - pre);
    }
    memset(c->stat, 0, sizeof c->stat);
}

static int init_type(const slice_t *sh)
{
    if (sh->slice_type == 1)
        return sh->cabac_init_flag ? 2 : 1;
    if (sh->slice_type == 0)
        return sh->cabac_init_flag ? 1 : 2;
    return 0;
}

static void op_init(pic_t *P)
{
    if (P->cab.tr)
        fprintf(P->cab.tr, "I\n");
    ctx_init(P);
    arith_init(P);
}

static void op_ainit(pic_t *P)
{
    if (P->cab.tr)
        fprintf(P->cab.tr, "A\n");
    arith_init(P);
}

static void op_store(pic_t *P, int save, int dep)
{
    cab_t *c = &P->cab;
    if (c->tr)
        fprintf(c->tr, "W %s %s\n", save ? "save" : "load", dep ? "dep" : "wpp");
    if (save && dep) {
        memcpy(c->dep_st, c->st, CTX_COUNT);
        memcpy(c->dep_mps, c->mps, CTX_COUNT);
        memcpy(c->dep_stat, c->stat, sizeof c->stat);
        c->dep_valid = 1;
    } else if (save) {
        memcpy(c->wpp_st, c->st, CTX_COUNT);
        memcpy(c->wpp_mps, c->mps, CTX_COUNT);
        memcpy(c->wpp_stat, c->stat, sizeof c->stat);
    } else if (dep) {
        memcpy(c->st, c->dep_st, CTX_COUNT);
        memcpy(c->mps, c->dep_mps, CTX_COUNT);
        memcpy(c->stat, c->dep_stat, sizeof c->stat);
    } else {
        memcpy(c->st, c->wpp_st, CTX_COUNT);
        memcpy(c->mps, c->wpp_mps, CTX_COUNT);
        memcpy(c->stat, c->wpp_stat, sizeof c->stat);
    }
}

static int bin_reg(pic_t *P, int ctx, int val)
{
    cab_t *c = &P->cab;
    int s = c->st[ctx], m = c->mps[ctx];
    uint32_t lps = tab_lps[s][(c->range >> 6) & 3];
    int bin;
    c->range -= lps;
    if (c->enc) {
        bin = ZERO_LEAD(P) ? m : val & 1;
        if (bin != m) {
            c->low += c->range;
            c->range = lps;
        }
    } else {
        if (c->offset >= c->range) {
            bin = !m;
            c->offset -= c->range;
            c->range = lps;
        } else {
            bin = m;
        }
    }
    if (bin != m) {
        if (s == 0)
            c->mps[ctx] = (uint8_t)(1 - m);
        c->st[ctx] = tab_trans_lps[s];
    } else {
        c->st[ctx] = (uint8_t)MINI(s + 1, 62);
    }
    if (c->enc) {
        renorm_e(c);
    } else {
        while (c->range < 256) {
            c->range <<= 1;
            c->offset = (c->offset << 1) | (uint32_t)rd_bit(P);
        }
    }
    c->bins++;
    if (c->tr)
        fprintf(c->tr, "R %d %d\n", ctx, bin);
    return bin;
}

static int bin_byp(pic_t *P, int val)
{
    cab_t *c = &P->cab;
    int bin;
    if (c->enc) {
        bin = ZERO_LEAD(P) ? 0 : val & 1;
        c->low <<= 1;
        if (bin)
            c->low += c->range;
        if (c->low >= 1024) {
            put_bit(c, 1);
            c->low -= 1024;
        } else if (c->low < 512) {
            put_bit(c, 0);
        } else {
            c->low -= 512;
            c->outstanding++;
        }
    } else {
        c->offset = (c->offset << 1) | (uint32_t)rd_bit(P);
        if (c->offset >= c->range) {
            bin = 1;
            c->offset -= c->range;
        } else {
            bin = 0;
        }
    }
    c->bins++;
    if (c->tr)
        fprintf(c->tr, "B %d\n", bin);
    return bin;
}

/* Bypass alignment before the signs of a sub-block with remaining levels (H.265 9.3.4.3.6) */
static void bin_align(pic_t *P)
{
    cab_t *c = &P->cab;
    if (c->enc && align_offset_left && c->range > 256) {
        /* Move low into the top range - 256 of the interval, so the decoder keeps every bin
           before the alignment and finds ivlOffset of 256 or more there */
        c->low += 256;
        c->range -= 256;
        renorm_e(c);
        align_offset_left = 0;
        if (!align_planted_count++)
            align_planted_ctu = P->ctb_rs;
    }
    if (!c->enc && c->offset >= 256)
        cab_fail(P, ERR_ALIGN_OFFSET);
    c->range = 256;
    P->aligned_groups++;
    if (c->tr)
        fprintf(c->tr, "L\n");
}

static uint32_t byp_n(pic_t *P, int n, uint32_t val)
{
    uint32_t r = 0;
    int i;
    for (i = n - 1; i >= 0; i--)
        r = (r << 1) | (uint32_t)bin_byp(P, (int)((val >> i) & 1));
    return r;
}

/* Terminate bin; a bin of 1 flushes the encoder */
static int bin_trm(pic_t *P, int kind, int val)
{
    cab_t *c = &P->cab;
    int bin;
    c->range -= 2;
    if (c->enc) {
        bin = val & 1;
        if (bin) {
            c->low += c->range;
            c->range = 2;
            renorm_e(c);
            put_bit(c, (int)((c->low >> 9) & 1));
            wr_bit(c, (int)((c->low >> 8) & 1));
            wr_bit(c, 1);
        } else {
            renorm_e(c);
        }
    } else {
        if (c->offset >= c->range) {
            bin = 1;
        } else {
            bin = 0;
            while (c->range < 256) {
                c->range <<= 1;
                c->offset = (c->offset << 1) | (uint32_t)rd_bit(P);
            }
        }
    }
    c->bins++;
    if (c->tr)
        fprintf(c->tr, "T %d %d\n", kind, bin);
    return bin;
}

static void enc_align_zero(cab_t *c)
{
    while (c->accn)
        wr_bit(c, 0);
}

/* Check the bits up to the next byte boundary; they must be zero */
static int dec_align_zero(pic_t *P)
{
    cab_t *c = &P->cab;
    /* The flush of a terminate bin of 1 ends on a bit of 1, the last one the decoder took */
    if (c->pos == 0 || !((c->data[(c->pos - 1) >> 3] >> (7 - ((c->pos - 1) & 7))) & 1))
        return 0;
    while (c->pos & 7) {
        if (c->pos >= c->end_bit)
            return 0;
        if ((c->data[c->pos >> 3] >> (7 - (c->pos & 7))) & 1)
            return 0;
        c->pos++;
    }
    return 1;
}

static uint32_t raw_bits(pic_t *P, int n, uint32_t val)
{
    cab_t *c = &P->cab;
    uint32_t r = 0;
    int i;
    if (c->enc) {
        for (i = n - 1; i >= 0; i--)
            wr_bit(c, (int)((val >> i) & 1));
        r = val;
    } else {
        for (i = 0; i < n; i++)
            r = (r << 1) | (uint32_t)rd_bit(P);
    }
    if (c->tr)
        fprintf(c->tr, "P %d %u\n", n, r);
    return r;
}

/* Random helpers for the encoder */
static int R(pic_t *P, int lo, int hi)
{
    return P->enc ? rng_range(P->rng, lo, hi) : 0;
}

static int PCT(pic_t *P, int pct)
{
    return P->enc ? rng_pct(P->rng, pct) : 0;
}

/* Share of coded block flags set, none when the encoder codes no residual */
static int cbf_pct(pic_t *P, int pct)
{
    return P->ep && P->ep->no_residual ? 0 : pct;
}

/* Picture geometry */
pic_t *pic_new(const sps_t *s, const pps_t *p)
{
    pic_t *P = calloc(1, sizeof *P);
    int n = s->pic_size_ctb, i, j, ts, ctb_x, ctb_y, tx, ty;
    P->s = s;
    P->p = p;
    tiles_derive(s, p, P->col_bd, P->row_bd);
    P->rs2ts = calloc((size_t)n + 1, sizeof(int));
    P->ts2rs = calloc((size_t)n + 1, sizeof(int));
    P->tile_ts = calloc((size_t)n + 1, sizeof(int));
    P->ctb_slice = malloc(sizeof(int32_t) * (size_t)n);
    for (i = 0; i < n; i++) {
        int tb_x = 0, tb_y = 0;
        ctb_x = i % s->pic_w_ctb;
        ctb_y = i / s->pic_w_ctb;
        for (j = 0; j <= p->tile_cols_minus1; j++)
            if (ctb_x >= P->col_bd[j])
                tb_x = j;
        for (j = 0; j <= p->tile_rows_minus1; j++)
            if (ctb_y >= P->row_bd[j])
                tb_y = j;
        ts = 0;
        for (j = 0; j < tb_x; j++)
            ts += s->pic_h_ctb * (P->col_bd[j + 1] - P->col_bd[j]);
        for (j = 0; j < tb_y; j++)
            ts += (P->col_bd[tb_x + 1] - P->col_bd[tb_x]) * (P->row_bd[j + 1] - P->row_bd[j]);
        /* Tiles of earlier columns in the same tile row come first in tile scan */
        ts = 0;
        for (ty = 0; ty < tb_y; ty++)
            ts += s->pic_w_ctb * (P->row_bd[ty + 1] - P->row_bd[ty]);
        for (tx = 0; tx < tb_x; tx++)
            ts += (P->col_bd[tx + 1] - P->col_bd[tx]) * (P->row_bd[tb_y + 1] - P->row_bd[tb_y]);
        ts += (ctb_y - P->row_bd[tb_y]) * (P->col_bd[tb_x + 1] - P->col_bd[tb_x]) + ctb_x -
              P->col_bd[tb_x];
        P->rs2ts[i] = ts;
        P->ts2rs[ts] = i;
        P->tile_ts[ts] = tb_y * (p->tile_cols_minus1 + 1) + tb_x;
        P->ctb_slice[i] = -1;
    }
    P->rs2ts[n] = n;
    P->ts2rs[n] = n;
    P->tile_ts[n] = -1;
    P->w4 = (int)((s->width + 3) / 4) + 1;
    P->h4 = (int)((s->height + 3) / 4) + 1;
    P->depth = calloc((size_t)(P->w4 * P->h4), 1);
    P->skip = calloc((size_t)(P->w4 * P->h4), 1);
    P->intra = calloc((size_t)(P->w4 * P->h4), 1);
    P->ipm = calloc((size_t)(P->w4 * P->h4), 1);
    P->pcm = calloc((size_t)(P->w4 * P->h4), 1);
    return P;
}

void pic_free(pic_t *P)
{
    if (!P)
        return;
    free(P->rs2ts);
    free(P->ts2rs);
    free(P->tile_ts);
    free(P->ctb_slice);
    free(P->depth);
    free(P->skip);
    free(P->intra);
    free(P->ipm);
    free(P->pcm);
    free(P);
}

int pic_tile_of_ts(const pic_t *P, int ts)
{
    return P->tile_ts[ts];
}

/* Z-scan availability (H.265 6.4.1) for a neighbour of the current CTU's blocks */
static int avail(pic_t *P, int xn, int yn)
{
    const sps_t *s = P->s;
    int rs;
    if (xn < 0 || yn < 0 || xn >= (int)s->width || yn >= (int)s->height)
        return 0;
    rs = (yn >> s->log2_ctb) * s->pic_w_ctb + (xn >> s->log2_ctb);
    if (P->ctb_slice[rs] != P->slice_addr_rs)
        return 0;
    return P->tile_ts[P->rs2ts[rs]] == P->tile_ts[P->ctb_ts];
}

static int idx4(pic_t *P, int x, int y)
{
    return (y >> 2) * P->w4 + (x >> 2);
}

static void fill4(pic_t *P, uint8_t *a, int x0, int y0, int size, int v)
{
    int x, y;
    for (y = y0; y < y0 + size && y < (int)P->s->height; y += 4)
        for (x = x0; x < x0 + size && x < (int)P->s->width; x += 4)
            a[idx4(P, x, y)] = (uint8_t)v;
}

/* SAO syntax */
static void sao(pic_t *P, uint64_t *w, int *nw)
{
    const slice_t *sh = P->sh;
    int rx = P->x_ctb, ry = P->y_ctb, c;
    int merge_left = 0, merge_up = 0, type[3] = {0, 0, 0}, eo_chroma = 0;
    int bd = MINI(P->s->bit_depth_y, 10);
    if (rx > 0) {
        int in_slice = P->ctb_rs - 1 >= P->slice_addr_rs && P->ctb_rs > P->slice_addr_rs;
        int in_tile = P->tile_ts[P->ctb_ts] == P->tile_ts[P->rs2ts[P->ctb_rs - 1]];
        if (in_slice && in_tile)
            merge_left = bin_reg(P, CTX_SAO_MERGE, PCT(P, 25));
    }
    if (ry > 0 && !merge_left) {
        int up = P->ctb_rs - P->s->pic_w_ctb;
        int in_slice = up >= P->slice_addr_rs;
        int in_tile = P->tile_ts[P->ctb_ts] == P->tile_ts[P->rs2ts[up]];
        if (in_slice && in_tile)
            merge_up = bin_reg(P, CTX_SAO_MERGE, PCT(P, 25));
    }
    put(&w[0], 48, 1, merge_left);
    put(&w[0], 49, 1, merge_up);
    if (merge_left || merge_up)
        return;
    for (c = 0; c < 3; c++) {
        int offs[4], i, band = 0, eo = 0;
        uint64_t cw = 0;
        if (!((sh->sao_luma && c == 0) || (sh->sao_chroma && c > 0)))
            continue;
        if (c < 2) {
            int t = R(P, 0, 2);
            int b0 = bin_reg(P, CTX_SAO_TYPE, t != 0);
            type[c] = 0;
            if (b0)
                type[c] = bin_byp(P, t == 2) ? 2 : 1;
        } else {
            type[2] = type[1];
        }
        if (!type[c])
            continue;
        /* Keep the offsets unscaled. Since version 2, H.265 7.4.9.3.2 shifts SaoOffsetVal by
           log2_sao_offset_scale_luma or _chroma, which must be 0 here, and no longer by
           bitDepth - Min(bitDepth, 10), so 12-bit offsets are not shifted by 2. */
        {
            int cmax = (1 << (MINI(c ? P->s->bit_depth_c : bd, 10) - 5)) - 1;
            for (i = 0; i < 4; i++) {
                int v = R(P, 0, cmax), k = 0;
                while (k < cmax && bin_byp(P, k < v))
                    k++;
                offs[i] = k;
            }
        }
        if (type[c] == 1) {
            for (i = 0; i < 4; i++)
                if (offs[i] && bin_byp(P, PCT(P, 50)))
                    offs[i] = -offs[i];
            band = (int)byp_n(P, 5, (uint32_t)R(P, 0, 31));
        } else {
            if (c == 0)
                eo = (int)byp_n(P, 2, (uint32_t)R(P, 0, 3));
            else if (c == 1)
                eo = eo_chroma = (int)byp_n(P, 2, (uint32_t)R(P, 0, 3));
            else
                eo = eo_chroma;
            offs[2] = -offs[2];
            offs[3] = -offs[3];
        }
        put(&cw, 0, 2, c);
        put(&cw, 2, 5, band);
        put(&cw, 7, 2, eo);
        for (i = 0; i < 4; i++)
            put(&cw, 16 + 8 * i, 8, offs[i]);
        w[(*nw)++] = cw;
    }
    put(&w[0], 50, 2, type[0]);
    put(&w[0], 52, 2, type[1]);
}

/* Scan orders (H.265 6.5.3 to 6.5.5) */
static uint8_t scan_pos[4][3][64][2];

static void scans_init(void)
{
    static int done;
    int log2, blk, i, x, y;
    if (done)
        return;
    done = 1;
    for (log2 = 0; log2 < 4; log2++) {
        blk = 1 << log2;
        i = 0;
        x = 0;
        y = 0;
        while (i < blk * blk) {
            while (y >= 0) {
                if (x < blk && y < blk) {
                    scan_pos[log2][0][i][0] = (uint8_t)x;
                    scan_pos[log2][0][i][1] = (uint8_t)y;
                    i++;
                }
                y--;
                x++;
            }
            y = x;
            x = 0;
        }
        i = 0;
        for (y = 0; y < blk; y++)
            for (x = 0; x < blk; x++, i++) {
                scan_pos[log2][1][i][0] = (uint8_t)x;
                scan_pos[log2][1][i][1] = (uint8_t)y;
            }
        i = 0;
        for (x = 0; x < blk; x++)
            for (y = 0; y < blk; y++, i++) {
                scan_pos[log2][2][i][0] = (uint8_t)x;
                scan_pos[log2][2][i][1] = (uint8_t)y;
            }
    }
}

/* Count an escape code by its bins within the sub-block's bypass run, four to a group */
static void escape_count(uint64_t start, uint64_t end)
{
    uint64_t groups = (end + 3) / 4 - start / 4;
    walk_stats.escape_at[start & 3]++;
    if (groups == 2)
        walk_stats.escape_two_groups++;
    if (end - start > walk_stats.escape_longest)
        walk_stats.escape_longest = end - start;
}

/* Encoder coefficient choice for one transform block */
static void gen_coeffs(pic_t *P, int log2, int scan, int32_t *coef)
{
    int n = 1 << log2, nsb = 1 << (2 * (log2 - 2)), dens = P->ep->density;
    int last_sb, last_pos, i, k;
    memset(coef, 0, sizeof(int32_t) * (size_t)(n * n));
    last_sb = rng_pct(P->rng, dens) ? rng_range(P->rng, 0, nsb - 1)
                                    : rng_range(P->rng, 0, MINI(nsb - 1, 1));
    last_pos = rng_range(P->rng, 0, 15);
    for (i = last_sb; i >= 0; i--) {
        int xs = scan_pos[log2 - 2][scan][i][0], ys = scan_pos[log2 - 2][scan][i][1];
        int active = i == last_sb || i == 0 || rng_pct(P->rng, 30 + dens / 2);
        for (k = (i == last_sb ? last_pos : 15); k >= 0; k--) {
            int x = (xs << 2) + scan_pos[2][scan][k][0], y = (ys << 2) + scan_pos[2][scan][k][1];
            int mag = 0;
            if (i == last_sb && k == last_pos)
                mag = 1;
            else if (active && rng_pct(P->rng, dens))
                mag = 1;
            if (mag) {
                int r = rng_range(P->rng, 0, 99);
                if (r < 50)
                    mag = 1;
                else if (r < 70)
                    mag = 2;
                else if (r < 80)
                    mag = 3;
                else if (r < 95)
                    mag = rng_range(P->rng, 4, 40);
                else if (r < 98 || !P->ep->escapes)
                    mag = rng_range(P->rng, 40, 3000);
                else if (P->ep->escape_hi)
                    mag = rng_range(P->rng, P->ep->escape_lo, P->ep->escape_hi);
                else
                    mag = rng_range(P->rng, 32000, 32767);

                /* Replace the level by a large one, for Rice parameters up to 14 */
                if (P->ep->large_levels && rng_pct(P->rng, P->ep->large_levels))
                    mag = P->ep->escape_hi
                              ? rng_range(P->rng, P->ep->escape_lo, P->ep->escape_hi)
                              : rng_range(P->rng, 24576, 32767);
                coef[y * n + x] = rng_pct(P->rng, 50) ? -mag : mag;
            }
        }
    }
}

/* Smallest coeff_abs_level_remaining whose prefix holds at least `ones` ones
   (H.265 9.3.3.11). From four ones on, the suffix has ones - 3 + rice bits. A
   code stops with PREFIX_LIMIT at the prefix one after which this value and
   the smallest base level pass 32768, since its level can then no longer fit. */
static int64_t rem_floor(int ones, int rice)
{
    if (ones < 4)
        return (int64_t)ones << rice;
    return (1ll << (ones - 3 + rice)) + (2ll << rice);
}

/* Residual coding (H.265 7.3.8.11). intra_mode is predModeIntra of the block, or -1 in an
   inter CU. */
static void residual(pic_t *P, int x0, int y0, int log2, int cidx, int lower, int scan,
                     int intra_mode, int *ts_out)
{
    const pps_t *p = P->p;
    const int *range = P->s->range_flags;
    int align = range[RANGE_BYPASS_ALIGNMENT];
    int n = 1 << log2;
    int ts_allowed = p->ts_enabled && !P->tq_bypass && log2 <= 2 + p->log2_max_ts_minus2;
    int ts_ctx = range[RANGE_TS_CONTEXT];
    int persist = range[RANGE_PERSISTENT_RICE];
    int explicit_on = range[RANGE_EXPLICIT_RDPCM] && intra_mode < 0;
    int implicit_on = range[RANGE_IMPLICIT_RDPCM] && (intra_mode == 10 || intra_mode == 26);
    int32_t gen[1024], lvl[1024];
    int ts = 0, rdpcm = 0, rdpcm_dir = 0, one_sig_ctx = 0, hide_off, sb_type;
    int last_x = 0, last_y = 0, px, py, sx = 0, sy = 0, i, k;
    int last_sb, last_pos, nsb_log2 = log2 - 2;
    uint8_t csbf[8][8];
    int greater1_state = 1, first_sb_done = 0;
    (void)x0;
    (void)y0;
    if (P->cab.tr)
        fprintf(P->cab.tr, "X %d %d %d %d %d %d %d %d %d\n", log2, cidx, scan, ts_allowed,
                P->tq_bypass, p->sdh, ts_ctx, explicit_on, implicit_on);
    memset(lvl, 0, sizeof(int32_t) * (size_t)(n * n));
    memset(csbf, 0, sizeof csbf);
    if (P->enc) {
        gen_coeffs(P, log2, scan, gen);
        /* Locate the last significant coefficient in scan order */
        for (i = (1 << (2 * nsb_log2)) - 1; i >= 0; i--) {
            for (k = 15; k >= 0; k--) {
                int x = (scan_pos[nsb_log2][scan][i][0] << 2) + scan_pos[2][scan][k][0];
                int y = (scan_pos[nsb_log2][scan][i][1] << 2) + scan_pos[2][scan][k][1];
                if (gen[y * n + x]) {
                    last_x = x;
                    last_y = y;
                    goto found;
                }
            }
        }
    found:
        if (scan == 2) {
            int t = last_x;
            last_x = last_y;
            last_y = t;
        }
    }
    if (ts_allowed)
        ts = bin_reg(P, CTX_TS + (cidx ? 1 : 0), PCT(P, 40));
    *ts_out = ts;
    if (ts && log2 > 2)
        walk_stats.ts_large++;

    /* Explicit RDPCM of a transform-skipped or bypassed inter block */
    if (explicit_on && (ts || P->tq_bypass)) {
        rdpcm = bin_reg(P, CTX_RDPCM + (cidx ? 1 : 0), PCT(P, 50));
        if (rdpcm)
            rdpcm_dir = bin_reg(P, CTX_RDPCM_DIR + (cidx ? 1 : 0), PCT(P, 50));
        walk_stats.rdpcm_coded++;
        walk_stats.rdpcm_set += (uint64_t)rdpcm;
    }
    one_sig_ctx = ts_ctx && (ts || P->tq_bypass);
    sb_type = 2 * (cidx == 0) + (ts || P->tq_bypass);
    hide_off = P->tq_bypass || (implicit_on && ts) || rdpcm;

    /* Last significant position prefixes and suffixes */
    {
        int cmax = (log2 << 1) - 1, off, shift, pre[2], val[2], suf[2], c;
        if (cidx == 0) {
            off = 3 * (log2 - 2) + ((log2 - 1) >> 2);
            shift = (log2 + 1) >> 2;
        } else {
            off = 15;
            shift = log2 - 2;
        }
        val[0] = last_x;
        val[1] = last_y;
        for (c = 0; c < 2; c++) {
            int v = val[c], pv;
            if (v < 4) {
                pv = v;
                suf[c] = 0;
            } else {
                int b = 31 - __builtin_clz((unsigned)v);
                int half = (v >> (b - 1)) & 1;
                pv = 2 * b + half;
                suf[c] = v - ((1 << (b - 1)) * (2 + half));
            }
            pre[c] = 0;
            while (pre[c] < cmax &&
                   bin_reg(P, (c ? CTX_LAST_Y : CTX_LAST_X) + off + (pre[c] >> shift), pre[c] < pv))
                pre[c]++;
        }
        for (c = 0; c < 2; c++) {
            if (pre[c] > 3) {
                int nb = (pre[c] >> 1) - 1;
                int s = (int)byp_n(P, nb, (uint32_t)suf[c]);
                val[c] = (1 << nb) * (2 + (pre[c] & 1)) + s;
            } else {
                val[c] = pre[c];
            }
        }
        last_x = val[0];
        last_y = val[1];
        if (scan == 2) {
            int t = last_x;
            last_x = last_y;
            last_y = t;
        }
    }

    /* Find lastSubBlock and lastScanPos */
    last_pos = 16;
    last_sb = (1 << (2 * nsb_log2)) - 1;
    do {
        if (last_pos == 0) {
            last_pos = 16;
            last_sb--;
            if (last_sb < 0)
                cab_fail(P, ERR_SYNTAX);
        }
        last_pos--;
        sx = scan_pos[nsb_log2][scan][last_sb][0];
        sy = scan_pos[nsb_log2][scan][last_sb][1];
        px = (sx << 2) + scan_pos[2][scan][last_pos][0];
        py = (sy << 2) + scan_pos[2][scan][last_pos][1];
    } while (px != last_x || py != last_y);

    for (i = last_sb; i >= 0; i--) {
        int xs = scan_pos[nsb_log2][scan][i][0], ys = scan_pos[nsb_log2][scan][i][1];
        int infer_dc = 0, sig[16], g1[16], g2[16], sign[16], nsig = 0;
        int first_sig = 16, last_sig = -1, num_g1 = 0, last_g1 = -1, sign_hidden;
        int ctx_set, g1ctx, num_sig = 0, sum_abs = 0, level_over = 0, first_code = 1;
        int g1_ones = 0;
        int rice = persist ? P->cab.stat[sb_type] / 4 : 0;
        uint64_t run_start, code_start;
        int32_t abs_gen[16], sgn_gen[16];
        memset(sig, 0, sizeof sig);
        memset(g1, 0, sizeof g1);
        memset(g2, 0, sizeof g2);
        memset(sign, 0, sizeof sign);
        for (k = 0; k < 16; k++) {
            int x = (xs << 2) + scan_pos[2][scan][k][0], y = (ys << 2) + scan_pos[2][scan][k][1];
            int32_t v = P->enc ? gen[y * n + x] : 0;
            abs_gen[k] = v < 0 ? -v : v;
            sgn_gen[k] = v < 0;
        }
        if (i < last_sb && i > 0) {
            int right = xs + 1 < (1 << nsb_log2) ? csbf[xs + 1][ys] : 0;
            int below = ys + 1 < (1 << nsb_log2) ? csbf[xs][ys + 1] : 0;
            int any = 0;
            for (k = 0; k < 16; k++)
                any |= abs_gen[k] != 0;
            csbf[xs][ys] = (uint8_t)bin_reg(
                P, CTX_CSBF + MINI(right + below, 1) + (cidx ? 2 : 0), any);
            infer_dc = 1;
        } else {
            csbf[xs][ys] = 1;
        }
        for (k = (i == last_sb) ? last_pos - 1 : 15; k >= 0; k--) {
            int xc = (xs << 2) + scan_pos[2][scan][k][0], yc = (ys << 2) + scan_pos[2][scan][k][1];
            if (csbf[xs][ys] && (k > 0 || !infer_dc)) {
                int sctx;
                if (one_sig_ctx) {
                    sctx = -1;
                } else if (log2 == 2) {
                    static const uint8_t map[16] = {0, 1, 4, 5, 2, 3, 4, 5, 6, 6, 8, 8, 7, 7, 8, 8};
                    sctx = map[(yc << 2) + xc];
                } else if (xc + yc == 0) {
                    sctx = 0;
                } else {
                    int right = xs + 1 < (1 << nsb_log2) ? csbf[xs + 1][ys] : 0;
                    int below = ys + 1 < (1 << nsb_log2) ? csbf[xs][ys + 1] : 0;
                    int prev = right + 2 * below, xp = xc & 3, yp = yc & 3;
                    if (prev == 0)
                        sctx = (xp + yp == 0) ? 2 : (xp + yp < 3) ? 1 : 0;
                    else if (prev == 1)
                        sctx = (yp == 0) ? 2 : (yp == 1) ? 1 : 0;
                    else if (prev == 2)
                        sctx = (xp == 0) ? 2 : (xp == 1) ? 1 : 0;
                    else
                        sctx = 2;
                    if (cidx == 0) {
                        if (xs > 0 || ys > 0)
                            sctx += 3;
                        if (log2 == 3)
                            sctx += (scan == 0) ? 9 : 15;
                        else
                            sctx += 21;
                    } else {
                        if (log2 == 3)
                            sctx += 9;
                        else
                            sctx += 12;
                    }
                }
                if (one_sig_ctx) {
                    sig[k] = bin_reg(P, CTX_SIG_TS + (cidx ? 1 : 0), abs_gen[k] != 0);
                    walk_stats.sig_ts_bins++;
                } else
                    sig[k] = bin_reg(P, CTX_SIG + (cidx ? 27 + sctx : sctx), abs_gen[k] != 0);
                if (sig[k])
                    infer_dc = 0;
            } else {
                if (i == last_sb && k == last_pos)
                    sig[k] = 1;
                else if (k == 0 && infer_dc && csbf[xs][ys])
                    sig[k] = 1;
            }
        }
        if (i == last_sb)
            sig[last_pos] = 1;

        /* Greater-1 flags */
        ctx_set = (i == 0 || cidx > 0) ? 0 : 2;
        for (k = 15; k >= 0; k--)
            nsig += sig[k];
        if (nsig) {
            if (first_sb_done && greater1_state == 0)
                ctx_set++;
            first_sb_done = 1;
            g1ctx = 1;
            for (k = 15; k >= 0; k--) {
                if (!sig[k])
                    continue;
                if (num_g1 < 8) {
                    int c = ctx_set * 4 + MINI(3, g1ctx) + (cidx ? 16 : 0);
                    g1[k] = bin_reg(P, CTX_GT1 + c, abs_gen[k] > 1);
                    num_g1++;
                    g1_ones += g1[k];
                    if (g1[k]) {
                        g1ctx = 0;
                        if (last_g1 == -1)
                            last_g1 = k;
                    } else if (g1ctx > 0) {
                        g1ctx++;
                    }
                }
                if (last_sig == -1)
                    last_sig = k;
                first_sig = k;
            }
            greater1_state = g1ctx;
        }
        sign_hidden = hide_off ? 0 : (last_sig - first_sig > 3);
        if (p->sdh && !P->tq_bypass && last_sig - first_sig > 3) {
            if (rdpcm)
                walk_stats.sign_kept_explicit++;
            else if (implicit_on && ts)
                walk_stats.sign_kept_implicit++;
        }
        if (last_g1 != -1)
            g2[last_g1] = bin_reg(P, CTX_GT2 + ctx_set + (cidx ? 4 : 0), abs_gen[last_g1] > 2);

        /* Signs; the hidden sign follows the parity of the levels */
        if (P->enc && p->sdh && sign_hidden) {
            int32_t sum = 0;
            for (k = 15; k >= 0; k--)
                if (sig[k])
                    sum += abs_gen[k];
            sgn_gen[first_sig] = sum & 1;
        }

        /* Align when the sub-block codes a remaining level (escapeDataPresent) */
        if (align && (nsig > 8 || g1_ones > 1 || (last_g1 != -1 && g2[last_g1])))
            bin_align(P);
        run_start = P->cab.bins;
        if (p->sdh && sign_hidden)
            walk_stats.sign_hidden++;
        for (k = 15; k >= 0; k--)
            if (sig[k] && (!p->sdh || !sign_hidden || k != first_sig))
                sign[k] = bin_byp(P, sgn_gen[k]);

        /* Remaining levels */
        for (k = 15; k >= 0; k--) {
            int64_t base, rem = 0, v;
            if (!sig[k])
                continue;
            base = 1 + g1[k] + g2[k];
            if (base == ((num_sig < 8) ? ((k == last_g1) ? 3 : 2) : 1)) {
                int64_t want = abs_gen[k] - base, cmax = 4 << rice;
                int pfx = 0;
                int want_ones = 0;
                if (P->enc && wrap_left && rice >= 3) {
                    /* Plant the damaged code: 31 ones, and a level of 2^32 plus 5 */
                    int64_t low = cmax + (((1ll << 27) - 1) << (rice + 1));
                    want = (1ll << 32) + 5 - base;
                    if (want < low)
                        want += 1ll << 32;
                    wrap_left = 0;
                    wrap_planted_count++;
                }
                if (P->enc) {
                    if (want < cmax) {
                        want_ones = (int)(want >> rice);
                    } else {
                        int64_t s = want - cmax;
                        int kk = rice + 1, q = 0;
                        while (s >= (1ll << (kk + q)))
                            s -= 1ll << (kk + q), q++;
                        want_ones = 4 + q;
                    }
                }
                code_start = P->cab.bins - run_start;
                if (rice > P->rice_max)
                    P->rice_max = rice;
                if (first_code && rice > 4)
                    P->rice_high_starts++;
                while (bin_byp(P, pfx < want_ones)) {
                    pfx++;
                    if (!P->enc && 1 + rem_floor(pfx, rice) > 32768)
                        cab_fail(P, ERR_PREFIX_LIMIT);
                }
                if (pfx < 4) {
                    rem = ((int64_t)pfx << rice) +
                          (rice ? byp_n(P, rice, (uint32_t)(want & ((1 << rice) - 1))) : 0);
                } else {
                    int q = pfx - 4, kk = rice + 1, nb = q + kk;
                    int64_t basev = cmax + (((1ll << q) - 1) << kk), s = 0;
                    int64_t ws = want - basev;
                    int j;
                    for (j = nb - 1; j >= 0; j--)
                        s = (s << 1) | bin_byp(P, (int)((ws >> j) & 1));
                    rem = basev + s;
                    escape_count(code_start, P->cab.bins - run_start);
                }

                /* Update StatCoeff from the sub-block's first code */
                if (persist && first_code) {
                    uint8_t *stat = &P->cab.stat[sb_type];
                    if (rem >= (3ll << (*stat / 4)))
                        (*stat)++;
                    else if (2 * rem < (1ll << (*stat / 4)) && *stat > 0)
                        (*stat)--;
                    if (*stat > P->stat_max)
                        P->stat_max = *stat;
                }
                first_code = 0;
                if (base + rem > 3 * (1 << rice))
                    rice = persist ? rice + 1 : MINI(rice + 1, 4);
            }
            v = base + rem;
            if (p->sdh && sign_hidden)
                sum_abs += (int)(v & 1);
            {
                int neg = sign[k];
                if (p->sdh && sign_hidden && k == first_sig)
                    neg = sum_abs & 1;
                if (v > 32768 || (v == 32768 && !neg))
                    level_over = 1;
                {
                    int xc = (xs << 2) + scan_pos[2][scan][k][0];
                    int yc = (ys << 2) + scan_pos[2][scan][k][1];
                    lvl[yc * n + xc] = neg ? -(int32_t)v : (int32_t)v;
                }
            }
            num_sig++;
        }

        /* Level range, checked after the sub-block's last bin */
        if (level_over && !P->enc)
            cab_fail(P, ERR_LEVEL_RANGE);

        /* Coefficient record of the sub-block */
        if (nsig) {
            uint64_t w[5] = {0, 0, 0, 0, 0};
            int cnt = 0, yc, xc;
            uint32_t map = 0;
            put(&w[0], 0, 8, REC_COEF);
            put(&w[0], 20, 2, cidx);
            put(&w[0], 22, 3, xs);
            put(&w[0], 25, 3, ys);
            for (yc = 0; yc < 4; yc++)
                for (xc = 0; xc < 4; xc++) {
                    int32_t v = lvl[((ys << 2) + yc) * n + (xs << 2) + xc];
                    if (v) {
                        map |= 1u << (4 * yc + xc);
                        put(&w[1 + cnt / 4], 16 * (cnt % 4), 16, v);
                        cnt++;
                    }
                }
            put(&w[0], 28, 16, map);
            put(&w[0], 44, 5, cnt);
            put(&w[0], 49, 1, ts);
            put(&w[0], 50, 1, lower);
            put(&w[0], 51, 1, rdpcm);
            put(&w[0], 52, 1, rdpcm_dir);
            if (cnt)
                rec_emit(P, w, 1 + (cnt + 3) / 4);
        }
    }
    if (P->cab.tr)
        fprintf(P->cab.tr, "E\n");
}

/* Chroma mode (H.265 8.4.3), through Table 8-3 in 4:2:2. Modes 11 and 14 map to 12 and 17 as in
   the HM reference software and libx265; some copies of the table give 11 and 16. */
static int chroma_mode(int icpm, int luma, int chroma_format)
{
    static const int m[4] = {0, 26, 10, 1};
    static const uint8_t map422[35] = {0,  1,  2,  2,  2,  2,  3,  5,  7,  8,  10, 12,
                                       13, 15, 17, 18, 19, 20, 21, 22, 23, 23, 24, 24,
                                       25, 25, 26, 27, 27, 28, 28, 29, 29, 30, 31};
    int mode = icpm == 4 ? luma : m[icpm] == luma ? 34 : m[icpm];
    return chroma_format == 2 ? map422[mode] : mode;
}

/* Scan order (H.265 7.4.9.11); log2 is the residual block's own size */
static int scan_idx(int intra, int log2, int cidx, int chroma_format, int mode)
{
    if (!intra)
        return 0;
    if (log2 == 2 || (log2 == 3 && (cidx == 0 || chroma_format == 3))) {
        if (mode >= 6 && mode <= 14)
            return 2;
        if (mode >= 22 && mode <= 30)
            return 1;
    }
    return 0;
}

/* Per-CU state shared by the transform tree */
typedef struct {
    int x0, y0, log2, intra, part, intra_split, max_depth;
    int modes[4], chroma_modes[4];
} cu_t;

static int qp_bd_offset(pic_t *P)
{
    return 6 * P->s->bd_luma_minus8;
}

static int cbf_chroma_ctx(int depth)
{
    return depth < 4 ? CTX_CBF_CHROMA + depth : CTX_CBF_CHROMA4;
}

/* Partition of an NxN CU that holds the block at (x0, y0) */
static int part_of(const cu_t *cu, int x0, int y0)
{
    int half = 1 << (cu->log2 - 1);
    if (cu->part != 1)
        return 0;
    return ((y0 - cu->y0) >= half ? 2 : 0) + ((x0 - cu->x0) >= half ? 1 : 0);
}

/* Transform unit (H.265 7.3.8.10). cbf[c][t] holds the chroma cbfs that apply to this unit,
   c 0 for Cb and 1 for Cr, t 1 for the lower block of 4:2:2. For a 4x4 unit of 4:2:0 and
   4:2:2 they are the parent's. */
static void transform_unit(pic_t *P, cu_t *cu, int x0, int y0, int xb, int yb, int log2,
                           int blk, int cbf_l, int cbf[2][2])
{
    uint64_t w = 0;
    int cf = P->s->chroma_format_idc, blocks = cf == 2 ? 2 : 1, ts = 0, c, t;
    int coded = 0, chroma_here = cf == 3 || log2 > 2 || blk == 3;
    int cbf_c = cbf[0][0] || cbf[1][0] || cbf[0][1] || cbf[1][1];
    int xc = x0 - (P->x_ctb << P->s->log2_ctb), yc = y0 - (P->y_ctb << P->s->log2_ctb);
    if (cbf_l || cbf_c) {
        if (P->p->cu_qp_delta_enabled && !P->qg_coded) {
            int bdo = qp_bd_offset(P), lo = -(26 + bdo / 2), hi = 25 + bdo / 2;
            int want = PCT(P, 30) ? R(P, lo, hi) : 0;
            int a, pfx = 0;
            int64_t absv;

            /* Draw values at the ends of the wider range of 11 and 12 bits */
            if (P->enc && P->s->bit_depth_y > 10 && PCT(P, 30))
                want = PCT(P, 50) ? R(P, lo, lo + 3) : R(P, hi - 3, hi);

            /* Plant the damaged value in the first quantization group of the picture */
            if (qp_over_left) {
                want = P->ep->qp_delta_over;
                qp_over_left = 0;
            }
            a = want < 0 ? -want : want;
            while (pfx < 5 && bin_reg(P, CTX_QP_DELTA + (pfx ? 1 : 0), pfx < a))
                pfx++;
            absv = pfx;
            if (pfx > 4) {
                int64_t s = a - 5, q = 0, suf = 0;
                int nb, j, ones = 0;
                if (P->enc)
                    while (s >= (1ll << q))
                        s -= 1ll << q, q++;

                /* Stop at the prefix one after which the value is out of range whatever
                   follows: the fifth up to 11 bits, the sixth at 12 */
                while (bin_byp(P, ones < q)) {
                    ones++;
                    if (!P->enc && 4 + (1ll << ones) > 26 + bdo / 2)
                        cab_fail(P, ERR_QP_DELTA);
                }
                nb = ones;
                for (j = nb - 1; j >= 0; j--)
                    suf = (suf << 1) | bin_byp(P, (int)((s >> j) & 1));
                absv = 5 + ((1ll << nb) - 1) + suf;
            }
            P->qp_delta_val = 0;
            if (absv) {
                int sg = bin_byp(P, want < 0);
                if (!P->enc && absv > 64)
                    cab_fail(P, ERR_QP_DELTA);
                P->qp_delta_val = (int)(sg ? -absv : absv);
            }
            if (!P->enc && (P->qp_delta_val < lo || P->qp_delta_val > hi))
                cab_fail(P, ERR_QP_DELTA);
            P->qg_coded = 1;
            coded = 1;
        }
    }
    put(&w, 0, 8, REC_TU);
    put(&w, 20, 4, xc >> 2);
    put(&w, 24, 4, yc >> 2);
    put(&w, 28, 2, log2 - 2);
    put(&w, 30, 1, cbf_l);
    put(&w, 31, 1, chroma_here ? cbf[0][0] : 0);
    put(&w, 32, 1, chroma_here ? cbf[1][0] : 0);
    put(&w, 33, 1, chroma_here);
    put(&w, 34, 1, coded);
    put(&w, 35, 7, P->qp_delta_val);
    put(&w, 45, 1, chroma_here ? cbf[0][1] : 0);
    put(&w, 46, 1, chroma_here ? cbf[1][1] : 0);
    rec_emit(P, &w, 1);
    if (!(cbf_l || cbf_c))
        return;
    if (cbf_l) {
        int mode = cu->modes[part_of(cu, x0, y0)];
        residual(P, x0, y0, log2, 0, 0, scan_idx(cu->intra, log2, 0, cf, mode),
                 cu->intra ? mode : -1, &ts);
    }

    /* Chroma blocks: Cb upper and lower, then Cr */
    if (cf == 3 || log2 > 2) {
        int log2c = cf == 3 ? log2 : log2 - 1;
        int mode = cu->chroma_modes[part_of(cu, x0, y0)];
        int s = scan_idx(cu->intra, log2c, 1, cf, mode);
        for (c = 0; c < 2; c++)
            for (t = 0; t < blocks; t++)
                if (cbf[c][t])
                    residual(P, x0, y0 + (t << log2c), log2c, c + 1, t, s,
                             cu->intra ? mode : -1, &ts);
    } else if (blk == 3) {
        int mode = cu->chroma_modes[0];
        int s = scan_idx(cu->intra, 2, 1, cf, mode);
        for (c = 0; c < 2; c++)
            for (t = 0; t < blocks; t++)
                if (cbf[c][t])
                    residual(P, xb, yb + (t << 2), 2, c + 1, t, s, cu->intra ? mode : -1, &ts);
    }
}

/* Transform tree (H.265 7.3.8.8); parent holds the chroma cbfs of the node above */
static void transform_tree(pic_t *P, cu_t *cu, int x0, int y0, int xb, int yb, int log2,
                           int depth, int blk, int parent[2][2])
{
    const sps_t *s = P->s;
    int cf = s->chroma_format_idc, split, cbf_l = 1, c;
    int cbf[2][2] = {{0, 0}, {0, 0}};
    int inter_split = s->max_th_inter == 0 && !cu->intra && cu->part != 0 && depth == 0;
    if (log2 <= s->log2_max_tb && log2 > s->log2_min_tb && depth < cu->max_depth &&
        !(cu->intra_split && depth == 0))
        split = bin_reg(P, CTX_SPLIT_TR + 5 - log2, PCT(P, 35));
    else
        split = log2 > s->log2_max_tb || (cu->intra_split && depth == 0) || inter_split;

    /* Chroma cbfs: a 4:2:2 node codes the lower flag when it is a leaf or 8x8 */
    if (log2 > 2 || cf == 3) {
        for (c = 0; c < 2; c++) {
            if (depth == 0 || parent[c][0]) {
                cbf[c][0] = bin_reg(P, cbf_chroma_ctx(depth), PCT(P, cbf_pct(P, 40)));
                if (cf == 2 && (!split || log2 == 3))
                    cbf[c][1] = bin_reg(P, cbf_chroma_ctx(depth), PCT(P, cbf_pct(P, 40)));
            }
        }
    } else if (depth > 0) {
        memcpy(cbf, parent, sizeof cbf);
    }
    if (split) {
        int h = 1 << (log2 - 1);
        transform_tree(P, cu, x0, y0, x0, y0, log2 - 1, depth + 1, 0, cbf);
        transform_tree(P, cu, x0 + h, y0, x0, y0, log2 - 1, depth + 1, 1, cbf);
        transform_tree(P, cu, x0, y0 + h, x0, y0, log2 - 1, depth + 1, 2, cbf);
        transform_tree(P, cu, x0 + h, y0 + h, x0, y0, log2 - 1, depth + 1, 3, cbf);
        return;
    }
    if (cu->intra || depth != 0 || cbf[0][0] || cbf[1][0] || cbf[0][1] || cbf[1][1])
        cbf_l = bin_reg(P, CTX_CBF_LUMA + (depth == 0 ? 1 : 0), PCT(P, cbf_pct(P, 60)));
    transform_unit(P, cu, x0, y0, xb, yb, log2, blk, cbf_l, cbf);
}

/* Motion vector difference (H.265 7.3.8.9) */
static void mvd_coding(pic_t *P, int32_t *mv)
{
    int gt0[2], gt1[2] = {0, 0}, c;
    int32_t want[2];
    for (c = 0; c < 2; c++) {
        int r = R(P, 0, 9);
        want[c] = r < 3 ? 0 : r < 5 ? R(P, -1, 1) : r < 9 ? R(P, -300, 300) : R(P, -32768, 32767);
    }
    for (c = 0; c < 2; c++)
        gt0[c] = bin_reg(P, CTX_MVD_GT0, want[c] != 0);
    for (c = 0; c < 2; c++)
        if (gt0[c])
            gt1[c] = bin_reg(P, CTX_MVD_GT1, want[c] > 1 || want[c] < -1);
    for (c = 0; c < 2; c++) {
        int64_t a = 0;
        mv[c] = 0;
        if (!gt0[c])
            continue;
        a = 1;
        if (gt1[c]) {
            int64_t wa = (want[c] < 0 ? -(int64_t)want[c] : want[c]) - 2, q = 0, suf = 0;
            int ones = 0, k = 1, j, nb;
            if (P->enc)
                while (wa >= (1ll << (k + q)))
                    wa -= 1ll << (k + q), q++;
            while (bin_byp(P, ones < q)) {
                ones++;
                if (ones >= 15)
                    cab_fail(P, ERR_MVD_RANGE);
            }
            nb = ones + k;
            for (j = nb - 1; j >= 0; j--)
                suf = (suf << 1) | bin_byp(P, (int)((wa >> j) & 1));
            a = 2 + (((1ll << ones) - 1) << k) + suf;
        }
        {
            int sg = bin_byp(P, want[c] < 0);
            int64_t v = sg ? -a : a;
            if (v < -32768 || v > 32767)
                cab_fail(P, ERR_MVD_RANGE);
            mv[c] = (int32_t)v;
        }
    }
}

static int merge_idx(pic_t *P)
{
    int max = P->sh->max_merge, want = R(P, 0, max - 1), v = 0;
    if (max <= 1)
        return 0;
    if (bin_reg(P, CTX_MERGE_IDX, want > 0)) {
        v = 1;
        while (v < max - 1 && bin_byp(P, v < want))
            v++;
    }
    return v;
}

static int ref_idx(pic_t *P, int num_minus1)
{
    int want = R(P, 0, num_minus1), v = 0;
    if (num_minus1 == 0)
        return 0;
    while (v < num_minus1) {
        int b = v < 2 ? bin_reg(P, CTX_REF_IDX + v, v < want) : bin_byp(P, v < want);
        if (!b)
            break;
        v++;
    }
    return v;
}

static void prediction_unit(pic_t *P, int part_idx, int w, int h, int depth, int *merge_out,
                            uint64_t *pw, int *npw)
{
    const slice_t *sh = P->sh;
    int merge, midx = 0, ipi = 0, r0 = 0, r1 = 0, m0 = 0, m1 = 0;
    int32_t mv0[2] = {0, 0}, mv1[2] = {0, 0};
    uint64_t w0 = 0, w1 = 0;
    merge = bin_reg(P, CTX_MERGE_FLAG, PCT(P, 40));
    *merge_out = merge;
    if (merge) {
        midx = merge_idx(P);
    } else {
        if (sh->slice_type == 0) {
            int want = (w + h == 12) ? R(P, 0, 1) : R(P, 0, 2);
            if (w + h != 12 && bin_reg(P, CTX_INTER_PRED + depth, want == 2))
                ipi = 2;
            else
                ipi = bin_reg(P, CTX_INTER_PRED + 4, want == 1);
        }
        if (ipi != 1) {
            r0 = ref_idx(P, sh->num_ref_l0_minus1);
            mvd_coding(P, mv0);
            m0 = bin_reg(P, CTX_MVP_FLAG, PCT(P, 50));
        }
        if (ipi != 0) {
            r1 = ref_idx(P, sh->num_ref_l1_minus1);
            if (!(sh->mvd_l1_zero && ipi == 2))
                mvd_coding(P, mv1);
            m1 = bin_reg(P, CTX_MVP_FLAG, PCT(P, 50));
        }
    }
    put(&w0, 0, 8, REC_PU);
    put(&w0, 20, 2, part_idx);
    put(&w0, 22, 1, merge);
    put(&w0, 23, 3, midx);
    put(&w0, 26, 2, ipi);
    put(&w0, 28, 4, r0);
    put(&w0, 32, 4, r1);
    put(&w0, 36, 1, m0);
    put(&w0, 37, 1, m1);
    if (!merge) {
        put(&w1, 0, 16, mv0[0]);
        put(&w1, 16, 16, mv0[1]);
        put(&w1, 32, 16, mv1[0]);
        put(&w1, 48, 16, mv1[1]);
        w0 |= rec_head(0, 1);
    }
    pw[(*npw)++] = w0;
    if (!merge)
        pw[(*npw)++] = w1;
}

/* Coding unit (H.265 7.3.8.5) */
static void coding_unit(pic_t *P, int x0, int y0, int log2, int depth)
{
    const sps_t *s = P->s;
    const pps_t *p = P->p;
    const slice_t *sh = P->sh;
    int n = 1 << log2, skip = 0, intra = 1, part = 0, pcm = 0, i;
    int xc = x0 - (P->x_ctb << s->log2_ctb), yc = y0 - (P->y_ctb << s->log2_ctb);
    uint64_t w[3] = {0, 0, 0}, pw[8];
    int npw = 0, rqt = 1, merge0 = 0, midx_skip = 0;
    cu_t cu;
    memset(&cu, 0, sizeof cu);
    P->tq_bypass = 0;
    if (p->tq_bypass)
        P->tq_bypass = bin_reg(P, CTX_TQ_BYPASS, PCT(P, 15));
    if (sh->slice_type != 2) {
        int cond = 0;
        if (avail(P, x0 - 1, y0) && P->skip[idx4(P, x0 - 1, y0)])
            cond++;
        if (avail(P, x0, y0 - 1) && P->skip[idx4(P, x0, y0 - 1)])
            cond++;
        skip = bin_reg(P, CTX_SKIP + cond, PCT(P, 25));
    }
    fill4(P, P->depth, x0, y0, n, depth);
    fill4(P, P->skip, x0, y0, n, skip);
    if (skip) {
        int idx = merge_idx(P);
        fill4(P, P->intra, x0, y0, n, 0);
        fill4(P, P->pcm, x0, y0, n, 0);
        put(&w[0], 0, 8, REC_CU);
        put(&w[0], 20, 3, xc >> 3);
        put(&w[0], 23, 3, yc >> 3);
        put(&w[0], 26, 2, log2 - 3);
        put(&w[0], 28, 2, 2);
        put(&w[0], 33, 1, P->tq_bypass);
        put(&w[0], 35, 3, idx);
        (void)midx_skip;
        rec_emit(P, w, 1);
        return;
    }
    if (sh->slice_type != 2)
        intra = bin_reg(P, CTX_PRED_MODE, PCT(P, 30));
    if (!intra || log2 == s->log2_min_cb) {
        if (intra) {
            part = bin_reg(P, CTX_PART_MODE, !(log2 > 2 && PCT(P, 40))) ? 0 : 1;
        } else {
            static const int allowed_amp[] = {0, 1, 2, 4, 5, 6, 7};
            int want;
            if (log2 > s->log2_min_cb)
                want = s->amp ? allowed_amp[R(P, 0, 6)] : R(P, 0, 2);
            else
                want = log2 == 3 ? R(P, 0, 2) : R(P, 0, 3);
            if (bin_reg(P, CTX_PART_MODE, want == 0)) {
                part = 0;
            } else if (log2 > s->log2_min_cb) {
                int hor = bin_reg(P, CTX_PART_MODE + 1, want == 1 || want == 4 || want == 5);
                if (!s->amp) {
                    part = hor ? 1 : 2;
                } else if (bin_reg(P, CTX_PART_MODE + 3, want == 1 || want == 2)) {
                    part = hor ? 1 : 2;
                } else {
                    int b = bin_byp(P, want == 5 || want == 7);
                    part = hor ? (b ? 5 : 4) : (b ? 7 : 6);
                }
            } else {
                if (bin_reg(P, CTX_PART_MODE + 1, want == 1)) {
                    part = 1;
                } else if (log2 == 3) {
                    part = 2;
                } else {
                    part = bin_reg(P, CTX_PART_MODE + 2, want == 2) ? 2 : 3;
                }
            }
        }
    }
    fill4(P, P->intra, x0, y0, n, intra);
    cu.x0 = x0;
    cu.y0 = y0;
    cu.log2 = log2;
    cu.intra = intra;
    cu.part = part;
    put(&w[0], 0, 8, REC_CU);
    put(&w[0], 20, 3, xc >> 3);
    put(&w[0], 23, 3, yc >> 3);
    put(&w[0], 26, 2, log2 - 3);
    put(&w[0], 28, 2, intra ? 0 : 1);
    put(&w[0], 30, 3, part);
    put(&w[0], 33, 1, P->tq_bypass);
    if (intra) {
        int log2_min_pcm = s->log2_min_pcm_minus3 + 3;
        int log2_max_pcm = log2_min_pcm + s->log2_diff_pcm;
        if (part == 0 && s->pcm && log2 >= log2_min_pcm && log2 <= log2_max_pcm)
            pcm = bin_trm(P, TRM_PCM, PCT(P, P->ep ? (P->ep->pcm > 1 ? P->ep->pcm : 20) : 0));
        fill4(P, P->pcm, x0, y0, n, pcm);
        if (pcm) {
            int c, bdy = s->pcm_bd_y_minus1 + 1, bdc = s->pcm_bd_c_minus1 + 1;
            put(&w[0], 34, 1, 1);
            put(&w[0], 38, 1, 1);
            fill4(P, P->ipm, x0, y0, n, 1);
            if (P->enc) {
                enc_align_zero(&P->cab);
            } else if (!dec_align_zero(P)) {
                cab_fail(P, ERR_PCM_ALIGN);
            }
            rec_emit(P, w, 1);
            for (c = 0; c < 3; c++) {
                int cnt = c == 0 ? n * n : (n / s->sub_width) * (n / s->sub_height);
                int bd = c == 0 ? bdy : bdc, j;
                for (j = 0; j < cnt; j += 16) {
                    uint64_t pr[5] = {0, 0, 0, 0, 0};
                    int k, m = MINI(16, cnt - j);
                    put(&pr[0], 0, 8, REC_PCM);
                    put(&pr[0], 20, 2, c);
                    put(&pr[0], 22, 11, j);
                    put(&pr[0], 33, 5, m);
                    for (k = 0; k < m; k++) {
                        uint32_t v = raw_bits(P, bd, (uint32_t)R(P, 0, (1 << bd) - 1));
                        put(&pr[1 + k / 4], 16 * (k % 4), 16, v);
                    }
                    rec_emit(P, pr, 1 + (m + 3) / 4);
                }
            }
            op_ainit(P);
            return;
        } else {
            int nparts = part == 1 ? 4 : 1, pb = part == 1 ? n / 2 : n;
            int prev[4], mpm[4] = {0, 0, 0, 0}, rem[4] = {0, 0, 0, 0}, want[4];
            int icpm[4] = {0, 0, 0, 0}, ncm, c;
            for (i = 0; i < nparts; i++) {
                want[i] = R(P, 0, 34);
                prev[i] = bin_reg(P, CTX_PREV_INTRA, PCT(P, 50));
            }
            for (i = 0; i < nparts; i++) {
                int xp = x0 + (i & 1) * pb, yp = y0 + (i >> 1) * pb, a, b, cand[3], mode;
                if (!avail(P, xp - 1, yp) || !P->intra[idx4(P, xp - 1, yp)] ||
                    P->pcm[idx4(P, xp - 1, yp)])
                    a = 1;
                else
                    a = P->ipm[idx4(P, xp - 1, yp)];
                if (!avail(P, xp, yp - 1) || !P->intra[idx4(P, xp, yp - 1)] ||
                    P->pcm[idx4(P, xp, yp - 1)] || yp - 1 < ((yp >> s->log2_ctb) << s->log2_ctb))
                    b = 1;
                else
                    b = P->ipm[idx4(P, xp, yp - 1)];
                if (a == b) {
                    if (a < 2) {
                        cand[0] = 0;
                        cand[1] = 1;
                        cand[2] = 26;
                    } else {
                        cand[0] = a;
                        cand[1] = 2 + ((a + 29) % 32);
                        cand[2] = 2 + ((a - 2 + 1) % 32);
                    }
                } else {
                    cand[0] = a;
                    cand[1] = b;
                    cand[2] = (a != 0 && b != 0) ? 0 : (a != 1 && b != 1) ? 1 : 26;
                }
                if (prev[i]) {
                    int wi = R(P, 0, 2);
                    mpm[i] = 0;
                    if (bin_byp(P, wi > 0)) {
                        mpm[i] = 1;
                        if (bin_byp(P, wi > 1))
                            mpm[i] = 2;
                    }
                    mode = cand[mpm[i]];
                } else {
                    int sc[3] = {cand[0], cand[1], cand[2]}, t, wr = 0;
                    if (sc[0] > sc[1]) t = sc[0], sc[0] = sc[1], sc[1] = t;
                    if (sc[0] > sc[2]) t = sc[0], sc[0] = sc[2], sc[2] = t;
                    if (sc[1] > sc[2]) t = sc[1], sc[1] = sc[2], sc[2] = t;
                    if (P->enc) {
                        /* Pick a mode outside the candidate list and code its rank */
                        int m = want[i], j;
                        while (m == cand[0] || m == cand[1] || m == cand[2])
                            m = (m + 1) % 35;
                        wr = m;
                        for (j = 2; j >= 0; j--)
                            if (m > sc[j])
                                wr--;
                    }
                    rem[i] = (int)byp_n(P, 5, (uint32_t)wr);
                    mode = rem[i];
                    for (t = 0; t < 3; t++)
                        if (mode >= sc[t])
                            mode++;
                }
                cu.modes[i] = mode;
                fill4(P, P->ipm, xp, yp, pb, mode);
            }
            for (i = nparts; i < 4; i++)
                cu.modes[i] = cu.modes[0];
            /* One chroma mode per partition of an NxN CU in 4:4:4 */
            ncm = s->chroma_format_idc == 3 && part == 1 ? 4 : 1;
            for (i = 0; i < ncm; i++) {
                int wc = R(P, 0, 4);
                if (!bin_reg(P, CTX_CHROMA_PRED, wc != 4))
                    icpm[i] = 4;
                else
                    icpm[i] = (int)byp_n(P, 2, (uint32_t)wc);
                cu.chroma_modes[i] = chroma_mode(icpm[i], cu.modes[i], s->chroma_format_idc);
            }
            for (i = ncm; i < 4; i++)
                cu.chroma_modes[i] = cu.chroma_modes[0];
            put(&w[0], 38, 1, 1);
            for (i = 0; i < 4; i++)
                put(&w[0], 39 + 6 * i, 6, cu.modes[i]);
            put(&w[1], 0, 6, cu.chroma_modes[0]);
            put(&w[1], 6, 3, icpm[0]);
            for (c = 0; c < nparts; c++) {
                put(&w[1], 9 + c, 1, prev[c]);
                put(&w[1], 13 + 2 * c, 2, mpm[c]);
                put(&w[1], 21 + 5 * c, 5, rem[c]);
            }
            for (i = 1; i < ncm; i++) {
                put(&w[2], 6 * (i - 1), 6, cu.chroma_modes[i]);
                put(&w[2], 18 + 3 * (i - 1), 3, icpm[i]);
            }
            rec_emit(P, w, ncm > 1 ? 3 : 2);
        }
    } else {
        int h = n / 2, q = n / 4, d = depth;
        fill4(P, P->pcm, x0, y0, n, 0);
        switch (part) {
        case 0:
            prediction_unit(P, 0, n, n, d, &merge0, pw, &npw);
            break;
        case 1:
            prediction_unit(P, 0, n, h, d, &merge0, pw, &npw);
            prediction_unit(P, 1, n, h, d, &i, pw, &npw);
            break;
        case 2:
            prediction_unit(P, 0, h, n, d, &merge0, pw, &npw);
            prediction_unit(P, 1, h, n, d, &i, pw, &npw);
            break;
        case 4:
            prediction_unit(P, 0, n, q, d, &merge0, pw, &npw);
            prediction_unit(P, 1, n, n * 3 / 4, d, &i, pw, &npw);
            break;
        case 5:
            prediction_unit(P, 0, n, n * 3 / 4, d, &merge0, pw, &npw);
            prediction_unit(P, 1, n, q, d, &i, pw, &npw);
            break;
        case 6:
            prediction_unit(P, 0, q, n, d, &merge0, pw, &npw);
            prediction_unit(P, 1, n * 3 / 4, n, d, &i, pw, &npw);
            break;
        case 7:
            prediction_unit(P, 0, n * 3 / 4, n, d, &merge0, pw, &npw);
            prediction_unit(P, 1, q, n, d, &i, pw, &npw);
            break;
        default:
            prediction_unit(P, 0, h, h, d, &merge0, pw, &npw);
            prediction_unit(P, 1, h, h, d, &i, pw, &npw);
            prediction_unit(P, 2, h, h, d, &i, pw, &npw);
            prediction_unit(P, 3, h, h, d, &i, pw, &npw);
            break;
        }
        if (!(part == 0 && merge0))
            rqt = bin_reg(P, CTX_RQT_ROOT_CBF, PCT(P, 60));
        put(&w[0], 38, 1, rqt);
        rec_emit(P, w, 1);
        for (i = 0; i < npw;) {
            int len = 1 + (int)((pw[i] >> 8) & 0xFFF);
            int k;
            for (k = 0; k < len; k++)
                words_push(P->rec, pw[i + k]);
            i += len;
        }
        rec_date(P);
        fill4(P, P->ipm, x0, y0, n, 1);
    }
    if (rqt) {
        cu.intra_split = intra && part == 1;
        cu.max_depth = intra ? s->max_th_intra + cu.intra_split : s->max_th_inter;
        int none[2][2] = {{0, 0}, {0, 0}};
        transform_tree(P, &cu, x0, y0, x0, y0, log2, 0, 0, none);
    }
}

/* Coding quadtree (H.265 7.3.8.4) */
static void coding_quadtree(pic_t *P, int x0, int y0, int log2, int depth)
{
    const sps_t *s = P->s;
    int n = 1 << log2, split;
    if (x0 + n <= (int)s->width && y0 + n <= (int)s->height && log2 > s->log2_min_cb) {
        int cond = 0;
        if (avail(P, x0 - 1, y0) && P->depth[idx4(P, x0 - 1, y0)] > depth)
            cond++;
        if (avail(P, x0, y0 - 1) && P->depth[idx4(P, x0, y0 - 1)] > depth)
            cond++;
        split = bin_reg(P, CTX_SPLIT_CU + cond, PCT(P, log2 > 4 ? 60 : 40));
    } else {
        split = log2 > s->log2_min_cb;
    }
    if (P->p->cu_qp_delta_enabled && log2 >= s->log2_ctb - P->p->diff_cu_qp_delta_depth) {
        P->qg_coded = 0;
        P->qp_delta_val = 0;
    }
    if (split) {
        int h = n / 2;
        coding_quadtree(P, x0, y0, log2 - 1, depth + 1);
        if (x0 + h < (int)s->width)
            coding_quadtree(P, x0 + h, y0, log2 - 1, depth + 1);
        if (y0 + h < (int)s->height)
            coding_quadtree(P, x0, y0 + h, log2 - 1, depth + 1);
        if (x0 + h < (int)s->width && y0 + h < (int)s->height)
            coding_quadtree(P, x0 + h, y0 + h, log2 - 1, depth + 1);
    } else {
        coding_unit(P, x0, y0, log2, depth);
    }
}

/* Substream switching */
static void sub_open(pic_t *P, int k)
{
    cab_t *c = &P->cab;
    if (P->enc) {
        if (k >= P->max_subs)
            k = P->max_subs - 1;
        c->out = &P->subs[k];
        c->acc = 0;
        c->accn = 0;
        P->sub = k;
        P->zero_lead = P->ep->epb_start && rng_pct(P->rng, 50);
        return;
    }
    P->sub = k;
    if (k >= P->nsub) {
        c->pos = c->end_bit;
        return;
    }
    c->data = P->rbsp;
    c->pos = P->sub_start[k] * 8;
    c->end_bit = P->sub_end[k] * 8;
}

/* Landing rule after a terminate bin of 1 */
static void land(pic_t *P, int kind)
{
    cab_t *c = &P->cab;
    size_t i;
    if (P->enc) {
        enc_align_zero(c);
        if (kind == TRM_EOS && P->zero_words)
            for (i = 0; i < (size_t)P->zero_words; i++) {
                bytes_push(c->out, 0);
                bytes_push(c->out, 0);
            }
        return;
    }
    if (!dec_align_zero(P))
        cab_fail(P, ERR_EARLY_END);
    if (kind == TRM_SUBSET) {
        if (c->pos != c->end_bit)
            cab_fail(P, ERR_EARLY_END);
        return;
    }
    /* The segment ends only in its last substream */
    if (P->sub + 1 < P->nsub)
        cab_fail(P, ERR_EARLY_END);
    if (((c->end_bit - c->pos) / 8) & 1)
        cab_fail(P, ERR_EARLY_END);
    for (i = c->pos / 8; i < c->end_bit / 8; i++)
        if (P->rbsp[i])
            cab_fail(P, ERR_EARLY_END);
}

static int first_in_tile(pic_t *P, int ts)
{
    return ts == 0 || P->tile_ts[ts] != P->tile_ts[ts - 1];
}

static int row_start_in_tile(pic_t *P, int rs)
{
    int x = rs % P->s->pic_w_ctb, t = P->tile_ts[P->rs2ts[rs]];
    return P->col_bd[t % (P->p->tile_cols_minus1 + 1)] == x;
}

/* Context set-up at a substream start (H.265 9.3.1) */
static void sub_contexts(pic_t *P, int seg_start)
{
    const sps_t *s = P->s;
    if (first_in_tile(P, P->ctb_ts)) {
        op_init(P);
    } else if (P->p->sync && row_start_in_tile(P, P->ctb_rs)) {
        int xt = (P->x_ctb + 1) << s->log2_ctb, yt = (P->y_ctb - 1) << s->log2_ctb;
        if (avail(P, xt, yt)) {
            op_store(P, 0, 0);
            op_ainit(P);
        } else {
            op_init(P);
        }
    } else if (seg_start && P->sh->dependent) {
        op_store(P, 0, 1);
        op_ainit(P);
    } else {
        op_init(P);
    }
}

/* Walk one slice segment from start_ts; returns 0 or an error code */
int seg_walk(pic_t *P, const slice_t *sh, int seg_index, int start_ts, int *last_ctu)
{
    const sps_t *s = P->s;
    jmp_buf jb;
    volatile int ts = start_ts;
    volatile int sub = 0;
    int end = 0;
    volatile int early_done = 0;
    scans_init();
    P->sh = sh;
    P->seg_index = seg_index;
    P->slice_addr_rs = (int)sh->slice_addr;
    P->cab.jb = &jb;
    P->cab.enc = P->enc;
    P->cab.err = 0;
    P->err = 0;
    P->err_ctu = -1;
    *last_ctu = -1;
    wrap_left = P->enc && P->ep->wrap_level == seg_index + 1;
    align_offset_left = P->enc && P->ep->align_offset == seg_index + 1;
    qp_over_left = P->enc && P->ep->qp_delta_over && seg_index == 0;
    if (P->cab.tr)
        fprintf(P->cab.tr, "S %d %d %d\n", seg_index, sh->slice_qp, init_type(sh));
    if (setjmp(jb)) {
        P->err = P->cab.err;
        P->err_ctu = P->ts2rs[ts];
        return P->err;
    }
    sub_open(P, 0);
    while (!end) {
        uint64_t w[4] = {0, 0, 0, 0};
        int nw = 1, eos, want_eos = 0, early_ends_sub = 0;
        P->ctb_ts = ts;
        P->ctb_rs = P->ts2rs[ts];
        P->x_ctb = P->ctb_rs % s->pic_w_ctb;
        P->y_ctb = P->ctb_rs / s->pic_w_ctb;
        if (P->cab.tr)
            fprintf(P->cab.tr, "C %d\n", P->ctb_rs);
        if (ts == start_ts)
            sub_contexts(P, 1);
        else if (first_in_tile(P, ts) || (P->p->sync && row_start_in_tile(P, P->ctb_rs)))
            sub_contexts(P, 0);
        P->ctb_slice[P->ctb_rs] = P->slice_addr_rs;

        /* CTU record with SAO parameters */
        put(&w[0], 0, 8, REC_CTU);
        put(&w[0], 20, 18, P->ctb_rs);
        put(&w[0], 38, 10, seg_index);
        if (sh->sao_luma || sh->sao_chroma)
            sao(P, w, &nw);
        rec_emit(P, w, nw);
        *last_ctu = P->ctb_rs;

        coding_quadtree(P, P->x_ctb << s->log2_ctb, P->y_ctb << s->log2_ctb, s->log2_ctb, 0);

        /* Save wavefront contexts after the second CTU of a row in a tile */
        if (P->p->sync) {
            int t = P->tile_ts[ts], col = P->col_bd[t % (P->p->tile_cols_minus1 + 1)];
            if (P->x_ctb - col == 1)
                op_store(P, 1, 0);
        }
        if (P->enc)
            want_eos = ts + 1 == P->end_ts;
        if (P->enc && want_eos && P->ep->end_clear == seg_index + 1) {
            /* Clear the end flag, then close the substream with a terminate bin of 1 */
            bin_trm(P, TRM_EOS, 0);
            eos = bin_trm(P, TRM_EOS, 1);
        } else if (P->enc && !want_eos && P->ep->end_early == seg_index + 1 &&
                   sub == P->ep->end_early_sub && !early_done) {
            /* Set the end flag early and go on coding the segment after a fresh start. On the
               last CTU of a substream the flag ends the substream in place of the subset bit. */
            bin_trm(P, TRM_EOS, 1);
            land(P, TRM_SUBSET);
            arith_init(P);
            early_done = 1;
            early_ends_sub = 1;
            eos = 0;
        } else {
            eos = bin_trm(P, TRM_EOS, want_eos);
        }
        if (eos) {
            land(P, TRM_EOS);
            if (P->p->dep_slices)
                op_store(P, 1, 1);
            end = 1;
        } else {
            if (ts + 1 >= P->limit_ts)
                cab_fail(P, ERR_END_MISSING);
            if (first_in_tile(P, ts + 1) ||
                (P->p->sync && row_start_in_tile(P, P->ts2rs[ts + 1]))) {
                if (!early_ends_sub && !bin_trm(P, TRM_SUBSET, 1))
                    cab_fail(P, ERR_SUBSET_BIT);
                if (!early_ends_sub)
                    land(P, TRM_SUBSET);
                sub++;
                sub_open(P, sub);
            }
        }
        {
            uint64_t e = 0;
            put(&e, 0, 8, REC_CTU_END);
            put(&e, 20, 18, P->ctb_rs);
            rec_emit(P, &e, 1);
        }
        if (!end)
            ts++;
    }
    P->ctb_ts = ts;
    return 0;
}
