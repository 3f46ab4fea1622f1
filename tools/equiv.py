#!/usr/bin/env python3
"""Equivalence of a routed netlist to the RTL of its unit, by eqcheck.

The reference comes from gatesyn ref. eqcheck refuses inputs in its working
folder and paths through symbolic links, so the inputs are copied to DIR/in
and the check runs in DIR itself. Only exit 0 is a pass.
"""

import argparse
import shutil
import subprocess
import sys
from pathlib import Path

EXIT_MEANING = {
    0: "equivalent",
    1: "not equivalent",
    2: "no answer",
    3: "netlist refused",
    4: "job, library or reference refused",
    5: "checker could not run",
}

# Kinds of finding after which an x of the reference may take any value
DONT_CARE_KINDS = {"x", "undriven", "full_case", "parallel_case"}


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True, type=Path)
    parser.add_argument("--stages", required=True, type=Path)
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("--clocks", required=True)
    parser.add_argument("--libs", required=True)
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--lists", required=True)
    parser.add_argument("--threads", type=int, default=2)
    parser.add_argument("--wall", type=int, default=1800)
    args = parser.parse_args()

    folder = args.dir.resolve()
    if folder.exists():
        shutil.rmtree(folder)
    inputs = folder / "in"
    inputs.mkdir(parents=True)
    result = folder / "result.txt"
    libs = [str(Path(lib).resolve()) for lib in args.libs.split()]
    clocks = args.clocks.split()

    def finish(ok, text):
        line = f"{'PASS' if ok else 'FAIL'}  equivalence {args.top}: {text}"
        result.write_text(line + "\n")
        print(line)
        sys.exit(0 if ok else 1)

    if not args.netlist.is_file():
        finish(False, f"no routed netlist {args.netlist}")
    if not args.stages.is_dir():
        finish(False, f"no synthesis steps in {args.stages}")
    shutil.copyfile(args.netlist, inputs / "net.v")
    shutil.copytree(args.stages, inputs / "stages")

    # Reference
    command = ["gatesyn", "ref", "--top", args.top, "-o", str(inputs / "ref.v"),
               "--findings", str(inputs / "findings.txt")]
    for lib in libs:
        command += ["--lib", lib]
    for define in args.define:
        command += ["-D", define]
    for file_list in args.lists.split():
        command += ["-f", file_list]
    with open(folder / "ref.log", "w") as log:
        code = subprocess.call(command, stdout=log, stderr=subprocess.STDOUT)
    if code != 0 or not (inputs / "ref.v").is_file():
        finish(False, f"no reference (gatesyn ref exit {code}, see {folder / 'ref.log'})")
    kinds = set()
    for line in (inputs / "findings.txt").read_text().splitlines():
        if line.strip():
            kinds.add(line.split()[0])
    if "stop" in kinds:
        finish(False, "the reference stopped (findings name stop)")

    # Job
    job = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(libs)}",
        "mode: replace",
        "coarse_cells: true",
        f"clock: {quoted(clocks)}",
        "hints: ['in/stages']",
        f"threads: {args.threads}",
        f"budget_wall_s: {args.wall}",
        "report_json: report.json",
        "log_file: check.log",
    ]
    if kinds & DONT_CARE_KINDS:
        job.append("golden_x: dont_care")
    if len(clocks) > 1:
        job.append("control_rule: off")
    (folder / "job.yaml").write_text("\n".join(job) + "\n")

    with open(folder / "run.log", "w") as log:
        code = subprocess.call(["eqcheck", "--config", "job.yaml"], cwd=folder,
                               stdout=log, stderr=subprocess.STDOUT)
    verdict = ""
    for line in (folder / "run.log").read_text().splitlines():
        if "Verdict:" in line:
            verdict = line.split("Verdict:", 1)[1].strip()
    meaning = EXIT_MEANING.get(code, "unknown exit")
    finish(code == 0, f"exit {code} ({meaning}){': ' + verdict if verdict else ''}")


if __name__ == "__main__":
    main()
