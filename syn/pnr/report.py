#!/usr/bin/env python3
"""Figures of the finished layout, read from the flow's reports"""

import glob
import os
import re
import subprocess
import sys

PLATFORM = "ihp-sg13g2"


class Missing(Exception):
    pass


def read(path):
    if not os.path.isfile(path):
        raise Missing(f"missing report {path}")
    with open(path, errors="replace") as handle:
        return handle.read()


def last_match(pattern, text, where):
    found = re.findall(pattern, text, re.MULTILINE)
    if not found:
        raise Missing(f"no match for '{pattern}' in {where}")
    return found[-1]


def timing(reports):
    path = os.path.join(reports, "6_figures.rpt")
    text = read(path)
    values = {}
    for line in text.splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[0] in ("setup_wns", "setup_tns", "hold_wns", "hold_tns",
                                               "setup_wns_internal"):
            values[(fields[0], fields[1])] = float(fields[2])
        elif len(fields) == 2 and fields[0].startswith("clock_latency_"):
            values[fields[0]] = float(fields[1])
        elif len(fields) == 2:
            values[fields[0]] = int(fields[1])
        elif fields:
            raise Missing(f"unparsed line '{line}' in {path}")
    rows = []
    for key, label in ((("setup_wns", "slow"), "Setup WNS, slow corner (ns)"),
                       (("setup_tns", "slow"), "Setup TNS, slow corner (ns)"),
                       (("hold_wns", "fast"), "Hold WNS, fast corner (ns)"),
                       (("hold_tns", "fast"), "Hold TNS, fast corner (ns)"),
                       (("setup_wns_internal", "slow"),
                        "Setup WNS between registers, slow corner (ns)"),
                       (("setup_wns", "fast"), "Setup WNS, fast corner (ns)"),
                       (("hold_wns", "slow"), "Hold WNS, slow corner (ns)")):
        if key not in values:
            raise Missing(f"no {key[0]} of corner {key[1]} in {path}")
        rows.append((label, f"{values[key]:.3f}"))
    for key, label in (("setup_violations", "Setup violating endpoints"),
                       ("hold_violations", "Hold violating endpoints")):
        if key not in values:
            raise Missing(f"no {key} in {path}")
        rows.append((label, str(values[key])))
    for key in ("clock_latency_min", "clock_latency_max"):
        if key not in values:
            raise Missing(f"no {key} in {path}")
    rows.append(("Clock arrival at the registers (ns)",
                 f"{values['clock_latency_min']:.3f} to {values['clock_latency_max']:.3f}"))
    return rows


def area(logs):
    floorplan = os.path.join(logs, "2_1_floorplan.log")
    core = float(last_match(r"Core area:\s+([0-9.]+) um\^2", read(floorplan), floorplan))
    final = os.path.join(logs, "6_report.log")
    design, util = last_match(r"^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization",
                              read(final), final)
    return [("Core area (mm2)", f"{core / 1e6:.2f}"),
            ("Cell area with macros (mm2)", f"{float(design) / 1e6:.2f}"),
            ("Core utilization (%)", util)]


def cells(reports):
    path = os.path.join(reports, "6_figures.rpt")
    text = read(path)
    rows = []
    for key, label in (("standard_cells", "Standard cells, without fillers"),
                       ("registers", "Registers"),
                       ("macros", "SRAM macros")):
        rows.append((label, last_match(rf"^{key} (\d+)$", text, path)))
    return rows


def route(logs, reports):
    log = os.path.join(logs, "5_2_route.log")
    drc = last_match(r"Number of violations = (\d+)", read(log), log)
    read(os.path.join(reports, "drt_antennas.log"))
    text = read(log)
    nets = last_match(r"ANT-0002\] Found (\d+) net violations", text, log)
    pins = last_match(r"ANT-0001\] Found (\d+) pin violations", text, log)
    figures = os.path.join(reports, "6_figures.rpt")
    unrouted = last_match(r"^unrouted_nets (\d+)$", read(figures), figures)
    return [("Unrouted nets", unrouted),
            ("Router DRC violations", drc),
            ("Antenna violations, nets", nets),
            ("Antenna violations, pins", pins)]


def power(reports):
    path = os.path.join(reports, "6_finish.rpt")
    text = read(path)
    section = text.split("finish report_power", 1)
    if len(section) != 2:
        raise Missing(f"no report_power section in {path}")
    rows = []
    for corner in ("slow", "fast"):
        block = section[1].split(f"Corner: {corner}", 1)
        if len(block) != 2:
            raise Missing(f"no power of corner {corner} in {path}")
        total = last_match(r"^Total\s+\S+\s+\S+\s+\S+\s+(\S+)", block[1].split("Corner:", 1)[0],
                           f"{path} corner {corner}")
        rows.append((f"Power, {corner} corner (mW)", f"{float(total) * 1e3:.1f}"))
    return rows


def run_time(logs):
    seconds = 0.0
    stages = 0
    for path in sorted(glob.glob(os.path.join(logs, "[2-6]_*.log"))):
        text = read(path)
        match = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec", text)
        if not match:
            raise Missing(f"no elapsed time in {path}")
        hours, minutes, secs = match.groups()
        seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
        stages += 1
    if stages == 0:
        raise Missing(f"no stage times in {logs}")
    return [("Run time of the layout stages (min)", f"{seconds / 60:.1f}")]


def rtl_commit():
    def git(*args):
        result = subprocess.run(["git", *args], capture_output=True, text=True)
        if result.returncode != 0:
            raise Missing(f"git {' '.join(args)} failed: {result.stderr.strip()}")
        return result.stdout.strip()
    head = git("rev-parse", "HEAD")
    changed = git("log", "-1", "--format=%h", "--", "rtl")
    dirty = git("status", "--porcelain", "--", "rtl")
    state = "with uncommitted changes in rtl/" if dirty else "clean"
    return [("RTL commit", f"{head} ({state}, rtl/ last changed in {changed})")]


def outputs(work, design):
    results = os.path.join(work, "results", PLATFORM, design, "base")
    rows = []
    for name, label in (("6_final.gds", "Layout (GDS)"), ("6_final.v", "Routed netlist"),
                        ("1_2_yosys.v", "Synthesized netlist")):
        path = os.path.join(results, name)
        if not os.path.isfile(path) or os.path.getsize(path) == 0:
            raise Missing(f"missing or empty {path}")
        rows.append((label, os.path.relpath(path, work)))
    return rows


def main():
    if len(sys.argv) not in (2, 3):
        sys.exit("usage: report.py WORK_HOME [DESIGN]")
    work = sys.argv[1]
    design = sys.argv[2] if len(sys.argv) == 3 else "hth_rtsa"
    logs = os.path.join(work, "logs", PLATFORM, design, "base")
    reports = os.path.join(work, "reports", PLATFORM, design, "base")
    print(f"pnr: reading the flow's reports of {design}", file=sys.stderr)
    rows = []
    try:
        for section in (lambda: timing(reports), lambda: area(logs), lambda: cells(reports),
                        lambda: route(logs, reports), lambda: power(reports),
                        lambda: run_time(logs), lambda: outputs(work, design),
                        rtl_commit):
            rows.extend(section())
    except (Missing, ValueError) as error:
        print(f"pnr report: {error}")
        return 1
    if design == "hth_rtsa":
        source = "`make pnr PNR_TOP=hth_rtsa`"
    else:
        source = f"`make pnr`, unit {design} (alone `make pnr PNR_TOP={design}`)"
    print(f"Generated by syn/pnr/report.py from the reports of {source}. Do not edit.")
    print()
    width = max(len(label) for label, _ in rows)
    for label, value in rows:
        print(f"{label:<{width}}  {value}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
