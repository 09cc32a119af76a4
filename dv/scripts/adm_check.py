#!/usr/bin/env python3
# Admission of the model against a second implementation in Python

import argparse
import ctypes
import math
import os
import random
import subprocess
import sys
from fractions import Fraction

CHANNELS = 8
WINDOW = 65536
ENGINE_LIMIT = 117964
BEAT_LIMIT = 58982
TRIG_LAT = 64
CAP_INTERVAL = 32
QUEUE_BEATS = 2048
TRACE_BEATS_MAX = 516
# Others' cycles per grant of a record queue and the phase allowance, histogram share off and on
SHARE_TERMS = {0: (32, 64), 1: (35, 86)}


def later_stages(log2n):
    n = 1 << log2n
    return ((log2n + 1) // 2 - 1) * (n // 8 + 8)


def per_beat(n, per_grant):
    """Port cycles per beat of a raw record of n points while the other sources keep bursts ready."""
    beats = n // 2 + 4
    grants = n // 32 + -(-n // 512) + 1
    return Fraction(beats + per_grant * grants, beats)


def unload_of(log2n, raw, log2m, share):
    """Unload of Admission: N/8 for a trace, the port-sharing unload of raw bins."""
    n = 1 << log2n
    if not raw:
        return n // 8
    per_grant, phase = SHARE_TERMS[share]
    drain = per_beat(1 << log2m, per_grant) * min(n // 2, QUEUE_BEATS) + phase
    if n // 2 > QUEUE_BEATS:
        drain += (n // 2 - QUEUE_BEATS) * per_beat(n, per_grant)
    own = max(n // 2, math.ceil(drain) - later_stages(log2n))
    waits = [math.ceil(min((1 << k) // 8 + 4, TRACE_BEATS_MAX) * per_beat(1 << log2m, per_grant) + phase
                       - later_stages(k)) for k in range(log2m, 14)]
    return own + max([0] + waits)


def ceil_div(num, den):
    return 0 if num <= 0 else -(-num // den)


def admit(mix):
    """Rules of Admission in the interface specification; mix maps channel to a dict."""
    log2m = min(m["log2n"] for m in mix.values())
    n_min = 1 << log2m
    share = int(any(m["hist"] or m["busy"] for m in mix.values()))
    cost, beats, unload, stages = {}, {}, {}, {}
    for ch, m in mix.items():
        n = 1 << m["log2n"]
        stages[ch] = (m["log2n"] + 1) // 2
        unload[ch] = unload_of(m["log2n"], m["raw"], log2m, share)
        cost[ch] = stages[ch] * (n // 8 + 16) + 32 + max(0, unload[ch] - n_min // 8)
        beats[ch] = 4 + (n // 2 if m["raw"] else (1 << m["log2p"]) // 8)
    u_max = max(unload.values())
    busy = {ch: cost[ch] + max(0, u_max - (1 << m["log2n"]) // 8) for ch, m in mix.items()}
    reserved = [ch for ch, m in mix.items() if m["reserve"] >= 1]
    used = sum(mix[ch]["reserve"] * cost[ch] for ch in reserved)
    out_beats = sum(mix[ch]["reserve"] * beats[ch] for ch in reserved)
    total = sum(cost[ch] for ch in reserved)
    b_max = max(beats.values())
    ok = used <= ENGINE_LIMIT and out_beats <= BEAT_LIMIT
    bounds = {}
    for i in reserved:
        m = mix[i]
        n = 1 << m["log2n"]
        others = [busy[j] for j in mix if j != i]
        k = max(others) if others else 0
        own = cost[i] + unload[i] - stages[i] * n // 8
        bound = own + k + (total - cost[i]) + ceil_div(m["period"] * (used - m["reserve"] * cost[i]), WINDOW)
        latency = bound + cost[i] + unload[i] + 64 + 3 * (b_max + beats[i])
        if share:
            latency += 16 * -(-3 * (b_max + beats[i]) // 256)
        bounds[i] = (bound, latency)
        armed = 1 if m["arm"] else 0
        hold = bound + n // 8 + 32 + armed * (cost[i] + unload[i] + TRIG_LAT + CAP_INTERVAL)
        ok = ok and m["period"] >= 1 and (m["reserve"] - 1) * m["period"] >= WINDOW + bound
        ok = ok and latency <= 2 * m["period"] + 4000 and bound <= 63 * m["period"]
        ok = ok and 512 * m["granules"] * m["period"] >= (n + armed * m["pre"]) * m["period"] + m["hop"] * hold
    return ok, used, out_beats, cost, bounds


def draw(rng):
    mix = {}
    for ch in range(CHANNELS):
        if rng.random() < 0.3:
            continue
        log2n = rng.randint(6, 13)
        n = 1 << log2n
        raw = rng.random() < 0.25
        arm = (not raw) and rng.random() < 0.2
        period = rng.choice([0, rng.randint(1, 400), rng.randint(400, 20000), rng.randint(20000, 1 << 20)])
        reserve = 0 if rng.random() < 0.2 else rng.randint(1, 2047)
        if rng.random() < 0.5 and period > 0:
            reserve = min(2047, ceil_div(WINDOW + rng.randint(0, 30000), period) + rng.randint(1, 2))
        mix[ch] = dict(log2n=log2n, raw=int(raw), log2p=rng.randint(3, min(log2n, 12)), hop=rng.randint(n // 4, n),
                       arm=int(arm), pre=rng.randint(0, 0x7FFF) if arm else 0, granules=rng.randint(1, 64),
                       reserve=reserve, period=period, hist=int(not raw and rng.random() < 0.1),
                       busy=int(rng.random() < 0.03))
    if not mix:
        mix[0] = dict(log2n=6, raw=0, log2p=3, hop=64, arm=0, pre=0, granules=1, reserve=1, period=65536,
                      hist=0, busy=0)
    return mix


def main():
    parser = argparse.ArgumentParser(description="Check the model's admission against Python")
    parser.add_argument("--build", default="build/adm_check")
    parser.add_argument("--mixes", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--model", default="dv/model/hth_model.c")
    args = parser.parse_args()

    # Build the model as a shared library
    os.makedirs(args.build, exist_ok=True)
    lib_path = os.path.join(args.build, "libhth_model.so")
    subprocess.run(["cc", "-O2", "-shared", "-fPIC", "-o", lib_path, args.model, "-lm"], check=True)
    lib = ctypes.CDLL(os.path.abspath(lib_path))

    rng = random.Random(args.seed)
    admitted = refused = mismatches = shared = 0
    for _ in range(args.mixes):
        mix = draw(rng)
        ok, used, beats, cost, bounds = admit(mix)
        lib.hth_m_mix_clear()
        for ch, m in mix.items():
            lib.hth_m_mix_set(ch, m["log2n"], m["raw"], m["log2p"], m["hop"], m["arm"], m["pre"], m["granules"],
                              m["reserve"], m["period"])
            lib.hth_m_mix_hist(ch, m["hist"])
            lib.hth_m_mix_busy(ch, m["busy"])
        seen = lib.hth_m_mix_eval() == 1
        same = seen == ok and lib.hth_m_mix_used() == used and lib.hth_m_mix_beats() == beats
        same = same and all(lib.hth_m_mix_cost(ch) == cost[ch] for ch in mix)
        same = same and all(lib.hth_m_mix_bound(ch) == b and lib.hth_m_mix_latency(ch) == lat
                            for ch, (b, lat) in bounds.items())
        if not same:
            mismatches += 1
            if mismatches <= 5:
                print(f"adm_check: differs on {mix}: python {ok} A {used} Q {beats}, "
                      f"model {seen} A {lib.hth_m_mix_used()} Q {lib.hth_m_mix_beats()}")
        admitted += ok
        refused += not ok
        shared += lib.hth_m_mix_share()
    print(f"adm_check: {args.mixes} mixes, {admitted} admitted, {refused} refused, "
          f"{shared} with the histogram share, {mismatches} differ")
    return 1 if mismatches or admitted == 0 or refused == 0 or shared == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
