#!/usr/bin/env python3
"""Apply each mutant to a copy of the design and run the test that must catch it."""

import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
ENABLED = ROOT / "dv" / "mutants" / "enabled_units.txt"
WAIVED = ROOT / "dv" / "mutants" / "waived.txt"
EQUIVALENT = ROOT / "dv" / "mutants" / "equivalent.txt"
GAPS = ROOT / "dv" / "mutants" / "test_gaps.txt"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
PROVE = ROOT / "dv" / "mutants" / "prove_equivalent.sh"
COPY = ["rtl", "dv", "tools", "Makefile", "sw"]

# A mutant can make a testbench print an error every cycle until its watchdog, so
# the test log is capped and only its two ends are read
LOG_LIMIT_KIB = 262144
EXCERPT_BYTES = 65536

# Lines that only a simulation that ran can print: the closing line, a measured
# figure, a failed assertion's time and scope, or a testbench error at a cycle
RAN = re.compile(r"^TEST |^RESULT |^\s*Time: \d+\s+Scope:|^ERROR (at )?cycle \d+", re.MULTILINE)

# A check's error printed by a running simulation: a failed assertion, a unit
# testbench's error at a cycle, or the top-level testbench's error at a time. Every
# testbench fails a test that printed one, so the runner stops the test there. An
# assertion whose action only warns prints WARNING ahead of its time and scope, and
# fails no test, so only an ERROR or FATAL header counts.
CHECK_ERROR = re.compile(
    r"^(ERROR|FATAL): \S+:\d+: |^ERROR (at )?cycle \d+|^\[[^\]]*\d[^\]]*\] ERROR ", re.MULTILINE)
POLL_SECONDS = 1.0


def read_list(path):
    if not path.exists():
        return set()
    lines = (line.split("#")[0].split() for line in path.read_text().splitlines())
    return {words[0] for words in lines if words}


class JobSlots:
    """Job slots shared with the calling make through its job server.

    The runner owns one slot as a job of make, and takes a token from the job
    server for every further row that runs at the same time. Without a job server
    the pool size alone limits the rows.
    """

    def __init__(self):
        self.lock = threading.Lock()
        self.own_free = True
        self.read_fd = self.write_fd = self.poll_fd = None
        match = re.search(r"--jobserver-auth=(\S+)", os.environ.get("MAKEFLAGS", ""))
        if not match:
            return
        auth = match.group(1)
        try:
            if auth.startswith("fifo:"):
                self.read_fd = self.write_fd = os.open(auth[5:], os.O_RDWR)
                self.poll_fd = os.open(auth[5:], os.O_RDWR | os.O_NONBLOCK)
            else:
                self.read_fd, self.write_fd = (int(fd) for fd in auth.split(","))
                os.fstat(self.read_fd)
                os.fstat(self.write_fd)
        except (OSError, ValueError):
            print(f"mutants: job server {auth} not usable, running without it", flush=True)
            self.read_fd = self.write_fd = self.poll_fd = None

    @property
    def shared(self):
        return self.read_fd is not None

    def take(self):
        """Wait for a slot; return its token, or None for the runner's own slot."""
        with self.lock:
            if self.own_free or not self.shared:
                self.own_free = False
                return None
        return os.read(self.read_fd, 1)

    def take_spare(self, most):
        """Take up to most tokens that are free now, without waiting."""
        tokens = []
        while self.poll_fd is not None and len(tokens) < most:
            try:
                token = os.read(self.poll_fd, 1)
            except BlockingIOError:
                break
            if not token:
                break
            tokens.append(token)
        return tokens

    def give(self, token):
        if token is None:
            with self.lock:
                self.own_free = True
        else:
            os.write(self.write_fd, token)


def run(cmd, cwd, log, env=None, watch=None):
    """Run a command; return its exit status, processor seconds and whether it was
    stopped at a check's error in the file watch."""
    with open(log, "w") as handle:
        child = subprocess.Popen(cmd, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                 env=env, start_new_session=True)
        stopped = False
        seen = 0
        while watch is not None:
            try:
                pid, status, usage = os.wait4(child.pid, os.WNOHANG)
            except ChildProcessError:
                break
            if pid:
                child.returncode = os.waitstatus_to_exitcode(status)
                return child.returncode, usage.ru_utime + usage.ru_stime, False
            time.sleep(POLL_SECONDS)

            # Read only what the test added since the last look
            if watch.exists():
                with watch.open("rb") as test_log:
                    test_log.seek(seen)
                    added = test_log.read()
                added = added[: added.rfind(b"\n") + 1]
                seen += len(added)
                if CHECK_ERROR.search(added.decode(errors="replace")):
                    stopped = True
                    break

        # Count the processor time of the whole group before it is stopped, because
        # the stopped simulator is never waited for by this process
        group_cpu = group_seconds(child.pid) if stopped else 0.0
        if stopped:
            os.killpg(child.pid, 15)
        _, status, usage = os.wait4(child.pid, 0)
        child.returncode = os.waitstatus_to_exitcode(status)
        return child.returncode, max(group_cpu, usage.ru_utime + usage.ru_stime), stopped


def group_seconds(group):
    """Processor seconds of the live processes of a process group and of their
    finished children."""
    tick = os.sysconf("SC_CLK_TCK")
    total = 0
    for stat in pathlib.Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        # Fields after the name: the group is the third, utime to cstime the 12th to 15th
        if int(fields[2]) == group:
            total += sum(int(value) for value in fields[11:15])
    return total / tick


def excerpt(path):
    """First and last EXCERPT_BYTES of a log, however large it grew."""
    if not path.exists():
        return ""
    size = path.stat().st_size
    with path.open("rb") as handle:
        head = handle.read(EXCERPT_BYTES)
        if size > 2 * EXCERPT_BYTES:
            # Drop the part lines at both cuts
            head = head[: head.rfind(b"\n") + 1]
            handle.seek(size - EXCERPT_BYTES)
            tail = handle.read()
            head += b"[...]\n" + tail[tail.find(b"\n") + 1 :]
        elif size > EXCERPT_BYTES:
            head += handle.read()
    return head.decode(errors="replace")


def first_errors(text, work, limit=3):
    """The first error lines of a log, one of each kind, with the copy's path cut."""
    seen, found = set(), []
    for line in text.splitlines():
        # Unit testbenches and assertions start an error line with ERROR, the
        # top-level testbench with its simulation time
        if not re.match(r"(\[[^\]]*\] )?ERROR", line):
            continue
        line = line.replace(f"{work}/", "")
        kind = re.sub(r"^(\[[^\]]*\] )?ERROR (cycle \d+ \([^)]*\): )?", "", line)
        kind = re.sub(r"\d+", "N", kind)[:120]
        if kind in seen:
            continue
        seen.add(kind)
        found.append(line[:320])
        if len(found) == limit:
            break
    return found


def apply_row(row, build, equivalent, slots):
    """Copy the design, apply one row, run its test and prove a listed survivor."""
    work = build / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for item in COPY:
        src = ROOT / item
        if src.is_dir():
            shutil.copytree(src, work / item, ignore=shutil.ignore_patterns("build"))
        elif src.exists():
            shutil.copy2(src, work / item)

    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    notes = []
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Follow a line that edits above it have moved, if its text is still unique
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            notes.append(f"mutant {row['id']}: FAIL, the old text of "
                         f"{row['file']}:{row['line']} is gone")
            return "stale", notes, False, 0.0, None, [], None
        index = matches[0]
        notes.append(f"mutant {row['id']}: line moved from {row['line']} to {index + 1}")
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))

    log = build / f"{row['id']}.log"
    begin = time.time()
    start = time.monotonic()
    result = work / "build" / "test" / f"{row['test']}.result"
    test_log = work / "build" / "test" / f"{row['test']}.log"
    make = f"ulimit -f {LOG_LIMIT_KIB}; exec make --no-print-directory test-{row['test']} BUILD=build"
    _, cpu, stopped = run(["bash", "-c", make], work, log, watch=test_log)
    seconds = time.monotonic() - start
    text = excerpt(test_log)
    started = RAN.search(text) is not None or stopped
    if test_log.exists() and test_log.stat().st_size >= LOG_LIMIT_KIB * 1024:
        notes.append(f"mutant {row['id']}: test log stopped at its limit of {LOG_LIMIT_KIB} KiB")
    if stopped:
        status = "fail"
        notes.append(f"mutant {row['id']}: test stopped at its first error after {seconds:.0f} s")
    else:
        status = result.read_text().strip() if result.exists() else "missing"

    # Keep the two ends of the test log and drop the copy
    (build / f"{row['id']}.test.log").write_text(text)
    errors = first_errors(text, work)
    shutil.rmtree(work, ignore_errors=True)

    # Prove a survivor listed as equivalent in the same worker
    proof = None
    if status == "pass" and row["id"] in equivalent:
        # Give the proof the slots that are free now, up to four in all
        spare = slots.take_spare(3)
        env = dict(os.environ, EQY_JOBS=str(1 + len(spare))) if slots.shared else None
        try:
            proof, proof_cpu, _ = run([str(PROVE), row["id"], str(build / "eqy")], ROOT,
                                      build / f"{row['id']}.eqy.log", env)
            cpu += proof_cpu
        finally:
            for token in spare:
                slots.give(token)
    times = (begin, time.time(), cpu)
    return status, notes, started, seconds, proof, errors, times


def run_row(row, build, equivalent, slots):
    """Run one row in a job slot."""
    token = slots.take()
    try:
        return apply_row(row, build, equivalent, slots)
    finally:
        slots.give(token)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--times", help="file to which each row adds its stage, id, start, end "
                        "and processor seconds")
    parser.add_argument("--only", help="comma-separated row ids to run, such as M05,M48")
    parser.add_argument("--jobs", type=int,
                        default=int(os.environ.get("JOBS") or os.cpu_count() or 1),
                        help="rows run at once (default JOBS, else the core count)")
    args = parser.parse_args()
    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    with TABLE.open() as handle:
        rows = list(csv.DictReader((l for l in handle if not l.startswith("#")), delimiter="\t"))
    enabled = read_list(ENABLED)
    waived = read_list(WAIVED)
    equivalent = read_list(EQUIVALENT)
    gaps = read_list(GAPS)
    if len(waived) > 2:
        print(f"mutants: FAIL, {len(waived)} rows waived, at most two allowed")
        return 1
    selected = [row for row in rows if row["unit"] in enabled]

    # A test that fails without the fault cannot kill it
    failing = read_list(KNOWN_FAILURES)
    bad = [row["id"] for row in selected if row["test"] in failing]
    if bad:
        print(f"mutants: FAIL, rows {', '.join(bad)} run a test listed in "
              f"{KNOWN_FAILURES.relative_to(ROOT)}, so no kill of theirs counts")
        return 1
    print(f"mutants: {len(selected)} of {len(rows)} rows belong to units whose tests pass")
    if args.only:
        wanted = [name.strip() for name in args.only.split(",") if name.strip()]
        unknown = [name for name in wanted if name not in {row["id"] for row in rows}]
        if unknown:
            print(f"mutants: FAIL, no rows {', '.join(unknown)} in the table")
            return 1
        selected = [row for row in selected if row["id"] in wanted]
        print(f"mutants: running only {len(selected)} rows ({args.only}), not the whole table")
    print(f"mutants: at most {max(1, args.jobs)} rows at a time")

    counts = {"killed": 0, "proved": 0, "excused": 0, "gaps": 0, "survived": 0, "broken": 0,
              "stale": 0}
    survivors = []
    begin = time.monotonic()

    # Start the rows that take longest first: top-level tests, the scheduler's long
    # random tests and rows with an equivalence proof
    selected.sort(key=lambda row: not (row["test"].startswith(("top_", "sched_"))
                                       or row["id"] in equivalent))

    # Run the tests in parallel and judge each row as it ends
    slots = JobSlots()
    if slots.shared:
        print("mutants: rows take their job slots from the calling make", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_row, row, build, equivalent, slots): row for row in selected}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            status, notes, started, seconds, proof, errors, times = future.result()
            if args.times and times:
                with open(args.times, "a") as handle:
                    handle.write(f"mutants {row['id']} {times[0]:.0f} {times[1]:.0f} {times[2]:.0f}\n")
            for note in notes:
                print(note, flush=True)
            if status == "stale":
                counts["stale"] += 1
                continue
            if status == "fail" and started:
                counts["killed"] += 1
                verdict = "killed"
            elif status != "pass":
                counts["broken"] += 1
                verdict = "no build (not a kill)"
            elif row["id"] in equivalent:
                eqy_log = build / f"{row['id']}.eqy.log"
                if proof == 0:
                    counts["proved"] += 1
                    verdict = "survived, proved equivalent"
                else:
                    counts["survived"] += 1
                    survivors.append(row["id"])
                    verdict = f"SURVIVED, equivalence not proved (log {eqy_log})"
            elif row["id"] in waived:
                counts["excused"] += 1
                verdict = "survived, waived"
            elif row["id"] in gaps:
                counts["gaps"] += 1
                verdict = "SURVIVED, a listed test gap (doc/known_issues.rst)"
            else:
                counts["survived"] += 1
                survivors.append(row["id"])
                verdict = "SURVIVED"
            print(f"mutant {row['id']} {row['unit']} {row['file']}:{row['line']} by {row['test']}: "
                  f"{verdict} ({seconds:.0f} s)", flush=True)
            if verdict == "killed":
                for line in errors:
                    print(f"  {row['id']}: {line}", flush=True)
                if row["id"] in gaps:
                    print(f"mutant {row['id']}: listed as a test gap but killed, so take it off the list",
                          flush=True)

    print(f"mutants: {counts['killed']} killed, {counts['proved']} proved equivalent, "
          f"{counts['excused']} waived, {counts['gaps']} survived as listed test gaps, "
          f"{counts['survived']} survived, "
          f"{counts['broken']} did not build, {counts['stale']} stale rows")
    print(f"mutants: {time.monotonic() - begin:.0f} s in all")
    if survivors:
        print(f"mutants: survivors {', '.join(sorted(survivors))}")
    if counts["broken"]:
        print("mutants: a mutant that does not build must leave the table")
    return 1 if survivors or counts["broken"] or counts["stale"] else 0


if __name__ == "__main__":
    sys.exit(main())
