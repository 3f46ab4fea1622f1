#!/usr/bin/env python3
"""Merge the coverage runs and check line, branch and cover-point coverage per unit."""

import argparse
import fnmatch
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

# Files of each unit. The shared cells are the RAM wrappers, the synchronizer,
# the interfaces, the common package and the top level.
UNITS = {
    "lnt_smp_in": ["lnt_smp_*.sv"],
    "lnt_regs": ["lnt_regs.sv", "lnt_axil_slave.sv", "lnt_reg_*.sv"],
    "lnt_nco": ["lnt_nco*.sv"],
    "lnt_code_mem": ["lnt_code_*.sv"],
    "lnt_corr": ["lnt_corr*.sv"],
    "lnt_dump": ["lnt_dump*.sv"],
    "lnt_disc": ["lnt_disc*.sv"],
    "lnt_loop": ["lnt_loop*.sv"],
    "lnt_chan_seq": ["lnt_chan_seq*.sv"],
    "lnt_meas": ["lnt_meas*.sv"],
    "lnt_dma": ["lnt_dma*.sv"],
    "lnt_acq": ["lnt_acq*.sv"],
    "shared": ["lnt_ram_*.sv", "lnt_sync.sv", "lnt_pkg.sv", "lnt_top.sv", "*_if.sv"],
}
TARGET = 90.0
# A reason that starts with this takes its points out of the figures
EXCLUDED = "Excluded:"

POINT = re.compile(r"^([-+])(\d{6,})  point: type=(\w+) comment=(\S*) hier=(\S+)$")
SOURCE = re.compile(r"^([ %~])(\d{6,}) (.*)$|^ {8}(.*)$|^$")
HEADER = "//      // verilator_coverage annotation"


def unit_of(name):
    """Unit of an RTL file name; interfaces are shared even where a unit pattern matches."""
    if fnmatch.fnmatch(name, "*_if.sv"):
        return "shared"
    found = [unit for unit, patterns in UNITS.items() if any(fnmatch.fnmatch(name, p) for p in patterns)]
    return found[0] if len(found) == 1 else None


def run(command):
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"coverage: {' '.join(command)} failed:\n{result.stdout}{result.stderr}")
    return result.stdout


def merge(args):
    folder = Path(args.dir)
    data = []
    missing = []
    for name in args.runs.split():
        path = folder / "dat" / f"{name}.dat"
        if path.is_file():
            data.append(str(path))
        else:
            missing.append(name)
    (folder / "missing.txt").write_text("".join(f"{name}\n" for name in missing))
    if not data:
        sys.exit("coverage: no run wrote a data file")
    run(["verilator_coverage", "--write", str(folder / "merged.dat")] + data)
    annotated = folder / "annotated"
    if annotated.exists():
        for path in annotated.iterdir():
            path.unlink()
    summary = run(["verilator_coverage", "--annotate", str(annotated), "--annotate-points",
                   "--annotate-all", "--annotate-min", "1", str(folder / "merged.dat")])
    (folder / "summary.txt").write_text(summary)
    print(f"coverage: merged {len(data)} runs, {len(missing)} missing")


def parse_annotated(path):
    """Source lines of one annotated file that carry line points, as
    {line: covered}. A point is listed on every line of its statement, once
    for each instance, and a line is covered when each of its points is hit
    in some instance. Every line of the file must parse."""
    lines = path.read_text(errors="replace").splitlines()
    if not lines or lines[0] != HEADER:
        raise ValueError(f"{path.name}: no annotation header")
    points = defaultdict(dict)
    number = 0
    seen = defaultdict(int)
    for text in lines[1:]:
        match = POINT.match(text)
        if match:
            if number == 0:
                raise ValueError(f"{path.name}: point before any source line")
            sign, count, kind, comment, hier = match.groups()
            if (sign == "+") != (int(count) > 0):
                raise ValueError(f"{path.name}:{number}: sign and count disagree: {text}")
            place = (number, kind, comment, hier)
            key = (kind, comment, seen[place])
            seen[place] += 1
            if kind == "line":
                points[number][key] = points[number].get(key, False) or int(count) > 0
            continue
        if SOURCE.match(text):
            number += 1
            continue
        raise ValueError(f"{path.name}: line not parsed: {text!r}")
    return {line: all(keys.values()) for line, keys in points.items()}


def read_data(path):
    """Fields and count of every point of a coverage data file."""
    points = []
    for text in Path(path).read_text(errors="replace").splitlines():
        if text.startswith("#") or not text.strip():
            continue
        match = re.match(r"^C '(.*)' (\d+)$", text)
        if not match:
            sys.exit(f"coverage: data line not parsed: {text[:120]}")
        fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01") if part)
        points.append((fields, int(match.group(2))))
    return points


def branch_points(points):
    """Branch points of the RTL merged over instances, as {(file, line, column, comment): hits}."""
    merged = defaultdict(int)
    for fields, count in points:
        if fields.get("t") != "branch":
            continue
        name = fields["f"]
        if not re.match(r"^rtl/[^/]+\.sv$", name):
            continue
        merged[(name, int(fields["l"]), int(fields["n"]), fields["o"])] += count
    return merged


def read_exclusions(path):
    """Reasons by file and line range, from lines 'FILE:FIRST[-LAST] REASON'."""
    entries = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r"^(\S+):(\d+)(?:-(\d+))?\s+(\S.*)$", text)
        if not match:
            sys.exit(f"coverage: {path}:{number}: not an exclusion line: {text}")
        name, first, last, reason = match.groups()
        entries.append((name, int(first), int(last or first), reason, number))
    return entries


def read_bins(path, points):
    """Covergroup bins and cover properties from the merged data, by name.

    A bin is named COVERGROUP.COVERPOINT.BIN and a cover property
    CHECKER.LABEL."""
    hits = defaultdict(int)
    for fields, count in points:
        if fields.get("t") == "covergroup":
            hits[fields["page"].split("/", 1)[1] + "." + fields["h"].split(".", 1)[1]] += count
        elif fields.get("t") == "user":
            # Cover properties, merged over the instances of their checker
            module = fields["page"].split("/", 1)[1].split("__", 1)[0]
            hits[module + "." + fields["o"]] += count
    wanted = []
    for text in Path(path).read_text().splitlines():
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r"^(\S+)(?:\s+(\S.*))?$", text)
        wanted.append((match.group(1), match.group(2)))
    return hits, wanted


def check(args):
    folder = Path(args.dir)
    ok = True
    missing = (folder / "missing.txt").read_text().split()
    known = set()
    for text in Path(args.known).read_text().splitlines():
        if text.strip() and not text.startswith("#"):
            known.add(text.split()[0])
    for name in missing:
        log = folder / "dat" / (name + ".log")
        if name in known and (folder / "dat" / (name + ".fail")).exists():
            print(f"KNOWN coverage run {name} failed (known issue) and wrote no data, see {log}")
        else:
            print(f"FAIL  coverage run {name} (no data file, see {log})")
            ok = False
    runs = args.runs.split()
    # A report over part of the runs of make test says which runs it holds and fails
    print(f"coverage runs of this report ({len(runs)}): {' '.join(runs)}")
    left_out = [name for name in args.all_runs.split() if name not in runs]
    if left_out:
        print(f"FAIL  coverage: {len(left_out)} runs of make test are left out: {' '.join(left_out)}")
        ok = False
    for path in sorted((folder / "dat").glob("*.fail")):
        name = path.stem
        if name in missing or name not in runs:
            continue
        if name in known:
            print(f"KNOWN coverage run {name} did not pass (known issue), its data is counted")
        elif not (folder / "dat" / (name + ".dat")).exists():
            print(f"FAIL  coverage run {name} did not pass and wrote no data ({path.read_text().strip()})")
            ok = False
        else:
            print(f"FAIL  coverage run {name} did not pass ({path.read_text().strip()}, see {path.with_suffix('.log')})")
            ok = False

    annotated = folder / "annotated"
    rtl = ROOT / "rtl"
    data = read_data(folder / "merged.dat")
    branches = branch_points(data)
    totals = {unit: defaultdict(lambda: [0, 0, 0]) for unit in UNITS}
    uncovered = []
    for source in sorted(rtl.glob("*.sv")):
        unit = unit_of(source.name)
        if unit is None:
            print(f"FAIL  coverage: {source.name} belongs to no unit")
            ok = False
            continue
        name = f"rtl/{source.name}"
        path = annotated / source.name
        if path.is_file():
            try:
                lines = parse_annotated(path)
            except ValueError as error:
                print(f"FAIL  coverage: {error}")
                ok = False
                continue
        else:
            # A file without a point of its own, such as a package of types
            lines = {}
        for number, covered in sorted(lines.items()):
            totals[unit]["line"][0] += 1
            if covered:
                totals[unit]["line"][1] += 1
            else:
                uncovered.append((name, number, "line", "", unit))
        for (file, number, _, comment), hits in sorted(branches.items()):
            if file != name:
                continue
            totals[unit]["branch"][0] += 1
            if hits:
                totals[unit]["branch"][1] += 1
            else:
                uncovered.append((name, number, "branch", comment, unit))
    known_files = {f"rtl/{source.name}" for source in rtl.glob("*.sv")}
    for file in sorted({key[0] for key in branches} - known_files):
        print(f"FAIL  coverage: branch points of {file}, which is not in rtl/")
        ok = False

    exclusions = read_exclusions(args.exclusions)
    used = set()
    report = []
    for name, number, kind, comment, unit in uncovered:
        reasons = [e for e in exclusions if e[0] == name and e[1] <= number <= e[2]]
        if reasons:
            used.add(reasons[0][4])
            if reasons[0][3].startswith(EXCLUDED):
                totals[unit][kind][2] += 1
            report.append(f"{name}:{number} {kind} {comment}".rstrip() + f": {reasons[0][3]}")
        else:
            report.append(f"{name}:{number} {kind} {comment}".rstrip() + ": NO REASON")
    (folder / "uncovered.txt").write_text("".join(line + "\n" for line in report))
    unreasoned = sum(1 for line in report if line.endswith("NO REASON"))
    for entry in exclusions:
        if entry[4] not in used:
            print(f"note  coverage: exclusion line {entry[4]} ({entry[0]}:{entry[1]}) matches no uncovered point")

    # The target applies to the points left once the excluded ones are taken
    # out; the raw share counts every point
    print(f"{'unit':14} {'lines':>22} {'raw':>7} {'branches':>22} {'raw':>7}")
    for unit in args.units.split() + ["shared"]:
        if unit not in totals:
            print(f"FAIL  coverage: unknown unit {unit}")
            ok = False
            continue
        cells = []
        for kind in ("line", "branch"):
            total, hit, excluded = totals[unit][kind]
            if total - excluded <= 0:
                cells.append(f"{'no points':>30}")
                print(f"FAIL  coverage: {unit} has no {kind} points")
                ok = False
                continue
            share = 100.0 * hit / (total - excluded)
            raw = 100.0 * hit / total
            mark = "" if share >= TARGET else " <"
            cells.append(f"{share:6.1f}% {hit:4}/{total - excluded:<4}{excluded:4}x {raw:6.1f}%{mark}")
            if share < TARGET:
                ok = False
        print(f"{unit:14} {cells[0]:>30} {cells[1]:>30}")
    print(f"(hit/counted, then the excluded points, x, and the share of all points; target {TARGET:.0f}%)")
    print(f"uncovered points: {len(report)}, without a reason: {unreasoned} (list in {folder / 'uncovered.txt'})")
    if unreasoned:
        ok = False

    hits, wanted = read_bins(args.covergroups, data)
    missed = 0
    for name, reason in wanted:
        if name not in hits:
            print(f"FAIL  coverage: cover point {name} is not in the data")
            ok = False
        elif hits[name] == 0:
            missed += 1
            print(f"{'miss ' if reason else 'FAIL '} cover point {name}" + (f": {reason}" if reason else ""))
            if not reason:
                ok = False
    listed = {name for name, _ in wanted}
    for name in sorted(hits):
        if name not in listed:
            print(f"FAIL  coverage: cover point {name} is not listed in {args.covergroups}")
            ok = False
    print(f"cover points: {len(wanted) - missed} of {len(wanted)} hit")
    print("PASS  coverage" if ok else "FAIL  coverage")
    return 0 if ok else 1


def order(args):
    """Write the run order file, longest run first, from the run times."""
    times = []
    for path in sorted((Path(args.dir) / "dat").glob("*.seconds")):
        text = path.read_text().strip()
        if not text.isdigit():
            sys.exit(f"coverage: {path}: not a run time: {text!r}")
        times.append((int(text), path.stem))
    if not times:
        sys.exit("coverage: no run times to order by")
    times.sort(key=lambda item: (-item[0], item[1]))
    lines = ["# Order in which make coverage starts its runs, longest first, with the",
             "# seconds each took. Written by dv/cov/report.py order from the run times of",
             f"# make coverage ({args.note}).", ""]
    lines += [f"{name} {seconds}" for seconds, name in times]
    Path(args.output).write_text("\n".join(lines) + "\n")
    print(f"coverage: {len(times)} runs ordered in {args.output}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    one = sub.add_parser("merge")
    one.add_argument("--runs", required=True)
    one.add_argument("--dir", required=True)
    two = sub.add_parser("check")
    two.add_argument("--units", required=True)
    two.add_argument("--dir", required=True)
    two.add_argument("--exclusions", required=True)
    two.add_argument("--covergroups", required=True)
    two.add_argument("--known", required=True, help="known issues list")
    two.add_argument("--runs", required=True, help="runs of this report")
    two.add_argument("--all-runs", required=True, help="every run of make test and the unit benches")
    three = sub.add_parser("order")
    three.add_argument("--dir", required=True)
    three.add_argument("--output", required=True)
    three.add_argument("--note", required=True, help="the run the times come from")
    args = parser.parse_args()
    if args.command == "order":
        return order(args)
    if args.command == "merge":
        merge(args)
        return 0
    return check(args)


if __name__ == "__main__":
    sys.exit(main())
