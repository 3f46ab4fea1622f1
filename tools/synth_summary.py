#!/usr/bin/env python3
"""Summary of a make synth run from the reports of tools/synth.tcl."""

import argparse
import collections
import json
import re
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "syn"))
import crossings  # noqa: E402

ENDPOINT = re.compile(r"Endpoint (\S+), slack (\S+), from (\S+)$")
MEMORY = re.compile(r"(\S+) (\S+): (\d+) x (\d+) = (\d+) bits, .*$")

# Lines of a full path report of report_checks
PATH_END = re.compile(r"Endpoint (\S+), slack (\S+)$")
PATH_START = re.compile(r"Startpoint (\S+), (rising|falling) edge of (\S+)$")
PATH_HEADER = re.compile(r"\s*delay\s+time\s+fanout\s+load\s+slew\s+pins \(cell\) net$")
PATH_STEP = re.compile(r"\s*-?[\d.]+\s+-?[\d.]+\s+[v^]\s+\d+\s+-?[\d.]+\s+-?[\d.]+\s+\S+.*$")
PATH_ARRIVAL = re.compile(r"\s*(-?[\d.]+)\s+arrival at (\S+) \(.*\)$")
PATH_REQUIRED = re.compile(r"\s*(-?[\d.]+)\s+required$")
PATH_SLACK = re.compile(r"\s*(-?[\d.]+)\s+slack \((met|violated)\)$")
ESTIMATE_PATH = re.compile(r"Path from \S+ to \S+: starts at \S+, arrives at \S+, is needed at \S+, "
                           r"slack (-?[\d.]+)$")
NO_PATH = "no path is found"
CROSSING_PATH_LIMIT = 100000


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"missing report {path.name}")
    return [line.rstrip("\n") for line in path.read_text().splitlines()]


def body(lines):
    """Lines without the version stamp and blank lines."""
    return [line for line in lines if line.strip() and not line.startswith("# generated-by:")]


def read_figures(folder):
    figures = {"macro": []}
    for line in body(read_lines(folder / "figures.txt")):
        words = line.split()
        if words[0] == "macro" and len(words) == 4:
            figures["macro"].append((words[1], int(words[2]), float(words[3])))
        elif words[0] == "clocks":
            figures["clocks"] = words[1:]
        elif len(words) == 2:
            figures[words[0]] = float(words[1])
        else:
            raise ReportError(f"figures.txt: unparsed line: {line}")
    for name in ("clocks", "cells", "registers", "macros", "worst_slack", "total_negative_slack"):
        if name not in figures:
            raise ReportError(f"figures.txt: no {name}")
    return figures


def read_area(folder):
    lines = body(read_lines(folder / "area.txt"))
    if len(lines) != 1 or not re.fullmatch(r"area \S+", lines[0]):
        raise ReportError("area.txt: unparsed")
    return float(lines[0].split()[1])


def read_endpoints(path):
    """Endpoints as (slack, start, end), worst first."""
    endpoints = []
    for line in body(read_lines(path)):
        match = ENDPOINT.match(line)
        if not match:
            raise ReportError(f"{path.name}: unparsed line: {line}")
        endpoints.append((float(match.group(2)), match.group(3), match.group(1)))
    return endpoints


def read_memories(folder):
    memories = []
    for line in body(read_lines(folder / "memories.txt")):
        match = MEMORY.match(line)
        if not match:
            raise ReportError(f"memories.txt: unparsed line: {line}")
        memories.append((match.group(2), int(match.group(3)), int(match.group(4)), int(match.group(5))))
    return memories


def register_name(pin):
    """Register of a pin name, without the bit, the cell tag and the pin."""
    name = pin.rsplit("/", 1)[0] if "/" in pin else pin
    name = re.sub(r"\$.*$", "", name)
    return re.sub(r"(\[\d+\])+$", "", name)


def unit_name(pin):
    """Instance of the top level that holds a register pin."""
    return register_name(pin).split(".")[0]


def watched(folder):
    """Worst path from each watched start pattern of watch.txt."""
    lines = []
    for line in body(read_lines(folder / "watch.txt")):
        match = re.fullmatch(r"watch (\d+) (\d+) (\S+)", line)
        if not match:
            raise ReportError(f"watch.txt: unparsed line: {line}")
        index, pins, pattern = match.groups()
        if int(pins) == 0:
            raise ReportError(f"watch.txt: no pin matches {pattern}")
        endpoints = read_endpoints(folder / f"watch_{index}.txt")
        if not endpoints:
            raise ReportError(f"watch_{index}.txt: no timed path from {pattern}")
        slack, start, end = endpoints[0]
        lines.append(f"watched        {pattern} ({pins} pins): worst {slack:.1f} ps, {start} -> {end}")
    return lines


def read_crossings(path, launch, capture):
    """Worst path to each endpoint of a full report between two clocks.

    Times count from the launching edge with ideal clocks, so the arrival at
    the endpoint is the delay of the path.
    """
    lines = body(read_lines(path))
    if lines == [NO_PATH]:
        return []
    paths = []
    current = None
    for line in lines:
        if match := PATH_END.match(line):
            if current is not None:
                raise ReportError(f"{path.name}: path to {current['end']} has no slack line")
            current = {"end": match.group(1), "slack": float(match.group(2))}
        elif current is None:
            raise ReportError(f"{path.name}: unparsed line: {line}")
        elif match := PATH_START.match(line):
            if match.group(3) != launch:
                raise ReportError(f"{path.name}: path launched by {match.group(3)}")
            current["start"] = match.group(1)
        elif PATH_HEADER.match(line) or PATH_STEP.match(line):
            continue
        elif match := PATH_ARRIVAL.match(line):
            if match.group(2) != current["end"]:
                raise ReportError(f"{path.name}: arrival at {match.group(2)} under {current['end']}")
            current["delay"] = float(match.group(1))
        elif PATH_REQUIRED.match(line):
            continue
        elif match := PATH_SLACK.match(line):
            if "start" not in current or "delay" not in current:
                raise ReportError(f"{path.name}: path to {current['end']} is incomplete")
            paths.append((launch, capture, current["start"], current["end"], current["delay"],
                          current["slack"]))
            current = None
        else:
            raise ReportError(f"{path.name}: unparsed line: {line}")
    if current is not None:
        raise ReportError(f"{path.name}: path to {current['end']} has no slack line")
    if len(paths) >= CROSSING_PATH_LIMIT:
        raise ReportError(f"{path.name}: {len(paths)} paths, the report may be cut off")
    return paths


def crossing_check(folder, clocks):
    """Crossing groups of syn/crossings.py, with the faults found."""
    paths = []
    reported = set()
    for launch, capture in crossings.directions(clocks):
        path = folder / f"crossing_{launch}_{capture}.txt"
        if path.is_file():
            paths += read_crossings(path, launch, capture)
            reported.add((launch, capture))
    return crossings.check(paths, reported, clocks)


def estimate_slack(folder):
    """Worst slack of the layout estimate, at the build period."""
    slacks = [float(match.group(1)) for line in read_lines(folder / "estimate.txt")
              if (match := ESTIMATE_PATH.match(line))]
    if not slacks:
        raise ReportError("estimate.txt: no path with a slack")
    return min(slacks)


def stated_check(clock_lines, estimate, stated):
    """Faults of a run worse than the stated core-clock figures.

    Figures are compared as the summary prints them, to 0.1 ps.
    """
    faults = []
    clock, slack_floor, failing_limit, estimate_floor = stated
    if clock not in clock_lines:
        return [f"no timing of the stated clock {clock}"]
    slack, failing = clock_lines[clock]
    if round(slack, 1) < slack_floor:
        faults.append(f"{clock} worst slack {slack:.1f} ps is worse than the stated {slack_floor:.1f} ps")
    if failing > failing_limit:
        faults.append(f"{clock} has {failing} failing endpoints, more than the stated {failing_limit}")
    if round(estimate, 1) < estimate_floor:
        faults.append(f"layout estimate slack {estimate:.1f} ps is worse than the stated {estimate_floor:.1f} ps")
    return faults


def path_groups(endpoints):
    """Paths grouped by start and end register, worst first."""
    groups = collections.OrderedDict()
    for slack, start, end in endpoints:
        key = (register_name(start), register_name(end))
        if key not in groups:
            groups[key] = [slack, 0, 0]
        groups[key][1] += 1
        if slack < 0:
            groups[key][2] += 1
    return groups


def summarize(folder, exit_code, top, flop_limit, group_count, margin, stated):
    lines = []
    clock_lines = {}
    record_path = folder / "record.json"
    if not record_path.is_file():
        raise ReportError("no run record")
    record = json.loads(record_path.read_text())
    if record.get("exit_code") != exit_code:
        raise ReportError(f"run record says exit {record.get('exit_code')}, the run gave {exit_code}")
    if record.get("end") != "pass" or exit_code != 0:
        raise ReportError(f"synthesis ended {record.get('end')} with exit {exit_code}")
    volatile = record.get("volatile", {})

    figures = read_figures(folder)
    area = read_area(folder)
    memories = read_memories(folder)
    macro_area = sum(area_sum for _, _, area_sum in figures["macro"])

    lines.append(f"Synthesis of {top}")
    lines.append(f"cells          {int(figures['cells'])}, of them {int(figures['registers'])} registers "
                 f"and {int(figures['macros'])} macros")
    for kind, count, area_sum in figures["macro"]:
        lines.append(f"macros         {count} x {kind}, {area_sum:.1f} um2")
    lines.append(f"area           {area:.1f} um2, standard cells {area - macro_area:.1f} um2")

    # Slack by clock
    for clock in figures["clocks"]:
        worst = read_endpoints(folder / f"worst_{clock}.txt")
        internal = read_endpoints(folder / f"internal_{clock}_end.txt")
        if not worst:
            raise ReportError(f"worst_{clock}.txt: no timed path")
        failing = sum(1 for slack, _, _ in internal if slack < 0)
        clock_lines[clock] = (worst[0][0], failing)
        more = "+" if failing == len(internal) and failing > 0 else ""
        lines.append(f"worst slack    {clock} {worst[0][0]:.1f} ps (all paths to it), "
                     f"{internal[0][0]:.1f} ps within it, {failing}{more} failing endpoints within it"
                     if internal else
                     f"worst slack    {clock} {worst[0][0]:.1f} ps (all paths to it), no path within it")
        short = [end for slack, _, end in internal if slack < margin]
        more = "+" if short and len(short) == len(internal) else ""
        units = collections.Counter(unit_name(end) for end in short)
        lines.append(f"under margin   {clock} {len(short)}{more} endpoints within it under {margin:g} ps"
                     + "".join(f", {unit} {count}" for unit, count in units.most_common()))
    inputs = read_endpoints(folder / "inputs_end.txt")
    outputs = read_endpoints(folder / "outputs_end.txt")
    if inputs:
        lines.append(f"ports          worst from an input {inputs[0][0]:.1f} ps ({inputs[0][1]})")
    if outputs:
        lines.append(f"ports          worst to an output {outputs[0][0]:.1f} ps ({outputs[0][2]})")
    lines.append(f"total negative slack {figures['total_negative_slack']:.1f} ps")
    lines += watched(folder)
    estimate = estimate_slack(folder)
    lines.append(f"layout estimate: {record.get('native', '')}")
    lines.append(f"layout estimate slack {estimate:.1f} ps at the build period")
    if volatile:
        lines.append(f"run time       {volatile.get('wall_s', 0):.0f} s wall, {volatile.get('cpu_s', 0):.0f} s CPU, "
                     f"peak memory {volatile.get('peak_rss_mb', 0)} MB")

    # Arrays left in flops over the limit
    large = [memory for memory in memories if memory[3] > flop_limit]
    lines.append(f"arrays in flops over {flop_limit} bits: {len(large)}")
    for name, depth, width, bits in large:
        lines.append(f"  {name}: {depth} x {width} = {bits} bits")

    # Worst path groups of each clock
    for clock in figures["clocks"]:
        internal = read_endpoints(folder / f"internal_{clock}_end.txt")
        groups = path_groups(internal)
        lines.append(f"worst path groups within {clock} (slack ps, endpoints failing/listed, start -> end), "
                     f"every group under {margin:g} ps and at least {group_count}:")
        shown = [item for index, item in enumerate(groups.items())
                 if index < group_count or item[1][0] < margin]
        for (start, end), (slack, count, failing) in shown:
            lines.append(f"  {slack:9.1f} {failing:5d}/{count:<5d} {start} -> {end}")

    # Clock crossings against their bound
    faults = []
    if crossings.directions(figures["clocks"]):
        crossing_lines, faults = crossing_check(folder, figures["clocks"])
        lines += crossing_lines
    if stated is not None:
        faults += stated_check(clock_lines, estimate, stated)
        slack_floor, failing_limit, estimate_floor = stated[1:]
        lines.append(f"stated figures {stated[0]} worst slack {slack_floor:.1f} ps, {failing_limit} failing "
                     f"endpoints, layout estimate slack {estimate_floor:.1f} ps: a worse run fails")
    for fault in faults:
        lines.append(f"FAIL  synth: {fault}")
    return lines, faults


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", type=Path)
    parser.add_argument("--exit-code", type=int, required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--flop-limit", type=int, required=True)
    parser.add_argument("--groups", type=int, default=10)
    parser.add_argument("--margin", type=float, required=True)
    parser.add_argument("--stated-clock")
    parser.add_argument("--stated-slack", type=float)
    parser.add_argument("--stated-failing", type=int)
    parser.add_argument("--stated-estimate", type=float)
    args = parser.parse_args()
    stated = (args.stated_clock, args.stated_slack, args.stated_failing, args.stated_estimate)
    if any(word is None for word in stated) and any(word is not None for word in stated):
        parser.error("the stated figures need all four of --stated-clock, -slack, -failing and -estimate")
    if stated[0] is None:
        stated = None
    try:
        lines, faults = summarize(args.folder, args.exit_code, args.top, args.flop_limit, args.groups,
                                  args.margin, stated)
    except (ReportError, ValueError, KeyError, json.JSONDecodeError) as error:
        print(f"FAIL  synth: {error}")
        return 1
    (args.folder / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
