#!/usr/bin/env python3
# Transform-skip tool fields of the records written by the model

import sys

REC_PICTURE = 0x01

# Picture record fields of the transform-skip tools: (word, lsb, width)
FIELDS = {
    "ts_context": (2, 39, 1),
    "implicit_rdpcm": (2, 40, 1),
    "explicit_rdpcm": (2, 41, 1),
    "ts_max_minus2": (2, 42, 2),
    "ts_rotation": (4, 6, 1),
    "intra_smoothing_off": (4, 7, 1),
}


def bits(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def records(path):
    """Yield (job, section, words) for every record of a record file"""
    job, section, pending = None, "hdr", []
    for line in open(path):
        line = line.strip()
        if line.startswith("# job"):
            job, section = int(line.split()[2]), "hdr"
            continue
        if line == "# ctu":
            section = "ctu"
            continue
        if not line or line.startswith("#"):
            continue
        pending.append(int(line, 16))
        if len(pending) == 1 + bits(pending[0], 8, 12):
            yield job, section, pending
            pending = []
    if pending:
        raise ValueError("%s: record cut after %d words" % (path, len(pending)))


def picture_fields(words):
    return {name: bits(words[w], lsb, width) for name, (w, lsb, width) in FIELDS.items()}


def parse_expect(text):
    expect = dict.fromkeys(FIELDS, 0)
    for item in filter(None, text.split(",")):
        name, value = item.split("=")
        if name not in FIELDS:
            raise ValueError("unknown field %s" % name)
        expect[name] = int(value)
    return expect


def main(args):
    expect = None
    if "--expect" in args:
        at = args.index("--expect")
        expect = parse_expect(args[at + 1])
        args = args[:at] + args[at + 2:]
    if not args:
        print("usage: ts_records.py [--expect NAME=V,...] RECORDS.hex...")
        return 2
    failed = 0
    for path in args:
        errors, pictures = [], 0
        try:
            for job, section, words in records(path):
                if section != "hdr" or bits(words[0], 0, 8) != REC_PICTURE:
                    continue
                pictures += 1
                fields = picture_fields(words)
                if expect is not None and fields != expect:
                    errors.append("job %d: picture record %s, expected %s" % (job, fields, expect))
        except (OSError, ValueError) as exc:
            errors.append(str(exc))
        if not pictures and not errors:
            errors.append("no picture record")
        failed += bool(errors)
        print("FAIL %s" % path if errors else "ok   %s (%d pictures)" % (path, pictures))
        print("".join("  %s\n" % e for e in errors[:5]), end="")
    print("%d passed, %d failed" % (len(args) - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
