#!/usr/bin/env python3
"""Prove mutants of the table equivalent to the unchanged RTL, from reset."""

import argparse
import re
import subprocess
import sys
import time
from pathlib import Path

import mutant_tree as tree

# Register-matched points are proved over this many cycles first, and the
# few left over go to a k-induction and PDR run from the reset state.
SIMPLE_SEQ = 2
INDUCTION_DEPTH = 4
MAX_ROUNDS = 8
# A harness of dv/mutants/proofs asserts its own invariants beside the
# readers' view, so one step of induction closes it.
HARNESS_DEPTH = 1
HARNESS_DIR = tree.ROOT / "dv" / "mutants" / "proofs"

EQUIV_MODEL = f"""\
read_rtlil pair.il
async2sync
equiv_make -blacklist blacklist.txt gold gate equiv
hierarchy -top equiv
equiv_simple -seq {SIMPLE_SEQ}
"""


def yosys(folder, name, script, timeout):
    (folder / f"{name}.ys").write_text(script)
    try:
        result = subprocess.run(
            ["yosys", "-q", "-l", f"{name}.log", f"{name}.ys"],
            cwd=folder,
            stdout=subprocess.PIPE,
            stderr=subprocess.STDOUT,
            text=True,
            timeout=timeout,
        )
    except subprocess.TimeoutExpired:
        return False
    return result.returncode == 0


def read_design(files, unit, name):
    return f"""\
read_slang --allow-toplevel-iface-ports -f {files} --top {unit}
hierarchy -top {unit}
proc
flatten
memory -nomap
memory_map
opt_clean
rename {unit} {name}
"""


def file_list(root, folder, name):
    """The RTL file list with paths into root, written into folder."""
    lines = (tree.ROOT / "rtl" / "lnt.f").read_text().split()
    path = folder / f"{name}.f"
    path.write_text("".join(f"{root / line}\n" for line in lines))
    return path.name


def mutated_register(row):
    """Register that the mutated line assigns, or None."""
    match = re.match(r"(\w+)\s*(\[[^\]]*\]\s*)*<=", row["new"])
    return match.group(1) if match else None


def module_ports(path):
    """Names of the plain input and output ports of the module in path."""
    return re.findall(r"^\s*(?:input|output)\b[^,;()]*?(\w+)\s*,?\s*$", path.read_text(), re.M)


def register_copies(wires, register, ports):
    """Flattened names of the register in every instance of its module."""
    copies = []
    for wire in wires:
        if wire != register and not wire.endswith("." + register):
            continue
        prefix = wire[: -len(register)]
        if 4 * sum(prefix + port in wires for port in ports) >= 3 * len(ports):
            copies.append(wire)
    return copies


def top_module(ports, clock, reset):
    """Formal top around the miter that holds reset in the first cycle."""
    lines = ["module prove_top ("]
    declarations = []
    connections = []
    for direction, width, name in ports:
        if direction != "input":
            continue
        declarations.append(f"    input [{width}:0] \\{name} ")
        connections.append(f"      .\\{name} (\\{name} )")
    lines.append(",\n".join(declarations))
    lines.append(");")
    lines.append("  reg first = 1'b1;")
    lines.append(f"  always @(posedge \\{clock} ) first <= 1'b0;")
    lines.append(f"  always @* if (first) assume (!\\{reset} );")
    lines.append("  miter u_miter (")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def sby_file():
    return f"""\
[tasks]
induction
pdr

[options]
mode prove
depth {INDUCTION_DEPTH}
multiclock off

[engines]
induction: smtbmc yices
pdr: abc pdr

[script]
read_rtlil miter.il
read_verilog -formal top.sv
prep -top prove_top

[files]
miter.il
top.sv
"""


def run_sby(folder, timeout):
    """Both engines at once. Returns the engine that proved, or None."""
    jobs = {
        task: subprocess.Popen(
            ["sby", "-f", "prove.sby", task],
            cwd=folder,
            stdout=subprocess.DEVNULL,
            stderr=subprocess.DEVNULL,
        )
        for task in ("induction", "pdr")
    }
    deadline = time.time() + timeout
    winner = None
    while winner is None and time.time() < deadline and any(j.poll() is None for j in jobs.values()):
        time.sleep(2)
        for task, job in jobs.items():
            if job.poll() is not None and (folder / f"prove_{task}" / "PASS").exists():
                winner = task
    for job in jobs.values():
        if job.poll() is None:
            job.terminate()
            job.wait()
    return winner


def harness_sby(files, top, timeout):
    """k-induction of a harness, which states the invariants it needs."""
    reads = " ".join(files)
    listed = "".join(f"{name}\n" for name in files)
    return f"""\
[options]
mode prove
depth {HARNESS_DEPTH}
timeout {timeout}

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL {reads} --top {top}
prep -top {top}

[files]
{listed}"""


def prove_in_harness(row, build, timeout):
    """Proof of a mutant in the harness dv/mutants/proofs/ID.sv, which holds
    the gold module and its mutated copy, renamed with the suffix _gate, side
    by side under shared inputs and asserts what their readers see."""
    folder = build / row["id"]
    tree.make_tree(folder)
    if tree.apply(folder, row) is None:
        return "line gone"
    module = Path(row["file"]).stem
    gate = folder / f"{module}_gate.sv"
    text = (folder / row["file"]).read_text()
    renamed = re.sub(rf"^module {module}\b", f"module {module}_gate", text, count=1, flags=re.M)
    if renamed == text:
        return f"module {module} not found in {row['file']}"
    gate.write_text(renamed)
    harness = HARNESS_DIR / f"{row['id']}.sv"
    files = [str(tree.ROOT / line) for line in (tree.ROOT / "rtl" / "lnt.f").read_text().split()]
    files += [str(gate), str(harness)]
    proof = folder / "harness"
    proof.mkdir()
    (proof / "prove.sby").write_text(harness_sby(files, f"{row['id']}_pair", timeout))
    try:
        subprocess.run(["sby", "-f", "prove.sby"], cwd=proof, stdout=subprocess.DEVNULL,
                       stderr=subprocess.DEVNULL, timeout=timeout + 60)
    except subprocess.TimeoutExpired:
        return "not proved (time-out)"
    if (proof / "prove" / "PASS").exists():
        return f"proved by k-induction in {harness.relative_to(tree.ROOT)}"
    if (proof / "prove" / "TIMEOUT").exists():
        return "not proved (time-out)"
    return "not proved"


def prove(row, build, timeout):
    if (HARNESS_DIR / f"{row['id']}.sv").exists():
        return prove_in_harness(row, build, timeout)
    # The mutated module alone first. Its equivalence holds wherever it is
    # instantiated, and the unit is tried only when the module does not prove.
    module = Path(row["file"]).stem
    if module != row["unit"] and re.search(rf"^module {module}\b", (tree.ROOT / row["file"]).read_text(), re.M):
        outcome = prove_scope(row, build, timeout, module)
        if outcome.startswith("proved"):
            return outcome + f" on {module}"
    return prove_scope(row, build, timeout, row["unit"])


def prove_scope(row, build, timeout, unit):
    folder = build / row["id"]
    tree.make_tree(folder)
    if tree.apply(folder, row) is None:
        return "line gone"

    # Gold and gate are read into separate designs, so the mutated module keeps its name
    gold = file_list(tree.ROOT, folder, "gold")
    gate = file_list(folder, folder, "gate")
    script = (
        read_design(gold, unit, "gold")
        + "design -stash gold\n"
        + read_design(gate, unit, "gate")
        + "design -copy-from gold -as gold gold\n"
        + "tee -q -o wires.txt select -list gate/w:*\n"
        + "tee -q -o registers.txt select -list gate/t:*dff* %co:+[Q] %a gate/w:* %i\n"
        + "tee -q -o unit_ports.txt select -list gate/x:*\n"
        + "write_rtlil pair.il\n"
    )
    if not yosys(folder, "pair", script, timeout):
        return "build error"

    # The mutated register and its aliases stay unmatched, so the gate keeps its own value
    def names(text):
        return [line.split("/", 1)[1] for line in text.split() if "/" in line]

    blacklist = set()
    register = mutated_register(row)
    if register:
        wires = set(names((folder / "wires.txt").read_text()))
        copies = register_copies(wires, register, module_ports(tree.ROOT / row["file"]))
        if not copies:
            return f"register {register} not found"
        select = " ".join(f"gate/w:{name}" for name in copies) + " %u" * (len(copies) - 1)
        if not yosys(folder, "aliases", f"read_rtlil pair.il\ntee -q -o aliases.txt select -list {select} %a\n", timeout):
            return "build error"
        blacklist = set(names((folder / "aliases.txt").read_text()))
    registers = set(names((folder / "registers.txt").read_text()))
    unit_ports = set(names((folder / "unit_ports.txt").read_text()))

    # Unproven nets between registers are unmatched too, and the rest is left to the model checker
    for _ in range(MAX_ROUNDS):
        (folder / "blacklist.txt").write_text("".join(f"{name}\n" for name in sorted(blacklist)))
        if not yosys(folder, "simple", EQUIV_MODEL + "tee -o status.txt equiv_status\n", timeout):
            return "equivalence model failed"
        status = (folder / "status.txt").read_text()
        if "Equivalence successfully proven" in status:
            return "proved by equiv_simple"
        unproven = set(re.findall(r"Unproven \$equiv \S+: \\(\S+)_gold ", status))
        loose = unproven - registers - unit_ports
        if not loose:
            break
        blacklist |= loose
    else:
        return "unmatched nets do not settle"
    left = len(unproven)

    # Unproven points become assertions, and the gold side drives every matched net.
    # The state before the first reset is arbitrary, so the first cycle is not checked.
    script = EQUIV_MODEL + """\
equiv_miter -assert miter equiv
hierarchy -top miter
equiv_remove -gold
opt_clean
chformal -assert -skip 1
tee -q -o ports.txt portlist miter
write_rtlil miter.il
"""
    if not yosys(folder, "miter", script, timeout):
        return "miter failed"
    ports = re.findall(r"^\s*(input|output|inout) \[(\d+):0\] (\S+)", (folder / "ports.txt").read_text(), re.M)
    inputs = [name for direction, _, name in ports if direction == "input"]
    clock = next((name for name in inputs if name.startswith("clk")), None)
    reset = next((name for name in inputs if name.startswith("rst")), None)
    if clock is None or reset is None:
        return "no clock or reset port"
    (folder / "top.sv").write_text(top_module(ports, clock, reset))
    (folder / "prove.sby").write_text(sby_file())
    engine = run_sby(folder, timeout)
    if engine is None:
        return f"not proved ({left} points left after equiv_simple)"
    return f"proved by {engine} ({left} points left after equiv_simple)"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="rows to prove")
    parser.add_argument("--waived", action="store_true", help="every row marked as proved equivalent")
    parser.add_argument("--timeout", type=int, default=1800, help="seconds per proof step")
    parser.add_argument("--build", default="build/prove")
    args = parser.parse_args()

    build = (tree.ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    rows = tree.read_table()
    if args.waived:
        chosen = [row for row in rows if tree.proved(row)]
    else:
        chosen = [row for row in rows if row["id"] in args.ids]
        missing = set(args.ids) - {row["id"] for row in chosen}
        if missing:
            sys.exit(f"prove: no rows {' '.join(sorted(missing))}")
    if not chosen:
        sys.exit("prove: no rows to prove")

    failed = 0
    for row in chosen:
        start = time.time()
        outcome = prove(row, build, args.timeout)
        seconds = time.time() - start
        print(f"{row['id']:5} {row['unit']:12} {row['file']}:{row['line']}  {outcome}  {seconds:.0f} s", flush=True)
        if not outcome.startswith("proved"):
            failed += 1
    print(f"prove: {len(chosen) - failed} proved, {failed} not proved")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
