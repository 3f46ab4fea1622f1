"""Mutant table and the copy of the source tree that a mutant is applied to."""

import os
import shutil
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "kind", "fault", "test", "old", "new", "waiver"]
MAX_WAIVERS = 2

HEADER = """\
# Mutant table of the Lenticular-GNSS RTL
#
# Every row is a deliberate test bug: a one-line fault in the RTL that the
# named test must catch. The mutant run applies each row to a copy of the
# source tree under build/mutants/ and never touches rtl/ itself.
#
# Rows are drawn by dv/mutants/draw.py, or added by hand for a fault that was
# found to pass every test, and are only appended. A row leaves the table only
# when its line is gone from the RTL or the mutant does not build.
# The old and new columns hold the whole line without its indentation. The
# waiver column is empty, or it gives the reason why a surviving mutant is
# accepted. A waiver that starts with "Proved equivalent" names the formal
# proof that dv/mutants/prove.py repeats, and at most two other waivers are
# allowed.
"""

PROVED = "Proved equivalent"


def read_table():
    rows = []
    if not TABLE.exists():
        return rows
    for text in TABLE.read_text().splitlines():
        if not text.strip() or text.startswith("#"):
            continue
        fields = text.split("\t")
        if fields[0] == "id":
            continue
        fields += [""] * (len(COLUMNS) - len(fields))
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def proved(row):
    """True when the row's waiver rests on an equivalence proof."""
    return row["waiver"].startswith(PROVED)


def append_rows(rows):
    new_file = not TABLE.exists()
    with TABLE.open("a") as table:
        if new_file:
            table.write(HEADER)
            table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            for column in COLUMNS:
                if "\t" in str(row[column]) or "\n" in str(row[column]):
                    raise ValueError(f"{row['id']}: tab or newline in {column}")
            table.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def make_tree(folder):
    """Copy rtl/ into folder and link every other top-level entry."""
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    for entry in ROOT.iterdir():
        if entry.name in ("rtl", "build", ".git"):
            continue
        os.symlink(entry, folder / entry.name)


def locate(lines, row):
    """Index of the row's line in lines, or None when the line is gone.

    A line that moved since the draw is found by its text. Where the text
    occurs more than once, the occurrence nearest the drawn line number is
    taken, and the run reports the line it used.
    """
    number = int(row["line"]) - 1
    matches = [k for k, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda k: abs(k - number))


def apply(folder, row):
    """Apply the row to the copy in folder. Returns the line number used, or None."""
    path = folder / row["file"]
    if not path.exists():
        return None
    lines = path.read_text().split("\n")
    index = locate(lines, row)
    if index is None:
        return None
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))
    return index + 1


def clean_env():
    """Environment for a nested make that must not join the caller's jobserver."""
    env = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES"):
        env.pop(name, None)
    return env
