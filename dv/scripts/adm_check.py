#!/usr/bin/env python3
# Admission of the model against a second implementation in Python

import argparse
import ctypes
import math
import os
import random
import re
import subprocess
import sys
from fractions import Fraction

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "units", "dma"))
import raw_unload  # noqa: E402

CHANNELS = 8
WINDOW = 65536
ENGINE_LIMIT = 117964
# Engine limit of the search's self-check, high enough that the other two rules can refuse alone
RAISED_ENGINE_LIMIT = 262143
BEAT_LIMIT = 58982
TRIG_LAT = 64
CAP_INTERVAL = 32
QUEUE_BEATS = 2048
TRACE_BEATS_MAX = 516
# Others' cycles per grant of a record queue and the phase allowance, histogram share off and on
SHARE_TERMS = {0: (32, 64), 1: (35, 86)}
PACKAGE = "rtl/pkg/hth_pkg.sv"


def zoom_latencies(path=PACKAGE):
    """The zoom unit's pass-through latency and its chain latency per k, from the package."""
    with open(path, encoding="ascii") as handle:
        text = handle.read()
    passing = re.search(r"ZOOM_PASS_LAT\s*=\s*(\d+)\s*;", text)
    chain = re.search(r"ZOOM_CHAIN_LAT\s*\[0:LOG2D_MAX\]\s*=\s*'\{([^}]*)\}", text)
    if not passing or not chain:
        raise SystemExit(f"adm_check: no ZOOM_PASS_LAT or ZOOM_CHAIN_LAT in {path}")
    return int(passing.group(1)), [int(v) for v in re.findall(r"\d+", chain.group(1))]


ZOOM_PASS_LAT, ZOOM_CHAIN_LAT = zoom_latencies()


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
    # Cost per beat of the costliest content of a full queue beside the smallest N
    full, _ = raw_unload.queue_cost(log2m, per_grant)
    drain = full * min(n // 2, QUEUE_BEATS) + phase
    if n // 2 > QUEUE_BEATS:
        drain += (n // 2 - QUEUE_BEATS) * per_beat(n, per_grant)
    own = max(n // 2, math.ceil(drain) - later_stages(log2n))
    waits = [math.ceil(min((1 << k) // 8 + 4, TRACE_BEATS_MAX) * full + phase
                       - later_stages(k)) for k in range(log2m, 14)]
    return own + max([0] + waits)


def ceil_div(num, den):
    return 0 if num <= 0 else -(-num // den)


def zoom_term(m):
    """Zoom latency of a channel: pass-through for every channel, the chain's for a zoomed one."""
    return ZOOM_PASS_LAT + (ZOOM_CHAIN_LAT[min(m.get("log2d", 0), 8)] if m.get("zoom", 0) else 0)


def admit(mix, reasons=None, engine_limit=ENGINE_LIMIT):
    """Rules of Admission in the interface specification; mix maps channel to a dict.

    When reasons is a set, the name of every rule that refuses the state is added to it.
    """
    if reasons is None:
        reasons = set()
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
    if used > engine_limit:
        reasons.add("engine")
    if out_beats > BEAT_LIMIT:
        reasons.add("beats")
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
        latency += zoom_term(m)
        bounds[i] = (bound, latency)
        armed = 1 if m["arm"] else 0
        hold = bound + n // 8 + 32 + armed * (cost[i] + unload[i] + TRIG_LAT + CAP_INTERVAL)
        if m["period"] < 1 or (m["reserve"] - 1) * m["period"] < WINDOW + bound:
            reasons.add("rate")
        if latency > 2 * m["period"] + 4000:
            reasons.add("latency")
        if bound > 63 * m["period"]:
            reasons.add("queue")
        if 512 * m["granules"] * m["period"] < (n + armed * m["pre"]) * m["period"] + m["hop"] * hold:
            reasons.add("partition")
    return not reasons, used, out_beats, cost, bounds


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


def random_channel(rng, log2n=None, raw=None):
    """One channel of any frame kind, with zoom and histogram fields."""
    log2n = rng.randint(6, 13) if log2n is None else log2n
    n = 1 << log2n
    raw = (rng.random() < 0.3) if raw is None else raw
    arm = (not raw) and rng.random() < 0.2
    return dict(log2n=log2n, raw=int(raw), log2p=rng.randint(3, min(log2n, 12)), hop=rng.randint(n // 4, n),
                arm=int(arm), pre=rng.randint(0, 0x7FFF) if arm else 0, granules=rng.randint(1, 64),
                reserve=0, period=0, hist=int(not raw and rng.random() < 0.1), busy=int(rng.random() < 0.03),
                zoom=int(rng.random() < 0.3), log2d=rng.randint(0, 8))


def draw_spread(rng):
    """One to five channels of every kind, reserved close to their rate rule, some with large R."""
    mix = {}
    for ch in rng.sample(range(CHANNELS), rng.randint(1, 5)):
        m = random_channel(rng)
        m["period"] = rng.choice([rng.randint(1, 200), rng.randint(200, 5000), rng.randint(5000, 1 << 20)])
        if rng.random() < 0.8:
            m["reserve"] = min(2047, ceil_div(WINDOW + rng.randint(0, 20000), m["period"]) + rng.randint(1, 3))
        if rng.random() < 0.2:
            m["reserve"] = rng.randint(1, 2047)
        mix[ch] = m
    return mix


def draw_queue_edge(rng):
    """A reserved 64-point trace channel at PERIOD 55 to 70 and R near or past its largest, beside
    others."""
    mix = {}
    chans = rng.sample(range(CHANNELS), rng.randint(1, 5))
    m = random_channel(rng, 6, False)
    m.update(log2p=rng.randint(3, 6), arm=0, pre=0, granules=rng.randint(1, 64), period=rng.randint(55, 70),
             reserve=rng.randint(1100, 1180))
    mix[chans[0]] = m
    for ch in chans[1:]:
        o = random_channel(rng, rng.choice([6, 6, 7, 8, 11, 12, 12, 13]), rng.random() < 0.15)
        o["log2p"] = rng.randint(3, min(o["log2n"], 5))
        if rng.random() < 0.5:
            o["period"] = rng.randint(1, 1 << 20)
            o["reserve"] = rng.randint(1, 12) if rng.random() < 0.7 else rng.randint(1, 150)
        mix[ch] = o
    return mix


def draw_beats_edge(rng):
    """Raw channels of large N close to the engine limit, where the beats per cycle are highest."""
    mix = {}
    for ch in rng.sample(range(CHANNELS), rng.randint(1, 4)):
        m = random_channel(rng, rng.choice([10, 11, 12, 13]), rng.random() < 0.85)
        m["period"] = rng.randint(1000, 1 << 20)
        m["reserve"] = rng.randint(1, 40)
        mix[ch] = m
    return mix


def search(states, seed, engine_limit=ENGINE_LIMIT):
    """Count the states that the beats limit or the queue bound alone refuses."""
    rng = random.Random(seed)
    draws = [("spread", draw_spread), ("queue edge", draw_queue_edge), ("beats edge", draw_beats_edge)]
    found = {"beats": 0, "queue": 0}
    sound = True
    for name, drawer in draws:
        admitted = refused = near = 0
        for index in range(states):
            mix = drawer(rng)
            reasons = set()
            ok, used, beats, _, bounds = admit(mix, reasons, engine_limit)
            admitted += ok
            refused += not ok
            near += any(b > 60 * mix[ch]["period"] for ch, (b, _) in bounds.items())
            if reasons in ({"beats"}, {"queue"}):
                rule = reasons.pop()
                found[rule] += 1
                if engine_limit == ENGINE_LIMIT and found[rule] <= 3:
                    print(f"adm_check: refused by the {rule} rule alone, A {used} Q {beats}: {mix}")
            if (index + 1) % 100000 == 0:
                print(f"adm_check: {name}, {index + 1} states", flush=True)
        print(f"adm_check: {name} states {states}, {admitted} admitted, {refused} refused, "
              f"{near} with B above 60 P", flush=True)
        if admitted == 0 or refused == 0:
            print(f"adm_check: the {name} states do not reach both decisions")
            sound = False
    print(f"adm_check: engine limit {engine_limit}, {found['beats']} states refused by the beats limit "
          f"alone, {found['queue']} by the queue bound alone")
    return found, sound


def run_search(states, seed):
    """The search at the specification's limit must find nothing, and with the engine limit raised it
    must find both kinds, which shows that it reaches the edges of the two rules."""
    found, sound = search(states, seed)
    raised, raised_sound = search(max(states // 4, 1000), seed + 1, RAISED_ENGINE_LIMIT)
    if found["beats"] or found["queue"]:
        print("adm_check: FAIL, a state is refused by the beats limit or the queue bound alone")
        return 1
    if not raised["beats"] or not raised["queue"]:
        print("adm_check: FAIL, with the engine limit raised the search finds no refusal by the beats "
              "limit or the queue bound alone, so it does not reach their edges")
        return 1
    return 0 if sound and raised_sound else 1


def main():
    parser = argparse.ArgumentParser(description="Check the model's admission against Python")
    parser.add_argument("--build", default="build/adm_check")
    parser.add_argument("--mixes", type=int, default=20000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--model", default="dv/model/hth_model.c")
    parser.add_argument("--search", type=int, default=0,
                        help="states of each kind to search for refusals by the beats or queue rule alone")
    args = parser.parse_args()
    if args.search:
        return run_search(args.search, args.seed)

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
