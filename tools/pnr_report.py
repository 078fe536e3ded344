#!/usr/bin/env python3
"""Sign-off summary of one layout unit."""

import json
import re
import sys
from pathlib import Path

NUMBER = r"-?\d+(?:\.\d+)?"


def read(path):
    try:
        return Path(path).read_text(errors="replace")
    except OSError:
        return None


def metric(path, key):
    text = read(path)
    if text is None:
        return None
    try:
        return json.loads(text).get(key)
    except ValueError:
        return None


def main():
    unit, out = sys.argv[1], Path(sys.argv[2])
    clock = float(sys.argv[3]) if len(sys.argv) > 3 and re.fullmatch(NUMBER, sys.argv[3]) else None
    logs = out / "logs" / "asap7" / unit / "base"
    figures = {}
    failures = []
    if clock is None:
        failures.append("no rated clock given to check the layout against")
    for line in (read(out / "failed_steps.txt") or "").splitlines():
        failures.append(line)

    # Synthesis size and slack estimate
    synth = read(out / "netlist" / "synth.log") or ""
    match = re.search(r"FLOW-04[02]\] (\d+) cells, (\d+) of them registers, area ([\d.]+)", synth)
    if match:
        figures["synth cells"] = int(match.group(1))
        figures["synth registers"] = int(match.group(2))
        figures["synth area um2"] = float(match.group(3))
    if "FLOW-042" in synth:
        failures.append("synthesis misses the clock")

    # Routed size and router DRC count
    cells = metric(logs / "6_report.json", "finish__design__instance__count__stdcell")
    area = metric(logs / "6_report.json", "finish__design__instance__area")
    macros = metric(logs / "6_report.json", "finish__design__instance__count__macros")
    drc = metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    if cells is not None:
        figures["routed cells"] = int(cells)
    if area is not None:
        figures["routed area um2"] = round(float(area), 1)
    if macros is not None:
        figures["macros"] = int(macros)
    if drc is not None:
        if type(drc) is not int:
            failures.append(f"unparsed router DRC count {drc!r}")
        else:
            figures["router drc"] = drc
            if drc != 0:
                failures.append(f"{drc} router DRC violations")

    # Clock and constraints of the final layout
    signoff = read(out / "signoff.log") or ""
    clocks = re.findall(r"^signoff: clock (\S+) period (\S+)$", signoff, re.M)
    if len(clocks) > 1 or (clocks and clocks[0][0] != "clk"):
        failures.append("the layout is not timed on the one clock clk: "
                        + ", ".join(f"{name} {period}" for name, period in clocks))
    elif clocks and not re.fullmatch(NUMBER, clocks[0][1]):
        failures.append(f"unparsed clock period {clocks[0][1]}")
    elif clocks:
        figures["clock ps"] = float(clocks[0][1])
        if clock is not None and figures["clock ps"] != clock:
            failures.append(f"clock period {clocks[0][1]} ps is not the rated {clock:g} ps")
    for line in re.findall(r"^Warning: There (?:is|are) .*$", signoff, re.M):
        failures.append(f"constraints: {line[len('Warning: '):]}")
    match = re.search(r"^signoff: constraints (complete|incomplete)$", signoff, re.M)
    if match:
        figures["constraints"] = match.group(1)
        if match.group(1) != "complete":
            failures.append("ports without min and max delays, or endpoints that are not timed")
    match = re.search(r"^signoff: exceptions (\d+)$", signoff, re.M)
    if match:
        figures["timing exceptions"] = int(match.group(1))
        if int(match.group(1)) != 0:
            failures.append(f"{match.group(1)} timing exceptions (signoff.log)")

    # Corner slacks, which must be numbers below the period, since the timer gives
    # a huge slack where nothing is timed
    for corner, setup, hold in re.findall(r"^signoff: corner (\S+) setup (\S+) hold (\S+)$", signoff, re.M):
        for check, value in (("setup", setup), ("hold", hold)):
            if not re.fullmatch(NUMBER, value):
                failures.append(f"unparsed {check} slack {value} at {corner}")
                continue
            figures[f"{corner} {check} ps"] = float(value)
            if float(value) < 0:
                failures.append(f"negative {check} slack at {corner}")
            if clock is not None and float(value) >= clock:
                failures.append(f"{check} slack {value} ps at {corner} is not below the period, so no path was timed")
    for number, path in enumerate(re.findall(r"signoff: decoder path (.+)", signoff), 1):
        figures[f"decoder path {number}"] = path

    # Open nets, wiring faults and design rules of the final layout
    match = re.search(r"^signoff: nets (\d+) unrouted (\d+)$", signoff, re.M)
    if match:
        figures["unrouted nets"] = int(match.group(2))
        if int(match.group(2)) != 0:
            failures.append(f"{match.group(2)} unrouted nets")
    match = re.search(r"^signoff: wiring faults (\d+)$", signoff, re.M)
    if match:
        figures["wiring faults"] = int(match.group(1))
        if int(match.group(1)) != 0:
            failures.append(f"{match.group(1)} wiring faults in the final layout")
    match = re.search(r"^signoff: drc (\d+)$", signoff, re.M)
    if match:
        figures["final drc"] = int(match.group(1))
        if int(match.group(1)) != 0:
            failures.append(f"{match.group(1)} DRC violations in the final layout")

    # Equivalence of the routed netlist
    rc = (read(out / "eq" / "rc") or "").strip()
    golden_x = re.search(r"golden_x: (\S+)", read(out / "eq" / "job.yaml") or "")
    if golden_x:
        figures["reference x"] = golden_x.group(1)
    if rc:
        verdict = re.findall(r"Verdict: (\S+)", read(out / "eq" / "run.log") or "")
        figures["equivalence"] = verdict[-1] if verdict else f"exit {rc}"
        if rc != "0":
            failures.append(f"equivalence check exit {rc}")
        elif not verdict or verdict[-1] != "EQUIVALENT":
            failures.append("equivalence check exit 0 without an EQUIVALENT verdict")

    # Refuse a summary with a figure missing
    needed = ["synth cells", "routed cells", "router drc", "clock ps", "constraints",
              "timing exceptions", "WC setup ps", "WC hold ps", "BC setup ps", "BC hold ps",
              "unrouted nets", "wiring faults", "final drc", "equivalence"]
    for name in needed:
        if name not in figures:
            failures.append(f"no figure for {name}")

    lines = [f"{unit}: {name} {value}" for name, value in figures.items()]
    lines += [f"{unit}: FAIL {reason}" for reason in failures]
    lines.append(f"{unit}: {'FAILED' if failures else 'passed'}")
    (out / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
