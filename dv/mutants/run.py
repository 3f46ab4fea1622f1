#!/usr/bin/env python3
"""Apply each mutant of the active units to a copy of the tree and run its test."""

import argparse
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import mutant_tree as tree

# The make call gets this much longer than the test itself, for the build.
BUILD_MARGIN = 300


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


def run_test(folder, test, build, timeout, library):
    """Outcome of one test: pass, fail, time-out or no-result."""
    code, _ = make(
        folder,
        [
            "sim-one",
            f"TEST={test}",
            f"BUILD={build}",
            f"TEST_TIMEOUT={timeout}",
            f"DPI_BUILD={library}",
        ],
        timeout + BUILD_MARGIN,
    )
    kind = "unit-sim" if test.endswith("_unit") else "sim"
    result = Path(folder) / build / "test" / kind / f"{test}.result"
    if code is None or not result.exists():
        return "time-out" if code is None else "no-result", ""
    line = result.read_text().strip()
    if line.startswith("PASS"):
        return "pass", line
    if "time-out" in line:
        return "time-out", line
    return "fail", line


def run_mutant(row, build, timeout, library):
    folder = build / row["id"]
    tree.make_tree(folder)
    line = tree.apply(folder, row)
    if line is None:
        return "line gone"
    moved = "" if line == int(row["line"]) else f" (now line {line})"

    elab = ["unit-elab", f"TEST={row['test']}"] if row["test"].endswith("_unit") else ["sim-elab"]
    code, log = make(folder, elab, BUILD_MARGIN)
    (folder / "elab.log").write_text(log)
    if code != 0:
        return "build error"

    outcome, _ = run_test(folder, row["test"], "build", timeout, library)
    if outcome == "fail":
        return "killed" + moved
    if outcome == "pass":
        if tree.proved(row):
            return "proved" + moved
        return ("waived" if row["waiver"] else "survived") + moved
    return outcome + moved


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", required=True, help="active units, separated by spaces")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=600, help="seconds a test may run")
    parser.add_argument("--build", default="build/mutants")
    args = parser.parse_args()

    build = (tree.ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    all_rows = tree.read_table()
    units = args.units.split()
    rows = [row for row in all_rows if row["unit"] in units]
    problems = []
    if not rows:
        problems.append(f"no mutant rows for {' '.join(units)} in {tree.TABLE.name}")
    waivers = [row["id"] for row in all_rows if row["waiver"] and not tree.proved(row)]
    if len(waivers) > tree.MAX_WAIVERS:
        problems.append(f"{len(waivers)} waivers ({' '.join(waivers)}), at most {tree.MAX_WAIVERS}")

    # Mutants change only the RTL, so they share one build of the C++ side
    library = build / "dpi"
    code, log = make(tree.ROOT, ["-j", str(args.jobs), "dpi-lib", f"DPI_BUILD={library}"], BUILD_MARGIN)
    if code != 0:
        print(log)
        print("mutants: the C++ side of the testbench does not build")
        print(f"mutants: 0 passed, {len(rows)} failed")
        sys.exit(1)

    # Every test must pass on the unchanged RTL, or a kill means nothing
    tests = sorted({row["test"] for row in rows})
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        baseline = dict(
            zip(
                tests,
                pool.map(
                    lambda test: run_test(
                        tree.ROOT, test, f"{args.build}/baseline", args.timeout, library
                    ),
                    tests,
                ),
            )
        )
    for test, (outcome, line) in baseline.items():
        print(f"baseline {test}: {outcome}")
        if outcome != "pass":
            problems.append(f"test {test} does not pass on the unchanged RTL: {line}")

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(
            pool.map(lambda row: run_mutant(row, build, args.timeout, library), rows)
        )

    print()
    print(f"{'id':5} {'unit':12} {'kind':8} {'fault':18} {'test':18} result")
    for row, outcome in zip(rows, outcomes):
        print(f"{row['id']:5} {row['unit']:12} {row['kind']:8} {row['fault']:18} {row['test']:18} {outcome}")
        if outcome.startswith(("waived", "proved")):
            print(f"      waiver: {row['waiver']}")
    accepted = ("killed", "waived", "proved")
    good = sum(1 for outcome in outcomes if outcome.startswith(accepted))
    for row, outcome in zip(rows, outcomes):
        if not outcome.startswith(accepted):
            problems.append(f"{row['id']} {row['file']}:{row['line']} {outcome}")
    for problem in problems:
        print("mutants: " + problem)
    print(f"mutants: {good} passed, {len(rows) - good} failed")
    sys.exit(1 if problems else 0)


if __name__ == "__main__":
    main()
