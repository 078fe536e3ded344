#!/usr/bin/env python3
# Header path test streams

import os
import subprocess
import sys

import craft
from craft import Nal, nal_type

BASE = 0x10000
NATURAL = [
    ('intra_wpp', 'testsrc2=size=208x120:rate=25', 3, 'slices=2:wpp=1:scaling-list=default'),
    ('qp22_b', 'testsrc2=size=320x240:rate=25', 6, 'qp=22:ctu=32:bframes=3:weightp=1:weightb=1:slices=3:wpp=1'),
    ('qp37_ctu16', 'mandelbrot=size=416x240:rate=25', 5, 'qp=37:ctu=16:slices=4:wpp=1:cbqpoffs=2:crqpoffs=-2'),
    ('noise_cra', 'nullsrc=s=200x136,geq=random(1)*255:128:128', 6,
     'ctu=64:keyint=3:min-keyint=3:open-gop=1:bframes=2:scenecut=0'),
    ('main10_tools', 'testsrc2=size=176x144:rate=25', 3,
     'ctu=32:tskip=1:cu-lossless=1:amp=1:rect=1:signhide=1:scaling-list=default', '-pix_fmt yuv420p10le'),
]

# Picture sizes one CTB over and exactly at the limits, for the large and the small build
SIZES = {
    'large': ['w_over_large 8256x64 64', 'w_limit_large 8192x64 64', 'h_over 64x4384 64', 'h_limit 64x4320 64',
              'w_over_large_ctb16 8208x32 16', 'w_limit_large_ctb16 8192x32 16'],
    'small': ['w_over_small 4160x64 64', 'w_limit_small 4096x64 64', 'h_over 64x4384 64', 'h_limit 64x4320 64',
              'w_over_small_ctb16 4112x32 16', 'w_limit_small_ctb16 4096x32 16'],
}


def model(*args):
    result = subprocess.run([MODEL, 'decode'] + [str(a) for a in args], capture_output=True, text=True)
    if result.returncode not in (0, 1):
        sys.exit('make_streams: the model failed on %s: %s' % (args[0], result.stderr.strip()))
    return [dict(zip(line.split()[0::2], line.split()[1::2])) for line in result.stdout.splitlines()]


# Encode with libx265 once
def encode(out, name, source, frames, params, extra=''):
    path = os.path.join(out, name + '.hevc')
    if not os.path.exists(path):
        subprocess.run(['ffmpeg', '-hide_banner', '-y', '-f', 'lavfi', '-i', source, '-frames:v', str(frames)] +
                       extra.split() + ['-c:v', 'libx265', '-preset', 'ultrafast', '-x265-params', 'log-level=0:' + params,
                                        path], check=True, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    return split(path, name)


# Encode with the model's encoder
def encode_model(out, name, options):
    path = os.path.join(out, name + '.hevc')
    subprocess.run([MODEL, 'encode'] + options.split() + ['-o', path], check=True, stdout=subprocess.DEVNULL)
    return split(path, name)


# Split a stream into access units with the trace of every NAL unit
def split(path, name):
    trace = subprocess.run(['ffmpeg', '-hide_banner', '-i', path, '-c', 'copy', '-bsf:v', 'trace_headers', '-f', 'null',
                            '-'], check=True, capture_output=True, text=True).stderr
    data = open(path, 'rb').read()
    print('make_streams: %s, %d bytes' % (name, len(data)))
    jobs = [(int(job['offset']), int(job['length'])) for job in model(path, '--summary')]
    return craft.stream_aus(data, craft.parse_trace(trace), jobs)


# Fixed-length reader of an RBSP past its NAL unit header
class Reader:
    def __init__(self, rbsp):
        self.bits = ''.join('{:08b}'.format(b) for b in rbsp)
        self.pos = 16

    def u(self, n):
        if self.pos + n > len(self.bits):
            raise IndexError
        self.pos += n
        return int(self.bits[self.pos - n:self.pos] or '0', 2)

    def ue(self):
        zeros = 0
        while self.u(1) == 0:
            zeros += 1
        return (1 << zeros) - 1 + self.u(zeros)


# Chroma format and bit depths of the SPS that each access unit's first slice uses, read from the stream itself
def stream_formats(aus):
    sps, pps, out = {}, {}, []
    for au in aus:
        found = None
        for nal, _, _ in au:
            kind, reader = nal_type(nal), Reader(craft.rbsp_map(nal, 0, len(nal))[0])
            try:
                if kind == 33:
                    reader.u(4)
                    sub = reader.u(3)
                    reader.u(97)
                    flags = [(reader.u(1), reader.u(1)) for _ in range(sub)]
                    reader.u(2 * (8 - sub) if sub else 0)
                    for profile, level in flags:
                        reader.u(88 * profile + 8 * level)
                    sps_id, chroma = reader.ue(), reader.ue()
                    reader.u(chroma == 3)
                    reader.ue(), reader.ue()
                    for _ in range(4 * reader.u(1)):
                        reader.ue()
                    sps[sps_id] = {'chroma_format_idc': chroma, 'bit_depth_y': reader.ue() + 8,
                                   'bit_depth_c': reader.ue() + 8}
                elif kind == 34:
                    pps_id = reader.ue()
                    pps[pps_id] = reader.ue()
                elif kind < 32 and found is None:
                    reader.u(1)
                    reader.u(16 <= kind <= 23)
                    found = sps.get(pps.get(reader.ue()))
            except IndexError:
                continue
        out.append(found)
    return out


# Picture record fields that must match the stream's SPS: record type, word, lowest bit, width
PIC_FIELDS = {'chroma_format_idc': (1, 2, 37, 2), 'bit_depth_y': (1, 1, 3, 4), 'bit_depth_c': (1, 1, 7, 4)}


# Stop when the model's picture record disagrees with the stream's SPS
def check_section(section, values, job, prefix):
    pos = 0
    while pos < len(section):
        kind, length = section[pos] & 0xFF, (section[pos] >> 8) & 0xFFF
        for name, (rec, word, low, width) in PIC_FIELDS.items():
            if rec != kind:
                continue
            value = (section[pos + word] >> low) & ((1 << width) - 1)
            if value != values[name]:
                sys.exit('make_streams: job %d of %s: the model gives %s %d, the stream %d' %
                         (job, prefix, name, value, values[name]))
        pos += 1 + length


# Stop when the model's picture record of a job disagrees with the transform-skip tools its crafted headers set
def check_tools(section, values, job, prefix):
    pos = 0
    while pos < len(section) and section[pos] & 0xFF != 1:
        pos += 1 + ((section[pos] >> 8) & 0xFFF)
    if pos >= len(section):
        sys.exit('make_streams: job %d of %s has no picture record' % (job, prefix))
    for name, (word, low, width) in craft.TS_RECORD.items():
        value = (section[pos + word] >> low) & ((1 << width) - 1)
        if value != values[name]:
            sys.exit('make_streams: job %d of %s: the model gives %s %d, the headers %d' %
                     (job, prefix, name, value, values[name]))


# Stop when the model's outcome of a job disagrees with the one the specification gives: the header error, or 0
# when the job is dispatched, the slice segments marked bad with HDR_SLICE in the bad record form, those of
# them whose header failed before slice_segment_address, whose record carries an all-ones address, and the
# address and dependent_slice_segment_flag that given bad records carry
def check_outcome(job, section, outcome, k, prefix):
    error, bad = outcome[:2]
    unknown = outcome[2] if len(outcome) > 2 else set()
    fields = outcome[3] if len(outcome) > 3 else {}
    got = 0 if job['dispatched'] == '1' else int(job['error'], 16)
    if got != error:
        sys.exit('make_streams: job %d of %s: the model gives error %02x, the specification %02x' %
                 (k, prefix, got, error))
    pos, segment, marked = 0, 0, set()
    while pos < len(section):
        kind, length = section[pos] & 0xFF, (section[pos] >> 8) & 0xFFF
        if kind == 4:
            if section[pos] >> 63:
                if length != 3 or (section[pos + 1] >> 40) & 0xFF != 0x10:
                    sys.exit('make_streams: job %d of %s: segment %d is not a bad record with HDR_SLICE' %
                             (k, prefix, segment))
                address = (section[pos] >> 20) & 0x3FFFF
                if segment in unknown and address != 0x3FFFF:
                    sys.exit('make_streams: job %d of %s: segment %d failed before its address, but the model gives '
                             'address %d' % (k, prefix, segment, address))
                dependent = (section[pos] >> 38) & 1
                if segment in fields and (address, dependent) != fields[segment]:
                    sys.exit('make_streams: job %d of %s: segment %d is marked bad at address %d, dependent %d, '
                             'not at %d, dependent %d' % ((k, prefix, segment, address, dependent) + fields[segment]))
                marked.add(segment)
            segment += 1
        pos += 1 + length
    if error == 0 and marked != bad:
        sys.exit('make_streams: job %d of %s: the model marks segments %s bad, the specification %s' %
                 (k, prefix, sorted(marked), sorted(bad)))
    if error == 0 and bad and int(job['error'], 16) != 0x10:
        sys.exit('make_streams: job %d of %s completes with %s, not HDR_SLICE' % (k, prefix, job['error']))


# Write the stream, the model's job list, the testbench's job script and the expected results, one job per access unit
def write_case(aus, max_w, prefix, reset_job=None, reset_cycles=4, tools=None, outcomes=None):
    data = bytearray()
    layout = []
    for au in aus:
        layout.append((len(data), []))
        for nal, _, _ in au:
            data += b'\x00\x00\x00\x01'
            layout[-1][1].append(len(data))
            data += nal
    open(prefix + '.bin', 'wb').write(data)
    ends = [start for start, _ in layout[1:]] + [len(data)]
    with open(prefix + '.joblist', 'w') as joblist:
        for k, (start, _) in enumerate(layout):
            joblist.write('%d %d\n' % (start, ends[k] - start) + ('reset\n' if k == reset_job else ''))

    # Present each NAL unit as nel_nal does, with its RBSP bytes and their raw addresses
    nal_total = 0
    with open(prefix + '.jobs', 'w') as jobs:
        jobs.write('R %d %d\n' % (reset_job, reset_cycles) if reset_job is not None else '')
        for k, (start, heads) in enumerate(layout):
            jobs.write('J %x %x %d\n' % (BASE + start, ends[k] - start, len(heads)))
            for i, head in enumerate(heads):
                end = heads[i + 1] - 4 if i + 1 < len(heads) else ends[k]
                while end > head and data[end - 1] == 0:
                    end -= 1
                layer = ((data[head] & 1) << 5) | (data[head + 1] >> 3) if end - head > 1 else 0
                tid = (data[head + 1] & 7) - 1 if end - head > 1 else -1
                rbsp, addrs = craft.rbsp_map(data, head, end)
                jobs.write('N %d %d %d %x %x %d\n' % (nal_type(data[head:]), layer, tid & 7, BASE + head, BASE + end,
                                                     max(len(rbsp) - 2, 0)))
                jobs.write(''.join('%x %x\n' % (BASE + a, b) for b, a in zip(rbsp[2:], addrs[2:])))
                nal_total += 1
        jobs.write('X\n')

    # Take each job's error, segment count and header section from the model
    summary = model(prefix + '.bin', '--jobs', prefix + '.joblist', '--records', prefix + '.records', '--summary',
                    '--bs-base', hex(BASE), '--max-width', max_w)
    if len(summary) != len(layout):
        sys.exit('make_streams: the model decoded %d of %d jobs of %s' % (len(summary), len(layout), prefix))
    words, section = [[] for _ in summary], None
    for line in open(prefix + '.records'):
        if line.startswith('# job'):
            section = words[int(line.split()[2])]
        elif line.startswith('# ctu'):
            section = None
        elif section is not None:
            section.append(int(line, 16))
    formats = stream_formats(aus)
    for k, section in enumerate(words):
        if section and not formats[k]:
            sys.exit('make_streams: job %d of %s has a picture but no SPS in the stream' % (k, prefix))
        check_section(section, formats[k], k, prefix)
        if tools is not None:
            check_tools(section, tools[k], k, prefix)
        if outcomes is not None:
            check_outcome(summary[k], section, outcomes[k], k, prefix)
    with open(prefix + '.exp', 'w') as exp:
        for job, section in zip(summary, words):
            # A dispatched job passed the header path, whatever its slices did later
            error = 0 if job['dispatched'] == '1' else int(job['error'], 16)
            exp.write('J %x %d %d\n' % (error, int(job['slices']) if error == 0 else 0, len(section) * 8))
            exp.write(''.join('%016x\n' % w for w in section))
        exp.write('X\n')
    print('make_streams: %s: %d access units, %d NAL units' % (prefix, len(layout), nal_total))


def first(au, test):
    return next(i for i, (nal, _, _) in enumerate(au) if test(nal_type(nal)))


# Change one NAL unit of a copy of the access units with change(bytes, trace unit)
def rewrite(aus, au, index, change):
    copy = [list(group) for group in aus]
    copy[au][index] = change(*copy[au][index][:2]) + (None,)
    return copy


# Rewrite a fixed-length field in place, keeping every other bit
def set_field(nal, unit, name, value=None):
    pos, width = next((f[2], g[2] - f[2]) for f, g in zip(unit, unit[1:]) if f[0] == name)
    value = (1 << width) - 1 if value is None else value
    rbsp, addrs = craft.rbsp_map(nal, 0, len(nal))
    bits = ''.join('{:08b}'.format(b) for b in rbsp)
    bits = bits[:pos] + format(value, '0%db' % width) + bits[pos + width:]
    raw = bytearray(nal)
    for k, a in enumerate(addrs):
        raw[a] = int(bits[8 * k:8 * k + 8], 2)
    return bytes(raw), unit


def edited(*steps):
    def change(nal, unit):
        n = Nal(nal, unit)
        for step in steps:
            step(n)
        return n.bytes(), unit
    return change


# Damaged headers, each followed by a good stream that must recover
def damaged(good):
    sps, vcl0, vcl1 = first(good[0], lambda t: t == 33), first(good[0], lambda t: t < 32), first(good[1], lambda t: t < 32)
    last1 = max(j for j, e in enumerate(good[1]) if nal_type(e[0]) < 32)
    addr1 = next(j for j, e in enumerate(good[1]) if any(f[0] == 'slice_segment_address' for f in e[1]))
    nal, unit, _ = good[1][last1]
    cut = good[1][:last1] + [(nal[:len(nal) * 6 // 10], unit, None)]
    big_rps = edited(lambda n: n.set('sps_max_dec_pic_buffering_minus1=e15'),
                     lambda n: craft.sps_sets(n, [craft.st_rps_bits([(1, 1)] * 9, [(1, 0)] * 8)]))
    cases = [
        # Missing SPS, then slices that name a missing PPS
        [[e for j, e in enumerate(good[0]) if j != sps]] + good[1:], good,
        [[edited(lambda n: n.set('slice_pic_parameter_set_id=e9'))(nal, unit) + (d,) if nal_type(nal) < 32 else
          (nal, unit, d) for nal, unit, d in au] for au in good],
        # Slice segments cut in the header, and a bare NAL unit header
        rewrite(good, 0, vcl0, lambda nal, unit: (nal[:3], unit)),
        rewrite(good, 1, vcl1, lambda nal, unit: (nal[:2], unit)),
        # Slice data cut at 60% of the last slice segment, its header whole
        [good[0], cut] + good[2:],
        # SPS cut short, and a monochrome SPS
        rewrite(good, 0, sps, lambda nal, unit: (nal[:-6], unit)),
        rewrite(good, 0, sps, edited(lambda n: n.set('chroma_format_idc=e0'))),
        # Short-term set of 17 entries, past every DPB size, which ffmpeg refuses to trace
        rewrite(good, 0, sps, big_rps), good,
        # Slice address out of range, an access unit without a slice, and a job with two pictures
        rewrite(good, 1, addr1, lambda nal, unit: set_field(nal, unit, 'slice_segment_address')),
        [good[0], [e for e in good[1] if nal_type(e[0]) >= 32]] + good[2:],
        [good[0], good[1] + good[2]] + good[3:], good]
    return [list(au) for case in cases for au in case]


# Crafted transform-skip cases, each job's picture record checked against the values its headers set
def write_tools(make, out):
    cases = make(encode, out)
    write_case([au for aus, _ in cases for au in aus], 8192, os.path.join(out, make.__name__),
               tools=[v for _, values in cases for v in values])


# Cases whose outcome of each job the specification gives
def write_outcomes(make, out, source=encode):
    cases = make(source, out)
    write_case([au for aus, _ in cases for au in aus], 8192, os.path.join(out, make.__name__),
               outcomes=[o for _, outcomes in cases for o in outcomes])


def main():
    global MODEL
    out, MODEL = sys.argv[1], sys.argv[2]
    os.makedirs(out, exist_ok=True)

    # Natural streams, concatenated so each redefines SPS 0 and PPS 0, and picture sizes at the limits. The other
    # sets are made from libx265 streams by dropping, cutting or rewriting NAL units.
    # Mandelbrot comes out of its filter as RGB, so libx265 codes it in 4:4:4
    write_case([au for spec in NATURAL for au in encode(out, *spec)], 8192, os.path.join(out, 'natural'))
    for build, max_w in (('large', 8192), ('small', 4096)):
        aus = []
        for spec in SIZES[build]:
            name, size, ctu = spec.split()
            aus += encode(out, name, 'testsrc2=size=%s:rate=25' % size, 1,
                          'ctu=' + ctu + (':allow-non-conformance=1' if ctu == '16' else ''))
        write_case(aus, max_w, os.path.join(out, 'size_' + build))

    # Crafted headers, rich legal syntax, illegal or cut headers, and 4:2:2 and 4:4:4 streams
    for make in (craft.crafted, craft.syntax, craft.errors, craft.short, craft.rext, craft.rext_errors):
        write_case([au for group in make(encode, out) for au in group], 8192, os.path.join(out, make.__name__))

    write_tools(craft.ts_tools, out)
    write_tools(craft.rice, out)
    write_tools(craft.align, out)

    # Parameter sets sent again after a slice segment of a picture
    write_tools(craft.ts_resend, out)
    write_tools(craft.ts_midpic, out)
    write_tools(craft.rice_resend, out)
    write_tools(craft.align_resend, out)

    # Parameter-set slots kept across jobs, and slice header checks against the PPS and the reference sets
    write_outcomes(craft.slots, out)
    write_outcomes(craft.slice_checks, out)

    # Later slice segments that name another PPS id
    write_outcomes(craft.later_pps, out)

    # Dependent slice segments after an independent one marked bad, from the model's encoder
    write_outcomes(craft.dependent_checks, out, encode_model)

    # The first six slot jobs, a reset of one cycle in the sixth, once SPS 3 and PPS 9 have joined SPS 0 and
    # PPS 5 so that the reset empties slots other than those last parsed, and the six jobs again
    first = [au for aus, _ in craft.slots(encode, out)[:6] for au in aus]
    write_case(first + first, 8192, os.path.join(out, 'slots_reset'), reset_job=5, reset_cycles=1)

    # A picture that names a failed PPS whose SPS slot is empty, with the outcomes left to the model
    write_case([au for aus, _ in craft.slots_order(encode, out) for au in aus], 8192,
               os.path.join(out, 'slots_order'))

    # Check the model's parse of the crafted headers, all legal, against ffmpeg's
    compare = os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'scripts', 'hdr_compare.py')
    legal = ('crafted', 'ts_tools', 'rice', 'rice_resend', 'align', 'align_resend')
    result = subprocess.run([sys.executable, compare, '--model', MODEL] +
                            [os.path.join(out, name + '.bin') for name in legal], capture_output=True, text=True)
    print(result.stdout.strip())
    if result.returncode != 0:
        sys.exit('make_streams: the model and ffmpeg parse the crafted headers differently')

    # Damaged headers, each followed by a good stream that must recover, and a reset in the middle of the second job
    good = encode(out, 'damage_base', 'testsrc2=size=200x136:rate=25', 3, 'ctu=64:slices=2:bframes=0')
    write_case(damaged(good), 8192, os.path.join(out, 'damaged'))
    write_case([list(good[k]) for k in (0, 1, 1, 0, 1, 2)], 8192, os.path.join(out, 'reset'), reset_job=1)


if __name__ == '__main__':
    main()
