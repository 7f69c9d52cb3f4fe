#!/usr/bin/env python3
# =============================================================================
# draw.py
# Draws the one-line RTL faults of the mutant table
# =============================================================================
"""Draw mutant lines once with shuf and pick each fault from a fixed list.

Usage: dv/mutants/draw.py COUNT SEED >> dv/mutants/mutants.tsv

Half of the lines come from control logic and half from data paths. Lines
already in the table are never drawn again, so a later draw only adds rows.
"""

import pathlib
import re
import subprocess
import sys

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" + ", " - "),
    (" - ", " + "),
    (" < ", " >= "),
    (" > ", " <= "),
    (" >= ", " < "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL = re.compile(r"\b(if|case|state|valid|ready|enable|done|busy|start|last|first)\b|_(valid|ready|enable|done|busy|start)")
SKIP = re.compile(r"^\s*(//|`|import|localparam|parameter|typedef|input|output|logic|module|endmodule|assert|cover|assume)")

TABLE = pathlib.Path("dv/mutants/mutants.tsv")
UNIT_DIRS = ["rtl/common", "rtl/host", "rtl/pass", "rtl/backend", "rtl/calendar", "rtl/sched"]


# Test that runs each unit's own checks, or the top level where a unit has none
UNIT_TESTS = [
    ("rtl/common/ccd_ram_sp", "ram_sp_rows"),
    ("rtl/common/ccd_ram_1r1w", "ram_1r1w_grid"),
    ("rtl/common/ccd_fifo", "fifo"),
    ("rtl/common/ccd_axis_slice", "axis_slice"),
    ("rtl/common/ccd_reset_sync", "reset_sync"),
    ("rtl/calendar/", "calendar"),
    ("rtl/sched/ccd_tag_inc", "tag_inc"),
    ("rtl/sched/ccd_tenant", "tenant_sched"),
    ("rtl/sched/", "tcont_sched"),
    ("rtl/backend/ccd_packer", "packer"),
    ("rtl/backend/ccd_grant_table", "packer"),
    ("rtl/host/", "host"),
    ("rtl/", "top_guaranteed"),
]


def test_for(path):
    for prefix, test in UNIT_TESTS:
        if path.startswith(prefix):
            return test
    return "-"


def fault(text):
    for old, new in OPERATORS:
        if old in text and not (old == " < " and "<=" in text):
            return old, new
    return None


def candidates():
    taken = set()
    if TABLE.exists():
        for row in TABLE.read_text().splitlines()[1:]:
            fields = row.split("\t")
            taken.add((fields[1], fields[2]))
    rows = {"control": [], "data": []}
    for unit in UNIT_DIRS:
        for path in sorted(pathlib.Path(unit).glob("*.sv")):
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if SKIP.match(text) or not text.strip() or fault(text) is None:
                    continue
                if (str(path), str(number)) in taken:
                    continue
                kind = "control" if CONTROL.search(text) else "data"
                rows[kind].append(f"{path}\t{number}")
    return rows


def shuf(lines, count, seed):
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}", "-nosalt"],
                            input=b"\0" * 65536, capture_output=True, check=True).stdout
    pathlib.Path("build").mkdir(exist_ok=True)
    pathlib.Path("build/shuf_source").write_bytes(source)
    out = subprocess.run(["shuf", "-n", str(count), "--random-source=build/shuf_source"],
                         input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return out.stdout.split("\n")[:-1]


def main():
    count = int(sys.argv[1])
    seed = sys.argv[2]
    rows = candidates()
    next_id = 1
    if TABLE.exists():
        # Numbers of rows that left the table are not reused, so the highest
        # number ever committed counts too
        history = subprocess.run(["git", "log", "-p", "--format=", "--", str(TABLE)],
                                 capture_output=True, text=True, check=True).stdout
        ids = re.findall(r"^[-+ ]?M(\d+)\t", TABLE.read_text() + history, re.MULTILINE)
        next_id = max((int(number) for number in ids), default=0) + 1
    else:
        print("id\tfile\tline\tkind\told\tnew\ttest")
    for kind in ("control", "data"):
        for row in shuf(rows[kind], count // 2, seed + kind):
            path, number = row.split("\t")
            text = pathlib.Path(path).read_text().splitlines()[int(number) - 1]
            old, new = fault(text)
            mutated = text.replace(old, new, 1)
            print(f"M{next_id:02d}\t{path}\t{number}\t{kind}\t{text.strip()}\t{mutated.strip()}\t{test_for(path)}")
            next_id += 1


if __name__ == "__main__":
    main()
