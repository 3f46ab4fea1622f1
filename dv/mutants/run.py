#!/usr/bin/env python3
"""Apply each mutant of the active units to a copy of the tree and run its test.

make mutants calls `row` once for each mutant, as a job of its own beside the
run of its test on the unchanged RTL in the same build, and then `report`,
which counts a mutant only if that run passed.
"""

import argparse
import subprocess
import sys
from pathlib import Path

import mutant_tree as tree

# The make call gets this much longer than the test itself, for the build.
BUILD_MARGIN = 300

ACCEPTED = ("killed", "waived", "proved")


def result_kind(test):
    return "unit-sim" if test.endswith("_unit") else "sim"


def make(folder, words, timeout):
    """Run make in folder. Returns the exit code, or None after a time-out."""
    try:
        result = subprocess.run(
            ["make", "--no-print-directory", "-C", str(folder)] + words,
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            text=True,
            timeout=timeout,
            env=tree.clean_env(),
        )
    except subprocess.TimeoutExpired:
        return None, ""
    return result.returncode, result.stdout


def run_test(folder, test, timeout, libraries):
    """Outcome of one test in the mutated copy: pass, fail, time-out or no-result."""
    code, _ = make(
        folder,
        ["sim-one", f"TEST={test}", "BUILD=build", f"TEST_TIMEOUT={timeout}"] + libraries,
        timeout + BUILD_MARGIN,
    )
    result = Path(folder) / "build" / "test" / result_kind(test) / f"{test}.result"
    if code is None or not result.exists():
        return "time-out" if code is None else "no-result"
    line = result.read_text().strip()
    if line.startswith("PASS"):
        return "pass"
    if "time-out" in line:
        return "time-out"
    if "build error" in line:
        return "build error"
    return "fail"


def run_mutant(row, test, folder, timeout, libraries):
    tree.make_tree(folder)
    line = tree.apply(folder, row)
    if line is None:
        return "line gone"
    moved = "" if line == int(row["line"]) else f" (now line {line})"

    # The test run builds the mutated RTL itself and reports a build error
    # apart from a failure, so the copy is not elaborated twice
    outcome = run_test(folder, test, timeout, libraries)
    if outcome == "fail":
        return "killed" + moved
    if outcome == "pass":
        if tree.proved(row):
            return "proved" + moved
        return ("waived" if row["waiver"] else "survived") + moved
    return outcome + moved


def active_rows(units):
    return [row for row in tree.read_table() if row["unit"] in units.split()]


def command_rows(args):
    """ID:TEST words of the active rows, for the make graph."""
    print(" ".join(f"{row['id']}:{row['test']}" for row in active_rows(args.units)))


def baseline(results, test):
    """The result line of the test on the unchanged RTL, or an empty string."""
    path = Path(results) / result_kind(test) / f"{test}.result"
    return path.read_text().strip() if path.exists() else ""


def command_row(args):
    """Run one row and write its outcome to BUILD/ID.outcome."""
    rows = [row for row in tree.read_table() if row["id"] == args.id]
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    test = args.test or (rows[0]["test"] if rows else "")

    if not rows:
        outcome = "not in the table"
    else:
        libraries = [
            f"DPI_BUILD={Path(args.library).resolve()}",
            f"UNIT_LIB_BUILD={Path(args.unit_libraries).resolve()}",
        ]
        outcome = run_mutant(rows[0], test, build / args.id, args.timeout, libraries)

    (build / f"{args.id}.outcome").write_text(f"{test}\t{outcome}\n")
    print(f"mutant {args.id} ({test}): {outcome}")


def command_report(args):
    build = Path(args.build)
    all_rows = tree.read_table()
    rows = active_rows(args.units)
    problems = []
    if not rows:
        problems.append(f"no mutant rows for {args.units} in {tree.TABLE.name}")
    waivers = [row["id"] for row in all_rows if row["waiver"] and not tree.proved(row)]
    if len(waivers) > tree.MAX_WAIVERS:
        problems.append(f"{len(waivers)} waivers ({' '.join(waivers)}), at most {tree.MAX_WAIVERS}")

    print()
    print(f"{'id':5} {'unit':12} {'kind':8} {'fault':18} {'test':18} result")
    good = 0
    for row in rows:
        path = build / f"{row['id']}.outcome"
        test, outcome = row["test"], "no outcome"
        if path.exists():
            test, _, outcome = path.read_text().strip().partition("\t")

        # A kill means nothing unless the test passes on the unchanged RTL
        line = baseline(args.results, test)
        if not line.startswith("PASS"):
            outcome = f"test {test} does not pass on the unchanged RTL: {line or 'no result'}"
        print(f"{row['id']:5} {row['unit']:12} {row['kind']:8} {row['fault']:18} {test:18} {outcome}")
        if outcome.startswith(("waived", "proved")):
            print(f"      waiver: {row['waiver']}")
        if outcome.startswith(ACCEPTED) and test == row["test"]:
            good += 1
        else:
            problems.append(f"{row['id']} {row['file']}:{row['line']} {outcome}")
    for problem in problems:
        print("mutants: " + problem)
    print(f"mutants: {good} passed, {len(rows) - good} failed")
    sys.exit(1 if problems else 0)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    rows = commands.add_parser("rows", help="print ID:TEST of each active row")
    rows.add_argument("--units", required=True, help="active units, separated by spaces")
    rows.set_defaults(run=command_rows)

    row = commands.add_parser("row", help="run one row")
    row.add_argument("id")
    row.add_argument("--test", help="run against this test instead of the row's own, to show a kill")
    row.add_argument("--build", required=True, help="folder of the copies and outcomes")
    row.add_argument("--library", required=True, help="DPI_BUILD of the top-level testbench")
    row.add_argument("--unit-libraries", required=True, help="folder of the unit benches' libraries")
    row.add_argument("--timeout", type=int, default=600, help="seconds the test may run")
    row.set_defaults(run=command_row)

    report = commands.add_parser("report", help="print the outcomes and fail on any problem")
    report.add_argument("--units", required=True, help="active units, separated by spaces")
    report.add_argument("--build", required=True)
    report.add_argument("--results", required=True, help="test results of the unchanged RTL")
    report.set_defaults(run=command_report)

    args = parser.parse_args()
    args.run(args)


if __name__ == "__main__":
    main()
