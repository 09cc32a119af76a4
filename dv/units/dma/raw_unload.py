#!/usr/bin/env python3
"""Print the charged unload U of raw frames for every N and smallest counted N.

The formulas are those of the specification's Unload subsection. Run it from the
repository root after a change of the port-sharing terms and copy the tables into
the specification, the register package and the DMA testbench (--sv prints the
testbench's constants).
"""

import math
import sys
from fractions import Fraction

LOG2N = range(6, 14)
QUEUE_BEATS = 2048
TRACE_BEATS_MAX = 516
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


def trace_wait(log2m, per_grant, phase):
    kappa = cost_per_beat(1 << log2m, per_grant)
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
    kappa = cost_per_beat(1 << log2m, per_grant)
    free = kappa * min(n // 2, QUEUE_BEATS) + phase
    if n // 2 > QUEUE_BEATS:
        free += (n // 2 - QUEUE_BEATS) * cost_per_beat(n, per_grant)
    own = max(n // 2, math.ceil(free) - gap(log2n))
    return own + trace_wait_charged(log2m, share)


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
        return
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


if __name__ == "__main__":
    main()
