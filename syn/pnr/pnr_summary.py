#!/usr/bin/env python3
"""Summary of make pnr: the figures of each routed unit from the flow's reports.

Each unit is given as NAME:CLOCK+CLOCK. A unit passes when every step ended
with 0, every report is there and parsed, both corners give setup and hold
slack for each clock and none is negative, every signal net is routed, the
router left no DRC violation and the equivalence check passed. A missing
report, corner or clock, or a line that is not understood, fails the unit.
"""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
PLATFORM = "asap7"
VARIANT = "base"

# Every step of the flow leaves its log, in this order
FLOW_STEPS = (
    "1_synth", "2_1_floorplan", "2_2_floorplan_macro", "2_3_floorplan_tapcell",
    "2_4_floorplan_pdn", "3_1_place_gp_skip_io", "3_2_place_iop", "3_3_place_gp",
    "3_4_place_resized", "3_5_place_dp", "4_1_cts", "5_1_grt", "5_2_route",
    "5_3_fillcell", "6_report",
)

SLACK = re.compile(r"slack (\S+) (\S+) (setup|hold) (\S+)$")
NETS = re.compile(r"nets (\d+) unrouted (\d+)$")
WIRING = re.compile(r"wiring_faults (\d+)$")
RESULT = re.compile(r"(PASS|FAIL)  equivalence (\S+): (.*)$")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def read_status(path):
    text = read_text(path).strip()
    if not re.fullmatch(r"\d+", text):
        raise ReportError(f"{path}: unparsed status '{text}'")
    return int(text)


def read_metric(path, key):
    try:
        metrics = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: unreadable ({error})")
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return float(metrics[key])


def read_cells(folder):
    for line in read_text(folder / "figures.txt").splitlines():
        words = line.split()
        if len(words) == 2 and words[0] == "cells":
            return int(words[1])
    raise ReportError(f"{folder / 'figures.txt'}: no cell count")


def read_unit_report(path, clocks):
    slacks = {}
    nets = unrouted = wiring = None
    for line in read_text(path).splitlines():
        if not line.strip():
            continue
        if match := SLACK.match(line):
            corner, clock, check, value = match.groups()
            if value == "none":
                raise ReportError(f"{path}: no timed path for {clock} {check} at {corner}")
            slacks[(corner, clock, check)] = float(value)
        elif match := NETS.match(line):
            nets, unrouted = int(match.group(1)), int(match.group(2))
        elif match := WIRING.match(line):
            wiring = int(match.group(1))
        else:
            raise ReportError(f"{path}: unparsed line: {line}")
    for corner in CORNERS:
        for clock in clocks:
            for check in CHECKS:
                if (corner, clock, check) not in slacks:
                    raise ReportError(f"{path}: no {check} slack of {clock} at {corner}")
    if nets is None or wiring is None:
        raise ReportError(f"{path}: no net count or wiring check")
    return slacks, nets, unrouted, wiring


def count_drc(path):
    """Violations of the router's DRC report, one 'violation type' line each."""
    count = 0
    for line in read_text(path).splitlines():
        if line.startswith("violation type:"):
            count += 1
        elif line and not line.startswith((" ", "\t", "srcs:", "bbox", "layer")):
            raise ReportError(f"{path}: unparsed line: {line}")
    return count


def summarize(build, unit, clocks):
    folder = build / unit
    faults = []
    for step in ("synth", "flow"):
        code = read_status(folder / f"{step}.status")
        if code != 0:
            faults.append(f"{step} exit {code}")
    cells = read_cells(folder / "synth")
    seconds = read_status(folder / "layout.seconds")

    logs = folder / "flow" / "logs" / PLATFORM / unit / VARIANT
    reports = folder / "flow" / "reports" / PLATFORM / unit / VARIANT
    for step in FLOW_STEPS:
        if not (logs / f"{step}.log").is_file():
            raise ReportError("; ".join(faults + [f"missing log of step {step}"]))

    area = read_metric(logs / "6_report.json", "finish__design__instance__area")
    utilization = read_metric(logs / "6_report.json", "finish__design__instance__utilization")
    drc_metric = int(read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors"))
    drc = count_drc(reports / "5_route_drc.rpt")
    if drc != drc_metric:
        faults.append(f"DRC report holds {drc}, route metric {drc_metric}")
    slacks, nets, unrouted, wiring = read_unit_report(reports / "6_unit.rpt", clocks)

    equivalence = read_text(folder / "equiv" / "result.txt").strip()
    match = RESULT.match(equivalence)
    if not match or match.group(2) != unit:
        raise ReportError(f"equivalence result unparsed: {equivalence}")

    negative = [f"{clock} {check} {corner}" for (corner, clock, check), value in slacks.items()
                if value < 0]
    if negative:
        faults.append("negative slack: " + ", ".join(sorted(negative)))
    if unrouted:
        faults.append(f"{unrouted} unrouted nets")
    if drc_metric or drc:
        faults.append(f"{max(drc, drc_metric)} DRC violations")
    if wiring:
        faults.append(f"{wiring} wiring faults")
    if match.group(1) != "PASS":
        faults.append("equivalence failed")

    lines = [f"{'FAIL' if faults else 'PASS'}  pnr {unit}" + (f" ({'; '.join(faults)})" if faults else "")]
    lines.append(f"  cells after synthesis {cells}, layout {seconds} s")
    for clock in clocks:
        figures = ", ".join(f"{check} {corner} {slacks[(corner, clock, check)]:.1f}"
                            for corner in CORNERS for check in CHECKS)
        lines.append(f"  {clock} slack (ps): {figures}")
    lines.append(f"  area {area:.1f} um2, utilization {100 * utilization:.1f}%, "
                 f"DRC violations {drc_metric}, signal nets {nets}, unrouted {unrouted}, "
                 f"wiring faults {wiring}")
    lines.append(f"  {equivalence}")
    return not faults, lines


def main():
    if len(sys.argv) < 3:
        print("usage: pnr_summary.py BUILD UNIT:CLOCK+CLOCK ...", file=sys.stderr)
        return 2
    build = Path(sys.argv[1])
    ok = True
    out = []
    for word in sys.argv[2:]:
        unit, _, clock_text = word.partition(":")
        clocks = [clock for clock in clock_text.split("+") if clock]
        try:
            unit_ok, lines = summarize(build, unit, clocks)
        except ReportError as error:
            unit_ok, lines = False, [f"FAIL  pnr {unit} ({error})"]
        ok = ok and unit_ok
        out += lines
    passed = sum(1 for line in out if line.startswith("PASS"))
    out.append(f"{passed} of {len(sys.argv) - 2} units passed")
    text = "\n".join(out) + "\n"
    (build / "summary.txt").write_text(text)
    print(text, end="")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
