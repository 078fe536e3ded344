/* nelmodel command line */
#include <stdlib.h>
#include <string.h>
#include "nm.h"

extern FILE *enc_trace;

static uint8_t *read_file(const char *path, size_t *n)
{
    FILE *f = fopen(path, "rb");
    uint8_t *b;
    long len;
    if (!f)
        return NULL;
    fseek(f, 0, SEEK_END);
    len = ftell(f);
    fseek(f, 0, SEEK_SET);
    b = malloc((size_t)len + 1);
    *n = fread(b, 1, (size_t)len, f);
    fclose(f);
    return b;
}

/* Job list: one "OFFSET LENGTH" a line, or "reset" before the next job */
static size_t read_jobs(const char *path, size_t n, size_t *starts, size_t *ends, char *resets,
                        size_t max)
{
    FILE *f = fopen(path, "r");
    char line[128];
    size_t count = 0;
    int reset = 0;
    if (!f)
        return (size_t)-1;
    while (fgets(line, sizeof line, f)) {
        unsigned long long offset, length;
        if (!strncmp(line, "reset", 5)) {
            reset = 1;
            continue;
        }
        if (sscanf(line, "%llu %llu", &offset, &length) != 2)
            continue;
        if (offset + length > n || count == max) {
            fclose(f);
            return (size_t)-1;
        }
        starts[count] = (size_t)offset;
        ends[count] = (size_t)(offset + length);
        resets[count++] = (char)reset;
        reset = 0;
    }
    fclose(f);
    return count;
}

static void usage(void)
{
    fprintf(stderr,
            "usage: nelmodel decode IN.bin [--records OUT.hex] [--trace OUT.trace] [--headers OUT.txt]\n"
            "                      [--summary] [--max-width W] [--max-height H] [--bs-base ADDR]\n"
            "                      [--jobs JOBS.txt] [--record-bins OUT.txt]\n"
            "       nelmodel encode --seed N [options] -o OUT.bin\n");
}

static int cmd_decode(int argc, char **argv)
{
    const char *in = NULL, *rec = NULL, *trace = NULL, *hdrs = NULL, *job_list = NULL;
    const char *rec_bins = NULL;
    int summary = 0, i, fails = 0;
    uint64_t base = 0;
    size_t n, *starts, *ends, nau, k;
    char *resets;
    uint8_t *buf;
    dec_t *d = dec_new();
    FILE *rf = NULL, *bf = NULL;
    for (i = 0; i < argc; i++) {
        if (!strcmp(argv[i], "--records") && i + 1 < argc)
            rec = argv[++i];
        else if (!strcmp(argv[i], "--trace") && i + 1 < argc)
            trace = argv[++i];
        else if (!strcmp(argv[i], "--headers") && i + 1 < argc)
            hdrs = argv[++i];
        else if (!strcmp(argv[i], "--jobs") && i + 1 < argc)
            job_list = argv[++i];
        else if (!strcmp(argv[i], "--record-bins") && i + 1 < argc)
            rec_bins = argv[++i];
        else if (!strcmp(argv[i], "--summary"))
            summary = 1;
        else if (!strcmp(argv[i], "--max-width") && i + 1 < argc)
            d->max_w = atoi(argv[++i]);
        else if (!strcmp(argv[i], "--max-height") && i + 1 < argc)
            d->max_h = atoi(argv[++i]);
        else if (!strcmp(argv[i], "--bs-base") && i + 1 < argc)
            base = strtoull(argv[++i], NULL, 0);
        else if (argv[i][0] != '-' && !in)
            in = argv[i];
        else {
            usage();
            return 2;
        }
    }
    if (!in) {
        usage();
        return 2;
    }
    buf = read_file(in, &n);
    if (!buf) {
        fprintf(stderr, "nelmodel: cannot read %s\n", in);
        return 2;
    }
    if (rec)
        rf = fopen(rec, "w");
    if (rec_bins)
        bf = fopen(rec_bins, "w");
    if (trace)
        d->trace = fopen(trace, "w");
    if (hdrs)
        d->htrace = fopen(hdrs, "w");
    starts = malloc(sizeof(size_t) * (n / 3 + 2));
    ends = malloc(sizeof(size_t) * (n / 3 + 2));
    resets = calloc(n / 3 + 2, 1);
    if (job_list) {
        nau = read_jobs(job_list, n, starts, ends, resets, n / 3 + 2);
        if (nau == (size_t)-1) {
            fprintf(stderr, "nelmodel: cannot read the job list %s\n", job_list);
            return 2;
        }
    } else {
        nau = au_split(buf, n, starts, n / 3 + 2);
        for (k = 0; k < nau; k++)
            ends[k] = k + 1 < nau ? starts[k + 1] : n;
    }
    for (k = 0; k < nau; k++) {
        size_t s = starts[k], e = ends[k];
        job_t job;
        size_t q;

        /* Start from an empty parameter-set store, as after a reset */
        if (resets[k]) {
            int max_w = d->max_w, max_h = d->max_h;
            FILE *t = d->trace, *h = d->htrace;
            dec_free(d);
            d = dec_new();
            d->max_w = max_w;
            d->max_h = max_h;
            d->trace = t;
            d->htrace = h;
        }
        if (d->trace)
            fprintf(d->trace, "# job %zu\n", k);
        dec_job(d, buf + s, e - s, base + s, &job);
        if (rf) {
            fprintf(rf, "# job %zu\n", k);
            for (q = 0; q < job.hdr.n; q++)
                fprintf(rf, "%016llx\n", (unsigned long long)job.hdr.w[q]);
            fprintf(rf, "# ctu\n");
            for (q = 0; q < job.ctu.n; q++)
                fprintf(rf, "%016llx\n", (unsigned long long)job.ctu.w[q]);
        }
        /* Word offset of each CTU-section record and the picture's bin count when it was written */
        if (bf) {
            fprintf(bf, "# job %zu\n", k);
            for (q = 0; q < job.ctu.n; q += 1 + ((job.ctu.w[q] >> 8) & 0xFFF))
                fprintf(bf, "%zu %llu\n", q, (unsigned long long)job.ctu_bins.w[q]);
        }
        if (summary)
            printf("job %zu error 0x%02x err_ctu 0x%08x bins %llu rec_bytes %zu slices %d ctus %d "
                   "dispatched %d offset %zu length %zu rice_max %d stat_coeff_max %d "
                   "rice_starts_above4 %llu aligned_groups %llu\n",
                   k, job.error, job.err_ctu, (unsigned long long)job.bins,
                   (job.hdr.n + job.ctu.n) * 8, job.slices, job.ctus, job.dispatched, s, e - s,
                   job.rice_max, job.stat_max, (unsigned long long)job.rice_high_starts,
                   (unsigned long long)job.aligned_groups);
        if (job.error)
            fails++;
        job_free(&job);
    }
    if (rf)
        fclose(rf);
    if (bf)
        fclose(bf);
    if (d->trace)
        fclose(d->trace);
    if (d->htrace)
        fclose(d->htrace);
    dec_free(d);
    free(starts);
    free(ends);
    free(resets);
    free(buf);
    return fails ? 1 : 0;
}

static int cmd_encode(int argc, char **argv)
{
    encp_t p;
    const char *out = NULL;
    int i;
    bytes_t b = {0};
    FILE *f;
    encp_defaults(&p);
    for (i = 0; i < argc; i++) {
        const char *a = argv[i];
        const char *v = i + 1 < argc ? argv[i + 1] : "0";
        if (!strcmp(a, "-o") && i + 1 < argc)
            out = argv[++i];
        else if (!strcmp(a, "--seed"))
            p.seed = strtoull(v, NULL, 0), i++;
        else if (!strcmp(a, "--width"))
            p.width = atoi(v), i++;
        else if (!strcmp(a, "--height"))
            p.height = atoi(v), i++;
        else if (!strcmp(a, "--ctb"))
            p.log2_ctb = atoi(v) == 16 ? 4 : atoi(v) == 32 ? 5 : 6, i++;
        else if (!strcmp(a, "--min-cb"))
            p.log2_min_cb = atoi(v), i++;
        else if (!strcmp(a, "--min-tb"))
            p.log2_min_tb = atoi(v), i++;
        else if (!strcmp(a, "--max-tb"))
            p.log2_max_tb = atoi(v), i++;
        else if (!strcmp(a, "--depth-intra"))
            p.max_th_intra = atoi(v), i++;
        else if (!strcmp(a, "--depth-inter"))
            p.max_th_inter = atoi(v), i++;
        else if (!strcmp(a, "--tiles") && i + 2 < argc)
            p.tile_cols = atoi(argv[i + 1]), p.tile_rows = atoi(argv[i + 2]), i += 2;
        else if (!strcmp(a, "--nonuniform"))
            p.uniform = 0;
        else if (!strcmp(a, "--wpp"))
            p.wpp = 1;
        else if (!strcmp(a, "--slices"))
            p.slices = atoi(v), i++;
        else if (!strcmp(a, "--dep-slices"))
            p.dep_slices = 1;
        else if (!strcmp(a, "--segment-ctus"))
            p.segment_ctus = atoi(v), i++;
        else if (!strcmp(a, "--pcm"))
            p.pcm = 1;
        else if (!strcmp(a, "--tskip"))
            p.tskip = 1;
        else if (!strcmp(a, "--scaling"))
            p.scaling = 1;
        else if (!strcmp(a, "--bypass"))
            p.tq_bypass = 1;
        else if (!strcmp(a, "--no-sdh"))
            p.sdh = 0;
        else if (!strcmp(a, "--qp-delta"))
            p.cu_qp_delta = 1;
        else if (!strcmp(a, "--density"))
            p.density = atoi(v), i++;
        else if (!strcmp(a, "--qp"))
            p.qp = atoi(v), i++;
        else if (!strcmp(a, "--bitdepth"))
            p.bitdepth = atoi(v), i++;
        else if (!strcmp(a, "--frames"))
            p.frames = atoi(v), i++;
        else if (!strcmp(a, "--no-sao"))
            p.sao = 0;
        else if (!strcmp(a, "--escapes"))
            p.escapes = 1;
        else if (!strcmp(a, "--zero-words"))
            p.zero_words = 1;
        else if (!strcmp(a, "--inter"))
            p.inter = 1;
        else if (!strcmp(a, "--amp"))
            p.amp = 1;
        else if (!strcmp(a, "--epb-start"))
            p.epb_start = 1;
        else if (!strcmp(a, "--pcm-sizes") && i + 2 < argc)
            p.pcm_min = atoi(argv[i + 1]), p.pcm_max = atoi(argv[i + 2]), i += 2;
        else if (!strcmp(a, "--pcm-bits") && i + 2 < argc)
            p.pcm_bits_luma = atoi(argv[i + 1]), p.pcm_bits_chroma = atoi(argv[i + 2]), i += 2;
        else if (!strcmp(a, "--tile-groups"))
            p.tile_groups = atoi(v), i++;
        else if (!strcmp(a, "--segments") && i + 1 < argc) {
            char *list = argv[++i], *item = strtok(list, ",");
            while (item && p.seg_count < 64) {
                p.seg_start[p.seg_count] = atoi(item);
                p.seg_dep[p.seg_count++] = strchr(item, 'd') != NULL;
                item = strtok(NULL, ",");
            }
        } else if (!strcmp(a, "--end-clear"))
            p.end_clear = atoi(v) + 1, i++;
        else if (!strcmp(a, "--escape-levels") && i + 2 < argc)
            p.escape_lo = atoi(argv[i + 1]), p.escape_hi = atoi(argv[i + 2]), i += 2;
        else if (!strcmp(a, "--wrap-level"))
            p.wrap_level = atoi(v) + 1, i++;
        else if (!strcmp(a, "--end-early") && i + 2 < argc)
            p.end_early = atoi(argv[i + 1]) + 1, p.end_early_sub = atoi(argv[i + 2]), i += 2;
        else if (!strcmp(a, "--random"))
            p.width = -1;
        else if (!strcmp(a, "--random-format"))
            p.width = -1, p.random_format = 1;
        else if (!strcmp(a, "--chroma"))
            p.chroma = atoi(v), i++;
        else if (!strcmp(a, "--bitdepth-chroma"))
            p.bitdepth_c = atoi(v), i++;
        else if (!strcmp(a, "--range-ext"))
            p.range_ext = 1;
        else if (!strcmp(a, "--range-tool"))
            p.range_tool = atoi(v), i++;
        else if (!strcmp(a, "--ts-rotation"))
            p.ts_rotation = 1;
        else if (!strcmp(a, "--ts-context"))
            p.ts_context = 1;
        else if (!strcmp(a, "--implicit-rdpcm"))
            p.implicit_rdpcm = 1;
        else if (!strcmp(a, "--explicit-rdpcm"))
            p.explicit_rdpcm = 1;
        else if (!strcmp(a, "--intra-smoothing-off"))
            p.intra_smoothing_off = 1;
        else if (!strcmp(a, "--ts-max-log2"))
            p.ts_max_log2 = atoi(v), i++;
        else if (!strcmp(a, "--random-ts-tools"))
            p.random_ts_tools = 1;
        else if (!strcmp(a, "--persistent-rice"))
            p.persistent_rice = 1;
        else if (!strcmp(a, "--random-rice"))
            p.random_rice = 1;
        else if (!strcmp(a, "--rice-twin"))
            p.rice_twin = 1;
        else if (!strcmp(a, "--bypass-align"))
            p.bypass_align = 1;
        else if (!strcmp(a, "--random-align"))
            p.random_align = 1;
        else if (!strcmp(a, "--align-twin"))
            p.align_twin = 1;
        else if (!strcmp(a, "--align-offset"))
            p.align_offset = atoi(v) + 1, i++;
        else if (!strcmp(a, "--large-levels"))
            p.large_levels = atoi(v), i++;
        else if (!strcmp(a, "--separate-planes"))
            p.separate_planes = 1;
        else if (!strcmp(a, "--no-residual"))
            p.no_residual = 1;
        else if (!strcmp(a, "--qp-delta-value"))
            p.qp_delta_over = atoi(v), i++;
        else if (!strcmp(a, "--trace-out") && i + 1 < argc)
            enc_trace = fopen(argv[++i], "w");
        else {
            usage();
            return 2;
        }
    }
    if (!out) {
        usage();
        return 2;
    }
    if (enc_stream(&p, &b)) {
        fprintf(stderr, "nelmodel: encoder parameters rejected\n");
        return 2;
    }
    if (enc_trace)
        fclose(enc_trace);
    if (p.wrap_level)
        printf("nelmodel: %d damaged remaining-level codes planted\n", wrap_planted_count);
    if (p.align_offset)
        printf("nelmodel: %d aligned groups planted with ivlOffset of 256 or more, first at CTU %d\n",
               align_planted_count, align_planted_ctu);
    f = fopen(out, "wb");
    if (!f)
        return 2;
    fwrite(b.b, 1, b.n, f);
    fclose(f);
    free(b.b);
    return 0;
}

int main(int argc, char **argv)
{
    if (argc < 2) {
        usage();
        return 2;
    }
    if (!strcmp(argv[1], "decode"))
        return cmd_decode(argc - 2, argv + 2);
    if (!strcmp(argv[1], "encode"))
        return cmd_encode(argc - 2, argv + 2);
    usage();
    return 2;
}
