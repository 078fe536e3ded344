#!/usr/bin/env python3
"""Sign-off summary of one layout unit."""

import json
import re
import sys
from pathlib import Path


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
    logs = out / "logs" / "asap7" / unit / "base"
    figures = {}
    failures = []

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
        figures["router drc"] = int(drc)
        if drc != 0:
            failures.append(f"{drc} router DRC violations")

    # Corner slacks and open nets
    signoff = read(out / "signoff.log") or ""
    for corner, setup, hold in re.findall(r"signoff: corner (\S+) setup (\S+) hold (\S+)", signoff):
        figures[f"{corner} setup ps"] = float(setup)
        figures[f"{corner} hold ps"] = float(hold)
        if float(setup) < 0:
            failures.append(f"negative setup slack at {corner}")
        if float(hold) < 0:
            failures.append(f"negative hold slack at {corner}")
    for number, path in enumerate(re.findall(r"signoff: decoder path (.+)", signoff), 1):
        figures[f"decoder path {number}"] = path
    match = re.search(r"signoff: nets (\d+) unrouted (\d+)", signoff)
    if match:
        figures["unrouted nets"] = int(match.group(2))
        if int(match.group(2)) != 0:
            failures.append(f"{match.group(2)} unrouted nets")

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

    # Refuse a summary with a figure missing
    needed = ["synth cells", "routed cells", "router drc", "WC setup ps", "WC hold ps",
              "BC setup ps", "BC hold ps", "unrouted nets", "equivalence"]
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
