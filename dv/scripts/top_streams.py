#!/usr/bin/env python3
"""Top-level test streams: natural, GOP, damaged, header error, rewrite, ring, aggregate, entry-point,
record overflow, short access unit, dispatch, 4:2:2 and 4:4:4, transform-skip tool, persistent Rice, bypass alignment and saved context sets."""
import argparse
import os
import random
import re
import subprocess
import sys

import align_records

SOURCES = ("testsrc2", "mandelbrot", "noise")
STREAM_BASE = 0x10_0000_0000
STREAM_STRIDE = 0x1000_0000

# Intra-only natural configurations: name, size, x265 parameters
NATURAL = (
    ("64x64", "64x64", "ctu=64"),
    ("208x120_s3", "208x120", "ctu=16:slices=3"),
)
PERF = NATURAL + (("416x240_s4", "416x240", "ctu=32:slices=4"),)
NATURAL_WPP = (
    ("208x120_wpp", "208x120", "ctu=32:wpp=1"),
    ("208x120_wpp_s2", "208x120", "ctu=16:wpp=1:slices=2"),
)

# Natural configurations with libx265's default GOP, so with P and B pictures. libx265 codes
# several slices only with wavefronts, so the single-slice stream is the one without them.
GOP = (
    ("208x120_s3", "208x120", "ctu=16:slices=3"),
    ("208x120_nowpp", "208x120", "ctu=32:wpp=0"),
)
GOP_MAIN10 = (("208x120_wpp_s2", "208x120", "ctu=32:wpp=1:slices=2"),)

# Default-GOP streams of one CTB size each, one slice per picture, measured by make perf
GOP_CTB = {
    "natural_gop16": (("208x120_ctb16", "208x120", "ctu=16"),),
    "natural_gop32": (("208x120_ctb32", "208x120", "ctu=32"),),
}

# 4:2:2 and 4:4:4 natural configurations, one set per chroma format and QP. Each bit depth takes
# both configurations, and the source rotates over them, so every source meets every bit depth
# across the four sets.
REXT_BITDEPTHS = (8, 10, 12)
REXT_INTRA = (
    ("208x120_s3", "208x120", "ctu=16:slices=3"),
    ("208x120_wpp", "208x120", "ctu=32:wpp=1"),
)
REXT_GOP = (
    ("208x120_wpp_s2", "208x120", "ctu=32:wpp=1:slices=2"),
    ("208x120_nowpp", "208x120", "ctu=16:wpp=0"),
)
REXT_NAMES = {1: "420", 2: "422", 3: "444"}

# Small multi-slice intra pictures for the start-up figures: source, configuration, QP
STARTUP = (
    ("testsrc2", ("208x120_s3", "208x120", "ctu=16:slices=3"), 22),
    ("mandelbrot", ("208x120_s3", "208x120", "ctu=16:slices=3"), 37),
    ("testsrc2", ("208x120_wpp_s2", "208x120", "ctu=16:wpp=1:slices=2"), 37),
    ("mandelbrot", ("416x240_s4", "416x240", "ctu=32:slices=4"), 37),
)

VCL_TYPES = set(range(0, 10)) | set(range(16, 22))
AU_START_TYPES = set(range(32, 36)) | {39} | set(range(41, 45)) | set(range(48, 56))
ERRORS_OK = {0}


def log(message):
    print("top_streams: " + message, flush=True)


def source_filter(source, size):
    if source == "testsrc2":
        return "testsrc2=size=%s:rate=25" % size
    if source == "mandelbrot":
        return "mandelbrot=size=%s:rate=25" % size
    return "color=c=gray:size=%s:rate=25,noise=alls=60:allf=t+u" % size


def pixel_format(chroma, bitdepth):
    name = "yuv%sp" % REXT_NAMES[chroma]
    return name if bitdepth == 8 else "%s%dle" % (name, bitdepth)


def encode(path, source, size, frames, params, bitdepth=8, chroma=1):
    if os.path.exists(path):
        return
    command = [
        "ffmpeg", "-v", "error", "-y", "-f", "lavfi", "-i", source_filter(source, size),
        "-frames:v", str(frames), "-pix_fmt", pixel_format(chroma, bitdepth),
        "-c:v", "libx265",
        "-x265-params", "log-level=error:" + params, "-f", "hevc", path + ".tmp",
    ]
    subprocess.run(command, check=True)
    os.replace(path + ".tmp", path)
    log("encoded %s" % os.path.basename(path))


def nal_units(data):
    """Return (start of leading zeros, start code position, payload start, type) per NAL unit."""
    units = []
    i = 0
    n = len(data)
    while i + 3 <= n:
        if data[i] == 0 and data[i + 1] == 0 and data[i + 2] == 1:
            zero = i
            while zero > 0 and data[zero - 1] == 0 and (not units or zero > units[-1][2]):
                zero -= 1
            if i + 4 < n:
                units.append((zero, i, i + 3, (data[i + 3] >> 1) & 0x3F))
            i += 3
        else:
            i += 1
    bounded = []
    for k, (zero, code, payload, kind) in enumerate(units):
        end = units[k + 1][0] if k + 1 < len(units) else n
        bounded.append({"zero": zero, "payload": payload, "end": end, "type": kind})
    return bounded


def split_access_units(data):
    """Split a byte stream into access units after H.265 7.4.2.4.4."""
    units = nal_units(data)
    starts = []
    seen_vcl = False
    for unit in units:
        kind = unit["type"]
        first_slice = (data[unit["payload"] + 2] >> 7) & 1 if unit["payload"] + 2 < len(data) else 0
        vcl = kind in VCL_TYPES
        begins = not starts
        if seen_vcl and ((vcl and first_slice) or kind in AU_START_TYPES):
            begins = True
        if begins:
            starts.append(0 if not starts else unit["zero"])
            seen_vcl = False
        if vcl:
            seen_vcl = True
    ends = starts[1:] + [len(data)]
    return [data[s:e] for s, e in zip(starts, ends)]


def run_model(model, path, base, max_width=None, job_sizes=None, trace=False):
    """Decode a stream with the model and return its per-job summary."""
    records = path + ".records"
    summary = path + ".summary"
    record_bins = path + ".record_bins"
    limit = ["--max-width", str(max_width)] if max_width else []
    if trace:
        limit += ["--trace", path + ".trace"]

    # Give the model the jobs as queued when they do not follow the access unit split
    if job_sizes:
        with open(path + ".jobs", "w") as handle:
            offset = 0
            for size in job_sizes:
                handle.write("%d %d\n" % (offset, size))
                offset += size
        limit += ["--jobs", path + ".jobs"]
    result = subprocess.run(
        [model, "decode", path, "--records", records, "--record-bins", record_bins, "--summary",
         "--bs-base", hex(base)] + limit,
        stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True,
    )
    if result.returncode not in (0, 1) or not result.stdout:
        raise SystemExit("top_streams: model failed on %s: %s" % (path, result.stderr.strip()))
    with open(summary, "w") as handle:
        handle.write(result.stdout)
    jobs = []
    for line in result.stdout.splitlines():
        fields = line.split()
        if fields and fields[0] == "job":
            jobs.append({"error": int(fields[3], 16), "err_ctu": int(fields[5], 16),
                         "bins": int(fields[7]), "rec_bytes": int(fields[9]),
                         "fields": dict(zip(fields[2::2], fields[3::2]))})
    return records, summary, record_bins, jobs


class Manifest:
    """Collects stream blocks and writes the manifest that the testbench reads."""

    def __init__(self, model, max_width=None):
        self.model = model
        self.max_width = max_width
        self.blocks = []

    def add(self, path, units, names, expect_errors=None, explicit=False, trace=False):
        data = b"".join(units)
        with open(path, "wb") as handle:
            handle.write(data)
        base = STREAM_BASE + STREAM_STRIDE * len(self.blocks)
        sizes = [len(unit) for unit in units] if explicit else None
        records, summary, record_bins, jobs = run_model(self.model, path, base, self.max_width, sizes,
                                                        trace)
        if len(jobs) != len(units):
            raise SystemExit("top_streams: %s splits into %d jobs, model %d"
                             % (path, len(units), len(jobs)))
        lines = ["stream %s %x" % (os.path.abspath(path), base), "records %s" % os.path.abspath(records),
                 "summary %s" % os.path.abspath(summary),
                 "record_bins %s" % os.path.abspath(record_bins)]
        offset = 0
        for index, unit in enumerate(units):
            job = jobs[index]
            wanted = expect_errors[index] if expect_errors else ERRORS_OK
            if wanted is not None and job["error"] not in wanted:
                raise SystemExit("top_streams: %s job %d has model error %02x, wanted %s"
                                 % (path, index, job["error"], sorted(wanted)))
            size = (job["rec_bytes"] * 5 // 4 + 4096 + 63) & ~63
            lines.append("job %d %d %d %s" % (offset, len(unit), size, names[index]))
            offset += len(unit)

        # Name the jobs in which the bin trace ends a segment inside an aligned group, and hold the
        # aligned groups of the trace to the summary in every job without an error
        if trace:
            traced = align_records.trace_groups(path + ".trace")
            if len(traced) != len(jobs):
                raise SystemExit("top_streams: %s has %d jobs in its trace, %d in its summary"
                                 % (path, len(traced), len(jobs)))
            for index, (job, found) in enumerate(zip(jobs, traced)):
                job["trace_groups"] = found["groups"]
                job["group_aborts"] = found["aborts"]
                job["segment_groups"] = found["segments"]
                if found["aborts"]:
                    lines.append("group_abort %d" % index)
                if job["error"] == 0 and int(job["fields"].get(ALIGNED_GROUPS, -1)) != found["groups"]:
                    raise SystemExit("top_streams: %s job %d has %d aligned groups in its trace, "
                                     "%s in its summary" % (path, index, found["groups"],
                                                            job["fields"].get(ALIGNED_GROUPS)))
        self.blocks.append(lines)
        return jobs

    def write(self, path):
        with open(path, "w") as handle:
            for block in self.blocks:
                handle.write("\n".join(block) + "\n")
        log("wrote %s with %d streams" % (path, len(self.blocks)))


def natural_units(out, source, size, params, qp, frames, gop=False, bitdepth=8, chroma=1):
    name = "%s_%s_q%d_f%d" % (source, size[0], qp, frames)
    if gop:
        name += "_gop"
    if chroma != 1:
        name += "_%s_b%d" % (REXT_NAMES[chroma], bitdepth)
    elif bitdepth == 10:
        name += "_main10"
    path = os.path.join(out, name + ".hevc")
    # Leave keyint at its default for a GOP stream, so libx265 codes P and B pictures
    gop_params = "" if gop else "keyint=1:"
    encode(path, source, size[1], frames, "%sqp=%d:%s" % (gop_params, qp, params), bitdepth, chroma)
    with open(path, "rb") as handle:
        return name, split_access_units(handle.read())


def make_natural(args, configurations, gop=False, bitdepths=None):
    manifest = Manifest(args.model)
    for qp in args.qp:
        for source in SOURCES:
            for config in configurations:
                for bitdepth in bitdepths or [args.bitdepth]:
                    name, units = natural_units(args.out, source, config, config[2], qp, args.frames, gop,
                                                bitdepth, args.chroma)
                    manifest.add(os.path.join(args.out, name + ".bin"), units,
                                 ["%s_au%d" % (name, k) for k in range(len(units))])
    manifest.write(args.manifest)


def check_format(path, chroma, bitdepth):
    """Refuse a stream whose SPS does not carry the format it was made for."""
    result = subprocess.run(["ffprobe", "-v", "error", "-select_streams", "v:0", "-show_entries",
                             "stream=pix_fmt,profile", "-of", "csv=p=0", path],
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    wanted = pixel_format(chroma, bitdepth)
    if result.returncode != 0 or wanted not in result.stdout:
        raise SystemExit("top_streams: %s is not %s: %s" % (path, wanted, result.stdout.strip()[:200]))


def make_rext(args, configurations, gop=False):
    """One chroma format at every bit depth, each bit depth in every configuration."""
    manifest = Manifest(args.model)
    count = 0
    for qp in args.qp:
        for bitdepth in args.bitdepths:
            for config in configurations:
                source = SOURCES[count % len(SOURCES)]
                count += 1
                name, units = natural_units(args.out, source, config, config[2], qp, args.frames, gop,
                                            bitdepth, args.chroma)
                check_format(os.path.join(args.out, name + ".hevc"), args.chroma, bitdepth)
                manifest.add(os.path.join(args.out, name + ".bin"), units,
                             ["%s_au%d" % (name, k) for k in range(len(units))])
    manifest.write(args.manifest)


def slices_of(unit):
    return [u for u in nal_units(unit) if u["type"] in VCL_TYPES]


def without(unit, victim):
    return unit[:victim["zero"]] + unit[victim["end"]:]


def creates_start_code(data, position):
    low = max(0, position - 3)
    window = data[low:position + 4]
    return any(window[k] == 0 and window[k + 1] == 0 and window[k + 2] <= 3
               for k in range(len(window) - 2))


def flip_in(unit, lo, hi, generator, count):
    """Flip bits between lo and hi without making a start code or an emulation pattern."""
    data = bytearray(unit)
    flipped = 0
    for _ in range(1000):
        if flipped == count:
            break
        position = generator.randrange(lo, hi)
        trial = bytearray(data)
        trial[position] ^= 1 << generator.randrange(8)
        if creates_start_code(trial, position) or creates_start_code(data, position):
            continue
        data = trial
        flipped += 1
    return bytes(data)


def damage_kinds(good, generator):
    """Yield (name, damaged access unit, wanted errors) for each damage kind."""
    slices = slices_of(good)
    last = slices[-1]
    yield "missing_pps", without(good, [u for u in nal_units(good) if u["type"] == 34][0]), {0x13}
    yield "truncated", good[:last["payload"] + (last["end"] - last["payload"]) * 3 // 5], None
    yield "truncated_header", good[:slices[0]["payload"] + 3], None
    middle = slices[1]
    yield "flipped", flip_in(good, middle["payload"] + 24, middle["end"] - 4, generator, 3), None
    yield "dropped_slice", without(good, middle), {0x0A}
    swapped = (good[:middle["zero"]] + good[slices[2]["zero"]:slices[2]["end"]]
               + good[middle["zero"]:middle["end"]] + good[slices[2]["end"]:])
    yield "backward_address", swapped, None
    yield "last_ctu", flip_in(good, last["end"] - 6, last["end"] - 1, generator, 2), None


def make_damaged(args):
    generator = random.Random(args.seed)
    manifest = Manifest(args.model)
    for source in SOURCES:
        name, units = natural_units(args.out, source, NATURAL[1], NATURAL[1][2], 22, 6)
        sequence = []
        names = []
        wanted = []
        kinds = list(damage_kinds(units[1], generator))
        # Parameter-set slots are only empty after reset, so only the first stream has the missing PPS
        for index, (kind, damaged, errors) in enumerate(kinds):
            if kind == "missing_pps" and source != SOURCES[0]:
                continue
            for attempt in range(20):
                probe_units = [damaged] if kind == "missing_pps" else [units[0], damaged]
                probe = os.path.join(args.out, "probe.bin")
                with open(probe, "wb") as handle:
                    handle.write(b"".join(probe_units))
                _, _, _, jobs = run_model(args.model, probe, STREAM_BASE)
                if len(jobs) == len(probe_units) and jobs[-1]["error"] != 0:
                    break
                damaged = list(damage_kinds(units[1], generator))[index][1]
            else:
                raise SystemExit("top_streams: %s damage had no effect" % kind)
            sequence.append(damaged)
            names.append("%s_%s" % (name, kind))
            wanted.append(errors if errors else set(range(1, 256)))
            follower = units[1 + (index % (len(units) - 1))]
            sequence.append(follower)
            names.append("%s_good%d" % (name, index))
            wanted.append(ERRORS_OK)
        manifest.add(os.path.join(args.out, "damaged_%s.bin" % source), sequence, names, wanted)
    manifest.write(args.manifest)


def pps_of(unit):
    pps = [u for u in nal_units(unit) if u["type"] == 34][0]
    return unit[pps["payload"]:pps["end"]]


def make_rewrite(args):
    manifest = Manifest(args.model)
    big = NATURAL[1]
    name_a, units_a = natural_units(args.out, "mandelbrot", big, big[2], 22, 4)
    other = ("208x120_ts", "208x120", "ctu=32:slices=2:signhide=0:tskip=1:cbqpoffs=3")
    name_b, units_b = natural_units(args.out, "testsrc2", other, other[2], 37, 4)
    if pps_of(units_a[0]) == pps_of(units_b[0]):
        raise SystemExit("top_streams: the two PPS are equal, no rewrite to test")
    sequence = []
    names = []
    for k in range(4):
        sequence += [units_a[k], units_b[k]]
        names += ["%s_au%d" % (name_a, k), "%s_au%d" % (name_b, k)]
    manifest.add(os.path.join(args.out, "rewrite.bin"), sequence, names)
    manifest.write(args.manifest)


def make_single(args, source, config, qp, frames, gop=False):
    manifest = Manifest(args.model)
    name, units = natural_units(args.out, source, config, config[2], qp, frames, gop, args.bitdepth,
                                args.chroma)
    manifest.add(os.path.join(args.out, name + ".bin"), units,
                 ["%s_au%d" % (name, k) for k in range(len(units))])
    manifest.write(args.manifest)


# Streams from the model's encoder that once exposed a fault: name and encoder options
ENCODER_CASES = (
    ("dbk_override13", "--seed 13 --width 112 --height 40 --ctb 32 --wpp --pcm --tskip --scaling "
     "--density 47 --qp 20 --bitdepth 10"),
    ("dbk_override15", "--seed 15 --width 112 --height 40 --ctb 32 --wpp --pcm --tskip --scaling "
     "--density 47 --qp 20 --bitdepth 10"),
)


def make_encoder_cases(args):
    manifest = Manifest(args.model)
    for name, options in ENCODER_CASES:
        path = os.path.join(args.out, name + ".hevc")
        subprocess.run([args.model, "encode"] + options.split() + ["-o", path], check=True)
        with open(path, "rb") as handle:
            units = split_access_units(handle.read())
        manifest.add(os.path.join(args.out, name + ".bin"), units,
                     ["%s_au%d" % (name, k) for k in range(len(units))])
    manifest.write(args.manifest)


# Encoder streams at each build's picture size limits: name, encoder options, expected error
LIMITS = {
    "limits_large": (8192, (
        ("w8192_ctb16", "--seed 21 --width 8192 --height 48 --ctb 16 --max-tb 4 --density 2", 0x00),
        ("w8208_ctb16", "--seed 22 --width 8208 --height 16 --ctb 16 --max-tb 4 --density 2", 0x15),
        ("h4336_ctb16", "--seed 23 --width 16 --height 4336 --ctb 16 --max-tb 4 --density 2", 0x15),
        ("tiles_wpp", "--seed 24 --width 128 --height 64 --ctb 32 --tiles 2 1 --wpp", 0x14),
    )),
    "limits_small": (4096, (
        ("w4096_ctb16", "--seed 25 --width 4096 --height 48 --ctb 16 --max-tb 4 --density 2", 0x00),
        ("w4112_ctb16", "--seed 26 --width 4112 --height 16 --ctb 16 --max-tb 4 --density 2", 0x15),
        ("h4336_ctb16", "--seed 23 --width 16 --height 4336 --ctb 16 --max-tb 4 --density 2", 0x15),
    )),
}


def make_limits(args):
    max_width, cases = LIMITS[args.set]
    manifest = Manifest(args.model, max_width)
    for name, options, error in cases:
        path = os.path.join(args.out, name + ".hevc")
        log("encoding %s: %s" % (name, options))
        subprocess.run([args.model, "encode"] + options.split() + ["-o", path], check=True)
        with open(path, "rb") as handle:
            units = split_access_units(handle.read())
        manifest.add(os.path.join(args.out, name + ".bin"), units,
                     ["%s_au%d" % (name, k) for k in range(len(units))], [{error}] * len(units))
    manifest.write(args.manifest)


# Encoder streams with many entry points: name, encoder options, expected errors. Tiles reach the
# 20 by 22 grid of Level 6.2 (H.265 Table A.8), wavefronts up to 270 CTB rows. The damaged streams
# clear the end flag of a segment (--end-clear SEG) or set it at the first CTU of a substream
# (--end-early SEG SUB); each has an undamaged twin from the same seed.
ENTRY_TILES = "--ctb 16 --max-tb 4 --density 2"
ENTRY_CASES = (
    ("tiles_20x22", "--seed 31 --width 320 --height 352 --tiles 20 22 --tile-groups 1 " + ENTRY_TILES,
     {0x00}),
    ("tiles_20x22_nonuniform", "--seed 32 --width 432 --height 400 --tiles 20 22 --nonuniform "
     "--tile-groups 1 " + ENTRY_TILES, {0x00}),
    ("tiles_20x22_slices", "--seed 33 --width 352 --height 384 --tiles 20 22 --tile-groups 4 "
     "--dep-slices " + ENTRY_TILES, {0x00}),
    ("tiles_20x22_ctb64", "--seed 34 --width 1280 --height 1408 --ctb 64 --min-cb 5 --tiles 20 22 "
     "--nonuniform --tile-groups 1 --max-tb 5 --density 2", {0x00}),
    ("tiles_21_columns", "--seed 35 --width 336 --height 64 --tiles 21 2 --tile-groups 1 " + ENTRY_TILES,
     {0x14}),
    ("tiles_23_rows", "--seed 36 --width 64 --height 368 --tiles 2 23 --tile-groups 1 " + ENTRY_TILES,
     {0x14}),
    ("tiles_10x11", "--seed 30 --width 480 --height 352 --tiles 10 11 --tile-groups 2 " + ENTRY_TILES,
     {0x00}),
    ("tiles_wpp_20x22", "--seed 29 --width 320 --height 352 --tiles 20 22 --wpp --tile-groups 1 "
     + ENTRY_TILES, {0x14}),
    ("wpp_270_rows_one_ctu", "--seed 37 --width 16 --height 4320 --wpp " + ENTRY_TILES, {0x00}),
    ("wpp_135_rows_one_ctu", "--seed 38 --width 32 --height 4320 --ctb 32 --wpp --max-tb 5 --density 2",
     {0x00}),
    ("wpp_68_rows_one_ctu", "--seed 39 --width 64 --height 4320 --ctb 64 --wpp --max-tb 5 --density 2",
     {0x00}),
    ("wpp_128_rows_segments", "--seed 40 --width 64 --height 2048 --wpp --segments 0,301,304d,400 "
     "--dep-slices " + ENTRY_TILES, {0x00}),
)
ENTRY_DAMAGED_CASES = (
    ("tiles_end_clear_first", "--seed 41 --width 320 --height 352 --tiles 20 22 --tile-groups 3 "
     "--end-clear 0 " + ENTRY_TILES, {0x08}),
    ("tiles_end_clear_middle", "--seed 42 --width 320 --height 352 --tiles 20 22 --tile-groups 3 "
     "--end-clear 1 " + ENTRY_TILES, {0x08}),
    ("tiles_end_clear_17", "--seed 43 --width 576 --height 64 --tiles 18 2 --tile-groups 2 "
     "--end-clear 0 " + ENTRY_TILES, {0x08}),
    ("tiles_end_clear_16", "--seed 44 --width 544 --height 64 --tiles 17 2 --tile-groups 2 "
     "--end-clear 0 " + ENTRY_TILES, {0x08}),
    ("wpp_end_clear_mid_row", "--seed 45 --width 64 --height 2048 --wpp --segments 0,301,304,400 "
     + ENTRY_TILES + " --end-clear 0", {0x08}),
    ("wpp_end_clear_row_end", "--seed 46 --width 64 --height 2048 --wpp --segments 0,301,304,400 "
     + ENTRY_TILES + " --end-clear 2", {0x08}),
)
ENTRY_EARLY_CASES = (
    ("slice_end_early", "--seed 50 --width 128 --height 64 --end-early 0 0 " + ENTRY_TILES, {0x02}),
    ("tiles_end_early_20", "--seed 47 --width 640 --height 352 --tiles 20 22 --tile-groups 3 "
     "--end-early 0 20 " + ENTRY_TILES, {0x02}),
    ("tiles_end_early_3", "--seed 48 --width 640 --height 352 --tiles 20 22 --tile-groups 3 "
     "--end-early 0 3 " + ENTRY_TILES, {0x02}),
    ("wpp_end_early_40", "--seed 49 --width 64 --height 2048 --wpp --segments 0,301,304,400 "
     + ENTRY_TILES + " --end-early 0 40", {0x02}),
    ("tiles_end_early_tile_end", "--seed 54 --width 320 --height 352 --tiles 20 22 --tile-groups 2 "
     "--end-early 0 20 " + ENTRY_TILES, {0x02}),
    ("wpp_end_early_row_end", "--seed 55 --width 16 --height 1024 --wpp --segments 0,40 "
     "--end-early 0 20 " + ENTRY_TILES, {0x02}),
)
# libx265 wavefront streams with many entry points: source, configuration, QP, frames, GOP.
# libx265 turns wavefronts off on a picture one CTU wide, so its pictures are four CTUs wide.
ENTRY_X265 = (
    ("testsrc2", ("64x2160_wpp", "64x2160", "ctu=16:wpp=1"), 22, 1, False),
    ("mandelbrot", ("64x2160_wpp_s2", "64x2160", "ctu=16:wpp=1:slices=2"), 30, 3, True),
)
ENTRY_WIDE = "--tiles 20 2 --nonuniform --tile-groups 1 " + ENTRY_TILES
ENTRY_FULL_CASES = (
    ("tiles_20x22_w8192", "--seed 61 --width 8192 --height 352 --tiles 20 22 --tile-groups 1 "
     + ENTRY_TILES, {0x00}),
    ("wpp_w8192_h1024", "--seed 62 --width 8192 --height 1024 --ctb 32 --wpp --max-tb 5 --density 2",
     {0x00}),
)
ENTRY = {
    "entry_small": (4096, ENTRY_CASES + (
        ("tiles_20x2_w4096", "--seed 57 --width 4096 --height 32 " + ENTRY_WIDE, {0x00}),), ENTRY_X265),
    "entry_large": (8192, ENTRY_CASES + (
        ("tiles_20x2_w8192", "--seed 58 --width 8192 --height 32 " + ENTRY_WIDE, {0x00}),), ENTRY_X265),
    "entry_full_large": (8192, ENTRY_FULL_CASES, ()),
    "entry_damaged_small": (4096, ENTRY_DAMAGED_CASES, ()),
    "entry_damaged_large": (8192, ENTRY_DAMAGED_CASES, ()),
    "entry_early_small": (4096, ENTRY_EARLY_CASES, ()),
    "entry_early_large": (8192, ENTRY_EARLY_CASES, ()),
}


def undamaged(options):
    """The encoder options without the damage options."""
    words = options.split()
    kept = []
    skip = 0
    for word in words:
        if skip:
            skip -= 1
            continue
        if word in ("--end-clear", "--end-early", "--align-offset", "--wrap-level", "--escape-levels"):
            skip = 2 if word in ("--end-early", "--escape-levels") else 1
            continue
        kept.append(word)
    return kept


def slice_end_of(records, segment):
    """Last CTU of a segment, from the slice end record of a model record file."""
    lines = [line.strip() for line in open(records)]
    words = [int(line, 16) for line in lines[lines.index("# ctu") + 1:] if line and line[0] != "#"]
    index = 0
    while index < len(words):
        word = words[index]
        if word & 0xFF == 0x17 and (word >> 20) & 0x3FF == segment:
            return (words[index + 1] >> 18) & 0x3FFFF
        index += 1 + ((word >> 8) & 0xFFF)
    raise SystemExit("top_streams: no slice end record of segment %d in %s" % (segment, records))


def check_legal(path):
    """ffmpeg decodes the stream without a message."""
    result = subprocess.run(["ffmpeg", "-nostdin", "-v", "error", "-err_detect", "explode", "-i", path,
                             "-f", "null", "-"], stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True)
    if result.returncode != 0 or result.stdout.strip():
        raise SystemExit("top_streams: ffmpeg rejects %s: %s" % (path, result.stdout.strip()[:200]))


def make_entry(args):
    max_width, cases, natural = ENTRY[args.set]
    manifest = Manifest(args.model, max_width)
    for name, options, errors in cases:
        path = os.path.join(args.out, name + ".hevc")
        log("encoding %s: %s" % (name, options))
        subprocess.run([args.model, "encode"] + options.split() + ["-o", path], check=True)

        # Check the stream, or its undamaged twin, with ffmpeg and the header trace; the streams
        # rejected with HDR_UNSUP are outside the Main profile's limits, so they are left out
        twin = undamaged(options)
        legal = path
        if twin != options.split():
            legal = os.path.join(args.out, name + "_twin.hevc")
            subprocess.run([args.model, "encode"] + twin + ["-o", legal], check=True)
        if errors != {0x14}:
            check_legal(legal)
            subprocess.run([sys.executable, os.path.join(os.path.dirname(__file__), "hdr_compare.py"),
                            "--model", args.model, legal], check=True, stdout=subprocess.DEVNULL)
        with open(path, "rb") as handle:
            units = split_access_units(handle.read())
        jobs = manifest.add(os.path.join(args.out, name + ".bin"), units,
                            ["%s_au%d" % (name, k) for k in range(len(units))], [errors] * len(units))

        # A cleared end flag is reported at the last CTU of its segment
        if "--end-clear" in options.split():
            segment = int(options.split()[options.split().index("--end-clear") + 1])
            run_model(args.model, legal, STREAM_BASE, max_width)
            last = slice_end_of(legal + ".records", segment)
            if jobs[0]["err_ctu"] != last:
                raise SystemExit("top_streams: %s reports CTU %d, segment %d ends at %d"
                                 % (name, jobs[0]["err_ctu"], segment, last))

    # Add the libx265 wavefront streams
    for source, config, qp, frames, gop in natural:
        name, units = natural_units(args.out, source, config, config[2], qp, frames, gop)
        check_legal(os.path.join(args.out, name + ".hevc"))
        manifest.add(os.path.join(args.out, name + ".bin"), units,
                     ["%s_au%d" % (name, k) for k in range(len(units))])
    manifest.write(args.manifest)


# Encoder streams whose record buffers the overflow test cuts: a scaling-list record and two slice
# segment records of 79 entry points each, one segment of 63 wavefront entry points, and one of the
# 439 entry points of a 20 by 22 tile grid
OVERFLOW_CASES = (
    ("tiles_20x8_scaling", "--seed 81 --width 320 --height 128 --tiles 20 8 --tile-groups 2 --scaling "
     "--frames 2 " + ENTRY_TILES),
    ("wpp_64_rows", "--seed 82 --width 64 --height 1024 --wpp --frames 2 " + ENTRY_TILES),
    ("tiles_20x22", "--seed 83 --width 320 --height 352 --tiles 20 22 --tile-groups 1 --frames 1 "
     + ENTRY_TILES),
)


def make_overflow(args):
    manifest = Manifest(args.model)
    for name, options in OVERFLOW_CASES:
        path = os.path.join(args.out, name + ".hevc")
        log("encoding %s: %s" % (name, options))
        subprocess.run([args.model, "encode"] + options.split() + ["-o", path], check=True)
        with open(path, "rb") as handle:
            units = split_access_units(handle.read())
        manifest.add(os.path.join(args.out, name + ".bin"), units,
                     ["%s_au%d" % (name, k) for k in range(len(units))])
    manifest.write(args.manifest)


def raw_positions(payload):
    """Raw byte index of each RBSP byte of a NAL unit payload."""
    positions = []
    zeros = 0
    for index, byte in enumerate(payload):
        if zeros >= 2 and byte == 3:
            zeros = 0
            continue
        positions.append(index)
        zeros = zeros + 1 if byte == 0 else 0
    return positions


def unescape(payload):
    """RBSP of a NAL unit payload, without its emulation prevention bytes."""
    return bytes(payload[index] for index in raw_positions(payload))


def escape(rbsp):
    """NAL unit payload of an RBSP, with emulation prevention bytes."""
    out = bytearray()
    zeros = 0
    for byte in rbsp:
        if zeros >= 2 and byte <= 3:
            out.append(3)
            zeros = 0
        out.append(byte)
        zeros = zeros + 1 if byte == 0 else 0
    return bytes(out)


def exp_golomb(value, signed):
    """Bits of ue(v) or se(v) as a string of 0 and 1."""
    code = (2 * value - 1 if value > 0 else -2 * value) if signed else value
    bits = bin(code + 1)[2:]
    return "0" * (len(bits) - 1) + bits


def header_trace(model, path):
    """Header elements of every NAL unit of a stream, as (bit position, name, value) lists."""
    trace = path + ".headers"
    result = subprocess.run([model, "decode", path, "--headers", trace], stdout=subprocess.DEVNULL,
                            stderr=subprocess.PIPE, text=True)
    if result.returncode not in (0, 1):
        raise SystemExit("top_streams: model failed on %s: %s" % (path, result.stderr.strip()))
    units = []
    for line in open(trace):
        fields = line.split()
        if fields and fields[0] == "NAL":
            units.append([])
        elif len(fields) >= 4 and fields[-2] == "=" and units:
            units[-1].append((int(fields[0]), fields[1], int(fields[-1])))
    return units


def recode(unit, nal, elements, name, bits):
    """Replace the bits of one header element of a NAL unit; the bits after it move with it."""
    rbsp = unescape(unit[nal["payload"]:nal["end"]])
    stream = "".join(format(byte, "08b") for byte in rbsp)
    names = [element[1] for element in elements]
    if name not in names:
        raise SystemExit("top_streams: no %s in the NAL unit" % name)
    index = names.index(name)
    stream = stream[:elements[index][0]] + bits + stream[elements[index + 1][0]:]

    # End on the last one bit, padded to a byte, so no zero byte trails the unit
    stream = stream.rstrip("0")
    stream += "0" * (-len(stream) % 8)
    rbsp = bytes(int(stream[k:k + 8], 2) for k in range(0, len(stream), 8))
    return unit[:nal["payload"]] + escape(rbsp) + unit[nal["end"]:]


# Encoder stream of the header error cases. Every picture has the slice segments I0, I1, D2, I3 and
# D4, starting at tile-scan addresses 0, 8, 12, 20 and 26, D marking a dependent segment.
HEADER_STREAM = ("--seed 71 --width 128 --height 64 --ctb 16 --max-tb 4 --dep-slices "
                 "--segments 0,8,12d,20,26d --frames 16")
HEADER_SEGMENTS = 5


def make_header_errors(args):
    path = os.path.join(args.out, "header_errors.hevc")
    log("encoding header_errors: %s" % HEADER_STREAM)
    subprocess.run([args.model, "encode"] + HEADER_STREAM.split() + ["-o", path], check=True)
    with open(path, "rb") as handle:
        data = handle.read()
    access_units = split_access_units(data)
    all_nals = nal_units(data)
    traces = header_trace(args.model, path)
    if len(traces) != len(all_nals):
        raise SystemExit("top_streams: header trace has %d NAL units, stream %d"
                         % (len(traces), len(all_nals)))
    for nal, elements in zip(all_nals, traces):
        if elements[1][1] != "nal_unit_type" or elements[1][2] != nal["type"]:
            raise SystemExit("top_streams: header trace does not follow the NAL units")

    # Slice segment NAL units of each access unit, with positions inside the unit, and their traces
    segments = []
    start = 0
    for unit in access_units:
        inside = []
        for nal, elements in zip(all_nals, traces):
            if start <= nal["payload"] < start + len(unit) and nal["type"] in VCL_TYPES:
                local = {key: value - start if key != "type" else value for key, value in nal.items()}
                inside.append((local, elements))
        if len(inside) != HEADER_SEGMENTS:
            raise SystemExit("top_streams: access unit with %d slice segments" % len(inside))
        segments.append(inside)
        start += len(unit)

    def edit(k, segment, name, bits):
        nal, elements = segments[k][segment]
        return recode(access_units[k], nal, elements, name, bits)

    def cut(k, segment, length):
        nal, _ = segments[k][segment]
        return access_units[k][:nal["payload"] + length]

    def slices_from(k):
        first, _ = segments[k][0]
        return access_units[k][first["zero"]:]

    def first_slice(k):
        first, _ = segments[k][0]
        return access_units[k][first["zero"]:first["end"]]

    def insert_after(k, segment, extra):
        nal, _ = segments[k][segment]
        return access_units[k][:nal["end"]] + extra + access_units[k][nal["end"]:]

    # Push SliceQpY past 51 whatever the PPS gives
    qp_delta = [value for _, name, value in segments[1][1][1] if name == "slice_qp_delta"][0]
    cases = (
        ("qp_delta_independent", edit(1, 1, "slice_qp_delta", exp_golomb(qp_delta + 70, True)),
         {0x10}),
        ("slice_type_late", edit(3, 3, "slice_type", exp_golomb(5, False)), {0x10}),
        ("alignment_dependent_last", edit(5, 4, "alignment_bit_equal_to_one", "0"), {0x10}),
        ("cut_late_header", cut(7, 3, 3), {0x18}),
        ("cut_second_header", cut(9, 1, 4), {0x18}),
        ("second_picture_after", access_units[11] + slices_from(12), {0x17}),
        ("second_picture_inside", insert_after(13, 0, first_slice(14)), {0x17}),
    )
    followers = (2, 4, 6, 8, 10, 13, 15)

    # Each case follows a good picture and is followed by one
    sequence = [access_units[0]]
    names = ["header_errors_au0"]
    wanted = [ERRORS_OK]
    for (kind, unit, errors), follower in zip(cases, followers):
        sequence += [unit, access_units[follower]]
        names += ["header_errors_%s" % kind, "header_errors_au%d" % follower]
        wanted += [errors, ERRORS_OK]
    manifest = Manifest(args.model)
    manifest.add(os.path.join(args.out, "header_errors.bin"), sequence, names, wanted, explicit=True)
    manifest.write(args.manifest)


class EncodedStream:
    """A stream of the model's encoder whose NAL units can be taken one by one and rewritten."""

    def __init__(self, args, name, options):
        self.path = os.path.join(args.out, name + ".hevc")
        log("encoding %s: %s" % (name, options))
        subprocess.run([args.model, "encode"] + options.split() + ["-o", self.path], check=True,
                       stdout=subprocess.DEVNULL)

        # Check the unedited stream with ffmpeg and its header trace; the edits are checked
        # against the model only, because most of them are illegal
        check_legal(self.path)
        subprocess.run([sys.executable, os.path.join(os.path.dirname(__file__), "hdr_compare.py"),
                        "--model", args.model, self.path], check=True, stdout=subprocess.DEVNULL)
        with open(self.path, "rb") as handle:
            self.data = handle.read()
        self.nals = nal_units(self.data)
        self.traces = header_trace(args.model, self.path)
        if len(self.traces) != len(self.nals):
            raise SystemExit("top_streams: %s: header trace has %d NAL units, stream %d"
                             % (self.path, len(self.traces), len(self.nals)))

        # Group the slice segments into pictures at each first_slice_segment_in_pic_flag
        self.pictures = []
        for index, nal in enumerate(self.nals):
            if nal["type"] in VCL_TYPES:
                if self.value(index, "first_slice_segment_in_pic_flag"):
                    self.pictures.append([])
                self.pictures[-1].append(index)

    def index_of(self, kind):
        return [index for index, nal in enumerate(self.nals) if nal["type"] == kind][0]

    def value(self, index, name):
        for _, element, value in self.traces[index]:
            if element == name:
                return value
        return None

    def unit(self, index, changes=()):
        """Bytes of one NAL unit with its start code, with changes applied."""
        nal = self.nals[index]
        data = edit_nals(self.data, self.nals, self.traces, {index: list(changes)}) if changes else self.data
        return data[nal["zero"]:nal["end"] + len(data) - len(self.data)]

    def sps(self, sps_id, changes=()):
        element = ("sps_seq_parameter_set_id", "sps_seq_parameter_set_id", ue_bits(sps_id))
        return self.unit(self.index_of(33), (element,) + tuple(changes))

    def pps(self, pps_id, sps_id, changes=()):
        elements = (("pps_pic_parameter_set_id", "pps_pic_parameter_set_id", ue_bits(pps_id)),
                    ("pps_seq_parameter_set_id", "pps_seq_parameter_set_id", ue_bits(sps_id)))
        return self.unit(self.index_of(34), elements + tuple(changes))

    def picture(self, picture, pps_id, segment_changes=None):
        """Slice segments of one picture under a PPS id, with changes per segment."""
        units = b""
        for segment, index in enumerate(self.pictures[picture]):
            changes = (segment_changes or {}).get(segment, ())
            if pps_id is not None:
                changes = (("slice_pic_parameter_set_id", "slice_pic_parameter_set_id",
                            ue_bits(pps_id)),) + tuple(changes)
            units += self.unit(index, changes)
        return units


# Parameter-set slots: intra pictures of four slice segments (I0, I1, D2, I3 at tile-scan addresses
# 0, 8, 12 and 20), and pictures of a second stream with another picture size and set content
SLOT_STREAM_A = ("--seed 71 --width 128 --height 64 --ctb 16 --dep-slices --segments 0,8,12d,20 "
                 "--frames 20")
SLOT_STREAM_B = "--seed 73 --width 96 --height 48 --ctb 16 --slices 2 --frames 3"
HDR_NO_SPS = 0x12
HDR_NO_PPS = 0x13


def make_ps_slots(args):
    a = EncodedStream(args, "ps_slots_a", SLOT_STREAM_A)
    b = EncodedStream(args, "ps_slots_b", SLOT_STREAM_B)
    vps = a.unit(a.index_of(32))

    # Sets that fail their checks after the id: a bit depth of 17 and init_qp_minus26 of -51
    bad_sps = (("bit_depth_luma_minus8", "bit_depth_luma_minus8", ue_bits(9)),)
    bad_pps = (("init_qp_minus26", "init_qp_minus26", se_bits(-51)),)

    # Job name, access unit, wanted errors; each case names a slot written before the last set
    jobs = []
    picture = iter(range(len(a.pictures)))

    def job(name, sets, pps_id, errors=ERRORS_OK, stream=a, number=None):
        number = next(picture) if number is None else number
        jobs.append(("ps_slots_%s" % name, sets + stream.picture(number, pps_id), errors))

    job("first", vps + a.sps(0) + a.pps(5, 0), 5)
    job("pps_new_id_after", a.pps(9, 0), 5)
    job("pps_lower_id_after", a.pps(2, 0), 9)
    job("pps_old_id_rewritten", a.pps(5, 0), 2)
    job("pps_same_id_rewritten", a.pps(5, 0), 5)
    job("pps_failed_between", a.pps(9, 0, bad_pps), 5)
    job("pps_failed_slot", b"", 9, {HDR_PARAM})
    job("pps_id_out_of_range_between", a.pps(70, 0), 2)
    job("sps_new_id_after", a.sps(3), 5)
    job("sps_new_pps_new_id", a.sps(1) + a.pps(7, 3), 7)
    job("sps_old_id_rewritten", a.sps(0), 7)
    job("sps_failed_between", a.sps(6, bad_sps), 5)
    job("sps_failed_slot", a.pps(8, 6), 8, {HDR_PARAM})
    job("sps_id_out_of_range_between", a.sps(16), 7)
    job("two_sps_two_pps", a.sps(1) + a.pps(6, 1) + a.sps(12) + a.pps(60, 12), 5)
    job("sps_never_written", a.pps(11, 13), 11, {HDR_NO_SPS})
    job("pps_never_written", b"", 12, {HDR_NO_PPS})

    # A second stream that shares the block, its pictures alternating with the first stream's
    job("other_stream_first", b.sps(4) + b.pps(20, 4), 20, stream=b, number=0)
    job("after_other_stream", b"", 6)
    job("other_stream_second", b"", 20, stream=b, number=1)
    job("after_other_stream_pps60", b"", 60)
    job("other_stream_third", b"", 20, stream=b, number=2)
    job("last", b"", 5)

    names = [name for name, _, _ in jobs]
    log("ps_slots: %d jobs, %d pictures of the first stream" % (len(jobs), len(a.pictures)))
    manifest = Manifest(args.model)
    manifest.add(os.path.join(args.out, "ps_slots.bin"), [unit for _, unit, _ in jobs], names,
                 [errors for _, _, errors in jobs], explicit=True)
    manifest.write(args.manifest)


# Slice segment checks: pictures of four slice segments (I0, I1, D2, I3 as in the slot stream) with
# P and B slices whose short-term sets are coded in the slice segment headers
SLICE_CHECK_STREAM = ("--seed 71 --width 128 --height 64 --ctb 16 --dep-slices --segments 0,8,12d,20 "
                      "--inter --frames 8")


def make_slice_checks(args):
    stream = EncodedStream(args, "slice_checks", SLICE_CHECK_STREAM)
    sets = stream.unit(stream.index_of(33)) + stream.unit(stream.index_of(34))
    pps = stream.index_of(34)
    if stream.value(pps, "pps_slice_chroma_qp_offsets_present_flag") != 0:
        raise SystemExit("top_streams: slice_checks needs a PPS without slice chroma QP offsets")

    def segments(number):
        return stream.pictures[number]

    def address(index):
        return stream.value(index, "slice_segment_address") or 0

    def unused_references(index):
        """Changes that clear every used_by_curr_pic flag of a short-term set in the header."""
        names = [name for _, name, _ in stream.traces[index]]
        if (stream.value(index, "short_term_ref_pic_set_sps_flag") != 0
                or stream.value(index, "inter_ref_pic_set_prediction_flag")
                or stream.value(index, "num_long_term_pics")):
            return None
        used = [name for name in names if name.startswith(("used_by_curr_pic_s0_flag",
                                                           "used_by_curr_pic_s1_flag"))]
        if not any(stream.value(index, name) for name in used):
            return None
        return [(name, name, "0") for name in used]

    def find(slice_type, segment):
        """First picture whose segment is an independent slice of the type with a coded set."""
        for number in range(1, len(stream.pictures)):
            if segment < len(segments(number)):
                index = segments(number)[segment]
                if (stream.value(index, "dependent_slice_segment_flag") != 1
                        and stream.value(index, "slice_type") == slice_type
                        and unused_references(index)):
                    return number
        raise SystemExit("top_streams: slice_checks has no slice of type %d at segment %d"
                         % (slice_type, segment))

    def chroma(number, pps_offsets, slice_offsets):
        """Picture under a PPS with chroma offsets and slice offsets per independent segment."""
        cb, cr = pps_offsets
        edited = stream.unit(pps, (("pps_cb_qp_offset", "pps_slice_chroma_qp_offsets_present_flag",
                                     se_bits(cb) + se_bits(cr) + "1"),))
        changes = {}
        for segment, index in enumerate(segments(number)):
            if stream.value(index, "dependent_slice_segment_flag") == 1:
                continue
            delta = stream.value(index, "slice_qp_delta")
            slice_cb, slice_cr = slice_offsets.get(segment, (0, 0))
            changes[segment] = (("slice_qp_delta", "slice_qp_delta",
                                 se_bits(delta) + se_bits(slice_cb) + se_bits(slice_cr)),)
        return stream.unit(stream.index_of(33)) + edited + stream.picture(number, None, changes)

    def zero_total(number, segment):
        index = segments(number)[segment]
        return sets + stream.picture(number, None, {segment: unused_references(index)})

    # Case name, picture, access unit, bad segment (None when accepted); each case is followed by a
    # good picture
    p_second = find(1, 1)
    b_picture = find(0, 3)
    p_first = find(1, 0)
    log("slice_checks: P slice at segment 1 of picture %d, B slice at segment 3 of picture %d, "
        "P slice at segment 0 of picture %d" % (p_second, b_picture, p_first))
    cases = (
        ("p_total_curr_zero", p_second, zero_total(p_second, 1), 1),
        ("b_total_curr_zero", b_picture, zero_total(b_picture, 3), 3),
        ("p_total_curr_zero_first", p_first, zero_total(p_first, 0), 0),
        ("cb_sum_below", 2, chroma(2, (-5, 0), {1: (-12, 0)}), 1),
        ("cr_sum_below", 3, chroma(3, (0, -5), {1: (0, -12)}), 1),
        ("cb_sum_above", 1, chroma(1, (5, 3), {3: (8, 0)}), 3),
        ("cr_sum_above", 4, chroma(4, (-2, 7), {1: (0, 6)}), 1),
        ("cb_alone_above", 5, chroma(5, (0, 0), {1: (13, 0)}), 1),
        ("sums_at_limits", 6, chroma(6, (-5, 5), {0: (-7, 7), 1: (12, -12), 3: (5, -5)}), None),
        ("pps_at_limits", 7, chroma(7, (12, -12), {1: (-12, 12), 3: (-6, 6)}), None),
    )
    sequence = [sets + stream.picture(0, None)]
    names = ["slice_checks_au0"]
    wanted = [ERRORS_OK]
    for number, (name, _, unit, segment) in enumerate(cases):
        follower = 1 + number % (len(stream.pictures) - 1)
        sequence += [unit, sets + stream.picture(follower, None)]
        names += ["slice_checks_%s" % name, "slice_checks_au%d" % follower]
        wanted += [ERRORS_OK if segment is None else {HDR_SLICE}, ERRORS_OK]
    manifest = Manifest(args.model)
    jobs = manifest.add(os.path.join(args.out, "slice_checks.bin"), sequence, names, wanted,
                        explicit=True)

    # Check that the model reports each bad segment at its first CTU
    for number, (name, picture, _, segment) in enumerate(cases):
        if segment is None:
            continue
        first_ctu = address(segments(picture)[segment])
        job = jobs[1 + 2 * number]
        if job["err_ctu"] != first_ctu:
            raise SystemExit("top_streams: %s: model reports HDR_SLICE at CTU %d, segment starts at %d"
                             % (name, job["err_ctu"], first_ctu))
        log("%s: HDR_SLICE at CTU %d, the first CTU of segment %d" % (name, first_ctu, segment))
    manifest.write(args.manifest)



# Intra pictures of two to five slice segments under SPS 0 and PPS 0, in which a later segment
# names another PPS. Each layout is a stream of its own, given as tile-scan addresses with d after
# a dependent segment. The header path fails such a segment before its address, so its record has
# an all-ones address, and its slice end record and the completion give no CTU.
SLICE_PPS_OPTIONS = "--seed 71 --width 128 --height 64 --ctb 16 --max-tb 4 --dep-slices --frames 8"
SLICE_PPS_LAYOUTS = (("s2", "0,16"), ("s3", "0,8,20"), ("s4", "0,8,12d,20"),
                     ("s5", "0,8,12d,20,26d"), ("s5d", "0,8,12d,16d,20"))

# Pictures of 24 CTUs, whose five address bits can name CTU 30, past the picture
SLICE_PPS_PAST = ("--seed 71 --width 128 --height 48 --ctb 16 --max-tb 4 --segments 0,8,16 "
                  "--frames 3")
SLICE_PPS_PAST_ADDRESS = 30
MISSING_CTU = 0x0A
SLICE_DATA_ERRORS = set(range(0x01, 0x0F)) - {MISSING_CTU, 0x0B}


def model_records(path):
    """Header and CTU section records of every job of a model record file, as word lists."""
    jobs = []
    section = 0
    for line in open(path):
        line = line.strip()
        if line.startswith("# job"):
            jobs.append(([], []))
            section = 0
        elif line == "# ctu":
            section = 1
        elif line and not line.startswith("#") and jobs:
            jobs[-1][section].append(int(line, 16))
    records = []
    for sections in jobs:
        split = []
        for words in sections:
            found = []
            index = 0
            while index < len(words):
                length = 1 + ((words[index] >> 8) & 0xFFF)
                found.append(words[index:index + length])
                index += length
            split.append(found)
        records.append(split)
    return records


def make_slice_pps(args):
    streams = {}
    for name, segments in SLICE_PPS_LAYOUTS:
        streams[name] = EncodedStream(args, "slice_pps_" + name,
                                      SLICE_PPS_OPTIONS + " --segments " + segments)
        counts = set(len(picture) for picture in streams[name].pictures)
        if counts != {len(segments.split(","))}:
            raise SystemExit("top_streams: slice_pps_%s has pictures of %s slice segments"
                             % (name, sorted(counts)))
    generator = random.Random(args.seed)

    def sets(stream, with_pps5):
        units = stream.unit(stream.index_of(32)) + stream.sps(0) + stream.pps(0, 0)
        return units + (stream.pps(5, 0) if with_pps5 else b"")

    def pps(pps_id):
        return ("slice_pic_parameter_set_id", "slice_pic_parameter_set_id", ue_bits(pps_id))

    def picture(stream, number, changes, drop=()):
        """Slice segments of a picture under PPS 0, with changes per segment."""
        units = b""
        for segment, index in enumerate(stream.pictures[number]):
            edits = list(changes.get(segment, ()))
            if not any(edit[0] == "slice_pic_parameter_set_id" for edit in edits):
                edits.insert(0, pps(0))
            if segment not in drop:
                units += stream.unit(index, edits)
        return units

    def qp_too_high(stream, number, segment):
        delta = stream.value(stream.pictures[number][segment], "slice_qp_delta")
        return ("slice_qp_delta", "slice_qp_delta", se_bits(delta + 70))

    def damage_first(stream, number, changes, with_pps5):
        """A picture whose first segment ends on a slice data error inside its own CTUs."""
        head = sets(stream, with_pps5)
        whole = picture(stream, number, changes)
        first = nal_units(whole)[0]
        probe = os.path.join(args.out, "probe.bin")
        for _ in range(20):
            damaged = head + flip_in(whole, first["payload"] + 24, first["end"] - 4, generator, 3)
            with open(probe, "wb") as handle:
                handle.write(damaged)
            _, _, _, jobs = run_model(args.model, probe, STREAM_BASE)
            if (len(jobs) == 1 and jobs[0]["error"] in SLICE_DATA_ERRORS
                    and jobs[0]["err_ctu"] < 8):
                return damaged
        raise SystemExit("top_streams: slice_pps finds no slice data error in the first segment")

    # Case name, layout, picture, PPS 5 in the access unit, changes per segment, segments dropped,
    # index of the bad segment in the access unit, and the earlier error (code, CTU) or None when
    # the bad segment holds the picture's first error. The slot of PPS 5 is empty until the first
    # case that writes it, so the cases without it come first.
    cases = (
        ("never_second_of_two", "s2", 1, False, {1: [pps(5)]}, (), 1, None),
        ("never_second_of_four", "s4", 1, False, {1: [pps(5)]}, (), 1, None),
        ("never_last_of_three", "s3", 1, False, {2: [pps(5)]}, (), 2, None),
        ("never_last_dependent_of_five", "s5", 1, False, {4: [pps(5)]}, (), 4, None),
        ("id64_second_of_three", "s3", 2, False, {1: [pps(64)]}, (), 1, None),
        ("id1000_middle_of_five", "s5", 2, False, {3: [pps(1000)]}, (), 3, None),
        ("present_second_of_two", "s2", 2, True, {1: [pps(5)]}, (), 1, None),
        ("present_middle_of_three", "s3", 3, True, {1: [pps(5)]}, (), 1, None),
        ("present_middle_dependent_of_four", "s4", 2, True, {2: [pps(5)]}, (), 2, None),
        ("present_last_of_four", "s4", 3, True, {3: [pps(5)]}, (), 3, None),
        ("present_second_of_five", "s5", 3, True, {1: [pps(5)]}, (), 1, None),
        ("present_middle_of_five", "s5", 4, True, {3: [pps(5)]}, (), 3, None),
        ("present_last_dependent_of_five", "s5", 5, True, {4: [pps(5)]}, (), 4, None),
        ("first_names_5", "s3", 4, True, {0: [pps(5)], 2: [pps(5)]}, (), 1, None),
        ("slot_written_earlier", "s4", 4, False, {1: [pps(5)]}, (), 1, None),
        ("never_id9", "s3", 5, False, {1: [pps(9)]}, (), 1, None),
        ("two_of_five", "s5", 6, True, {1: [pps(5)], 3: [pps(5)]}, (), 1, None),
        ("dependent_before_dependent", "s5d", 1, True, {2: [pps(5)]}, (), 2, None),
        ("after_bad_header", "s5", 7, True, {1: [qp_too_high(streams["s5"], 7, 1)], 3: [pps(5)]},
         (), 3, (HDR_SLICE, 8)),
        ("after_missing_ctus", "s5", 6, True, {4: [pps(5)]}, (2,), 3, (MISSING_CTU, 12)),
        ("after_slice_data_error", "s4", 5, True, {3: [pps(5)]}, (), 3, "data"),
    )

    # Drop the segment before a dependent one for the known-failing set, with the bad segment after
    if args.set == "slice_pps_dependent_gap":
        cases = (("dependent_after_gap", "s5", 6, True, {3: [pps(5)]}, (1,), 2, (MISSING_CTU, 8)),)

    # Put a good picture first and one of another layout after each case
    layouts = [name for name, _ in SLICE_PPS_LAYOUTS]
    good = streams["s5"]
    sequence = [sets(good, False) + picture(good, 0, {})]
    names = ["slice_pps_good_s5_0"]
    wanted = [ERRORS_OK]
    for number, (name, layout, picture_number, with_pps5, changes, drop, bad, earlier) in \
            enumerate(cases):
        stream = streams[layout]
        if earlier == "data":
            unit = damage_first(stream, picture_number, changes, with_pps5)
            errors = SLICE_DATA_ERRORS
        else:
            unit = sets(stream, with_pps5) + picture(stream, picture_number, changes, drop)
            errors = {earlier[0] if earlier else HDR_SLICE}
        follower = layouts[number % len(layouts)]
        follower_number = number % len(streams[follower].pictures)
        sequence += [unit, sets(streams[follower], False)
                     + picture(streams[follower], follower_number, {})]
        names += ["slice_pps_" + name, "slice_pps_good_%s_%d" % (follower, follower_number)]
        wanted += [errors, ERRORS_OK]
    manifest = Manifest(args.model)
    path = os.path.join(args.out, args.set + ".bin")
    jobs = manifest.add(path, sequence, names, wanted, explicit=True)
    records = model_records(path + ".records")

    # Require an all-ones address in the model's bad record, no CTU in its slice end record, and
    # no CTU in the completion when the segment holds the picture's first error
    for number, (name, layout, _, _, _, drop, bad, earlier) in enumerate(cases):
        job = jobs[1 + 2 * number]
        header, ctu = records[1 + 2 * number]
        segments = [r for r in header if r[0] & 0xFF == 0x04]
        ends = [r for r in ctu if r[0] & 0xFF == 0x17]
        wanted_segments = len(dict(SLICE_PPS_LAYOUTS)[layout].split(",")) - len(drop)
        if len(segments) != wanted_segments or len(ends) != wanted_segments:
            raise SystemExit("top_streams: slice_pps_%s has %d slice segment and %d slice end "
                             "records, wanted %d" % (name, len(segments), len(ends),
                                                     wanted_segments))
        record = segments[bad]
        end = ends[bad]
        statuses = [(r[0] >> 30) & 0xFF for r in ends]
        problems = []
        if not (record[0] >> 63) & 1 or (record[1] >> 40) & 0xFF != HDR_SLICE:
            problems.append("segment %d is not bad with HDR_SLICE" % bad)
        if (record[0] >> 20) & 0x3FFFF != 0x3FFFF:
            problems.append("bad record address %x" % ((record[0] >> 20) & 0x3FFFF))
        if statuses[bad] != HDR_SLICE or (end[1] >> 36) & 0x3FFFF != 0x3FFFF:
            problems.append("slice end status %02x CTU %x" % (statuses[bad],
                                                              (end[1] >> 36) & 0x3FFFF))
        if earlier is None and (job["error"] != HDR_SLICE or job["err_ctu"] != 0xFFFFFFFF):
            problems.append("completion %02x CTU %x" % (job["error"], job["err_ctu"]))
        if earlier not in (None, "data") and (job["error"], job["err_ctu"]) != earlier:
            problems.append("completion %02x CTU %x, wanted %02x CTU %x"
                            % (job["error"], job["err_ctu"], earlier[0], earlier[1]))

        # Require every good independent segment after the bad one to decode, because a header
        # error stays in its segment
        for later in range(bad + 1, len(segments)):
            if not (segments[later][0] >> 38) & 1 and not (segments[later][0] >> 63) & 1 \
                    and statuses[later] != 0:
                problems.append("independent segment %d ends with %02x" % (later, statuses[later]))
        if problems:
            raise SystemExit("top_streams: slice_pps_%s: %s" % (name, ", ".join(problems)))
        log("slice_pps_%s: segment %d bad, completion %02x CTU %x, slice end statuses %s"
            % (name, bad, job["error"], job["err_ctu"], " ".join("%02x" % s for s in statuses)))
        manifest.blocks[-1].append("slice_pps %s %d %d %d" % ("slice_pps_" + name, bad,
                                                             1 if earlier is None else 0, 0x3FFFF))

    # Add a segment whose slice_segment_address lies past the picture, which keeps its address in
    # the record and names no CTU either
    if args.set == "slice_pps":
        past = EncodedStream(args, "slice_pps_past", SLICE_PPS_PAST)
        address = ("slice_segment_address", "slice_segment_address",
                   format(SLICE_PPS_PAST_ADDRESS, "05b"))
        units = [sets(past, False) + picture(past, number, {1: [address]} if number == 1 else {})
                 for number in range(3)]
        path = os.path.join(args.out, "slice_pps_past.bin")
        names = ["slice_pps_past_good0", "slice_pps_address_past", "slice_pps_past_good2"]
        jobs = manifest.add(path, units, names, [ERRORS_OK, {HDR_SLICE}, ERRORS_OK], explicit=True)
        header, ctu = model_records(path + ".records")[1]
        record = [r for r in header if r[0] & 0xFF == 0x04][1]
        end = [r for r in ctu if r[0] & 0xFF == 0x17][1]
        if ((record[0] >> 20) & 0x3FFFF != SLICE_PPS_PAST_ADDRESS or not (record[0] >> 63) & 1
                or (end[1] >> 36) & 0x3FFFF != 0x3FFFF or jobs[1]["err_ctu"] != 0xFFFFFFFF):
            raise SystemExit("top_streams: slice_pps_address_past: record address %x, slice end "
                             "CTU %x, completion CTU %x" % ((record[0] >> 20) & 0x3FFFF,
                                                             (end[1] >> 36) & 0x3FFFF,
                                                             jobs[1]["err_ctu"]))
        log("slice_pps_address_past: address %d, completion %02x CTU %x"
            % (SLICE_PPS_PAST_ADDRESS, jobs[1]["error"], jobs[1]["err_ctu"]))
        manifest.blocks[-1].append("slice_pps slice_pps_address_past 1 1 %d"
                                   % SLICE_PPS_PAST_ADDRESS)
    manifest.write(args.manifest)


# Pictures of 80x48 or 80x64 luma samples in 16x16 CTBs under SPS 0 and PPS 0 with dependent
# segments enabled, one stream per layout of tile-scan addresses (d after a dependent segment).
# The wavefront layouts start every independent segment that carries entry points at a row start.
SLICE_DEPENDENT_OPTIONS = "--seed 71 --ctb 16 --max-tb 4 --dep-slices --frames 3"
SLICE_DEPENDENT_LAYOUTS = {
    "s2": ("80x48", "", "0,8d"),
    "s3": ("80x48", "", "0,3,11d"),
    "s3_first": ("80x48", "", "0,5d,11"),
    "s4": ("80x48", "", "0,4,8,12d"),
    "s4_first": ("80x48", "", "0,4d,8d,12"),
    "s5": ("80x48", "", "0,3,6,9,12d"),
    "s5_middle": ("80x48", "", "0,3,6d,9,12d"),
    "s5_two": ("80x48", "", "0,3,6d,9d,12"),
    "w2": ("80x48", "--wpp", "0,12d"),
    "w3": ("80x48", "--wpp", "0,5,12d"),
    "w4": ("80x64", "--wpp", "0,5,10,17d"),
    "w5": ("80x64", "--wpp", "0,3d,5,12d,15"),
}

# Case name, layout, damage of one independent segment, its index, and the dependent segments
# that must be marked bad after it. The first case is the picture that found the fault.
SLICE_DEPENDENT_CASES = (
    ("empty_second_of_three", "s3", "empty", 1, (2,)),
    ("empty_first_of_two", "s2", "empty", 0, (1,)),
    ("empty_first_of_three", "s3_first", "empty", 0, (1,)),
    ("empty_last_of_three", "s3_first", "empty", 2, ()),
    ("empty_third_of_four", "s4", "empty", 2, (3,)),
    ("empty_first_of_four", "s4_first", "empty", 0, (1, 2)),
    ("empty_fourth_of_five", "s5", "empty", 3, (4,)),
    ("empty_second_of_five", "s5_middle", "empty", 1, (2,)),
    ("empty_second_of_five_two_dependent", "s5_two", "empty", 1, (2, 3)),
    ("wpp_past_first_of_two", "w2", "past", 0, (1,)),
    ("wpp_past_second_of_three", "w3", "past", 1, (2,)),
    ("wpp_past_third_of_four", "w4", "past", 2, (3,)),
    ("wpp_past_third_of_five", "w5", "past", 2, (3,)),
    ("wpp_at_end_second_of_three", "w3", "at_end", 1, (2,)),
    ("after_illegal_qp", "s3", "qp", 1, (2,)),
    ("after_entry_sum_2_32", "w3", "sum_2_32", 1, (2,)),
    ("after_entry_count", "w3", "entry_count", 1, (2,)),
    ("after_other_pps", "s3", "pps", 1, (2,)),
    ("after_good_independent", "s3", None, 1, ()),
    ("wpp_after_good_independent", "w3", None, 1, ()),
)
SLICE_DEPENDENT_ISSUE_WORDS = (0x8000000000300304, 0x8000004000B00304)


def make_slice_dependent(args):
    streams = {}
    for name, (size, options, segments) in SLICE_DEPENDENT_LAYOUTS.items():
        width, height = size.split("x")
        streams[name] = EncodedStream(args, "slice_dependent_" + name,
                                      "%s --width %s --height %s %s --segments %s"
                                      % (SLICE_DEPENDENT_OPTIONS, width, height, options, segments))

    def layout(name):
        return [(int(entry.rstrip("d")), entry.endswith("d"))
                for entry in SLICE_DEPENDENT_LAYOUTS[name][2].split(",")]

    def sets(stream):
        return b"".join(stream.unit(stream.index_of(kind)) for kind in (32, 33, 34))

    def entry_bits(values, count=None):
        bits = "" if count is None else ue_bits(count)
        return bits + ue_bits(31) + "".join(format(value, "032b") for value in values)

    def damaged(stream, index, kind):
        """One slice segment NAL unit with its damage."""
        nal = stream.nals[index]
        elements = stream.traces[index]
        count = stream.value(index, "num_entry_point_offsets") or 0
        offsets = [stream.value(index, "entry_point_offset_minus1[%d]" % k) for k in range(count)]
        entries = ("offset_len_minus1", "entry_point_offset_minus1[%d]" % (count - 1))
        # Cut the NAL unit right after the byte alignment of its header
        if kind == "empty":
            align = [p for p, name, _ in elements if name == "alignment_bit_equal_to_one"][0]
            rbsp = unescape(stream.data[nal["payload"]:nal["end"]])
            return stream.data[nal["zero"]:nal["payload"]] + escape(rbsp[:(align + 8) // 8])
        # Move the last substream past the NAL end, to 2^32 in all, or give a substream too many
        if kind == "past":
            return stream.unit(index, [entries + (entry_bits(offsets[:-1] + [0x7FFFFFFF]),)])
        if kind == "sum_2_32":
            last = (1 << 32) - sum(value + 1 for value in offsets[:-1]) - 1
            return stream.unit(index, [entries + (entry_bits(offsets[:-1] + [last]),)])
        if kind == "entry_count":
            rows = stream.value(stream.index_of(33), "pic_height_in_luma_samples") // 16
            return stream.unit(index, [("num_entry_point_offsets", entries[1],
                                        entry_bits(offsets + [0] * (rows - count), rows))])
        if kind == "at_end":
            # Widen the offsets to 32 bits first, so the header keeps its length when the last
            # offset is set to reach the NAL end exactly
            unit = stream.unit(index, [entries + (entry_bits(offsets),)])
            found = nal_units(unit)[0]
            payload = unit[found["payload"]:found["end"]]
            probe = os.path.join(args.out, "probe.bin")
            with open(probe, "wb") as handle:
                handle.write(sets(stream) + unit)
            align = [p for p, name, _ in header_trace(args.model, probe)[-1]
                     if name == "alignment_bit_equal_to_one"][0]
            data = raw_positions(payload)[(align + 8) // 8]
            last = len(payload) - data - sum(value + 1 for value in offsets[:-1]) - 1
            return stream.unit(index, [entries + (entry_bits(offsets[:-1] + [last]),)])
        # Push SliceQpY past 51, or name a PPS other than the first segment's
        if kind == "qp":
            delta = stream.value(index, "slice_qp_delta")
            return stream.unit(index, [("slice_qp_delta", "slice_qp_delta", se_bits(delta + 70))])
        if kind == "pps":
            return stream.unit(index, [("slice_pic_parameter_set_id",
                                        "slice_pic_parameter_set_id", ue_bits(5))])
        return stream.unit(index)

    def picture(stream, number, segment, kind):
        return b"".join(damaged(stream, index, kind) if position == segment else stream.unit(index)
                        for position, index in enumerate(stream.pictures[number]))

    # Give the picture that found the fault the parameter sets of the good job before it, and every
    # other case its own; a good picture of the same stream follows each case
    first = streams[SLICE_DEPENDENT_CASES[0][1]]
    sequence = [sets(first) + picture(first, 0, None, None)]
    names = ["slice_dependent_good_s3_0"]
    wanted = [ERRORS_OK]
    for number, (name, key, kind, segment, _) in enumerate(SLICE_DEPENDENT_CASES):
        stream = streams[key]
        head = b"" if number == 0 else sets(stream)
        follower = 1 + number % (len(stream.pictures) - 1)
        sequence += [head + picture(stream, 0, segment, kind),
                     sets(stream) + picture(stream, follower, None, None)]
        names += ["slice_dependent_" + name, "slice_dependent_good_%s_%d" % (key, follower)]
        wanted += [{HDR_SLICE} if kind else ERRORS_OK, ERRORS_OK]
    manifest = Manifest(args.model)
    path = os.path.join(args.out, "slice_dependent.bin")
    jobs = manifest.add(path, sequence, names, wanted, explicit=True)
    records = model_records(path + ".records")

    # Check that each damage is what its case claims, from the model's header trace of the picture
    for number, (name, key, kind, segment, dependents) in enumerate(SLICE_DEPENDENT_CASES):
        unit = sets(streams[key]) + picture(streams[key], 0, segment, kind)
        probe = os.path.join(args.out, "probe.bin")
        with open(probe, "wb") as handle:
            handle.write(unit)
        traces = header_trace(args.model, probe)
        found = [(nal, elements) for nal, elements in zip(nal_units(unit), traces)
                 if nal["type"] in VCL_TYPES]
        nal, elements = found[segment]
        values = dict((element, value) for _, element, value in elements)
        payload = unit[nal["payload"]:nal["end"]]
        align = [p for p, element, _ in elements if element == "alignment_bit_equal_to_one"]
        data = raw_positions(payload) + [len(payload)]
        data = data[(align[0] + 8) // 8] if align else None
        count = values.get("num_entry_point_offsets", 0)
        total = sum(values.get("entry_point_offset_minus1[%d]" % k, 0) + 1 for k in range(count))
        rows = streams[key].value(streams[key].index_of(33), "pic_height_in_luma_samples") // 16
        claims = {
            "empty": data == len(payload),
            "past": (values.get("offset_len_minus1") == 31
                     and values.get("entry_point_offset_minus1[%d]" % (count - 1)) == 0x7FFFFFFF
                     and data < len(payload) < data + total < 1 << 32),
            "at_end": data is not None and data < len(payload) == data + total,
            "sum_2_32": total == 1 << 32,
            "entry_count": count >= rows,
            "qp": 26 + streams[key].value(streams[key].index_of(34), "init_qp_minus26")
                  + values.get("slice_qp_delta", 0) > 51,
            "pps": values.get("slice_pic_parameter_set_id") == 5,
            None: data is not None and data + total < len(payload),
        }
        if not claims[kind]:
            raise SystemExit("top_streams: slice_dependent_%s: segment %d is not %s"
                             % (name, segment, kind))

        # Require the damaged segment and each dependent segment after it to be bad with
        # HDR_SLICE, with no CTU of theirs, and every other segment to decode
        job = jobs[1 + 2 * number]
        header, ctu = records[1 + 2 * number]
        segments = [r for r in header if r[0] & 0xFF == 0x04]
        ends = dict(((r[0] >> 20) & 0x3FF, (r[0] >> 30) & 0xFF) for r in ctu if r[0] & 0xFF == 0x17)
        decoded = set((r[0] >> 38) & 0x3FF for r in ctu if r[0] & 0xFF == 0x10)
        places = layout(key)
        bad = ((segment,) if kind else ()) + dependents
        problems = []
        if len(segments) != len(places) or len(ends) != len(places):
            problems.append("%d slice segment and %d slice end records" % (len(segments), len(ends)))
        for index, (address, dependent) in enumerate(places[:len(segments)]):
            word = segments[index][0]
            if index in bad:
                wanted_address = 0x3FFFF if kind == "pps" and index == segment else address
                if (not (word >> 63) & 1 or (word >> 8) & 0xFFF != 3
                        or (segments[index][1] >> 40) & 0xFF != HDR_SLICE
                        or (word >> 20) & 0x3FFFF != wanted_address
                        or (word >> 38) & 1 != (dependent and index != segment)
                        or ends.get(index) != HDR_SLICE or index in decoded):
                    problems.append("segment %d record %016x, slice end %s"
                                    % (index, word, ends.get(index)))
            elif (word >> 63) & 1 or ends.get(index) != 0:
                problems.append("segment %d not decoded, slice end %s" % (index, ends.get(index)))
        if kind and job["err_ctu"] != (0xFFFFFFFF if kind == "pps" else places[segment][0]):
            problems.append("completion %02x CTU %x" % (job["error"], job["err_ctu"]))
        if number == 0 and tuple(segments[k][0] for k in (1, 2)) != SLICE_DEPENDENT_ISSUE_WORDS:
            problems.append("records %016x %016x" % (segments[1][0], segments[2][0]))
        if problems:
            raise SystemExit("top_streams: slice_dependent_%s: %s" % (name, ", ".join(problems)))
        log("slice_dependent_%s: %s segment %d, bad %s, completion %02x CTU %x"
            % (name, kind or "good", segment, " ".join(str(k) for k in bad) or "none",
               job["error"], job["err_ctu"]))
    manifest.write(args.manifest)


# Intra IDR pictures with dependent segments, each coded as the segments of a layout whose
# segments marked x the access unit leaves out, so that a dependent segment after a gap loads a
# saved set that no save has written. In saved_sets and saved_sets_rows (16x16 CTBs, wavefronts)
# the segment at CTU 1 is left out and the dependent one starts the second CTB row. In saved_sets
# an independent segment follows the dependent one after its first CTU, so that no CTU decoded
# after the gap has its above neighbour in the gap; in saved_sets_rows the dependent segment runs
# to the picture end. In saved_sets_left (two tile columns, the left one a CTB wide, and a partial
# lower CTB row) only the lower CTU of the left column is decoded before the dependent segment,
# whose first CTU has its left neighbour in the gap and reads left edge rows below those of the
# partial CTU, which no CTU has written: set, options, cases of name, size, layout and options
SAVED_SETS_OPTIONS = "--frames 2 --dep-slices"
SAVED_SETS_WPP = "--seed 71 --ctb 16 --max-tb 4 --wpp"
SAVED_SETS_TILES = "--tiles 2 1 --nonuniform"
SAVED_SETS_GAPS = {
    "saved_sets": (SAVED_SETS_WPP, (("48x32", "48x32", "0,1x,3d,4", ""),
                                    ("32x48", "32x48", "0,1x,2d,3", ""),
                                    ("64x48", "64x48", "0,1x,4d,5", ""))),
    "saved_sets_rows": (SAVED_SETS_WPP, (("48x32", "48x32", "0,1x,3d", ""),
                                         ("32x48", "32x48", "0,1x,2d", ""),
                                         ("64x48", "64x48", "0,1x,4d", ""))),
    "saved_sets_left": (SAVED_SETS_TILES, (
        ("48x24", "48x24", "0x,1,2x,3d", "--seed 72 --ctb 16 --max-tb 4 --min-cb 3"),
        ("48x24_444", "48x24", "0x,1,2x,3d", "--seed 96 --ctb 16 --max-tb 4 --min-cb 3 --chroma 3"),
        ("96x48", "96x48", "0x,1,2x,3d", "--seed 71 --ctb 32 --max-tb 5 --min-cb 3"))),
}

# A longer picture that keeps the lower engines busy while a job is dispatched to a higher one on
# the large build
SAVED_SETS_LONG = "--seed 74 --ctb 16 --width 144 --height 96 --density 40"
SAVED_SETS_LONG_BINS = 12000


def make_saved_sets(args):
    def sets(stream):
        return b"".join(stream.unit(stream.index_of(kind)) for kind in (32, 33, 34))

    def whole(stream, number):
        return sets(stream) + b"".join(stream.unit(index) for index in stream.pictures[number])

    def kinds(records, number):
        return set(record[0] & 0xFF for record in records[number][1])

    def address(stream, index):
        return stream.value(index, "slice_segment_address") or 0

    # Leave the marked segments of the first picture out, and take any segment after the first
    # dependent one after a gap from the same picture encoded without residual, so that it leaves
    # the residual unit's counters as the dependent segment left them. Decode the second picture
    # whole.
    layout_options, cases = SAVED_SETS_GAPS[args.set]
    sequence, names, wanted, gaps, missing, left = [], [], [], [], [], []
    problems = []
    clean = None
    for label, size, layout, options in cases:
        width, height = size.split("x")
        segments = layout.split(",")
        lost = [k for k, segment in enumerate(segments) if segment.endswith("x")]
        dependent = [k for k, segment in enumerate(segments)
                     if segment.endswith("d") and k - 1 in lost][0]
        options = "%s %s %s --width %s --height %s --segments %s" % (
            SAVED_SETS_OPTIONS, layout_options, options, width, height, layout.replace("x", ""))
        coded = EncodedStream(args, "%s_%s" % (args.set, label), options)
        bare = EncodedStream(args, "%s_%s_bare" % (args.set, label), options + " --no-residual")
        if sets(coded) != sets(bare):
            raise SystemExit("top_streams: %s_%s: the parameter sets change without residual"
                             % (args.set, label))
        first = coded.pictures[0]
        kept = [coded.unit(first[k]) for k in range(dependent + 1) if k not in lost]
        later = [bare.unit(index) for index in bare.pictures[0][dependent + 1:]]
        gaps.append(len(sequence))
        missing.append(address(coded, first[lost[0]]))
        sequence += [sets(coded) + b"".join(kept + later), whole(coded, 1)]
        names += ["saved_sets_gap_" + label, "saved_sets_whole_" + label]
        wanted += [{MISSING_CTU}, ERRORS_OK]
        clean = clean or whole(bare, 0)

        # Require a tile column one CTB wide and a partial lower CTB row. The testbench requires
        # an intra prediction block at the left edge of the dependent segment's first CTU below
        # the rows of the partial CTU, because only the block decodes that segment.
        if "--tiles" in options:
            width_minus1 = coded.value(coded.index_of(34), "column_width_minus1[0]")
            ctb = int(options.split("--ctb ")[1].split()[0])
            ctu, row = address(coded, first[dependent]), int(height) % ctb
            if width_minus1 != 0 or row == 0:
                problems.append("%s_%s: first tile column %s CTBs wide, %d rows in the lower CTBs"
                                % (args.set, label, width_minus1 + 1, row))
            left.append("left_edge saved_sets_gap_%s %d %d" % (label, ctu, row))
    long_picture = EncodedStream(args, "saved_sets_long", SAVED_SETS_LONG)
    sequence += [clean, whole(long_picture, 0)]
    names += ["saved_sets_clean", "saved_sets_long"]
    wanted += [ERRORS_OK, ERRORS_OK]
    manifest = Manifest(args.model)
    path = os.path.join(args.out, args.set + ".bin")
    jobs = manifest.add(path, sequence, names, wanted, explicit=True)
    records = model_records(path + ".records")

    # Require MISSING_CTU at the first CTU left out in the model for each gap, no coefficient or
    # PCM record in the clean picture, coefficient records in the others, and enough bins in the
    # long one
    for number, ctu in zip(gaps, missing):
        if jobs[number]["err_ctu"] != ctu:
            problems.append("%s reports CTU %x, wanted %x"
                            % (names[number], jobs[number]["err_ctu"], ctu))
        manifest.blocks[-1].append("dependent_gap %s" % names[number])
        log("%s: completion %02x CTU %x, slice end statuses %s"
            % (names[number], jobs[number]["error"], jobs[number]["err_ctu"],
               " ".join("%02x" % ((r[0] >> 30) & 0xFF) for r in records[number][1]
                        if r[0] & 0xFF == 0x17)))
    manifest.blocks[-1] += left
    for number, name in enumerate(names):
        coded = kinds(records, number) & {0x14, 0x15}
        if (name == "saved_sets_clean") == bool(coded):
            problems.append("%s has coefficient or PCM records %s" % (name, sorted(coded)))
    if jobs[-1]["bins"] < SAVED_SETS_LONG_BINS:
        problems.append("saved_sets_long has %d bins" % jobs[-1]["bins"])
    if problems:
        raise SystemExit("top_streams: %s: %s" % (args.set, ", ".join(problems)))
    manifest.write(args.manifest)


def make_startup(args):
    manifest = Manifest(args.model)
    for source, config, qp in STARTUP:
        name, units = natural_units(args.out, source, config, config[2], qp, args.frames)
        manifest.add(os.path.join(args.out, name + ".bin"), units,
                     ["%s_au%d" % (name, k) for k in range(len(units))])
    manifest.write(args.manifest)


# Access units of 0 to 5 bytes and the error that the interface specification gives each: no NAL
# unit, or an access unit delimiter only (HDR_NO_SLICE), and a start code alone, a cut NAL unit
# header or a slice segment NAL unit header without its slice header (HDR_TRUNC)
SHORT_UNITS = (
    (b"", 0x16),
    (b"\x00", 0x16),
    (b"\x46", 0x16),
    (b"\x00\x00", 0x16),
    (b"\x00\x00\x01", 0x18),
    (b"\x00\x00\x01\x26", 0x18),
    (b"\x00\x00\x01\x26\x01", 0x18),
    (b"\x00\x00\x01\x46\x01", 0x16),
    (b"", 0x16),
)


def make_short_units(args):
    manifest = Manifest(args.model)
    name, units = natural_units(args.out, "testsrc2", NATURAL[0], NATURAL[0][2], 37, 2)

    # Follow each short unit with a good picture
    sequence, names, wanted = [units[0]], [name + "_au0"], [ERRORS_OK]
    for index, (unit, error) in enumerate(SHORT_UNITS):
        sequence += [unit, units[1]]
        names += ["short%d_len%d" % (index, len(unit)), "%s_au1_after%d" % (name, index)]
        wanted += [{error}, ERRORS_OK]
    manifest.add(os.path.join(args.out, "short_units.bin"), sequence, names, wanted, explicit=True)
    manifest.write(args.manifest)


# One-CTU pictures of 16x16 and one 208x120 picture of 64x64 CTBs, which keeps an engine busy
# for about 32,000 cycles, for the dispatch and busy-cycle tests
DISPATCH = (
    (("16x16", "16x16", "ctu=16"), 37, 3),
    (("208x120_ctb64", "208x120", "ctu=64"), 22, 1),
)


def make_dispatch(args):
    manifest = Manifest(args.model)
    for config, qp, frames in DISPATCH:
        name, units = natural_units(args.out, "testsrc2", config, config[2], qp, frames)
        manifest.add(os.path.join(args.out, name + ".bin"), units,
                     ["%s_au%d" % (name, k) for k in range(len(units))])
    manifest.write(args.manifest)


# An escape-heavy picture of the model's encoder, cut after every byte of its slice data, so that
# OVERRUN aborts the segment at bins all through it
OVERRUN_SWEEP = "--seed 5 --width 64 --height 32 --ctb 16 --max-tb 3 --escapes --density 90 --frames 2"


def make_overrun_sweep(args, name="overrun_sweep", options=OVERRUN_SWEEP, trace=False):
    manifest = Manifest(args.model)
    path = os.path.join(args.out, name + ".hevc")
    subprocess.run([args.model, "encode"] + options.split() + ["-o", path], check=True,
                   stdout=subprocess.DEVNULL)
    with open(path, "rb") as handle:
        units = split_access_units(handle.read())
    picture = units[1]
    data = slices_of(picture)[-1]
    sequence = [units[0]]
    names = [name + "_au0"]
    wanted = [ERRORS_OK]
    for end in range(data["end"] - 1, data["payload"] + 24, -1):
        # A cut that ends in a zero byte would lend it to the next start code
        if picture[end - 1] == 0:
            continue
        sequence.append(picture[:end])
        names.append("%s_cut%d" % (name, end))
        wanted.append(set(range(1, 256)))
    log("%s: %d cuts of a %d-byte picture" % (name, len(sequence) - 1, len(picture)))
    jobs = manifest.add(os.path.join(args.out, name + ".bin"), sequence, names, wanted, trace=trace)
    manifest.write(args.manifest)
    return jobs


def make_aggregate(args, gop=False):
    manifest = Manifest(args.model)
    config = NATURAL[1]
    for source in SOURCES:
        name, units = natural_units(args.out, source, config, config[2], 22, 16, gop, args.bitdepth,
                                    args.chroma)
        manifest.add(os.path.join(args.out, name + "_agg.bin"), units,
                     ["%s_au%d" % (name, k) for k in range(len(units))])
    manifest.write(args.manifest)


# Range extension formats of the header tests: 4:2:2 and 4:4:4 at 8, 10 and 12 bits, as libx265
# codes them (format name, chroma_format_idc, bit depth, ffmpeg pixel format)
REXT_FORMATS = (
    ("422_8", 2, 8, "yuv422p"),
    ("444_8", 3, 8, "yuv444p"),
    ("422_10", 2, 10, "yuv422p10le"),
    ("444_10", 3, 10, "yuv444p10le"),
    ("422_12", 2, 12, "yuv422p12le"),
    ("444_12", 3, 12, "yuv444p12le"),
)
REXT_PIXEL = {name: pixel for name, _, _, pixel in REXT_FORMATS}
HDR_PARAM = 0x11
HDR_UNSUP = 0x14
HDR_SLICE = 0x10

# The nine tools of the SPS range extension, in syntax order
SPS_RANGE_FLAGS = (
    "transform_skip_rotation_enabled_flag", "transform_skip_context_enabled_flag",
    "implicit_rdpcm_enabled_flag", "explicit_rdpcm_enabled_flag",
    "extended_precision_processing_flag", "intra_smoothing_disabled_flag",
    "high_precision_offsets_enabled_flag", "persistent_rice_adaptation_enabled_flag",
    "cabac_bypass_alignment_enabled_flag",
)

# The tools of the SPS range extension that the block decodes
SPS_TS_FLAGS = (
    "transform_skip_rotation_enabled_flag", "transform_skip_context_enabled_flag",
    "implicit_rdpcm_enabled_flag", "explicit_rdpcm_enabled_flag", "intra_smoothing_disabled_flag",
)

# The tools of the SPS range extension that the block decodes and that change the slice data
SPS_SLICE_DATA_FLAGS = ("persistent_rice_adaptation_enabled_flag", "cabac_bypass_alignment_enabled_flag")

# Model encoder streams with PCM in the new formats, so the picture record carries PCM bit depths
REXT_PCM_CASES = (
    ("pcm_422_12", "--seed 91 --width 64 --height 64 --ctb 16 --chroma 2 --bitdepth 12 --pcm "
     "--pcm-sizes 3 4 --pcm-bits 12 9 --density 30 --qp 22"),
    ("pcm_444_10", "--seed 92 --width 64 --height 64 --ctb 16 --chroma 3 --bitdepth 10 --pcm "
     "--pcm-sizes 3 4 --pcm-bits 7 10 --density 30 --qp 22"),
)


def encode_format(path, source, size, frames, params, pixel):
    """libx265 stream of one range extension format."""
    if os.path.exists(path):
        return
    command = [
        "ffmpeg", "-v", "error", "-y", "-f", "lavfi", "-i", source_filter(source, size),
        "-frames:v", str(frames), "-pix_fmt", pixel, "-c:v", "libx265",
        "-x265-params", "log-level=error:" + params, "-f", "hevc", path + ".tmp",
    ]
    subprocess.run(command, check=True)
    os.replace(path + ".tmp", path)
    log("encoded %s" % os.path.basename(path))


OUT_OF_RANGE = re.compile(r"^(\w+) out of range: (-?\d+)")


def ffmpeg_headers(path):
    """Header sections of a stream as ffmpeg's trace_headers reads them: (kind, {name: value}).

    The stream is copied to a raw muxer, which needs no picture size, because ffmpeg cannot set
    one up for some rejected parameter sets (a bit depth of 13, for example). ffmpeg's exit
    status is therefore not checked here, and the caller looks for the values it needs."""
    import hdr_compare
    result = subprocess.run(["ffmpeg", "-hide_banner", "-loglevel", "trace", "-i", path, "-c", "copy",
                             "-bsf:v", "trace_headers", "-f", "hevc", "-y", os.devnull],
                            stdout=subprocess.DEVNULL, stderr=subprocess.PIPE, text=True)
    sections = []
    current = None
    for raw in result.stderr.splitlines():
        if "[trace_headers" not in raw:
            continue
        line = raw.split("] ", 1)[1].strip()
        match = hdr_compare.FIELD.match(line)
        if line in hdr_compare.TITLES:
            current = (hdr_compare.TITLES[line], {})
            sections.append(current)
        elif match and current:
            current[1].setdefault(match[2], int(match[3]))
        elif OUT_OF_RANGE.match(line) and current:
            # ffmpeg stops at a value outside the range of H.265 and names it
            refused = OUT_OF_RANGE.match(line)
            current[1].setdefault(refused[1], int(refused[2]))
        elif not match:
            current = None
    return sections


def ue_bits(value):
    return exp_golomb(value, False)


def se_bits(value):
    return exp_golomb(value, True)


class AccessUnit:
    """One libx265 access unit whose header elements can be rewritten bit by bit."""

    def __init__(self, model, path):
        with open(path, "rb") as handle:
            self.data = handle.read()
        self.nals = nal_units(self.data)
        self.traces = header_trace(model, path)
        if len(self.traces) != len(self.nals):
            raise SystemExit("top_streams: %s: header trace has %d NAL units, stream %d"
                             % (path, len(self.traces), len(self.nals)))
        if len(split_access_units(self.data)) != 1:
            raise SystemExit("top_streams: %s holds more than one access unit" % path)

    def index_of(self, kind):
        for index, nal in enumerate(self.nals):
            if nal["type"] == kind or (kind == "slice" and nal["type"] in VCL_TYPES):
                return index
        raise SystemExit("top_streams: no NAL unit of type %s" % kind)

    def value(self, kind, name):
        elements = self.traces[self.index_of(kind)]
        for _, element, value in elements:
            if element == name:
                return value
        raise SystemExit("top_streams: no %s in NAL unit %s" % (name, kind))

    def edited(self, edits):
        """The access unit with edits applied: {kind: [(first element, last element, bits)]}."""
        return edit_nals(self.data, self.nals, self.traces,
                         dict((self.index_of(kind), changes) for kind, changes in edits.items()))


def edit_nals(data, nals, traces, edits):
    """A stream with edits applied: {NAL unit index: [(first element, last element, bits)]}.

    The bits replace the elements from the first to the last, both included. A slice segment
    header is padded to its byte alignment again, so the slice data keeps its bytes."""
    for index in sorted(edits, reverse=True):
        nal = nals[index]
        elements = traces[index]
        positions = [position for position, _, _ in elements]
        names = [name for _, name, _ in elements]
        bits = "".join(format(byte, "08b") for byte in unescape(data[nal["payload"]:nal["end"]]))
        tail = ""
        is_slice = nal["type"] in VCL_TYPES
        if is_slice:
            align = positions[names.index("alignment_bit_equal_to_one")]
            tail = bits[(align + 8) // 8 * 8:]
            bits = bits[:align]
        for first, last, new in sorted(edits[index], key=lambda e: -positions[names.index(e[0])]):
            start = positions[names.index(first)]
            stop_index = names.index(last) + 1
            stop = positions[stop_index] if stop_index < len(positions) else start + 1
            if stop_index == len(positions) and elements[-1][2] not in (0, 1):
                raise SystemExit("top_streams: last element %s is not a flag" % last)
            bits = bits[:start] + new + bits[stop:]
        if is_slice:
            bits += "1"
            bits += "0" * (-len(bits) % 8) + tail
        bits = bits.rstrip("0")
        bits += "0" * (-len(bits) % 8)
        rbsp = bytes(int(bits[k:k + 8], 2) for k in range(0, len(bits), 8))
        data = data[:nal["payload"]] + escape(rbsp) + data[nal["end"]:]
    return data


def sps_extension(flags=(0,) * 9, scc=False, extra=None, range_extension=True, multilayer=False):
    """Bits from sps_extension_present_flag to the end of the extensions."""
    bits = "1" + ("1" if range_extension else "0") + ("1" if multilayer else "0") + "0"
    bits += "1" if scc else "0"
    bits += format(extra[0], "04b") if extra else "0000"
    if range_extension:
        bits += "".join(str(flag) for flag in flags)
    if multilayer:
        # inter_view_mv_vert_constraint_flag
        bits += "1"
    if scc:
        # sps_curr_pic_ref_enabled_flag, palette_mode_enabled_flag,
        # motion_vector_resolution_control_idc, intra_boundary_filtering_disabled_flag
        bits += "0" + "0" + "00" + "0"
    if extra:
        bits += extra[1]
    return bits


def pps_extension(ts_enabled, log2_max_ts=0, cross_component=0, chroma_lists=None, sao_luma=0,
                  sao_chroma=0, scc=False, extra=None):
    """Bits from pps_extension_present_flag to the end of the extensions."""
    bits = "1" + "1" + "0" + "0" + ("1" if scc else "0")
    bits += format(extra[0], "04b") if extra else "0000"
    if ts_enabled:
        bits += ue_bits(log2_max_ts)
    bits += str(cross_component)
    if chroma_lists:
        depth, offsets = chroma_lists
        bits += "1" + ue_bits(depth) + ue_bits(len(offsets) - 1)
        for cb, cr in offsets:
            bits += se_bits(cb) + se_bits(cr)
    else:
        bits += "0"
    bits += ue_bits(sao_luma) + ue_bits(sao_chroma)
    if scc:
        # pps_curr_pic_ref_enabled_flag, residual_adaptive_colour_transform_enabled_flag,
        # pps_palette_predictor_initializers_present_flag
        bits += "000"
    if extra:
        bits += extra[1]
    return bits


def rext_base(args, format_name, params, source="testsrc2", size="64x64", frames=1, qp=22):
    """One libx265 stream of a range extension format and its parsed access unit."""
    name = "rext_%s_%s_%s_q%d_f%d" % (source, format_name, params.replace("=", "").replace(":", "_"),
                                      qp, frames)
    path = os.path.join(args.out, name + ".hevc")
    encode_format(path, source, size, frames, "keyint=1:qp=%d:%s" % (qp, params), REXT_PIXEL[format_name])
    return name, path


def check_ffmpeg_values(path, wanted):
    """The header values that ffmpeg reads from a crafted stream: {kind: {name: value}}."""
    sections = ffmpeg_headers(path)
    for kind, values in wanted.items():
        found = [fields for section, fields in sections if section == kind]
        if not found:
            raise SystemExit("top_streams: ffmpeg finds no %s in %s" % (kind, path))
        for name, value in values.items():
            if found[0].get(name) != value:
                raise SystemExit("top_streams: ffmpeg reads %s = %s in %s, wanted %d"
                                 % (name, found[0].get(name), path, value))


def picture_fields(records, job):
    """Format fields of the picture record of one job in a model record file."""
    words = job_words(records, job)
    return {"chroma_format_idc": (words[2] >> 37) & 0x3, "BitDepthY": (words[1] >> 3) & 0xF,
            "BitDepthC": (words[1] >> 7) & 0xF, "pcm_enabled_flag": (words[1] >> 13) & 1,
            "PcmBitDepthY": (words[1] >> 14) & 0xF, "PcmBitDepthC": (words[1] >> 18) & 0xF}


def check_picture_records(path, records, jobs):
    """The model's picture records carry the format that ffmpeg reads from the SPS."""
    sps = [fields for kind, fields in ffmpeg_headers(path) if kind == "sps"][-1]
    pcm = sps.get("pcm_enabled_flag", 0)
    wanted = {"chroma_format_idc": sps["chroma_format_idc"],
              "BitDepthY": sps["bit_depth_luma_minus8"] + 8,
              "BitDepthC": sps["bit_depth_chroma_minus8"] + 8, "pcm_enabled_flag": pcm,
              "PcmBitDepthY": sps["pcm_sample_bit_depth_luma_minus1"] + 1 if pcm else 0,
              "PcmBitDepthC": sps["pcm_sample_bit_depth_chroma_minus1"] + 1 if pcm else 0}
    for job in range(jobs):
        fields = picture_fields(records, job)
        if fields != wanted:
            raise SystemExit("top_streams: %s job %d picture record %s, ffmpeg's SPS gives %s"
                             % (path, job, fields, wanted))
    log("%s: picture records match ffmpeg's SPS %s" % (os.path.basename(path), wanted))


def make_rext_pictures(args):
    """libx265 4:2:2 and 4:4:4 pictures at 8, 10 and 12 bits, and model streams with PCM."""
    manifest = Manifest(args.model)
    streams = []
    for format_name, _, _, _ in REXT_FORMATS:
        name, path = rext_base(args, format_name, "ctu=32", size="128x64", frames=2)
        check_legal(path)
        with open(path, "rb") as handle:
            units = split_access_units(handle.read())
        streams.append((name, path, units))
    for name, options in REXT_PCM_CASES:
        path = os.path.join(args.out, name + ".hevc")
        log("encoding %s: %s" % (name, options))
        subprocess.run([args.model, "encode"] + options.split() + ["-o", path], check=True,
                       stdout=subprocess.DEVNULL)
        check_legal(path)
        with open(path, "rb") as handle:
            units = split_access_units(handle.read())
        streams.append((name, path, units))
    for name, path, units in streams:
        subprocess.run([sys.executable, os.path.join(os.path.dirname(__file__), "hdr_compare.py"),
                        "--model", args.model, path], check=True, stdout=subprocess.DEVNULL)
        bin_path = os.path.join(args.out, name + ".bin")
        manifest.add(bin_path, units, ["%s_au%d" % (name, k) for k in range(len(units))])
        check_picture_records(bin_path, bin_path + ".records", len(units))
    manifest.write(args.manifest)


def rext_reject_cases(args):
    """Yield (name, crafted access unit, wanted errors, ffmpeg values, unedited access unit)."""
    base = {}
    for format_name, params in (("444_12", "ctu=16:tskip=1"), ("422_10", "ctu=16:tskip=1"),
                                ("422_8", "ctu=16"), ("444_8", "ctu=16"), ("422_12", "ctu=16")):
        name, path = rext_base(args, format_name, params)
        check_legal(path)
        base[format_name] = AccessUnit(args.model, path)

    # SPS format checks
    unit = base["422_8"]
    yield ("chroma_format_0", unit.edited({33: [("chroma_format_idc", "chroma_format_idc", ue_bits(0))]}),
           {HDR_UNSUP}, {"sps": {"chroma_format_idc": 0}}, unit.data)
    unit = base["444_8"]
    yield ("separate_colour_planes", unit.edited({33: [("separate_colour_plane_flag",
                                                         "separate_colour_plane_flag", "1")]}),
           {HDR_UNSUP}, {"sps": {"separate_colour_plane_flag": 1}}, unit.data)
    for format_name, element, depth in (("422_12", "bit_depth_luma_minus8", 13),
                                        ("444_12", "bit_depth_chroma_minus8", 13),
                                        ("444_8", "bit_depth_luma_minus8", 16),
                                        ("422_10", "bit_depth_chroma_minus8", 16)):
        unit = base[format_name]
        yield ("%s_%d" % (element.replace("_minus8", ""), depth),
               unit.edited({33: [(element, element, ue_bits(depth - 8))]}),
               {HDR_UNSUP}, {"sps": {element: depth - 8}}, unit.data)

    # SPS range extension: every tool off is accepted, each transform-skip tool alone is accepted
    # in a unit without transform skip, whose slice data it leaves as it was, and each other tool
    # alone is rejected
    unit = base["444_12"]
    yield ("sps_range_all_off", unit.edited({33: [("sps_extension_present_flag",
                                                    "sps_extension_present_flag", sps_extension())]}),
           {0}, {"sps": dict((flag, 0) for flag in SPS_RANGE_FLAGS)}, unit.data)
    for index, flag in enumerate(SPS_RANGE_FLAGS):
        flags = [0] * 9
        flags[index] = 1
        decoded = flag in SPS_TS_FLAGS
        unit = base["422_8"] if decoded else base["444_12"]

        # Persistent Rice adaptation and bypass alignment change the slice data of a unit coded
        # without them, so the model's outcome is expected, whatever it is, and the unedited twin
        # follows
        errors = {0} if decoded else None if flag in SPS_SLICE_DATA_FLAGS else {HDR_UNSUP}
        yield ("sps_%s" % flag.replace("_enabled_flag", "").replace("_flag", ""),
               unit.edited({33: [("sps_extension_present_flag", "sps_extension_present_flag",
                                  sps_extension(flags))]}),
               errors, {"sps": {flag: 1, "sps_range_extension_flag": 1}}, unit.data)
    unit = base["444_12"]
    yield ("sps_scc", unit.edited({33: [("sps_extension_present_flag", "sps_extension_present_flag",
                                         sps_extension(scc=True))]}),
           {HDR_UNSUP}, {"sps": {"sps_scc_extension_flag": 1}}, unit.data)
    yield ("sps_extension_4bits_data", unit.edited({33: [(
        "sps_extension_present_flag", "sps_extension_present_flag",
        sps_extension(extra=(1, "1011")))]}), {0}, {"sps": {"sps_extension_4bits": 1}}, unit.data)
    yield ("sps_multilayer_extension", unit.edited({33: [(
        "sps_extension_present_flag", "sps_extension_present_flag",
        sps_extension(range_extension=False, multilayer=True))]}),
           {0}, {"sps": {"sps_multilayer_extension_flag": 1, "inter_view_mv_vert_constraint_flag": 1}},
           unit.data)

    # PPS range extension: every field zero is accepted, each field nonzero is rejected
    for format_name in ("422_10", "444_12"):
        unit = base[format_name]
        ts = unit.value(34, "transform_skip_enabled_flag")
        if not ts:
            raise SystemExit("top_streams: the %s PPS has transform skip off" % format_name)
        pps = ("pps_extension_present_flag", "pps_extension_present_flag")
        yield ("pps_range_all_off_%s" % format_name,
               unit.edited({34: [pps + (pps_extension(ts),)],
                            33: [("sps_extension_present_flag", "sps_extension_present_flag",
                                  sps_extension())]}),
               {0}, {"pps": {"pps_range_extension_flag": 1,
                             "log2_max_transform_skip_block_size_minus2": 0,
                             "cross_component_prediction_enabled_flag": 0,
                             "chroma_qp_offset_list_enabled_flag": 0,
                             "log2_sao_offset_scale_luma": 0, "log2_sao_offset_scale_chroma": 0},
                     "sps": {"sps_range_extension_flag": 1}}, unit.data)
        depth = unit.value(33, "bit_depth_luma_minus8") + 8
        for field, bits, value, error in (
                ("log2_max_transform_skip_block_size_minus2", pps_extension(ts, log2_max_ts=4), 4,
                 HDR_PARAM),
                ("cross_component_prediction_enabled_flag", pps_extension(ts, cross_component=1), 1,
                 HDR_UNSUP),
                ("chroma_qp_offset_list_enabled_flag",
                 pps_extension(ts, chroma_lists=(1, ((2, -3), (-1, 4)))), 1, HDR_UNSUP),
                ("log2_sao_offset_scale_luma", pps_extension(ts, sao_luma=max(1, depth - 10)),
                 max(1, depth - 10), HDR_UNSUP),
                ("log2_sao_offset_scale_chroma", pps_extension(ts, sao_chroma=1), 1, HDR_UNSUP)):
            yield ("pps_%s_%s" % (field.replace("_enabled_flag", ""), format_name),
                   unit.edited({34: [pps + (bits,)]}), {error}, {"pps": {field: value}},
                   unit.data)
        yield ("pps_scc_%s" % format_name, unit.edited({34: [pps + (pps_extension(ts, scc=True),)]}),
               {HDR_UNSUP}, {"pps": {"pps_scc_extension_flag": 1}}, unit.data)
        yield ("pps_extension_4bits_data_%s" % format_name,
               unit.edited({34: [pps + (pps_extension(ts, extra=(8, "0110")),)]}),
               {0}, {"pps": {"pps_extension_4bits": 8}}, unit.data)


def rext_qp_cases(args):
    """Yield init_qp_minus26 and SliceQpY cases of a 12-bit stream coded at SliceQpY 0.

    libx265 clips its QP to 0, so the slice QP is moved in the headers. The contexts are
    initialized from SliceQpY clipped to 0, so the slice data decodes as at QP 0."""
    for format_name in ("444_12", "422_8"):
        name, path = rext_base(args, format_name, "ctu=16", qp=0)
        check_legal(path)
        unit = AccessUnit(args.model, path)
        slice_qp = 26 + unit.value(34, "init_qp_minus26") + unit.value("slice", "slice_qp_delta")
        if slice_qp != 0:
            raise SystemExit("top_streams: %s has SliceQpY %d, wanted 0" % (path, slice_qp))
        low = -6 * (unit.value(33, "bit_depth_luma_minus8"))
        init = ("init_qp_minus26", "init_qp_minus26")
        delta = ("slice_qp_delta", "slice_qp_delta")
        # ffmpeg stops at an 8-bit PPS with init_qp_minus26 -50, before the slice header
        values = {"pps": {"init_qp_minus26": -50}}
        if low:
            values["slice"] = {"slice_qp_delta": 24}
        yield ("init_qp_minus50_%s" % format_name,
               unit.edited({34: [init + (se_bits(-50),)], "slice": [delta + (se_bits(24),)]}),
               {0}, values, unit.data)
        yield ("init_qp_minus51_%s" % format_name, unit.edited({34: [init + (se_bits(-51),)]}),
               {HDR_PARAM}, {"pps": {"init_qp_minus26": -51}}, unit.data)
        if low == 0:
            outside = -1 - 26 - unit.value(34, "init_qp_minus26")
            yield ("slice_qp_minus1_%s" % format_name,
                   unit.edited({"slice": [delta + (se_bits(outside),)]}),
                   {HDR_SLICE}, {"slice": {"slice_qp_delta": outside}}, unit.data)
            continue
        yield ("slice_qp_minus%d_%s" % (-low, format_name),
               unit.edited({34: [init + (se_bits(-50),)],
                            "slice": [delta + (se_bits(low + 24),)]}),
               {0}, {"pps": {"init_qp_minus26": -50}, "slice": {"slice_qp_delta": low + 24}}, unit.data)
        yield ("slice_qp_minus%d_%s" % (1 - low, format_name),
               unit.edited({34: [init + (se_bits(-50),)],
                            "slice": [delta + (se_bits(low + 23),)]}),
               {HDR_SLICE}, {"pps": {"init_qp_minus26": -50}, "slice": {"slice_qp_delta": low + 23}},
               unit.data)


# Accepted cases outside the ranges of H.265, which ffmpeg refuses to decode: init_qp_minus26 of -50
# is the lower limit at 12 bits only, and the block accepts it whatever the bit depth
REXT_OUTSIDE_H265 = ("init_qp_minus50_422_8",)


def make_rext_headers(args):
    """Crafted 4:2:2 and 4:4:4 headers: each rejection is followed by its unedited twin, and each
    accepted edit must decode with the bins of the unedited unit."""
    sequence = []
    names = []
    wanted = []
    accepted = []
    cases = list(rext_reject_cases(args)) + list(rext_qp_cases(args))
    for name, crafted, errors, values, twin in cases:
        path = os.path.join(args.out, "rext_%s.hevc" % name)
        with open(path, "wb") as handle:
            handle.write(crafted)
        check_ffmpeg_values(path, values)
        if errors == {0} and name not in REXT_OUTSIDE_H265:
            check_legal(path)
        sequence.append(crafted)
        names.append("rext_%s" % name)
        wanted.append(errors)
        if errors == {0}:
            accepted.append((len(sequence) - 1, name, twin))
        else:
            sequence.append(twin)
            names.append("rext_%s_twin" % name)
            wanted.append(ERRORS_OK)
    log("rext_headers: %d crafted access units, %d jobs" % (len(cases), len(sequence)))
    manifest = Manifest(args.model)
    jobs = manifest.add(os.path.join(args.out, "rext_headers.bin"), sequence, names, wanted,
                        explicit=True)

    # An accepted edit leaves the slice data as it was, so its bins must not change
    for index, name, twin in accepted:
        path = os.path.join(args.out, "rext_%s_unedited.hevc" % name)
        with open(path, "wb") as handle:
            handle.write(twin)
        _, _, _, unedited = run_model(args.model, path, STREAM_BASE)
        if unedited[0]["error"] or jobs[index]["bins"] != unedited[0]["bins"]:
            raise SystemExit("top_streams: %s decodes %d bins, the unedited unit %d (error %02x)"
                             % (name, jobs[index]["bins"], unedited[0]["bins"], unedited[0]["error"]))
        log("rext_headers: %s decodes the %d bins of the unedited unit" % (name, jobs[index]["bins"]))
    manifest.write(args.manifest)

# PPS rewrite streams: 4:2:0 pictures alternate with 4:4:4 pictures whose SPS has ID 1 and with
# 4:2:2 pictures that rewrite SPS 0, all under PPS 0 (name, format, source, configuration, QP)
REXT_REWRITE = (
    ("a", None, "testsrc2", "ctu=16:slices=3", 22),
    ("b", "444_12", "mandelbrot", "ctu=32", 22),
    ("c", "422_10", "testsrc2", "ctu=16:slices=2", 37),
)
REXT_REWRITE_ORDER = ("a", "b", "a", "c", "a", "b", "a", "c")


def make_rext_rewrite(args):
    frames = REXT_REWRITE_ORDER.count("a")
    units = {}
    for key, format_name, source, params, qp in REXT_REWRITE:
        name = "rext_rewrite_%s" % key
        path = os.path.join(args.out, name + ".hevc")
        full = "keyint=1:qp=%d:%s" % (qp, params)
        if format_name:
            encode_format(path, source, "208x120", frames, full, REXT_PIXEL[format_name])
        else:
            encode(path, source, "208x120", frames, full)
        with open(path, "rb") as handle:
            pictures = split_access_units(handle.read())
        units[key] = []
        for index, picture in enumerate(pictures):
            one = os.path.join(args.out, "%s_au%d.hevc" % (name, index))
            with open(one, "wb") as handle:
                handle.write(picture)
            unit = AccessUnit(args.model, one)
            if key == "b":
                picture = unit.edited({33: [("sps_seq_parameter_set_id", "sps_seq_parameter_set_id",
                                             ue_bits(1))],
                                       34: [("pps_seq_parameter_set_id", "pps_seq_parameter_set_id",
                                             ue_bits(1))]})
                with open(one, "wb") as handle:
                    handle.write(picture)
                check_ffmpeg_values(one, {"sps": {"sps_seq_parameter_set_id": 1},
                                          "pps": {"pps_seq_parameter_set_id": 1}})
            elif unit.value(34, "pps_seq_parameter_set_id") != 0:
                raise SystemExit("top_streams: %s PPS does not refer to SPS 0" % one)
            units[key].append(picture)
    sequence = []
    names = []
    used = dict((key, 0) for key in units)
    for key in REXT_REWRITE_ORDER:
        sequence.append(units[key][used[key]])
        names.append("rext_rewrite_%s_au%d" % (key, used[key]))
        used[key] += 1
    path = os.path.join(args.out, "rext_rewrite.bin")
    manifest = Manifest(args.model)
    manifest.add(path, sequence, names, explicit=True)
    check_legal(path)
    formats = [picture_fields(path + ".records", job)["chroma_format_idc"]
               for job in range(len(sequence))]
    wanted = [{"a": 1, "b": 3, "c": 2}[key] for key in REXT_REWRITE_ORDER]
    if formats != wanted:
        raise SystemExit("top_streams: rext_rewrite picture formats %s, wanted %s" % (formats, wanted))
    manifest.write(args.manifest)


REXT_SETS = {"rext_pictures": make_rext_pictures, "rext_headers": make_rext_headers,
             "rext_rewrite": make_rext_rewrite}

# Transform-skip range-extension tools of the model's encoder, each alone and all together, in
# every chroma format at 8, 10 and 12 bits: name, encoder options
TS_ALL = ("--ts-rotation --ts-context --implicit-rdpcm --explicit-rdpcm --intra-smoothing-off "
          "--bypass")
TS_TOOLS_CASES = (
    ("rotation_420_8", "--seed 301 --width 128 --height 64 --tskip --ts-rotation --density 40 --qp 22"),
    ("smoothing_422_10", "--seed 302 --width 128 --height 64 --chroma 2 --bitdepth 10 --tskip "
     "--intra-smoothing-off --qp 27"),
    ("context_444_12", "--seed 303 --width 128 --height 64 --chroma 3 --bitdepth 12 --ts-context "
     "--ts-max-log2 5 --bypass --depth-intra 2 --density 50 --qp 30"),
    ("context_420_inter", "--seed 304 --width 128 --height 64 --ctb 16 --ts-context --ts-max-log2 3 "
     "--bypass --inter --frames 3 --depth-inter 2"),
    ("implicit_420_8", "--seed 305 --width 128 --height 64 --ctb 16 --implicit-rdpcm --ts-max-log2 3 "
     "--depth-intra 2 --density 60 --qp 22"),
    ("implicit_422_12", "--seed 306 --width 128 --height 64 --chroma 2 --bitdepth 12 "
     "--implicit-rdpcm --ts-max-log2 4 --depth-intra 2 --density 60"),
    ("implicit_444_8", "--seed 307 --width 128 --height 64 --chroma 3 --implicit-rdpcm "
     "--ts-max-log2 5 --depth-intra 3 --density 60"),
    ("explicit_420_inter", "--seed 308 --width 128 --height 64 --explicit-rdpcm --tskip --inter "
     "--frames 3 --density 50"),
    ("explicit_444_bypass", "--seed 309 --width 128 --height 64 --chroma 3 --bitdepth 10 "
     "--explicit-rdpcm --ts-max-log2 4 --bypass --inter --frames 3 --depth-inter 2"),
    ("max2_420_10", "--seed 310 --width 128 --height 64 --bitdepth 10 --ts-max-log2 2"),
    ("max3_422_8_wpp", "--seed 311 --width 160 --height 96 --chroma 2 --ts-max-log2 3 --wpp "
     "--slices 2"),
    ("max4_444_10_slices", "--seed 312 --width 160 --height 96 --ctb 16 --chroma 3 --bitdepth 10 "
     "--ts-max-log2 4 --slices 3 --inter --frames 2"),
    ("max5_420_12", "--seed 313 --width 128 --height 128 --ctb 64 --bitdepth 12 --ts-max-log2 5 "
     "--depth-intra 3"),
    ("all_420_8", "--seed 314 --width 160 --height 96 --ts-max-log2 5 --inter --frames 3 --wpp "
     + TS_ALL),
    ("all_422_10", "--seed 315 --width 160 --height 96 --ctb 16 --chroma 2 --bitdepth 10 "
     "--ts-max-log2 4 --inter --frames 3 --slices 3 " + TS_ALL),
    ("all_444_12", "--seed 316 --width 160 --height 96 --chroma 3 --bitdepth 12 --ts-max-log2 5 "
     "--inter --frames 3 --wpp --slices 2 --depth-intra 2 --depth-inter 2 " + TS_ALL),
    ("all_444_8_intra", "--seed 317 --width 128 --height 64 --chroma 3 --ts-max-log2 3 --frames 2 "
     + TS_ALL),
    ("max5_444_10_cu32", "--seed 318 --width 256 --height 128 --chroma 3 --bitdepth 10 --min-cb 5 "
     "--depth-intra 0 --depth-inter 0 --ts-max-log2 5 --ts-context --density 80 --inter --frames 3"),
)

# One stream with every tool on the large build, 16 pictures so that every engine decodes some
TS_TOOLS_LARGE = (
    ("all_444_10_large", "--seed 320 --width 416 --height 240 --chroma 3 --bitdepth 10 "
     "--ts-max-log2 5 --inter --frames 16 --wpp --slices 2 " + TS_ALL),
)

# Picture record fields of the tools, with the SPS or PPS element that ffmpeg names for each
TS_FIELDS = (
    ("transform_skip_context_enabled_flag", "sps", 2, 39, 1),
    ("implicit_rdpcm_enabled_flag", "sps", 2, 40, 1),
    ("explicit_rdpcm_enabled_flag", "sps", 2, 41, 1),
    ("log2_max_transform_skip_block_size_minus2", "pps", 2, 42, 3),
    ("transform_skip_rotation_enabled_flag", "sps", 4, 6, 1),
    ("intra_smoothing_disabled_flag", "sps", 4, 7, 1),
    ("persistent_rice_adaptation_enabled_flag", "sps", 2, 44, 1),
    ("cabac_bypass_alignment_enabled_flag", "sps", 2, 45, 1),
)

# The option that turns each field on
TS_OPTIONS = {
    "--ts-context": "transform_skip_context_enabled_flag",
    "--implicit-rdpcm": "implicit_rdpcm_enabled_flag",
    "--explicit-rdpcm": "explicit_rdpcm_enabled_flag",
    "--ts-rotation": "transform_skip_rotation_enabled_flag",
    "--intra-smoothing-off": "intra_smoothing_disabled_flag",
    "--persistent-rice": "persistent_rice_adaptation_enabled_flag",
    "--bypass-align": "cabac_bypass_alignment_enabled_flag",
}


def job_words(records, job):
    """Header section words of one job in a model record file."""
    words = []
    inside = False
    for line in open(records):
        line = line.strip()
        if line.startswith("# job"):
            inside = int(line.split()[2]) == job
        elif line.startswith("#"):
            inside = inside and line == "# job %d" % job
        elif inside and line:
            words.append(int(line, 16))
    if not words or words[0] & 0xFF != 0x01:
        raise SystemExit("top_streams: job %d of %s has no picture record" % (job, records))
    return words


def ts_wanted(options):
    """Tool fields that the encoder options turn on."""
    words = options.split()
    wanted = dict((name, 0) for name, _, _, _, _ in TS_FIELDS)
    for option, name in TS_OPTIONS.items():
        if option in words:
            wanted[name] = 1
    if "--ts-max-log2" in words:
        wanted["log2_max_transform_skip_block_size_minus2"] = int(
            words[words.index("--ts-max-log2") + 1]) - 2
    return wanted


def check_ts_fields(path, records, jobs, wanted):
    """The tool fields of the options are in ffmpeg's SPS and PPS and in every picture record."""
    sections = ffmpeg_headers(path)
    found = {}
    for name, kind, _, _, _ in TS_FIELDS:
        fields = [values for section, values in sections if section == kind]
        if not fields:
            raise SystemExit("top_streams: ffmpeg finds no %s in %s" % (kind, path))
        found[name] = fields[-1].get(name, 0)
    if found != wanted:
        raise SystemExit("top_streams: ffmpeg reads the tools %s in %s, the options give %s"
                         % (found, path, wanted))
    for job in range(jobs):
        words = job_words(records, job)
        fields = dict((name, (words[word] >> lsb) & mask) for name, _, word, lsb, mask in TS_FIELDS)
        if fields != wanted:
            raise SystemExit("top_streams: %s job %d picture record tools %s, ffmpeg gives %s"
                             % (path, job, fields, wanted))
    log("%s: picture records carry the tools %s" % (os.path.basename(path), wanted))


def encode_checked(args, name, options):
    """One stream of the model's encoder, decoded by ffmpeg and with its headers traced."""
    # Code cu_qp_delta in every stream, because ffmpeg reports a slip in the slice data mostly as a
    # CuQpDeltaVal out of range
    if "--qp-delta" not in options.split():
        options += " --qp-delta"
    path = os.path.join(args.out, name + ".hevc")
    log("encoding %s: %s" % (name, options))
    subprocess.run([args.model, "encode"] + options.split() + ["-o", path], check=True,
                   stdout=subprocess.DEVNULL)
    check_legal(path)
    subprocess.run([sys.executable, os.path.join(os.path.dirname(__file__), "hdr_compare.py"),
                    "--model", args.model, path], check=True, stdout=subprocess.DEVNULL)
    return path


def make_ts_tools(args, cases):
    manifest = Manifest(args.model)
    for name, options in cases:
        path = encode_checked(args, "ts_" + name, options)
        with open(path, "rb") as handle:
            units = split_access_units(handle.read())
        bin_path = os.path.join(args.out, "ts_%s.bin" % name)
        manifest.add(bin_path, units, ["ts_%s_au%d" % (name, k) for k in range(len(units))])
        check_ts_fields(path, bin_path + ".records", len(units), ts_wanted(options))
    manifest.write(args.manifest)


# One-picture streams under SPS 0 and PPS 0: transform skip without range extensions alternates
# with pictures whose SPS and PPS turn the tools on, so each PPS rewrite turns them on or off
TS_REWRITE = {
    "a": "--width 208 --height 120 --ctb 16 --slices 3 --tskip",
    "b": "--width 208 --height 120 --ts-max-log2 5 " + TS_ALL,
    "c": "--width 208 --height 120 --chroma 2 --bitdepth 10 --ts-max-log2 3 --implicit-rdpcm "
         "--ts-context",
}
TS_REWRITE_ORDER = ("a", "b", "a", "c", "a", "b", "a", "c")


def make_ts_rewrite(args):
    sequence = []
    names = []
    wanted = []
    for index, key in enumerate(TS_REWRITE_ORDER):
        options = "--seed %d %s" % (340 + index, TS_REWRITE[key])
        name = "ts_rewrite_%d%s" % (index, key)
        path = encode_checked(args, name, options)
        with open(path, "rb") as handle:
            units = split_access_units(handle.read())
        if len(units) != 1:
            raise SystemExit("top_streams: %s holds %d access units" % (path, len(units)))
        _, _, _, jobs = run_model(args.model, path, STREAM_BASE)
        check_ts_fields(path, path + ".records", 1, ts_wanted(options))
        sequence.append(units[0])
        names.append(name)
        wanted.append(ts_wanted(options))
    manifest = Manifest(args.model)
    path = os.path.join(args.out, "ts_rewrite.bin")
    manifest.add(path, sequence, names, explicit=True)
    check_legal(path)
    for job, fields in enumerate(wanted):
        words = job_words(path + ".records", job)
        got = dict((name, (words[word] >> lsb) & mask) for name, _, word, lsb, mask in TS_FIELDS)
        if got != fields:
            raise SystemExit("top_streams: ts_rewrite job %d picture record tools %s, wanted %s"
                             % (job, got, fields))
    manifest.write(args.manifest)


TS_SETS = {"ts_tools": lambda args: make_ts_tools(args, TS_TOOLS_CASES),
           "ts_tools_large": lambda args: make_ts_tools(args, TS_TOOLS_LARGE),
           "ts_rewrite": make_ts_rewrite}

# Persistent Rice adaptation with the transform-skip tools and cu_transquant_bypass_flag, so that
# every sbType meets its counter, in every chroma format at 8, 10 and 12 bits: name, encoder options
RICE_LEVELS = "--large-levels 90"
RICE_TOOLS_CASES = (
    ("420_8", "--seed 401 --width 128 --height 64 --persistent-rice --tskip --bypass --density 60 "
     "--qp 22"),
    ("420_10_levels", "--seed 402 --width 128 --height 64 --bitdepth 10 --persistent-rice "
     "--ts-max-log2 5 --bypass --min-cb 5 --depth-intra 0 --density 90 --qp 4 " + RICE_LEVELS),
    ("422_10", "--seed 403 --width 160 --height 96 --ctb 16 --chroma 2 --bitdepth 10 "
     "--persistent-rice --ts-max-log2 4 --bypass --inter --frames 3 --slices 3 --density 60"),
    ("422_12_levels", "--seed 404 --width 128 --height 64 --chroma 2 --bitdepth 12 "
     "--persistent-rice --ts-max-log2 3 --ts-context --implicit-rdpcm --bypass --density 80 --qp 10 "
     + RICE_LEVELS),
    ("444_8_all", "--seed 405 --width 160 --height 96 --chroma 3 --persistent-rice --ts-max-log2 5 "
     "--inter --frames 3 --wpp --slices 2 " + TS_ALL),
    ("444_12_levels", "--seed 406 --width 256 --height 128 --chroma 3 --bitdepth 12 "
     "--persistent-rice --ts-max-log2 5 --bypass --min-cb 5 --depth-intra 0 --depth-inter 0 "
     "--density 90 --qp 4 --inter --frames 3 " + RICE_LEVELS),
    ("422_8_mid", "--seed 408 --width 128 --height 64 --chroma 2 --persistent-rice --tskip --bypass "
     "--density 60 --qp 22 --large-levels 20 --frames 2"),
    ("444_10_wpp_dep", "--seed 407 --width 208 --height 120 --ctb 16 --chroma 3 --bitdepth 10 "
     "--persistent-rice --tskip --bypass --wpp --slices 4 --dep-slices --density 70 --escapes"),
)

# One 4:4:4 stream on the large build, 16 pictures so that every engine decodes some
RICE_TOOLS_LARGE = (
    ("444_10_large", "--seed 420 --width 416 --height 240 --chroma 3 --bitdepth 10 "
     "--persistent-rice --ts-max-log2 5 --inter --frames 16 --wpp --slices 2 --large-levels 40 " + TS_ALL),
)

# Segments of a 208x120 picture of 16x16 CTBs with wavefronts (13 CTBs a row) in three slices:
# dependent segments that start inside a row take the counters of the segment before, and those at
# a row start take them from the row above. A slice that starts inside a row must end in that row
# (ITU-T H.265, 7.4.7.1), so every slice starts at a row start.
RICE_SEGMENTS = "0,5d,13d,30d,33d,39,45d,52d,60d,65,78d,83d,91d"
RICE_SYNC = ("--width 208 --height 120 --ctb 16 --wpp --dep-slices --segments %s --density 70 "
             "--qp-delta --escapes" % RICE_SEGMENTS)

# Wavefront pictures with dependent segments: three pictures of one stream with the tool, then
# one-picture streams under SPS 0 and PPS 0 whose SPS turns the tool on and off from picture to
# picture: name, encoder options
RICE_SYNC_FIRST = ("sync_420_inter", "--seed 430 --persistent-rice --inter --frames 3 " + RICE_SYNC)
RICE_SYNC_ALTERNATE = {
    "a": "--persistent-rice --tskip --bypass " + RICE_SYNC,
    "b": "--tskip --bypass " + RICE_SYNC,
    "c": "--chroma 3 --bitdepth 10 --persistent-rice --ts-max-log2 4 --bypass " + RICE_SYNC,
}
RICE_SYNC_ORDER = ("a", "b", "c", "b", "a", "b", "c", "b")

# Fields of the model's summary line of each job
RICE_SUMMARY = ("rice_max", "stat_coeff_max", "rice_starts_above4")


def rice_summary(summary):
    """The persistent Rice fields of the model's summary line of each job."""
    jobs = []
    for line in open(summary):
        fields = line.split()
        if not fields or fields[0] != "job":
            continue
        values = dict(zip(fields[2::2], fields[3::2]))
        missing = [name for name in RICE_SUMMARY if name not in values]
        if missing:
            raise SystemExit("top_streams: the model's summary %s has no %s" % (summary, missing))
        jobs.append(dict((name, int(values[name], 0)) for name in RICE_SUMMARY))
    return jobs


def make_rice_tools(args, cases, reach):
    """Encoder streams with the tool; reach names the summary fields that some job must make nonzero
    and the Rice parameter and counter that some job must reach."""
    manifest = Manifest(args.model)
    found = dict((name, 0) for name in RICE_SUMMARY)
    for name, options in cases:
        path = encode_checked(args, "rice_" + name, options)
        with open(path, "rb") as handle:
            units = split_access_units(handle.read())
        bin_path = os.path.join(args.out, "rice_%s.bin" % name)
        manifest.add(bin_path, units, ["rice_%s_au%d" % (name, k) for k in range(len(units))])
        check_ts_fields(path, bin_path + ".records", len(units), ts_wanted(options))
        for job in rice_summary(bin_path + ".summary"):
            for field, value in job.items():
                found[field] = max(found[field], value)
        log("rice_%s: largest cRiceParam %d and StatCoeff %d so far, %d sub-blocks starting above 4"
            % (name, found["rice_max"], found["stat_coeff_max"], found["rice_starts_above4"]))
    for field, least in reach:
        if found[field] < least:
            raise SystemExit("top_streams: the streams reach %s %d, at least %d is needed"
                             % (field, found[field], least))
    manifest.write(args.manifest)


def sync_pictures(args, prefix, first, order, alternate, seed_base, encode):
    """The pictures of a sync test: every access unit of the first stream, then one picture of each
    alternate stream, with the tool fields that each picture record must carry."""
    sequence = []
    names = []
    wanted = []
    name, options = first
    path = encode(args, prefix + "_" + name, options)
    with open(path, "rb") as handle:
        units = split_access_units(handle.read())
    for index, unit in enumerate(units):
        sequence.append(unit)
        names.append("%s_%s_au%d" % (prefix, name, index))
        wanted.append(ts_wanted(options))
    for index, key in enumerate(order):
        options = "--seed %d %s" % (seed_base + index, alternate[key])
        name = "%s_sync_%d%s" % (prefix, index, key)
        path = encode(args, name, options)
        with open(path, "rb") as handle:
            units = split_access_units(handle.read())
        if len(units) != 1:
            raise SystemExit("top_streams: %s holds %d access units" % (path, len(units)))
        run_model(args.model, path, STREAM_BASE)
        check_ts_fields(path, path + ".records", 1, ts_wanted(options))
        sequence.append(units[0])
        names.append(name)
        wanted.append(ts_wanted(options))
    return sequence, names, wanted


def check_sync_fields(test, path, wanted, flag):
    """Require each picture record of a sync test to carry its own tool fields."""
    for job, fields in enumerate(wanted):
        words = job_words(path + ".records", job)
        got = dict((field, (words[word] >> lsb) & mask) for field, _, word, lsb, mask in TS_FIELDS)
        if got != fields:
            raise SystemExit("top_streams: %s job %d picture record tools %s, wanted %s"
                             % (test, job, got, fields))
    log("%s: %d pictures, the tool in %d" % (test, len(wanted), sum(f[flag] for f in wanted)))


def make_rice_sync(args):
    """Wavefront pictures with dependent segments, and an SPS that turns the tool on and off while
    the previous picture is decoding."""
    sequence, names, wanted = sync_pictures(args, "rice", RICE_SYNC_FIRST, RICE_SYNC_ORDER,
                                            RICE_SYNC_ALTERNATE, 440, encode_checked)
    manifest = Manifest(args.model)
    path = os.path.join(args.out, "rice_sync.bin")
    manifest.add(path, sequence, names, explicit=True)
    check_legal(path)

    # Each picture carries its own flag; the testbench requires the counters carried over rows and
    # into dependent segments, which the model's summary does not give
    check_sync_fields("rice_sync", path, wanted, "persistent_rice_adaptation_enabled_flag")
    manifest.write(args.manifest)


RICE_SETS = {"rice_tools": lambda args: make_rice_tools(
                 args, RICE_TOOLS_CASES,
                 (("rice_starts_above4", 1), ("rice_max", 14), ("stat_coeff_max", 56))),
             "rice_tools_large": lambda args: make_rice_tools(
                 args, RICE_TOOLS_LARGE, (("rice_starts_above4", 1),)),
             "rice_sync": make_rice_sync}

# Bypass alignment: encoder streams with the tool in every chroma format at 8, 10 and 12 bits,
# intra and with P and B slices, with wavefronts, tiles, several slices and dependent segments,
# persistent Rice adaptation on and off, escape-heavy and large levels, and levels of 1 to 4 only,
# whose codes all fit one cycle of the bin core: name, encoder options
ALIGN_TOOLS_CASES = (
    ("420_8", "--seed 501 --width 128 --height 64 --bypass-align --density 60 --qp 22"),
    ("420_8_escapes_dep", "--seed 502 --width 208 --height 120 --ctb 16 --bypass-align --slices 3 "
     "--dep-slices --escapes --density 80 --qp 10"),
    ("420_10_rice_levels", "--seed 503 --width 128 --height 64 --bitdepth 10 --bypass-align "
     "--persistent-rice --tskip --bypass --min-cb 5 --depth-intra 0 --density 90 --qp 4 "
     "--large-levels 90"),
    ("420_12_tiles_inter", "--seed 504 --width 192 --height 96 --ctb 16 --bitdepth 12 --bypass-align "
     "--tiles 2 2 --slices 2 --inter --frames 3 --pcm --density 60"),
    ("422_8_wpp", "--seed 505 --width 160 --height 96 --ctb 16 --chroma 2 --bypass-align --wpp "
     "--slices 2 --escapes --density 70"),
    ("422_10_rice_inter", "--seed 506 --width 160 --height 96 --ctb 16 --chroma 2 --bitdepth 10 "
     "--bypass-align --persistent-rice --inter --frames 3 --slices 3 --density 60 --large-levels 20"),
    ("422_12_levels", "--seed 507 --width 128 --height 64 --chroma 2 --bitdepth 12 --bypass-align "
     "--ts-max-log2 3 --ts-context --implicit-rdpcm --bypass --density 80 --qp 10 --large-levels 40"),
    ("444_8_all_inter", "--seed 508 --width 160 --height 96 --chroma 3 --bypass-align "
     "--persistent-rice --ts-max-log2 5 --inter --frames 3 --wpp --slices 2 " + TS_ALL),
    ("444_10_wpp_dep", "--seed 509 --width 208 --height 120 --ctb 16 --chroma 3 --bitdepth 10 "
     "--bypass-align --tskip --bypass --wpp --slices 4 --dep-slices --density 70 --escapes"),
    ("444_12_levels_inter", "--seed 510 --width 256 --height 128 --chroma 3 --bitdepth 12 "
     "--bypass-align --persistent-rice --ts-max-log2 5 --bypass --min-cb 5 --depth-intra 0 "
     "--depth-inter 0 --density 90 --qp 4 --inter --frames 3 --large-levels 90"),
    ("420_8_amp_no_sdh", "--seed 511 --width 128 --height 64 --bypass-align --no-sdh --amp --inter "
     "--frames 2 --density 40 --qp 30"),
    ("420_8_small_levels", "--seed 512 --width 64 --height 32 --bypass-align --large-levels 100 "
     "--escape-levels 1 4 --density 60"),
)

# One 4:4:4 stream on the large build, 16 pictures so that every engine decodes some
ALIGN_TOOLS_LARGE = (
    ("444_10_large", "--seed 520 --width 416 --height 240 --chroma 3 --bitdepth 10 --bypass-align "
     "--persistent-rice --ts-max-log2 5 --inter --frames 16 --wpp --slices 2 --large-levels 40 "
     + TS_ALL),
)

# Field of the model's summary line of each job
ALIGNED_GROUPS = "aligned_groups"
ERR_ALIGN_OFFSET = 0x0E


def cabac_checked(args, path):
    """Aligned groups of a stream whose bins the independent CABAC checker decodes again."""
    result = subprocess.run([sys.executable, os.path.join(os.path.dirname(__file__), "cabac_check.py"),
                             path, "--model", args.model], stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    found = re.search(r": pass jobs \d+ segments \d+ bins \d+ aligned (\d+)", result.stdout)
    if result.returncode != 0 or not found:
        raise SystemExit("top_streams: the CABAC checker fails %s: %s"
                         % (path, result.stdout.strip()[-300:]))
    return int(found.group(1))


def encode_aligned(args, name, options):
    """One aligned stream of the model's encoder. ffmpeg does not implement the tool, so it decodes
    the --align-twin stream of the undamaged options instead, both headers must match ffmpeg's
    trace_headers, and the model must decode the undamaged stream and its twin to the same
    records. The CABAC checker must decode the bins of the stream and of its undamaged copy again,
    with the aligned groups of the model's summary in the undamaged copy. Returns the stream and
    its undamaged copy, the same file for undamaged options."""
    if "--qp-delta" not in options.split():
        options += " --qp-delta"
    path = os.path.join(args.out, name + ".hevc")
    clean = path
    twin = os.path.join(args.out, name + "_twin.hevc")
    log("encoding %s: %s" % (name, options))
    subprocess.run([args.model, "encode"] + options.split() + ["-o", path], check=True,
                   stdout=subprocess.DEVNULL)
    legal = undamaged(options)
    if legal != options.split():
        clean = os.path.join(args.out, name + "_clean.hevc")
        subprocess.run([args.model, "encode"] + legal + ["-o", clean], check=True,
                       stdout=subprocess.DEVNULL)
    subprocess.run([args.model, "encode"] + legal + ["--align-twin", "-o", twin], check=True,
                   stdout=subprocess.DEVNULL)
    check_legal(twin)
    for stream in (clean, twin):
        subprocess.run([sys.executable, os.path.join(os.path.dirname(__file__), "hdr_compare.py"),
                        "--model", args.model, stream], check=True, stdout=subprocess.DEVNULL)
    errors = align_records.twin_errors(args.model, clean, twin)
    if errors:
        raise SystemExit("top_streams: %s and its twin differ: %s" % (name, "; ".join(errors[:3])))
    _, _, _, jobs = run_model(args.model, clean, STREAM_BASE)
    groups = sum(int(job["fields"][ALIGNED_GROUPS]) for job in jobs)
    checked = cabac_checked(args, clean)
    if checked != groups:
        raise SystemExit("top_streams: the CABAC checker finds %d aligned groups in %s, the model %d"
                         % (checked, clean, groups))
    if clean != path:
        cabac_checked(args, path)
    return path, clean


def make_align_tools(args, cases):
    """Encoder streams with the tool, each checked as encode_aligned says, with the tool fields of
    every picture record and aligned groups in every stream."""
    manifest = Manifest(args.model)
    total = 0
    for name, options in cases:
        path, _ = encode_aligned(args, "align_" + name, options)
        with open(path, "rb") as handle:
            units = split_access_units(handle.read())
        bin_path = os.path.join(args.out, "align_%s.bin" % name)
        jobs = manifest.add(bin_path, units, ["align_%s_au%d" % (name, k) for k in range(len(units))],
                            trace=True)
        check_ts_fields(path, bin_path + ".records", len(units), ts_wanted(options))
        groups = sum(job["trace_groups"] for job in jobs)
        if groups == 0:
            raise SystemExit("top_streams: align_%s has no aligned group" % name)
        total += groups
        log("align_%s: %d aligned groups in %d pictures, %d so far" % (name, groups, len(jobs), total))
    manifest.write(args.manifest)


# Wavefront pictures with dependent segments, as in rice_sync: three pictures of one stream with
# the tool, then one-picture streams under SPS 0 and PPS 0 whose SPS turns it on and off from one
# picture to the next, with and without persistent Rice adaptation: name, encoder options
ALIGN_SYNC_FIRST = ("sync_420_inter", "--seed 450 --bypass-align --persistent-rice --inter --frames 3 "
                    + RICE_SYNC)
ALIGN_SYNC_ALTERNATE = {
    "a": "--bypass-align --persistent-rice --tskip --bypass " + RICE_SYNC,
    "b": "--tskip --bypass " + RICE_SYNC,
    "c": "--chroma 3 --bitdepth 10 --bypass-align --ts-max-log2 4 --bypass " + RICE_SYNC,
    "d": "--chroma 2 --bitdepth 12 --persistent-rice --tskip " + RICE_SYNC,
}
ALIGN_SYNC_ORDER = ("a", "b", "c", "d", "a", "d", "c", "b")


def check_aligned_segments(path, jobs, wanted):
    """Every slice segment of each picture with the tool has an aligned group in the bin trace."""
    for index, job in enumerate(jobs):
        if not wanted[index]["cabac_bypass_alignment_enabled_flag"]:
            continue
        missing = [seg for seg, groups in sorted(job["segment_groups"].items()) if groups == 0]
        if missing:
            raise SystemExit("top_streams: %s job %d has no aligned group in segments %s"
                             % (path, index, missing))


def encode_sync_aligned(args, name, options):
    """A picture of align_sync: checked through its twin when it carries the tool"""
    if "--bypass-align" in options.split():
        return encode_aligned(args, name, options)[0]
    return encode_checked(args, name, options)


def make_align_sync(args):
    """Wavefront pictures with dependent segments, and an SPS that turns the tool on and off while
    the previous picture is decoding."""
    sequence, names, wanted = sync_pictures(args, "align", ALIGN_SYNC_FIRST, ALIGN_SYNC_ORDER,
                                            ALIGN_SYNC_ALTERNATE, 460, encode_sync_aligned)
    manifest = Manifest(args.model)
    path = os.path.join(args.out, "align_sync.bin")
    jobs = manifest.add(path, sequence, names, explicit=True, trace=True)
    check_aligned_segments(path, jobs, wanted)

    # Each picture carries its own flags
    check_sync_fields("align_sync", path, wanted, "cabac_bypass_alignment_enabled_flag")
    manifest.write(args.manifest)


# Damaged aligned streams: --align-offset SEG leaves ivlOffset at 256 or more at the first aligned
# group of segment SEG, --wrap-level plants a remaining-level code that no level fits inside an
# aligned group, and large levels of 32768 give a TransCoeffLevel out of range: name, encoder
# options, error of the damaged pictures. Each stream is followed by its undamaged copy, which
# keeps its large levels within range.
ALIGN_DAMAGED_CASES = (
    ("offset_first", "--seed 601 --width 128 --height 64 --ctb 16 --bypass-align --escapes "
     "--density 60 --align-offset 0", ERR_ALIGN_OFFSET),
    ("offset_slice2", "--seed 602 --width 208 --height 120 --ctb 16 --slices 3 --bypass-align "
     "--density 60 --align-offset 2", ERR_ALIGN_OFFSET),
    ("offset_wpp_dep_444", "--seed 603 --width 208 --height 120 --ctb 16 --chroma 3 --bitdepth 10 "
     "--wpp --slices 2 --dep-slices --bypass-align --escapes --density 70 --align-offset 1",
     ERR_ALIGN_OFFSET),
    ("offset_422_12_rice", "--seed 604 --width 128 --height 64 --chroma 2 --bitdepth 12 "
     "--bypass-align --persistent-rice --large-levels 40 --align-offset 0", ERR_ALIGN_OFFSET),
    ("offset_inter", "--seed 605 --width 128 --height 64 --bypass-align --inter --frames 3 "
     "--slices 2 --align-offset 1", ERR_ALIGN_OFFSET),
    ("wrap_level", "--seed 606 --width 128 --height 64 --ctb 16 --slices 3 --bypass-align --escapes "
     "--density 70 --qp 8 --frames 2 --wrap-level 1", 0x06),
    ("level_range", "--seed 607 --width 128 --height 64 --ctb 16 --slices 2 --bypass-align "
     "--large-levels 5 --escape-levels 32768 32768 --density 60 --frames 2", 0x04),
)

# Aligned stream of three slices whose second picture takes the damage kinds of the damaged test
ALIGN_DAMAGE_BASE = ("--seed 610 --width 208 --height 120 --ctb 16 --slices 3 --bypass-align "
                     "--escapes --density 70 --frames 6")

# Escape-heavy aligned picture cut after every byte of its slice data
ALIGN_OVERRUN_SWEEP = ("--seed 612 --width 64 --height 32 --ctb 16 --max-tb 3 --bypass-align "
                       "--escapes --density 90 --frames 2 --qp-delta")


def make_align_damaged(args):
    manifest = Manifest(args.model)
    generator = random.Random(args.seed)
    sequence = []
    names = []
    wanted = []
    damaged_jobs = []
    for name, options, error in ALIGN_DAMAGED_CASES:
        path, clean = encode_aligned(args, "align_damaged_" + name, options)
        with open(path, "rb") as handle:
            units = split_access_units(handle.read())
        with open(clean, "rb") as handle:
            good = split_access_units(handle.read())
        _, _, _, jobs = run_model(args.model, path, STREAM_BASE)
        errors = [job["error"] for job in jobs]
        if error not in errors or set(errors) - {0, error}:
            raise SystemExit("top_streams: align_damaged_%s gives errors %s, wanted %02x"
                             % (name, errors, error))
        for k, unit in enumerate(units):
            damaged_jobs.append(len(sequence))
            sequence.append(unit)
            names.append("align_damaged_%s_au%d" % (name, k))
            wanted.append({errors[k]})
        for k, unit in enumerate(good):
            sequence.append(unit)
            names.append("align_damaged_%s_good%d" % (name, k))
            wanted.append(ERRORS_OK)

    # Every damage kind of the damaged test on the second picture, with the parameter sets of the
    # first in front as libx265 repeats them, each followed by a good picture
    path, _ = encode_aligned(args, "align_damage_base", ALIGN_DAMAGE_BASE)
    with open(path, "rb") as handle:
        units = split_access_units(handle.read())
    sequence.append(units[0])
    names.append("align_damage_base_au0")
    wanted.append(ERRORS_OK)
    second = units[0][:slices_of(units[0])[0]["zero"]] + units[1]
    kinds = list(damage_kinds(second, generator))
    for index, (kind, damaged, errors) in enumerate(kinds):
        # A missing PPS needs an empty slot, which only reset gives
        if kind == "missing_pps":
            continue
        for attempt in range(20):
            probe = os.path.join(args.out, "align_probe.bin")
            with open(probe, "wb") as handle:
                handle.write(units[0] + damaged)
            _, _, _, jobs = run_model(args.model, probe, STREAM_BASE)
            if len(jobs) == 2 and jobs[-1]["error"] != 0:
                break
            damaged = list(damage_kinds(second, generator))[index][1]
        else:
            raise SystemExit("top_streams: %s damage had no effect" % kind)
        damaged_jobs.append(len(sequence))
        sequence.append(damaged)
        names.append("align_damage_base_%s" % kind)
        wanted.append(errors if errors else set(range(1, 256)))
        sequence.append(units[1 + (index % (len(units) - 1))])
        names.append("align_damage_base_good%d" % index)
        wanted.append(ERRORS_OK)

    jobs = manifest.add(os.path.join(args.out, "align_damaged.bin"), sequence, names, wanted,
                        trace=True)
    inside = [names[k] for k in damaged_jobs if jobs[k]["group_aborts"]]
    if not inside:
        raise SystemExit("top_streams: no damaged job of align_damaged aborts inside an aligned group")
    log("align_damaged: %d damaged jobs, %d abort inside an aligned group: %s"
        % (len(damaged_jobs), len(inside), ", ".join(inside)))
    manifest.write(args.manifest)


def make_align_overrun_sweep(args):
    # Check the intact stream, which the sweep then encodes again and cuts
    encode_aligned(args, "align_overrun_sweep", ALIGN_OVERRUN_SWEEP)
    jobs = make_overrun_sweep(args, "align_overrun_sweep", ALIGN_OVERRUN_SWEEP, trace=True)
    inside = sum(1 for job in jobs if job["group_aborts"])
    if not inside:
        raise SystemExit("top_streams: no cut of align_overrun_sweep aborts inside an aligned group")
    log("align_overrun_sweep: %d of %d cuts abort inside an aligned group" % (inside, len(jobs) - 1))


ALIGN_SETS = {"align_tools": lambda args: make_align_tools(args, ALIGN_TOOLS_CASES),
              "align_tools_large": lambda args: make_align_tools(args, ALIGN_TOOLS_LARGE),
              "align_sync": make_align_sync,
              "align_damaged": make_align_damaged,
              "align_overrun_sweep": make_align_overrun_sweep}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("set", choices=("natural", "natural_wpp", "natural_gop",
                                        "natural_gop_main10", "natural_gop16", "natural_gop32",
                                        "perf", "damaged", "rewrite",
                                        "ring", "large", "gop_large", "aggregate", "gop_aggregate",
                                        "encoder", "limits_large", "limits_small", "gate",
                                        "entry_small", "entry_large", "entry_damaged_small",
                                        "entry_damaged_large", "entry_early_small",
                                        "entry_early_large", "entry_full_large",
                                        "header_errors", "ps_slots", "slice_checks", "slice_pps",
                                        "slice_pps_dependent_gap", "slice_dependent", "saved_sets",
                                        "saved_sets_rows", "saved_sets_left",
                                        "overflow", "startup", "short_units", "dispatch",
                                        "overrun_sweep", "natural_rext", "natural_rext_gop",
                                        "perf_rext", "large_rext", "aggregate_rext")
                        + tuple(REXT_SETS) + tuple(TS_SETS) + tuple(RICE_SETS) + tuple(ALIGN_SETS))
    parser.add_argument("--out", required=True)
    parser.add_argument("--model", required=True)
    parser.add_argument("--manifest", required=True)
    parser.add_argument("--qp", type=int, action="append")
    parser.add_argument("--frames", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--chroma", type=int, choices=(1, 2, 3), default=1)
    parser.add_argument("--bitdepth", type=int, choices=(8, 10, 12), action="append")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    args.qp = args.qp or [22, 37]
    args.bitdepths = args.bitdepth or list(REXT_BITDEPTHS)
    args.bitdepth = args.bitdepths[0] if args.bitdepth else 8
    if args.chroma == 1 and "_rext" in args.set:
        raise SystemExit("top_streams: %s needs --chroma 2 or 3" % args.set)
    if args.set == "natural":
        make_natural(args, NATURAL)
    elif args.set == "perf":
        make_natural(args, PERF)
    elif args.set == "natural_wpp":
        make_natural(args, NATURAL_WPP)
    elif args.set == "natural_gop":
        make_natural(args, GOP, gop=True)
    elif args.set in GOP_CTB:
        make_natural(args, GOP_CTB[args.set], gop=True)
    elif args.set == "natural_gop_main10":
        args.bitdepth = 10
        make_natural(args, GOP_MAIN10, gop=True)
    elif args.set == "damaged":
        make_damaged(args)
    elif args.set == "rewrite":
        make_rewrite(args)
    elif args.set == "ring":
        make_single(args, "testsrc2", NATURAL[0], 37, 64)
    elif args.set == "large":
        make_single(args, "mandelbrot", NATURAL[1], 22, 16)
    elif args.set == "gop_large":
        make_single(args, "testsrc2", NATURAL[1], 22, 16, gop=True)
    elif args.set == "encoder":
        make_encoder_cases(args)
    elif args.set == "gop_aggregate":
        make_aggregate(args, gop=True)
    elif args.set in LIMITS:
        make_limits(args)
    elif args.set in ENTRY:
        make_entry(args)
    elif args.set == "header_errors":
        make_header_errors(args)
    elif args.set == "ps_slots":
        make_ps_slots(args)
    elif args.set == "slice_checks":
        make_slice_checks(args)
    elif args.set in ("slice_pps", "slice_pps_dependent_gap"):
        make_slice_pps(args)
    elif args.set == "slice_dependent":
        make_slice_dependent(args)
    elif args.set in SAVED_SETS_GAPS:
        make_saved_sets(args)
    elif args.set == "overflow":
        make_overflow(args)
    elif args.set == "startup":
        make_startup(args)
    elif args.set == "overrun_sweep":
        make_overrun_sweep(args)
    elif args.set == "short_units":
        make_short_units(args)
    elif args.set == "dispatch":
        make_dispatch(args)
    elif args.set in REXT_SETS:
        REXT_SETS[args.set](args)
    elif args.set in TS_SETS:
        TS_SETS[args.set](args)
    elif args.set in RICE_SETS:
        RICE_SETS[args.set](args)
    elif args.set in ALIGN_SETS:
        ALIGN_SETS[args.set](args)
    elif args.set == "natural_rext":
        make_rext(args, REXT_INTRA)
    elif args.set == "natural_rext_gop":
        make_rext(args, REXT_GOP, gop=True)
    elif args.set == "perf_rext":
        make_natural(args, PERF, bitdepths=args.bitdepths)
    elif args.set == "large_rext":
        make_single(args, "mandelbrot", NATURAL[1], 22, 16)
    elif args.set == "aggregate_rext":
        make_aggregate(args)
    elif args.set == "gate":
        make_single(args, "testsrc2", NATURAL[0], 37, 1)
    else:
        make_aggregate(args)
    return 0


if __name__ == "__main__":
    sys.exit(main())
