#!/usr/bin/env python3
"""Record bin counts of the model against its own bin trace."""

import argparse
import sys

REC_COEF = 0x14

# Contexts of coded_sub_block_flag and sig_coeff_flag, which open a sub-block's bins,
# and the two transform-skip sig_coeff_flag contexts
CTX_CSBF = 78
CTX_GT1 = 124
CTX_SIG_TS = (155, 156)


def read_jobs(path, parse):
    """Lines of each '# job K' block, parsed by parse."""
    jobs = {}
    current = None
    for line in open(path):
        line = line.strip()
        if line.startswith("# job"):
            current = int(line.split()[2])
            jobs[current] = []
        elif line and not line.startswith("#") and current is not None:
            item = parse(line)
            if item is not None:
                jobs[current].append(item)
    return jobs


def ctu_words(path):
    """CTU-section words of each job of a record file."""
    jobs = {}
    current = None
    in_ctu = False
    for line in open(path):
        line = line.strip()
        if line.startswith("# job"):
            current = int(line.split()[2])
            jobs[current] = []
            in_ctu = False
        elif line == "# ctu":
            in_ctu = True
        elif line and in_ctu:
            jobs[current].append(int(line, 16))
    return jobs


def records_in(words):
    """Number of records in a word list."""
    count = 0
    offset = 0
    while offset < len(words):
        count += 1
        offset += 1 + ((words[offset] >> 8) & 0xFFF)
    return count


def trace_runs(path):
    """Per job: bins counted, the bin counts at the start and end of each residual coding, and the
    bins that can open a sub-block."""
    jobs = {}
    bins = 0
    runs = []
    start = 0
    current = None
    for line in open(path):
        kind = line[:1]
        if line.startswith("# job"):
            current = int(line.split()[2])
            runs = []
            bins = 0
            jobs[current] = [runs, 0, set()]
        elif kind in ("R", "B", "T"):
            bins += 1
            jobs[current][1] = bins
            ctx = int(line.split()[1]) if kind == "R" else -1
            if CTX_CSBF <= ctx < CTX_GT1 or ctx in CTX_SIG_TS:
                jobs[current][2].add(bins)
        elif kind == "X":
            start = bins
        elif kind == "E":
            runs.append((start, bins))
    return jobs


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("trace")
    parser.add_argument("records")
    parser.add_argument("record_bins")
    parser.add_argument("summary")
    args = parser.parse_args()

    words = ctu_words(args.records)
    dates = read_jobs(args.record_bins, lambda line: tuple(int(f) for f in line.split()))
    trace = trace_runs(args.trace)
    totals = {}
    for line in open(args.summary):
        fields = line.split()
        if fields and fields[0] == "job":
            totals[int(fields[1])] = int(fields[7])

    failures = 0
    records = 0
    for job, job_words in words.items():
        runs, traced, openers = trace.get(job, [[], 0, set()])
        date = dict(dates.get(job, []))
        problems = []

        # Every record of the CTU section has a date, and the dates never fall
        offset = 0
        last = 0
        coef_dates = []
        while offset < len(job_words):
            head = job_words[offset]
            if offset not in date:
                problems.append("record at word %d has no bin count" % offset)
                break
            if date[offset] < last:
                problems.append("bin count falls at word %d" % offset)
            last = date[offset]
            if head & 0xFF == REC_COEF:
                coef_dates.append(date[offset])
            records += 1
            offset += 1 + ((head >> 8) & 0xFFF)
        if offset != len(job_words) or len(date) != records_in(job_words):
            problems.append("record offsets do not tile the CTU section")

        # The picture's bins are the trace's, and the last record carries them
        if traced != totals.get(job, -1):
            problems.append("trace has %d bins, summary %d" % (traced, totals.get(job, -1)))
        if job_words and last != totals.get(job, -1):
            problems.append("last record at %d bins, summary %d" % (last, totals.get(job, -1)))

        # Each residual coding holds coefficient records after its first bin, each one at the last bin
        # of a sub-block: the coding's last bin, or a bin followed by a coded_sub_block_flag or a
        # sig_coeff_flag of the next sub-block
        index = 0
        for start, end in runs:
            inside = []
            while index < len(coef_dates) and coef_dates[index] <= end:
                inside.append(coef_dates[index])
                index += 1
            closing = all(date == end or date + 1 in openers for date in inside)
            if not inside or inside[0] <= start or not closing:
                problems.append("residual coding of bins %d to %d holds coefficient records at %s"
                                % (start + 1, end, inside))
                break
        if index != len(coef_dates) and not problems:
            problems.append("%d coefficient records after the last residual coding"
                            % (len(coef_dates) - index))

        if problems:
            failures += 1
            print("record_bins: job %d: %s" % (job, "; ".join(problems[:3])))
    print("record_bins: %d jobs, %d records, %d jobs failed" % (len(words), records, failures))
    return 1 if failures or not words else 0


if __name__ == "__main__":
    sys.exit(main())
