#!/usr/bin/env python3
"""Summary of make pnr: the figures of each routed unit from the flow's reports.

Each unit is given as NAME:CLOCK+CLOCK. A unit passes when every step ended
with 0, every report is there and parsed, both corners give setup and hold
slack for each clock and none is negative, every signal net is routed, the
router left no DRC violation, the equivalence check passed and, in a unit with
two clocks, every crossing group of syn/crossings.py is within its bound at
the slow corner. A missing report, corner, clock or crossing group, or a line
that is not understood, fails the unit.
"""

import json
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent))
import crossings  # noqa: E402

CORNERS = ("WC", "BC")
CROSSING_CORNER = "WC"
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
CROSSINGS = re.compile(r"crossings (\S+) (\S+) (\S+)$")

# Lines of a full path report of report_checks
PATH_START = re.compile(r"Startpoint: (\S+)(?: \((rising|falling) edge-triggered flip-flop clocked by (\S+)\))?$")
PATH_END = re.compile(r"Endpoint: (\S+)(?: \((rising|falling) edge-triggered flip-flop clocked by (\S+)\))?$")
PATH_CLOCKED = re.compile(r"\s+\((rising|falling) edge-triggered flip-flop clocked by (\S+)\)$")
PATH_ARRIVAL = re.compile(r"\s*(-?[\d.]+)\s+data arrival time$")
PATH_MAX_DELAY = re.compile(r"\s*-?[\d.]+\s+-?[\d.]+\s+max_delay$")
PATH_SLACK = re.compile(r"\s*(-?[\d.]+)\s+slack \((MET|VIOLATED)\)$")
PATH_OTHER = re.compile(r"(Path Group: .*|Path Type: max|Corner: \S+|\s*Delay\s+Time\s+Description|-+"
                        r"|\s*-?[\d.]+(\s+-?[\d.]+)?\s+\S.*)$")
NO_PATHS = "No paths found."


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
    directions = set()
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
        elif match := CROSSINGS.match(line):
            if match.group(1) == CROSSING_CORNER:
                directions.add((match.group(2), match.group(3)))
        else:
            raise ReportError(f"{path}: unparsed line: {line}")
    for corner in CORNERS:
        for clock in clocks:
            for check in CHECKS:
                if (corner, clock, check) not in slacks:
                    raise ReportError(f"{path}: no {check} slack of {clock} at {corner}")
    if nets is None or wiring is None:
        raise ReportError(f"{path}: no net count or wiring check")
    return slacks, directions, nets, unrouted, wiring


def read_crossings(path, launch, capture):
    """Worst path to each endpoint of a full report between two clocks.

    With -ignore_clock_latency the data arrival time counts from the launching
    clock pin, so it is the delay of the path.
    """
    lines = [line for line in read_text(path).splitlines() if line.strip()]
    if lines == [NO_PATHS]:
        return []
    paths = []
    current = None
    for line in lines:
        if match := PATH_START.match(line):
            if current is not None:
                raise ReportError(f"{path}: path from {current['start']} has no slack line")
            current = {"start": match.group(1), "clocks": [match.group(3)] if match.group(3) else []}
        elif current is None:
            raise ReportError(f"{path}: unparsed line: {line}")
        elif match := PATH_END.match(line):
            current["end"] = match.group(1)
            if match.group(3):
                current["clocks"].append(match.group(3))
        elif match := PATH_CLOCKED.match(line):
            current["clocks"].append(match.group(2))
        elif match := PATH_ARRIVAL.match(line):
            current.setdefault("delay", float(match.group(1)))
        elif PATH_MAX_DELAY.match(line):
            current["max_delay"] = True
        elif match := PATH_SLACK.match(line):
            if "end" not in current or "delay" not in current:
                raise ReportError(f"{path}: path from {current['start']} is incomplete")
            if current["clocks"] != [launch, capture]:
                raise ReportError(f"{path}: path from {current['start']} runs between "
                                  f"{' and '.join(current['clocks'])}")
            if not current.get("max_delay"):
                raise ReportError(f"{path}: path from {current['start']} is not under a max delay")
            paths.append((launch, capture, current["start"], current["end"], current["delay"],
                          float(match.group(1))))
            current = None
        elif PATH_OTHER.match(line):
            continue
        else:
            raise ReportError(f"{path}: unparsed line: {line}")
    if current is not None:
        raise ReportError(f"{path}: path from {current['start']} has no slack line")
    return paths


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
    slacks, directions, nets, unrouted, wiring = read_unit_report(reports / "6_unit.rpt", clocks)

    # Clock crossings at the slow corner
    crossing_lines = []
    if crossings.directions(clocks):
        paths = []
        for launch, capture in directions:
            paths += read_crossings(reports / f"6_crossing_{launch}_{capture}.rpt", launch, capture)
        crossing_lines, crossing_faults = crossings.check(paths, directions, clocks)
        faults += crossing_faults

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
    lines += [f"  {line}" for line in crossing_lines]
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
