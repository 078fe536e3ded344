#!/usr/bin/env python3
# Rice parameter reach of a stream

import argparse
import os
import subprocess
import sys
import tempfile

FIELDS = ("rice_max", "stat_coeff_max", "rice_starts_above4")


def main():
    parser = argparse.ArgumentParser(description="Fail unless the model's decode of a stream reaches the given "
                                     "Rice parameter summary values")
    parser.add_argument("--model", required=True)
    parser.add_argument("--least", action="append", default=[], metavar="FIELD=VALUE",
                        help="least value of a summary field, the largest over the pictures (the sum for "
                        "rice_starts_above4)")
    parser.add_argument("--prefix-ones", type=int, metavar="N",
                        help="at least one picture must end on a run of at most N bypass bins equal to 1")
    parser.add_argument("stream")
    args = parser.parse_args()
    name = os.path.basename(args.stream)

    # Read the wanted values
    least = {}
    for item in args.least:
        field, _, value = item.partition("=")
        if field not in FIELDS or not value.isdigit():
            print("rice_reach: %s: bad --least %s" % (name, item))
            return 1
        least[field] = int(value)

    # Decode with the summary and the bin trace
    with tempfile.TemporaryDirectory() as folder:
        trace_path = os.path.join(folder, "stream.trace")
        result = subprocess.run([args.model, "decode", args.stream, "--summary", "--trace", trace_path],
                                capture_output=True, text=True)
        if result.returncode not in (0, 1) or not result.stdout.strip():
            print("rice_reach: %s: the model's decode failed: %s" % (name, result.stderr.strip()[-300:]))
            return 1
        runs = []
        with open(trace_path) as trace:
            for line in trace:
                if line.startswith("# job"):
                    runs.append(0)
                elif runs and line.strip() == "B 1":
                    runs[-1] += 1
                elif runs:
                    runs[-1] = 0

    # Take the largest value over the pictures, and the sum of the sub-block starts
    reached = {}
    for line in result.stdout.splitlines():
        words = line.split()
        for index, word in enumerate(words[:-1]):
            if word in FIELDS:
                value = int(words[index + 1])
                if word == "rice_starts_above4":
                    reached[word] = reached.get(word, 0) + value
                else:
                    reached[word] = max(reached.get(word, 0), value)
    status = 0
    text = []
    for field in FIELDS:
        if field not in reached:
            print("rice_reach: %s: the summary has no field %s" % (name, field))
            status = 1
            continue
        text.append("%s %d" % (field, reached[field]))
        if reached[field] < least.get(field, 0):
            print("rice_reach: %s: %s %d, below the %d that the stream is made for" %
                  (name, field, reached[field], least[field]))
            status = 1

    # A prefix of n ones raises PREFIX_LIMIT at cRiceParam 18 - n up to 12, at 13 with n = 4 and at 14
    # with n = 2, and the bins before the prefix can only lengthen the trailing run of ones
    if args.prefix_ones is not None:
        text.append("trailing ones %s" % ",".join(str(run) for run in runs))
        if not runs or min(runs) > args.prefix_ones:
            print("rice_reach: %s: no picture ends on at most %d bypass ones" % (name, args.prefix_ones))
            status = 1
    print("rice_reach: %s: %s" % (name, ", ".join(text + (["FAILED"] if status else []))))
    return status


if __name__ == "__main__":
    sys.exit(main())
