#!/usr/bin/env python3
# Transform-skip rules planted wrong in copies of the reference model, for ffmpeg to find
#
# Usage: model_mutants.py MODEL_DIR OUT_DIR [JOBS]
# Each mutant is a copy of the model source with one rule of the transform-skip
# tools changed in the shared walker, so its encoder and decoder agree with
# each other and only ffmpeg can tell. Every mutant encodes the transform-skip
# streams of test_model.sh, and it is killed when ffmpeg reports a message for
# at least one of them. The run fails when a mutant survives or fails to build.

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
    binary, problem = build(model_dir, folder, name, path, old, new)
    if binary is None:
        return name, None, 0, problem
    flagged, total, first = 0, 0, ""
    for stream, args in settings():
        total += 1
        out = os.path.join(folder, name, stream + ".bin")
        if subprocess.run([binary, "encode"] + args + ["-o", out], capture_output=True).returncode:
            continue
        message = subprocess.run(["ffmpeg", "-v", "error", "-err_detect", "explode", "-i", out, "-f", "null", "-"],
                                 capture_output=True, text=True).stderr.strip()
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
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for name, flagged, total, note in pool.map(lambda m: run(model_dir, folder, m), MUTANTS):
            if flagged is None:
                print("FAIL %s: not built (%s)" % (name, note))
            elif flagged:
                killed += 1
                print("killed   %s: ffmpeg flags %d of %d streams (%s)" % (name, flagged, total, note))
            else:
                print("FAIL %s survived: ffmpeg flags none of %d streams" % (name, total))
            sys.stdout.flush()
    print("model_mutants: %d of %d mutants killed" % (killed, len(MUTANTS)))
    print("%d passed, %d failed" % (killed, len(MUTANTS) - killed))
    return 0 if killed == len(MUTANTS) else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
