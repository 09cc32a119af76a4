#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table."""

import argparse
import csv
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "note"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=(?!=)", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("le_to_lt", r"(?<![<>=!])<=(?=\s*[\w(']) ", "< "),
    ("lt_to_le", r"(?<![<])<(?![<=])", "<="),
    ("gt_to_ge", r"(?<![->])>(?![>=])", ">="),
    ("plus_to_minus", r"(?<![+])\+(?![+:=])", "-"),
    ("minus_to_plus", r"(?<![-])-(?![-:>=])", "+"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?!=)", ""),
]

CONTROL = re.compile(r"\b(if|else|case|state|valid|ready|en|enable|full|empty|last|first|"
                     r"done|busy|grant|req|ack|pend|drop|commit|stall|start)\b|_valid|_ready|"
                     r"_en\b|_state|_done|_full|_last|_first|_req|_ack|_busy")
SKIP = re.compile(r"^\s*(//|assert|assume|cover|\$|`|import|module|endmodule|localparam|"
                  r"parameter|input|output|logic|wire|typedef|function|endfunction|end\b|"
                  r"begin\b|for\b|\w+_[te]\s)|else \$error|\$display|\$error|a_\w+\s*:|"
                  r"i_rst_n")

# Left-hand side of an assignment, which no operator may touch
ASSIGNMENT = re.compile(r"^\s*(assign\s+)?[\w.\[\]:+\-*'` ]+?\s*(<=|=)(?!=)\s*")

# Units and the test that must catch a fault in them
UNITS = {
    "intake": "in_frames",
    "fstore": "fs_wheel",
    "window": "win_products",
    "sched": "sched_rand",
    "engine": "eng_fft",
    "detect": "det_records",
    "trigger": "trig_mask",
    "dma": "dma_rings",
    "regs": "regs_rules",
}


# Files whose faults a more specific test of their unit catches
FILE_TESTS = {
    "rtl/fstore/hth_fstore_cap.sv": "fs_capture",
    "rtl/regs/hth_regs_adm.sv": "regs_adm",
    "rtl/regs/hth_regs_adm_terms.sv": "regs_adm",
    "rtl/regs/hth_regs_hold.sv": "regs_adm",
    "rtl/sched/hth_sched_drr.sv": "sched_drr_weighted",
}


def in_assertion_section(lines, index):
    """Lines after the first assertion guard are checks, not design."""
    for text in lines[:index]:
        if text.strip().startswith("`ifndef SYNTHESIS"):
            return True
    return False


def lines_since(path, since):
    """Line numbers of a file that were added or changed after revision since."""
    out = subprocess.run(["git", "diff", "-U0", since, "--", str(path)], cwd=ROOT,
                         capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", out, re.MULTILINE):
        first, count = int(match.group(1)), int(match.group(2) or "1")
        numbers.update(range(first, first + count))
    return numbers


def candidates(unit, since=None):
    rows = []
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        lines = path.read_text().splitlines()
        fresh = lines_since(path, since) if since else None
        for index, text in enumerate(lines):
            if fresh is not None and index + 1 not in fresh:
                continue
            if SKIP.search(text) or in_assertion_section(lines, index):
                continue
            if mutate(text)[0] is not None:
                kind = "control" if CONTROL.search(text) else "data"
                rows.append((path.relative_to(ROOT).as_posix(), index + 1, kind))
    return rows


def expression_start(text):
    """Index where the expression begins, past any assignment target."""
    stripped = text.lstrip()
    if stripped.startswith(("if", "else", "case", "return")):
        return 0
    match = ASSIGNMENT.match(text)
    return match.end() if match else 0


def mutate(text):
    start = expression_start(text)
    head, body = text[:start], text[start:]
    for name, pattern, replacement in OPERATORS:
        new, count = re.subn(pattern, replacement, body, count=1)
        if count and new != body:
            return name, head + new
    return None, None


def shuf(items, count, seed_file):
    """Draw with shuf from a fixed random source so the draw can be repeated."""
    if not items or count <= 0:
        return []
    text = "\n".join(f"{i}" for i in range(len(items))) + "\n"
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                         input=text, capture_output=True, text=True, check=True).stdout
    return [items[int(x)] for x in out.split()]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed-file", default=str(ROOT / "dv" / "mutants" / "draw_seed.txt"))
    parser.add_argument("--since", help="draw only lines added after this revision")
    parser.add_argument("--unit", action="append", choices=sorted(UNITS),
                        help="draw only from this unit (can be given more than once)")
    args = parser.parse_args()

    existing = []
    if TABLE.exists():
        with TABLE.open() as handle:
            existing = [row for row in csv.DictReader(
                (line for line in handle if not line.startswith("#")), delimiter="\t")]
    taken = {(row["file"], int(row["line"])) for row in existing}

    pool = {"control": [], "data": []}
    for unit in args.unit or UNITS:
        for file, line, kind in candidates(unit, args.since):
            if (file, line) not in taken:
                pool[kind].append((unit, file, line, kind))
    print(f"draw: {len(pool['control'])} control and {len(pool['data'])} data lines")

    half = args.count // 2
    drawn = shuf(pool["control"], half, args.seed_file)
    drawn += shuf(pool["data"], args.count - len(drawn), args.seed_file)

    next_id = 1 + max((int(row["id"][1:]) for row in existing), default=0)
    rows = list(existing)
    for unit, file, line, kind in drawn:
        text = (ROOT / file).read_text().splitlines()[line - 1]
        operator, new = mutate(text)
        if operator is None:
            continue
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": file, "line": str(line),
                     "kind": kind, "operator": operator, "old": text.strip(),
                     "new": new.strip(), "test": FILE_TESTS.get(file, UNITS[unit])})
        next_id += 1

    with TABLE.open("w", newline="") as handle:
        handle.write("# Deliberate test bugs: one-line RTL faults, each applied to a copy of the\n")
        handle.write("# design and run against its test. Drawn by dv/mutants/draw_mutants.py.\n")
        handle.write("# Rows without a drawn operator are hand-written, and the note says why.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n",
                                restval="")
        writer.writeheader()
        writer.writerows(rows)
    print(f"draw: {len(rows) - len(existing)} rows drawn, table has {len(rows)} rows")


if __name__ == "__main__":
    sys.exit(main())
