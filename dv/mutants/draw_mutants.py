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
DRAWS = ROOT / "dv" / "mutants" / "draws.txt"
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
    # Added with the histogram draw, last so that no earlier row changes its fault
    ("invert_flag", r"^(\w+_(?:valid|ready|last|first|done|busy|hold|take)(?:_r|_nxt)?)(?=\s*;)",
     r"!\1"),
]

CONTROL = re.compile(r"\b(if|else|case|state|valid|ready|en|enable|full|empty|last|first|"
                     r"done|busy|grant|req|ack|pend|drop|commit|stall|start)\b|_valid|_ready|"
                     r"_en\b|_state|_done|_full|_last|_first|_req|_ack|_busy")
SKIP = re.compile(r"^\s*(//|assert|assume|cover|\$|`|import|module|endmodule|localparam|"
                  r"parameter|input|output|logic|wire|typedef|function|endfunction|end\b|"
                  r"begin\b|for\b|\w+_[te]\s)|else \$error|\$display|\$error|a_\w+\s*:|"
                  r"i_rst_n")

# A row that left the table stays in it commented out, with its reason in the note
REMOVED = re.compile(r"^#M\d+\t")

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
    "persist": "persist_directed",
    "zoom": "zoom_mix",
}


# Files whose faults a more specific test of their unit catches
FILE_TESTS = {
    "rtl/fstore/hth_fstore_cap.sv": "fs_capture",
    "rtl/regs/hth_regs_adm.sv": "regs_adm",
    "rtl/regs/hth_regs_adm_terms.sv": "regs_adm",
    "rtl/regs/hth_regs_hold.sv": "regs_adm",
    "rtl/regs/hth_regs_hist_hold.sv": "regs_hist",
    "rtl/dma/hth_dma_hist.sv": "dma_hist",
    "rtl/sched/hth_sched_drr.sv": "sched_drr_weighted",
}


def in_assertion_section(lines, index):
    """Lines after the first assertion guard are checks, not design."""
    for text in lines[:index]:
        if text.strip().startswith("`ifndef SYNTHESIS"):
            return True
    return False


def git(*args):
    return subprocess.run(["git", *args], cwd=ROOT, capture_output=True, text=True,
                          check=True).stdout


def read_lines(rev, file):
    """Lines of a file as committed at rev, so edits in the work tree do not count."""
    return git("show", f"{rev}:{file}").splitlines()


def hunks(since, rev, file):
    """Changed ranges of a file between two revisions, as (old first, old count,
    new first, new count)."""
    out = git("diff", "-U0", since, rev, "--", file)
    found = []
    for match in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", out, re.MULTILINE):
        old_first, old_count = int(match.group(1)), int(match.group(2) or "1")
        new_first, new_count = int(match.group(3)), int(match.group(4) or "1")
        found.append((old_first, old_count, new_first, new_count))
    return found


def lines_since(since, rev, file):
    """Line numbers of a file at rev that were added or changed after since."""
    numbers = set()
    for _, _, first, count in hunks(since, rev, file):
        numbers.update(range(first, first + count))
    return numbers


def candidates(unit, rev, since=None, match=None):
    rows = []
    files = git("ls-tree", "--name-only", f"{rev}:rtl/{unit}").split()
    for name in sorted(files):
        if not name.endswith(".sv"):
            continue
        file = f"rtl/{unit}/{name}"
        lines = read_lines(rev, file)
        fresh = lines_since(since, rev, file) if since else None
        for index, text in enumerate(lines):
            if fresh is not None and index + 1 not in fresh:
                continue
            if match and not re.search(match, text):
                continue
            if SKIP.search(text) or in_assertion_section(lines, index):
                continue
            if mutate(text)[0] is not None:
                kind = "control" if CONTROL.search(text) else "data"
                rows.append((file, index + 1, kind))
    return rows


def follow(row, since, rev):
    """New line of a row whose line was right at since, or None where it is gone.

    A line outside every changed range moves by the lines added and removed above
    it. A line inside a changed range is found again by its text, first within the
    range and then in the whole file, and only where that text is unique there.
    """
    line = int(row["line"])
    lines = read_lines(rev, row["file"])
    shift = 0
    for old_first, old_count, new_first, new_count in hunks(since, rev, row["file"]):
        # A pure insertion after line old_first has an old count of 0
        old_last = old_first + old_count - 1
        if old_count == 0:
            if old_first < line:
                shift += new_count
            continue
        if old_last < line:
            shift += new_count - old_count
            continue
        if old_first <= line:
            scopes = [range(new_first - 1, new_first - 1 + new_count), range(len(lines))]
            for scope in scopes:
                matches = [i for i in scope if lines[i].strip() == row["old"]]
                if len(matches) == 1:
                    return matches[0] + 1
            return None
        break
    moved = line + shift
    if moved <= len(lines) and lines[moved - 1].strip() == row["old"]:
        return moved
    return None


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


def read_table():
    """Rows of the table, with the rows that left it (commented out) kept in place."""
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return [row for row in csv.DictReader(
            (line for line in handle if not line.startswith("#") or REMOVED.match(line)),
            delimiter="\t")]


def removed(row):
    return row["id"].startswith("#")


def write_table(rows):
    with TABLE.open("w", newline="") as handle:
        handle.write("# Deliberate test bugs: one-line RTL faults, each applied to a copy of the\n")
        handle.write("# design and run against its test. Drawn by dv/mutants/draw_mutants.py.\n")
        handle.write("# Rows without a drawn operator are hand-written, and the note says why.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n",
                                restval="")
        writer.writeheader()
        writer.writerows(rows)


def move_rows(rows, since, rev):
    """Point every row whose line moved between since and rev at its new line."""
    gone = 0
    for row in rows:
        if removed(row):
            continue
        line = int(row["line"])
        new = follow(row, since, rev)
        if new is None:
            print(f"move: {row['id']} {row['file']}:{row['line']} is gone at {rev}")
            gone += 1
        elif new != line:
            print(f"move: {row['id']} {row['file']}:{line} -> {new}")
            row["line"] = str(new)
    return gone


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed-file", default=str(ROOT / "dv" / "mutants" / "draw_seed.txt"))
    parser.add_argument("--rev", default="HEAD",
                        help="draw from the RTL committed at this revision (default HEAD)")
    parser.add_argument("--since", help="draw only lines added or changed after this revision")
    parser.add_argument("--match", help="draw only lines whose text matches this expression")
    parser.add_argument("--unit", action="append", choices=sorted(UNITS),
                        help="draw only from this unit (can be given more than once)")
    parser.add_argument("--move-from", metavar="REV",
                        help="draw nothing; point every row, whose line was right at REV, "
                             "at its line in --rev")
    args = parser.parse_args()
    rev = git("rev-parse", "--short", args.rev).strip()
    existing = read_table()

    if args.move_from:
        gone = move_rows(existing, args.move_from, rev)
        write_table(existing)
        print(f"move: rows followed from {args.move_from} to {rev}, {gone} lines gone")
        return 1 if gone else 0

    taken = {(row["file"], int(row["line"])) for row in existing if not removed(row)}
    pool = {"control": [], "data": []}
    for unit in args.unit or UNITS:
        for file, line, kind in candidates(unit, rev, args.since, args.match):
            if (file, line) not in taken:
                pool[kind].append((unit, file, line, kind))
    print(f"draw: {len(pool['control'])} control and {len(pool['data'])} data lines at {rev}")

    # Draw half from control lines, and fill from the other kind where one runs short
    control = min(args.count // 2, len(pool["control"]))
    data = min(args.count - control, len(pool["data"]))
    control = min(args.count - data, len(pool["control"]))
    drawn = shuf(pool["control"], control, args.seed_file)
    drawn += shuf(pool["data"], data, args.seed_file)

    next_id = 1 + max((int(row["id"].lstrip("#")[1:]) for row in existing), default=0)
    rows = list(existing)
    for unit, file, line, kind in drawn:
        text = read_lines(rev, file)[line - 1]
        operator, new = mutate(text)
        if operator is None:
            continue
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": file, "line": str(line),
                     "kind": kind, "operator": operator, "old": text.strip(),
                     "new": new.strip(), "test": FILE_TESTS.get(file, UNITS[unit])})
        next_id += 1

    write_table(rows)
    added = [row["id"] for row in rows[len(existing):]]
    print(f"draw: {len(added)} rows drawn, table has {len(rows)} rows")

    # Log the draw, so that it can be repeated from the same revision
    options = [f"--count {args.count}"] + [f"--unit {unit}" for unit in args.unit or []]
    if args.since:
        options.append(f"--since {args.since}")
    if args.match:
        options.append(f"--match '{args.match}'")
    if not DRAWS.exists():
        DRAWS.write_text("# Draws appended by dv/mutants/draw_mutants.py: revision, options and rows\n")
    with DRAWS.open("a") as handle:
        handle.write(f"{rev} {' '.join(options)}: {' '.join(added) or 'none'}\n")


if __name__ == "__main__":
    sys.exit(main())
