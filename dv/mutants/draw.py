#!/usr/bin/env python3
"""Draw mutant lines for the named units and append them to the mutant table."""

import argparse
import hashlib
import re
import subprocess
import sys

import mutant_tree as tree

# Rows per unit: three for each of the twelve units. The six units after
# lnt_dump were drawn with two rows at first and got their third later.
PER_UNIT = 3
SEED = "lenticular-gnss-mutants"

# Files of each unit, with the test that exercises each file best. The shared
# cells (synchronizer, RAM wrappers) and the interfaces belong to no unit.
UNITS = {
    "lnt_smp_in": [
        ("rtl/lnt_smp_in.sv", "smp_format"),
        ("rtl/lnt_smp_fifo.sv", "smp_drift"),
        ("rtl/lnt_smp_cond.sv", "smp_dc_blank_hist"),
        ("rtl/lnt_smp_hist.sv", "smp_dc_blank_hist"),
        ("rtl/lnt_smp_tmark.sv", "tmark"),
    ],
    "lnt_regs": [
        ("rtl/lnt_regs.sv", "axil"),
        ("rtl/lnt_axil_slave.sv", "axil"),
        ("rtl/lnt_reg_*.sv", "axil"),
    ],
    "lnt_code_mem": [
        ("rtl/lnt_code_*.sv", "code_mem_unit"),
    ],
    "lnt_nco": [
        ("rtl/lnt_nco_shadow.sv", "shadow_timing"),
        ("rtl/lnt_nco_start.sv", "restart"),
        ("rtl/lnt_nco_regs.sv", "torn_update"),
        ("rtl/lnt_nco_latch.sv", "epoch_coincide"),
        ("rtl/lnt_nco*.sv", "corr_all_modes"),
    ],
    "lnt_corr": [
        ("rtl/lnt_corr*.sv", "corr_all_modes"),
    ],
    "lnt_dump": [
        ("rtl/lnt_dump_regs.sv", "bit_edge"),
        ("rtl/lnt_dump*.sv", "corr_all_modes"),
    ],
    "lnt_disc": [
        ("rtl/lnt_disc*.sv", "loop_unit"),
    ],
    "lnt_loop": [
        ("rtl/lnt_loop*.sv", "loop_unit"),
    ],
    "lnt_chan_seq": [
        ("rtl/lnt_chan_seq_handoff.sv", "handoff_unit"),
        ("rtl/lnt_chan_seq*.sv", "seq_unit"),
    ],
    "lnt_meas": [
        ("rtl/lnt_meas*.sv", "loop_b1c_track"),
    ],
    "lnt_dma": [
        ("rtl/lnt_dma*.sv", "dma_resp_err"),
    ],
    "lnt_acq": [
        ("rtl/lnt_acq*.sv", "acq_host"),
    ],
}

# Conditions are control logic, and so is an assignment to a target named
# like state, a handshake, an enable, a pointer or an address.
CONTROL_NAME = re.compile(
    r"state|valid|ready|busy|armed|pending|flush|req|ack|full|empty|hold|start|"
    r"done|last|first|enable|_en\b|sel|grant|clear|ptr|addr|wr_|rd_|\bwe\b",
    re.IGNORECASE,
)
BLOCK_START = re.compile(r"^(always_ff|always_comb|always)\b")
FUNCTION_START = re.compile(r"^function\b")
NUMBER = re.compile(r"(\d+)'([sS]?)([bBdDhH])([0-9a-fA-F_]+)(?![\w?])|'([01])\b|(?<![\w'$.])(\d+)(?![\w'.])")
OPERAND_END = re.compile(r"[\w)\]}']")


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def count_words(code, words):
    return sum(len(re.findall(rf"\b{word}\b", code)) for word in words)


def logic_lines(path):
    """Lines of always blocks, functions and continuous assignments."""
    found = []
    depth = 0
    in_block = False
    in_function = False
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        code = strip_comment(raw).strip()
        if not code:
            continue
        if in_function:
            if code.startswith("endfunction"):
                in_function = False
            else:
                found.append((number, code))
            continue
        if FUNCTION_START.match(code):
            in_function = True
            continue
        if not in_block and BLOCK_START.match(code):
            in_block = True
            depth = 0
        if in_block:
            depth += count_words(code, ["begin", "case", "casez", "fork"])
            depth -= count_words(code, ["end", "endcase", "join"])
            if not BLOCK_START.match(code):
                found.append((number, code))
            if depth <= 0 and (code.endswith(";") or code.endswith("end")):
                in_block = False
            continue
        if code.startswith("assign ") and code.endswith(";"):
            found.append((number, code))
    return found


def top_level(text, char):
    """Positions of char in text outside brackets, parentheses and braces."""
    depth = 0
    spots = []
    for k, c in enumerate(text):
        if c in "([{":
            depth += 1
        elif c in ")]}":
            depth -= 1
        elif c == char and depth == 0:
            spots.append(k)
    return spots


def region(code):
    """Kind, start and end of the part of a line that a fault may change."""
    condition = re.match(r"^(end\s+)?(else\s+)?(unique\s+|priority\s+)?(if|case|casez)\s*\(", code)
    if condition:
        start = condition.end() - 1
        depth = 0
        for k in range(start, len(code)):
            depth += {"(": 1, ")": -1}.get(code[k], 0)
            if depth == 0:
                return "control", start + 1, k
        return None
    body = code
    offset = 0
    label = re.match(r"^[\w:']+\s*:\s*(?!=)", code)
    if label and not code.startswith("assign"):
        offset = label.end()
        body = code[offset:]
    assign = re.match(r"^(assign\s+)?([\w.\[\]:+\-' ]+?)\s*(<=|=)\s*", body)
    if not assign or not body.endswith(";"):
        return None
    target = assign.group(2)
    kind = "control" if CONTROL_NAME.search(target) else "data"
    return kind, offset + assign.end(), offset + len(body) - 1


def binary_spots(text, token, exclude_before="", exclude_after=""):
    spots = []
    for match in re.finditer(re.escape(token), text):
        k = match.start()
        end = match.end()
        before = text[:k].rstrip()
        if not before or not OPERAND_END.match(before[-1]):
            continue
        if k > 0 and text[k - 1] in exclude_before:
            continue
        if end < len(text) and text[end] in exclude_after:
            continue
        spots.append((k, end))
    return spots


def faults(code, kind, start, end):
    """Every fault of the fixed operator list that applies to code[start:end]."""
    part = code[start:end]
    found = []

    def add(name, k, stop, new):
        found.append((name, code[: start + k] + new + code[start + stop :]))

    swaps = [
        ("eq_to_ne", "==", "!=", "=!<>", "="),
        ("ne_to_eq", "!=", "==", "", "="),
        ("lt_to_le", "<", "<=", "<", "<="),
        ("le_to_lt", "<=", "<", "<", "="),
        ("gt_to_ge", ">", ">=", ">-=", ">="),
        ("ge_to_gt", ">=", ">", ">", "="),
        ("add_to_sub", "+", "-", "+", "+:="),
        ("sub_to_add", "-", "+", "-", "-:>="),
        ("and_to_or", "&", "|", "&", "&="),
        ("or_to_and", "|", "&", "|", "|="),
        ("land_to_lor", "&&", "||", "&", "&"),
        ("lor_to_land", "||", "&&", "|", "|"),
        ("xor_to_and", "^", "&", "~^", "~^"),
    ]
    for name, token, new, not_before, not_after in swaps:
        for k, stop in binary_spots(part, token, not_before, not_after):
            add(name, k, stop, new)

    for match in NUMBER.finditer(part):
        if match.group(1):
            width, signed, base, digits = match.group(1, 2, 3, 4)
            radix = {"b": 2, "d": 10, "h": 16}[base.lower()]
            value = (int(digits.replace("_", ""), radix) + 1) % (1 << int(width))
            text = {2: format(value, "b"), 10: str(value), 16: format(value, "X")}[radix]
            add("constant_plus_one", match.start(), match.end(), f"{width}'{signed}{base}{text}")
        elif match.group(5):
            add("constant_plus_one", match.start(), match.end(), "'1" if match.group(5) == "0" else "'0")
        else:
            add("constant_plus_one", match.start(), match.end(), str(int(match.group(6)) + 1))

    if kind == "control" and re.match(r"^(end\s+)?(else\s+)?if\s*\(", code):
        found.append(("invert_condition", code[:start] + "!(" + part + ")" + code[end:]))

    questions = top_level(part, "?")
    colons = top_level(part, ":")
    if len(questions) == 1 and len(colons) == 1 and questions[0] < colons[0]:
        q, c = questions[0], colons[0]
        first, second = part[q + 1 : c].strip(), part[c + 1 :].strip()
        if first != second:
            add("swap_ternary", q, len(part), f"? {second} : {first}")
    return [(name, new) for name, new in found if new != code]


def random_source(tag, folder):
    """A fixed byte stream for shuf, so every draw gives the same order."""
    path = folder / ("random-" + hashlib.sha256(tag.encode()).hexdigest()[:16])
    if not path.exists():
        blocks = (hashlib.sha256(f"{SEED}:{tag}:{k}".encode()).digest() for k in range(1 << 15))
        path.write_bytes(b"".join(blocks))
    return path


def shuffled(items, tag, folder):
    source = random_source(tag, folder)
    result = subprocess.run(
        ["shuf", f"--random-source={source}"],
        input="".join(item + "\n" for item in items),
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.splitlines()


def builds(row, folder):
    """True when the mutant elaborates in the simulation build."""
    copy = folder / "check"
    tree.make_tree(copy)
    if tree.apply(copy, row) is None:
        return False
    result = subprocess.run(
        ["make", "--no-print-directory", "-C", str(copy), "sim-elab"],
        capture_output=True,
        text=True,
        env=tree.clean_env(),
    )
    return result.returncode == 0


def unit_files(unit):
    files = []
    for pattern, test in UNITS[unit]:
        for path in sorted(tree.ROOT.glob(pattern)):
            if path.name.endswith("_if.sv"):
                continue
            name = str(path.relative_to(tree.ROOT))
            if name not in [f for f, _ in files]:
                files.append((name, test))
    return files


def draw_unit(unit, rows, folder):
    files = unit_files(unit)
    if not files:
        sys.exit(f"draw: no RTL files of {unit} yet")
    have = [row for row in rows if row["unit"] == unit]
    need = PER_UNIT - len(have)
    if need <= 0:
        print(f"draw: {unit} already has {len(have)} rows")
        return []

    candidates = {}
    for name, test in files:
        for number, code in logic_lines(tree.ROOT / name):
            spot = region(code)
            if spot and faults(code, *spot):
                candidates[f"{name}:{number}"] = (name, number, code, spot, test)
    taken = {f"{row['file']}:{row['line']}" for row in rows}

    drawn = []
    for key in shuffled(sorted(candidates), unit, folder):
        if len(drawn) == need:
            break
        if key in taken:
            continue
        name, number, code, spot, test = candidates[key]
        kinds = [row["kind"] for row in rows + drawn]
        wanted = "control" if kinds.count("control") <= kinds.count("data") else "data"
        if spot[0] != wanted:
            continue
        choices = {f"{fault}\t{new}": fault for fault, new in faults(code, *spot)}
        for choice in shuffled(sorted(choices), key, folder):
            fault, new = choice.split("\t", 1)
            row = {
                "id": f"M{max([int(r['id'][1:]) for r in rows + drawn], default=0) + 1:03d}",
                "unit": unit,
                "file": name,
                "line": number,
                "kind": spot[0],
                "fault": fault,
                "test": test,
                "old": code,
                "new": new,
                "waiver": "",
            }
            if builds(row, folder):
                drawn.append(row)
                print(f"draw: {row['id']} {name}:{number} {fault}")
                break
            print(f"draw: {name}:{number} {fault} does not build, next")
    if len(drawn) < need:
        sys.exit(f"draw: only {len(drawn)} of {need} mutants found for {unit}")
    return drawn


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", required=True, help="units to draw, separated by spaces")
    parser.add_argument("--build", default="build/mutants-draw", help="work folder")
    args = parser.parse_args()

    folder = (tree.ROOT / args.build).resolve()
    folder.mkdir(parents=True, exist_ok=True)
    rows = tree.read_table()
    for unit in args.units.split():
        if unit not in UNITS:
            sys.exit(f"draw: unknown unit {unit}")
        drawn = draw_unit(unit, rows, folder)
        tree.append_rows(drawn)
        rows += drawn


if __name__ == "__main__":
    main()
