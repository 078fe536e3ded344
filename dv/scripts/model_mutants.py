#!/usr/bin/env python3
# Transform-skip and Rice rules planted wrong in copies of the reference model, for ffmpeg to find
#
# Usage: model_mutants.py MODEL_DIR OUT_DIR [JOBS]
# Each mutant is a copy of the model source with one rule of the transform-skip
# tools or of persistent Rice adaptation changed in the shared walker, so its
# encoder and decoder agree with each other and only ffmpeg can tell. A
# transform-skip mutant encodes the transform-skip streams of test_model.sh,
# and it is killed when ffmpeg reports a message for at least one of them. A
# Rice mutant encodes the large-level persistent Rice streams of test_model.sh,
# and it is also killed when ffmpeg decodes a stream to other pictures than
# the stream's twin with the flag written as 0 (--rice-twin), whose levels the
# mutant codes with the rules of version 1. The run fails when a mutant
# survives or fails to build.

import os
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

# name, file, text of the model, text of the mutant
MUTANTS = [
    ("implicit_keeps_hiding", "nm_slice.c",
     "hide_off = P->tq_bypass || (implicit_on && ts) || rdpcm;",
     "hide_off = P->tq_bypass || rdpcm;"),
    ("explicit_keeps_hiding", "nm_slice.c",
     "hide_off = P->tq_bypass || (implicit_on && ts) || rdpcm;",
     "hide_off = P->tq_bypass || (implicit_on && ts);"),
    ("implicit_mode_10_only", "nm_slice.c",
     "(intra_mode == 10 || intra_mode == 26);",
     "(intra_mode == 10);"),
    ("ts_context_not_bypass", "nm_slice.c",
     "one_sig_ctx = ts_ctx && (ts || P->tq_bypass);",
     "one_sig_ctx = ts_ctx && ts;"),
    ("ts_context_chroma_as_luma", "nm_slice.c",
     "sig[k] = bin_reg(P, CTX_SIG_TS + (cidx ? 1 : 0), abs_gen[k] != 0);",
     "sig[k] = bin_reg(P, CTX_SIG_TS, abs_gen[k] != 0);"),
    ("ts_size_8x8", "nm_slice.c",
     "log2 <= 2 + p->log2_max_ts_minus2;",
     "log2 <= 2 + (p->log2_max_ts_minus2 > 0);"),
    ("explicit_context_shared", "nm_slice.c",
     "rdpcm = bin_reg(P, CTX_RDPCM + (cidx ? 1 : 0), PCT(P, 50));",
     "rdpcm = bin_reg(P, CTX_RDPCM, PCT(P, 50));"),
    ("explicit_not_bypass", "nm_slice.c",
     "if (explicit_on && (ts || P->tq_bypass)) {",
     "if (explicit_on && ts) {"),
    ("explicit_dir_always", "nm_slice.c",
     "        if (rdpcm)\n            rdpcm_dir = bin_reg(P, CTX_RDPCM_DIR",
     "        if (1)\n            rdpcm_dir = bin_reg(P, CTX_RDPCM_DIR"),
    ("explicit_in_intra", "nm_slice.c",
     "int explicit_on = range[RANGE_EXPLICIT_RDPCM] && intra_mode < 0;",
     "int explicit_on = range[RANGE_EXPLICIT_RDPCM];"),
    ("ts_context_init_intra", "nm_tables.c",
     "/* sig_coeff_flag, transform-skip context */ 141, 111,",
     "/* sig_coeff_flag, transform-skip context */ 111, 141,"),
]

# Rules of persistent Rice adaptation, checked on the Rice streams
RICE_MUTANTS = [
    ("rice_not_cleared_at_init", "nm_slice.c",
     "    memset(c->stat, 0, sizeof c->stat);\n",
     ""),
    ("rice_not_loaded_at_wpp", "nm_slice.c",
     "        memcpy(c->stat, c->wpp_stat, sizeof c->stat);\n",
     ""),
    ("rice_raise_above_threshold", "nm_slice.c",
     "if (rem >= (3ll << (*stat / 4)))",
     "if (rem > (3ll << (*stat / 4)))"),
    ("rice_lower_at_half", "nm_slice.c",
     "else if (2 * rem < (1ll << (*stat / 4)) && *stat > 0)",
     "else if (2 * rem <= (1ll << (*stat / 4)) && *stat > 0)"),
    ("rice_update_every_code", "nm_slice.c",
     "                first_code = 0;\n",
     ""),
    ("rice_capped_at_4", "nm_slice.c",
     "rice = persist ? rice + 1 : MINI(rice + 1, 4);",
     "rice = MINI(rice + 1, 4);"),
    ("rice_bypass_not_counted", "nm_slice.c",
     "sb_type = 2 * (cidx == 0) + (ts || P->tq_bypass);",
     "sb_type = 2 * (cidx == 0) + ts;"),
    ("rice_chroma_as_luma", "nm_slice.c",
     "sb_type = 2 * (cidx == 0) + (ts || P->tq_bypass);",
     "sb_type = 2 + (ts || P->tq_bypass);"),
    ("rice_start_at_zero", "nm_slice.c",
     "int rice = persist ? P->cab.stat[sb_type] / 4 : 0;",
     "int rice = 0;"),
]

SOURCES = ["nm_tables.c", "nm_hdr.c", "nm_slice.c", "nm_dec.c", "nm_enc.c", "nm_main.c"]


def settings():
    """The transform-skip stream settings of test_model.sh"""
    tools = {
        "context": "--tskip --bypass --ts-context",
        "implicit": "--tskip --bypass --implicit-rdpcm",
        "explicit": "--tskip --bypass --explicit-rdpcm",
        "max": "--ts-max-log2 %d",
        "all": "--ts-rotation --ts-context --implicit-rdpcm --explicit-rdpcm --intra-smoothing-off "
               "--ts-max-log2 %d --bypass",
    }
    for chroma in (1, 2, 3):
        for depth in (8, 10, 12):
            for kind in ("intra", "inter"):
                extra = "--qp-delta --density 50" + (" --inter --frames 3" if kind == "inter" else "")
                for tool, text in tools.items():
                    text = text % (depth // 2 - 1) if "%d" in text else text
                    name = "%s_c%d_b%d_%s" % (tool, chroma, depth, kind)
                    yield name, ("--seed %d --chroma %d --bitdepth %d %s %s"
                                 % (chroma * 100 + depth, chroma, depth, extra, text)).split()


def rice_settings():
    """The large-level persistent Rice stream settings of test_model.sh"""
    for chroma in (1, 2, 3):
        for depth in (8, 12):
            for kind in ("intra", "inter"):
                extra = "--qp-delta --density 50" + (" --inter --frames 3" if kind == "inter" else "")
                yield ("ts_c%d_b%d_%s" % (chroma, depth, kind),
                       ("--seed %d --chroma %d --bitdepth %d --persistent-rice --large-levels 90 "
                        "--tskip --bypass --ts-context --implicit-rdpcm --explicit-rdpcm "
                        "--ts-max-log2 %d --wpp --slices 4 --dep-slices %s"
                        % (chroma * 100 + depth + 1, chroma, depth, depth // 2 - 1, extra)).split())
        yield ("tiles_c%d" % chroma,
               ("--seed %d --chroma %d --persistent-rice --large-levels 50 --tiles 3 2 --slices 4 "
                "--dep-slices --tskip --bypass --width 416 --height 256" % (chroma + 40, chroma)).split())
        yield ("rows_c%d" % chroma,
               ("--seed %d --chroma %d --bitdepth 10 --persistent-rice --large-levels 60 --tskip "
                "--bypass --wpp --dep-slices --segment-ctus 5 --width 320 --height 192 --inter "
                "--frames 2" % (chroma + 50, chroma)).split())


def pictures(path):
    """ffmpeg's MD5 of the decoded pictures"""
    return subprocess.run(["ffmpeg", "-v", "error", "-i", path, "-f", "md5", "-"],
                          capture_output=True, text=True).stdout.strip()


def build(model_dir, folder, name, path, old, new):
    source = os.path.join(folder, name)
    shutil.rmtree(source, ignore_errors=True)
    shutil.copytree(model_dir, source)
    text = open(os.path.join(source, path)).read()
    if text.count(old) != 1:
        return None, "mutation text found %d times" % text.count(old)
    open(os.path.join(source, path), "w").write(text.replace(old, new))
    binary = os.path.join(source, "nelmodel")
    result = subprocess.run([os.environ.get("MODEL_CC", "gcc"), "-std=c99", "-O2", "-D_POSIX_C_SOURCE=200809L",
                             "-o", binary] + [os.path.join(source, s) for s in SOURCES],
                            capture_output=True, text=True)
    return (binary, "") if result.returncode == 0 else (None, result.stderr[-300:])


def run(model_dir, folder, mutant):
    name, path, old, new = mutant
    rice = mutant in RICE_MUTANTS
    binary, problem = build(model_dir, folder, name, path, old, new)
    if binary is None:
        return name, None, 0, problem
    flagged, total, first = 0, 0, ""
    for stream, args in (rice_settings() if rice else settings()):
        total += 1
        out = os.path.join(folder, name, stream + ".bin")
        if subprocess.run([binary, "encode"] + args + ["-o", out], capture_output=True).returncode:
            continue
        message = subprocess.run(["ffmpeg", "-v", "error", "-err_detect", "explode", "-i", out, "-f", "null", "-"],
                                 capture_output=True, text=True).stderr.strip()
        if not message and rice:
            twin = os.path.join(folder, name, stream + ".twin.bin")
            if subprocess.run([binary, "encode"] + args + ["--rice-twin", "-o", twin],
                              capture_output=True).returncode:
                continue
            if pictures(out) != pictures(twin):
                message = "pictures differ from the twin"
        if message:
            flagged += 1
            first = first or "%s: %s" % (stream, message.splitlines()[0])
    return name, flagged, total, first


def main(args):
    if len(args) < 2:
        print("usage: model_mutants.py MODEL_DIR OUT_DIR [JOBS]")
        return 2
    model_dir, folder = args[0], args[1]
    jobs = int(args[2]) if len(args) > 2 else 2
    os.makedirs(folder, exist_ok=True)
    killed = 0
    mutants = MUTANTS + RICE_MUTANTS
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for name, flagged, total, note in pool.map(lambda m: run(model_dir, folder, m), mutants):
            if flagged is None:
                print("FAIL %s: not built (%s)" % (name, note))
            elif flagged:
                killed += 1
                print("killed   %s: ffmpeg flags %d of %d streams (%s)" % (name, flagged, total, note))
            else:
                print("FAIL %s survived: ffmpeg flags none of %d streams" % (name, total))
            sys.stdout.flush()
    print("model_mutants: %d of %d mutants killed" % (killed, len(mutants)))
    print("%d passed, %d failed" % (killed, len(mutants) - killed))
    return 0 if killed == len(mutants) else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
