#!/usr/bin/env python3
# Coverage figures of the RTL from a merged Verilator coverage file

import argparse
import collections
import fnmatch
import re
import sys
from pathlib import Path

TARGET = 90.0
BRANCH_LABELS = ("if", "else", "elsif", "case", "cond_then", "cond_else")


def fail(message):
    print(f"coverage: ERROR {message}")
    sys.exit(2)


def read_points(path):
    points = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.startswith("C "):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            fail(f"{path}:{number}: unparsed coverage line")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        for key in ("f", "l", "t"):
            if key not in fields and fields.get("t") in ("line", "branch"):
                fail(f"{path}:{number}: point without '{key}'")
        fields["count"] = int(match.group(2))
        points.append(fields)
    if not points:
        fail(f"{path}: no coverage points")
    return points


def parse_lines(ranges):
    lines = set()
    for part in ranges.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


# Read the waivers: region, lines and pattern entries, each with a reason
def read_waivers(path):
    waivers = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        fields = [field.strip() for field in text.split("|")]
        if len(fields) != 4 or not fields[3]:
            fail(f"{path}:{number}: expected 'kind | file | argument | reason'")
        kind, glob, argument, reason = fields
        if kind not in ("lines", "region", "pattern"):
            fail(f"{path}:{number}: unknown waiver kind '{kind}'")
        waivers.append(
            {"kind": kind, "glob": glob, "arg": argument, "reason": reason, "where": number, "used": 0}
        )
    return waivers


def waived_lines(waiver, source):
    lines = set()
    if waiver["kind"] == "lines":
        return parse_lines(waiver["arg"])
    if waiver["kind"] == "pattern":
        regex = re.compile(waiver["arg"])
        for number, text in enumerate(source, 1):
            if regex.search(text):
                lines.add(number)
        return lines

    # Region from a line matching the start pattern to the matching `endif
    start = re.compile(waiver["arg"])
    depth = 0
    for number, text in enumerate(source, 1):
        stripped = text.strip()
        if depth == 0 and start.search(text):
            depth = 1
            lines.add(number)
            continue
        if depth:
            lines.add(number)
            if re.match(r"`if(n?)def\b", stripped):
                depth += 1
            elif stripped.startswith("`endif"):
                depth -= 1
    return lines


# Read the missed cover bins that the verification notes list, each with its reason
def read_listed_bins(path, heading="Cover bins not hit"):
    lines = Path(path).read_text().splitlines() + [""]
    if heading not in lines:
        fail(f"{path}: no section '{heading}'")
    start = lines.index(heading) + 2
    underline = re.compile(r"[-=~^]{3,}")
    listed = {}
    name = None
    for number in range(start, len(lines) - 1):
        text = lines[number]
        # Stop at the next heading
        if text.strip() and underline.fullmatch(lines[number + 1].strip()):
            break
        match = re.match(r"\s*\* - ``([\w.]+)``\s*$", text)
        if match:
            name = match.group(1)
            continue
        match = re.match(r"\s+- (\S.*)$", text)
        if match and name:
            listed[name] = match.group(1)
            name = None
    if name:
        fail(f"{path}: listed bin {name} has no reason")
    return listed


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("waivers")
    parser.add_argument("--uncovered", required=True)
    parser.add_argument("--bins-listed", required=True)
    args = parser.parse_args()

    points = read_points(args.merged)
    waivers = read_waivers(args.waivers)

    # Sum each source point over instances and tests
    merged = collections.OrderedDict()
    user = collections.OrderedDict()
    for point in points:
        kind = point.get("t")
        if kind in ("line", "branch"):
            path = point["f"]
            if not path.startswith("rtl/"):
                continue
            key = (path, int(point["l"]), point.get("n", ""), kind, point.get("o", ""))
            if key not in merged:
                merged[key] = {"S": parse_lines(point.get("S", "")), "count": 0}
            merged[key]["count"] += point["count"]
        else:
            key = point.get("h") or point.get("page", "")
            user[key] = user.get(key, 0) + point["count"]

    if not merged:
        fail("no line or branch point under rtl/")

    # Map each waiver onto the lines of its files
    sources = {}
    waived = collections.defaultdict(dict)
    for path in sorted({key[0] for key in merged}):
        if not Path(path).is_file():
            fail(f"source {path} not found")
        sources[path] = Path(path).read_text().splitlines()
        for waiver in waivers:
            if fnmatch.fnmatch(path, waiver["glob"]):
                for line in waived_lines(waiver, sources[path]):
                    waived[path].setdefault(line, waiver)

    # Drop waived points, then count lines and branches
    lines = collections.defaultdict(list)
    branches = []
    excluded = {"line": 0, "branch": 0}
    for key, point in merged.items():
        path, line, _, kind, label = key
        # Take case items and if arms reported as line points as branches too
        if label in BRANCH_LABELS:
            kind = "branch"
        waiver = waived[path].get(line)
        if waiver:
            waiver["used"] += 1
            excluded[kind] += 1
            continue
        if kind == "branch":
            branches.append((key, point["count"]))
        for covered_line in point["S"]:
            if covered_line not in waived[path]:
                lines[(path, covered_line)].append(point["count"])

    for waiver in waivers:
        if not waiver["used"]:
            fail(f"waiver on line {waiver['where']} of {args.waivers} matches no point")

    def unit_of(path):
        parts = path.split("/")
        return parts[1] if len(parts) > 2 else "rtl"

    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    for (path, line), counts in sorted(lines.items()):
        hit = min(counts) > 0
        row = totals[unit_of(path)]
        row[0] += 1
        row[1] += hit
        if not hit:
            missed.append(f"line   {path}:{line}: {sources[path][line - 1].strip()}")
    for key, count in branches:
        path, line, column, _, label = key
        row = totals[unit_of(path)]
        row[2] += 1
        row[3] += count > 0
        if count == 0:
            missed.append(f"branch {path}:{line}.{column} {label}: {sources[path][line - 1].strip()}")

    # Print per-unit and total figures
    def pct(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'unit':10} {'lines':>15} {'line %':>8} {'branches':>15} {'branch %':>9}")
    grand = [0, 0, 0, 0]
    for unit in sorted(totals):
        row = totals[unit]
        grand = [a + b for a, b in zip(grand, row)]
        print(
            f"{unit:10} {row[1]:>7}/{row[0]:<7} {pct(row[1], row[0]):>7.1f}% "
            f"{row[3]:>7}/{row[2]:<7} {pct(row[3], row[2]):>8.1f}%"
        )
    line_pct = pct(grand[1], grand[0])
    branch_pct = pct(grand[3], grand[2])
    print(
        f"{'total':10} {grand[1]:>7}/{grand[0]:<7} {line_pct:>7.1f}% "
        f"{grand[3]:>7}/{grand[2]:<7} {branch_pct:>8.1f}%"
    )
    print(f"waived points: {excluded['line']} line, {excluded['branch']} branch")
    for waiver in waivers:
        print(f"  waiver {waiver['where']}: {waiver['used']} points ({waiver['reason']})")

    Path(args.uncovered).write_text("\n".join(missed) + "\n")
    print(f"uncovered lines and branches: {args.uncovered} ({len(missed)} entries)")

    # Print the covergroup bins; a missed bin fails unless the notes list it
    listed = read_listed_bins(args.bins_listed)
    bins_failed = False
    if user:
        hit_bins = sum(1 for count in user.values() if count)
        print(f"covergroup bins: {hit_bins} of {len(user)} hit")
        for name, count in user.items():
            if count:
                note = "  (listed as not hit, take it off the list)" if name in listed else ""
            elif name in listed:
                note = "  MISSED, listed in the verification notes"
            else:
                note = "  MISSED"
                bins_failed = True
            print(f"  {name}: {count}{note}")
        for name in sorted(set(listed) - set(user)):
            print(f"coverage: ERROR listed bin {name} is not a bin of any covergroup")
            bins_failed = True

    print(f"RESULT coverage_line {line_pct:.2f} % (target >= {TARGET:.0f})")
    print(f"RESULT coverage_branch {branch_pct:.2f} % (target >= {TARGET:.0f})")
    if bins_failed:
        print("coverage: a cover bin was missed that the verification notes do not list")
    return 0 if line_pct >= TARGET and branch_pct >= TARGET and not bins_failed else 1


if __name__ == "__main__":
    sys.exit(main())
