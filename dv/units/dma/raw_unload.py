#!/usr/bin/env python3
"""Print the charged unload U of raw frames for every N and smallest counted N.

The formulas are those of the specification's Unload subsection. Run it from the
repository root after a change of the port-sharing terms and copy the tables into
the specification, the register package and the testbenches (--sv prints the DMA
testbench's constants). --check compares the package's tables with the model and
fails when an entry is below it.
"""

import math
import re
import sys
from collections import namedtuple
from functools import lru_cache
from fractions import Fraction

LOG2N = range(6, 14)
QUEUE_BEATS = 2048
TRACE_BEATS_MAX = 516
PAGE_BYTES = 4096
BEAT_BYTES = 16
BURST_BEATS = 16
HDR_BEATS = 4
PACKAGE = "rtl/pkg/hth_pkg.sv"
# Cycles of the other sources per grant of a queue, and the allowance for the position in
# the turn and the alignment of short bursts, without and with the histogram share
TERMS = {"off": (32, 64), "on": (35, 86)}


def stages(log2n):
    return (log2n + 1) // 2


def gap(log2n):
    n = 1 << log2n
    return (stages(log2n) - 1) * (n // 8 + 8)


def grants(n):
    return n // 32 + math.ceil(n / 512) + 1


def beats(n):
    return n // 2 + 4


def cost_per_beat(n, per_grant):
    return Fraction(beats(n) + per_grant * grants(n), beats(n))


def slot_bytes(record_bytes):
    return 1 << max(6, (record_bytes - 1).bit_length())


def record_grants(payload_beats):
    """Grants of a record: payload bursts from offset 64 of its slot, then the header.

    The ring base is a multiple of the slot size up to 4 KB, so a payload meets a 4 KB page
    only at the multiples of 4 KB from its slot's start, and never in a slot of up to 4 KB.
    """
    paged = slot_bytes(64 + BEAT_BYTES * payload_beats) > PAGE_BYTES
    addr = 64
    count = 0
    while payload_beats:
        room = (PAGE_BYTES - addr % PAGE_BYTES) // BEAT_BYTES if paged else payload_beats
        take = min(BURST_BEATS, payload_beats, room)
        addr += BEAT_BYTES * take
        payload_beats -= take
        count += 1
    return count + 1


def frame_spacing(log2n):
    """Shortest time between two records of frames of 2^log2n points in one queue.

    A pipeline's frames come at most once every S * (N/8 + 16) + 32 cycles in an admitted
    mix (Histogram throughput), and a raw frame also needs its beats and its stages.
    """
    n = 1 << log2n
    return stages(log2n) * (n // 8 + 16) + 32


Kind = namedtuple("Kind", "name log2n p_points beats grants spacing")


def record_kinds(log2m):
    """Every record that a mix of smallest N 2^log2m can put in a queue.

    These are raw bins and traces of every P, of every N from the smallest up. A raw kind has
    p_points 0.
    """
    kinds = []
    for log2n in range(log2m, LOG2N[-1] + 1):
        n = 1 << log2n
        spacing = frame_spacing(log2n)
        kinds.append(Kind(f"raw {n}", log2n, 0, beats(n), record_grants(n // 2),
                          max(spacing, beats(n) + gap(log2n))))
        for log2p in range(3, min(log2n, 12) + 1):
            p_points = 1 << log2p
            kinds.append(Kind(f"trace {p_points} of {n}", log2n, p_points,
                              p_points // 8 + HDR_BEATS, record_grants(p_points // 8), spacing))
    return kinds


@lru_cache(maxsize=None)
def queue_content(log2m, per_grant):
    """Costliest content that a queue can keep while it is full, and its port cycles per beat.

    A queue stays full only of records whose port time is at least the time in which the
    engine brings them. Content mixed from a kind that fills and one that drains is worst when
    the two balance, and no content of three kinds is worse than the best of two. The cost is
    never below that of the raw record of the smallest N, the content of the first tables.
    Returns the cost and the content as (kind, weight) pairs.
    """
    kinds = record_kinds(log2m)
    worst = cost_per_beat(1 << log2m, per_grant)
    content = [(kinds[0], 1)]

    def cost(kind):
        return kind.beats + per_grant * kind.grants

    def growth(kind):
        return cost(kind) - kind.spacing

    for kind in kinds:
        if growth(kind) >= 0 and Fraction(cost(kind), kind.beats) > worst:
            worst, content = Fraction(cost(kind), kind.beats), [(kind, 1)]
    for fill in kinds:
        if growth(fill) <= 0:
            continue
        for drain in kinds:
            if growth(drain) >= 0:
                continue
            mixed = Fraction(-growth(drain) * cost(fill) + growth(fill) * cost(drain),
                             -growth(drain) * fill.beats + growth(fill) * drain.beats)
            if mixed > worst:
                worst, content = mixed, [(fill, -growth(drain)), (drain, growth(fill))]
    return worst, content


def queue_cost(log2m, per_grant):
    """Port cycles per beat of a full queue, and the names of the kinds in it."""
    worst, content = queue_content(log2m, per_grant)
    return worst, " with ".join(kind.name for kind, _ in content)


def trace_wait(log2m, per_grant, phase):
    kappa, _ = queue_cost(log2m, per_grant)
    worst = 0
    for log2n in LOG2N:
        if log2n < log2m:
            continue
        record = min((1 << log2n) // 8 + 4, TRACE_BEATS_MAX)
        worst = max(worst, math.ceil(record * kappa + phase - gap(log2n)))
    return worst


def trace_wait_charged(log2m, share):
    per_grant, phase = TERMS[share]
    return max(0, trace_wait(log2m, per_grant, phase))


def raw_unload(log2n, log2m, share):
    per_grant, phase = TERMS[share]
    n = 1 << log2n
    kappa, _ = queue_cost(log2m, per_grant)
    free = kappa * min(n // 2, QUEUE_BEATS) + phase
    if n // 2 > QUEUE_BEATS:
        free += (n // 2 - QUEUE_BEATS) * cost_per_beat(n, per_grant)
    own = max(n // 2, math.ceil(free) - gap(log2n))
    return own + trace_wait_charged(log2m, share)


def package_tables():
    """RAW_UNLOAD_OFF and RAW_UNLOAD_ON as the register package holds them."""
    with open(PACKAGE, encoding="utf-8") as handle:
        text = handle.read()
    tables = {}
    for share, name in (("off", "OFF"), ("on", "ON")):
        found = re.search(rf"RAW_UNLOAD_{name}\[[^=]*=\s*'\{{(.*?)\}};", text, re.S)
        if not found:
            raise SystemExit(f"raw_unload: no RAW_UNLOAD_{name} in {PACKAGE}")
        rows = re.findall(r"'\{([^}]*)\}", found.group(1))
        if len(rows) != len(LOG2N):
            raise SystemExit(f"raw_unload: RAW_UNLOAD_{name} has {len(rows)} rows")
        tables[share] = [[int(cell) for cell in row.split(",")] for row in rows]
    return tables


def check():
    tables = package_tables()
    short = 0
    for share in ("off", "on"):
        per_grant, _ = TERMS[share]
        for log2m in LOG2N:
            kappa, where = queue_cost(log2m, per_grant)
            print(f"raw_unload: share {share}, N_min {1 << log2m}: {kappa.numerator}/"
                  f"{kappa.denominator} ({float(kappa):.3f}) port cycles a beat ({where})")
            for log2n in LOG2N:
                if log2n < log2m:
                    continue
                need = raw_unload(log2n, log2m, share)
                held = tables[share][log2m - LOG2N[0]][log2n - LOG2N[0]]
                if held < need:
                    short += 1
                    print(f"raw_unload: share {share}, N_min {1 << log2m}, N {1 << log2n}: "
                          f"package {held} below the model's {need}")
    print(f"raw_unload: {'every entry covers' if short == 0 else f'{short} entries below'} "
          f"the model")
    return 1 if short else 0


def print_sv():
    for share, name in (("off", "OFF"), ("on", "ON")):
        per_grant, phase = TERMS[share]
        rows = []
        for log2m in LOG2N:
            cells = [str(raw_unload(log2n, log2m, share)) if log2n >= log2m else "0"
                     for log2n in LOG2N]
            rows.append("'{" + ", ".join(cells) + "}")
        print(f"  localparam int unsigned RAW_UNLOAD_{name}[6:13][6:13] = '{{")
        print(",\n".join("      " + r for r in rows))
        print("  };")
        waits = [str(max(0, trace_wait(log2m, per_grant, phase))) for log2m in LOG2N]
        print(f"  localparam int unsigned TRACE_WAIT_{name}[6:13] = '{{{', '.join(waits)}}};")


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "--sv":
        print_sv()
        return 0
    if len(sys.argv) > 1 and sys.argv[1] == "--check":
        return check()
    for share in ("off", "on"):
        print(f"histogram share {share}: U of raw N (columns) by smallest counted N (rows)")
        print("N_min " + " ".join(f"{1 << k:>6}" for k in LOG2N))
        for log2m in LOG2N:
            cells = []
            for log2n in LOG2N:
                cells.append(f"{raw_unload(log2n, log2m, share):>6}" if log2n >= log2m else
                             f"{'-':>6}")
            print(f"{1 << log2m:>5} " + " ".join(cells))
        print()
    return 0


if __name__ == "__main__":
    sys.exit(main())
