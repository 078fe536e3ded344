#!/usr/bin/env python3
# Flip one bit of a parameter set element in a byte stream
#
# Usage: flip_header.py --model NELMODEL IN.bin OUT.bin NAME [OFFSET]
# Flips bit OFFSET (0 by default) of the first coded NAME, as the model's
# header trace places it, in every NAL unit that codes it. OFFSET reaches
# the last bit of an Exp-Golomb code, so 1 becomes 2 and 3 becomes 4. The
# NAL units are unescaped before the flip and escaped again after it. The
# script reads the headers of the result back and fails unless NAME changed.

import subprocess
import sys
import tempfile

from top_streams import unescape


def header_trace(model, stream):
    with tempfile.NamedTemporaryFile(suffix=".txt") as headers:
        subprocess.run([model, "decode", stream, "--headers", headers.name], capture_output=True)
        units, current = [], None
        for line in open(headers.name):
            if line.startswith("NAL "):
                current = {}
                units.append(current)
            elif current is not None:
                pos, rest = line.split(" ", 1)
                name, value = rest.rstrip("\n").rsplit(" = ", 1)
                current.setdefault(name, (int(pos), int(value)))
    return units


def nal_units(data):
    """(payload start, payload end) of every NAL unit of an Annex B stream"""
    starts, i = [], 0
    while i + 3 <= len(data):
        if data[i] == 0 and data[i + 1] == 0 and data[i + 2] == 1:
            starts.append(i + 3)
            i += 3
        else:
            i += 1
    spans = []
    for k, start in enumerate(starts):
        end = starts[k + 1] - 3 if k + 1 < len(starts) else len(data)
        while end > start and data[end - 1] == 0:
            end -= 1
        spans.append((start, end))
    return spans


def escape(rbsp):
    out, zeros = bytearray(), 0
    for byte in rbsp:
        if zeros >= 2 and byte <= 3:
            out.append(3)
            zeros = 0
        out.append(byte)
        zeros = zeros + 1 if byte == 0 else 0
    if out and out[-1] == 0:
        out.append(3)
    return out


def main(args):
    if len(args) < 5 or args[0] != "--model":
        print("usage: flip_header.py --model NELMODEL IN.bin OUT.bin NAME [OFFSET]")
        return 2
    model, source, target, name = args[1:5]
    offset = int(args[5]) if len(args) > 5 else 0
    data = open(source, "rb").read()
    units = header_trace(model, source)
    spans = nal_units(data)
    if len(units) != len(spans):
        print("flip_header: %d NAL units in the trace, %d in the stream" % (len(units), len(spans)))
        return 1
    out, last, flipped = bytearray(), 0, []
    for fields, (start, end) in zip(units, spans):
        if name not in fields:
            continue
        pos = fields[name][0] + offset
        rbsp = bytearray(unescape(data[start:end]))
        rbsp[pos >> 3] ^= 0x80 >> (pos & 7)
        out += data[last:start] + escape(rbsp)
        last = end
        flipped.append(fields[name][1])
    out += data[last:]
    if not flipped:
        print("flip_header: %s is not coded in %s" % (name, source))
        return 1
    open(target, "wb").write(out)
    after = [fields[name][1] for fields in header_trace(model, target) if name in fields]
    if len(after) != len(flipped) or any(a == b for a, b in zip(after, flipped)):
        print("flip_header: %s reads %s after the flip, %s before" % (name, after, flipped))
        return 1
    print("flip_header: %s %s -> %s in %d NAL units" % (name, flipped, after, len(flipped)))
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
