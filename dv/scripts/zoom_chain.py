#!/usr/bin/env python3
# Zoom chain references: bit-exact integers and complex128

import argparse
import ctypes
import os
import subprocess
import sys
import tempfile

import numpy as np

HALFBAND = {
    "S": (11, [1738, -13378, 77176]),
    "M": (19, [173, -1383, 5934, -19413, 80225]),
    "L": (59, [9, -32, 83, -183, 360, -650, 1103, -1780, 2765, -4184, 6252, -9411, 14803,
               -26644, 83046]),
}
FILLS = [1, 59, 135, 279, 567, 1143, 2295, 4599, 9207]
MODEL_C = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model",
                       "hth_model_zoom.c")


def taps(name):
    length, even = HALFBAND[name]
    h = np.zeros(length, dtype=np.int64)
    for p, value in enumerate(even):
        h[2 * p] = value
        h[length - 1 - 2 * p] = value
    h[(length - 1) // 2] = 131072
    return h


def stage_names(k):
    return ["L" if j == k else "M" if j == k - 1 else "S" for j in range(1, k + 1)]


def fill(k):
    total = 1
    for j, name in enumerate(stage_names(k), 1):
        total += (HALFBAND[name][0] - 1) << (j - 1)
    return total


def round_even(v, m):
    biased = v + (1 << (m - 1))
    q = biased >> m
    tie = (biased & ((1 << m) - 1)) == 0
    return np.where(tie, q & ~1, q)


def round_up(v, m):
    return (v + (1 << (m - 1))) >> m


def oscillator(phase):
    phase = np.asarray(phase, dtype=np.uint64)
    q = (phase >> 30) & 3
    i = ((phase >> 20) & 0x3FF).astype(np.int64)
    u = ((phase >> 6) & 0x3FFF).astype(np.int64)
    angle = (2.0 * np.arange(1024) + 1.0) * np.pi / 4096.0
    c_tab = np.floor(524284.0 * np.cos(angle) + 0.5).astype(np.int64)
    s_tab = np.floor(524284.0 * np.sin(angle) + 0.5).astype(np.int64)
    d = 2 * u + 1 - 16384
    t = (d * 25736) >> 12
    c = c_tab[i]
    s = s_tab[i]
    s1 = round_up(s * (1 << 27) + t * c, 29)
    c1 = round_up(c * (1 << 27) - t * s, 29)
    cos = np.select([q == 0, q == 1, q == 2], [c1, -s1, -c1], s1)
    sin = np.select([q == 0, q == 1, q == 2], [s1, c1, -s1], -c1)
    return cos, sin


def phases(count, freq):
    n = np.arange(count, dtype=np.uint64)
    return (n * np.uint64(freq & 0xFFFFFFFF)) & np.uint64(0xFFFFFFFF)


def chain_int(i_in, q_in, k, gain, freq):
    """Zoomed samples (I, Q, saturated) of a set restarted at the first input."""
    i_in = np.asarray(i_in, dtype=np.int64)
    q_in = np.asarray(q_in, dtype=np.int64)
    cos, sin = oscillator(phases(len(i_in), freq))
    line = [round_even(i_in * cos + q_in * sin, 15), round_even(q_in * cos - i_in * sin, 15)]
    for name in stage_names(k):
        h = taps(name)
        length = len(h)
        outputs = (len(line[0]) - length) // 2 + 1 if len(line[0]) >= length else 0
        nxt = []
        for x in line:
            acc = np.zeros(outputs, dtype=np.int64)
            for n in range(length):
                acc += h[n] * x[n:n + 2 * outputs:2]
            nxt.append(round_even(acc, 18))
        line = nxt
    out = [round_even(v * (1 << gain), 2) for v in line]
    sat = (out[0] > 32767) | (out[0] < -32768) | (out[1] > 32767) | (out[1] < -32768)
    return np.clip(out[0], -32768, 32767), np.clip(out[1], -32768, 32767), sat


def chain_float(x, k, gain, freq):
    """The same chain in complex128: exact oscillator of 131071/131072, no rounding."""
    x = np.asarray(x, dtype=np.complex128)
    n = np.arange(len(x), dtype=np.float64)
    turn = (freq & 0xFFFFFFFF) / 2.0**32
    line = 4.0 * (131071.0 / 131072.0) * x * np.exp(-2j * np.pi * turn * n)
    for name in stage_names(k):
        h = taps(name) / 2.0**18
        length = len(h)
        outputs = (len(line) - length) // 2 + 1 if len(line) >= length else 0
        acc = np.zeros(outputs, dtype=np.complex128)
        for m in range(length):
            acc += h[m] * line[m:m + 2 * outputs:2]
        line = acc
    return line * 2.0**gain / 4.0


def load_model(build):
    """Build the C zoom model into a shared library and load it."""
    os.makedirs(build, exist_ok=True)
    lib = os.path.join(build, "libhth_model_zoom.so")
    subprocess.run(["gcc", "-O1", "-shared", "-fPIC", "-o", lib, MODEL_C, "-lm"], check=True)
    model = ctypes.CDLL(lib)
    model.hth_mz_osc_re.argtypes = [ctypes.c_uint]
    model.hth_mz_osc_im.argtypes = [ctypes.c_uint]
    return model


def model_chain(model, i_in, q_in, k, gain, freq, ch=0):
    cfg = 1 | (k << 4) | (gain << 8)
    model.hth_mz_restart(ch, cfg, ctypes.c_int(np.int32(np.uint32(freq & 0xFFFFFFFF))))
    out_i, out_q, sat = [], [], []
    for a, b in zip(i_in, q_in):
        word = ((int(a) & 0xFFFF) << 16) | (int(b) & 0xFFFF)
        if model.hth_mz_push(ch, ctypes.c_int(np.int32(np.uint32(word)))):
            value = model.hth_mz_out(ch) & 0xFFFFFFFF
            out_i.append(np.int16(np.uint16(value >> 16)))
            out_q.append(np.int16(np.uint16(value & 0xFFFF)))
            sat.append(model.hth_mz_out_sat(ch) != 0)
    return np.array(out_i, np.int64), np.array(out_q, np.int64), np.array(sat, bool)


def selftest(build, samples, seed):
    rng = np.random.default_rng(seed)
    model = load_model(build)
    failures = 0

    # Fill lengths against the specification's table
    for k in range(9):
        if fill(k) != FILLS[k] or model.hth_mz_fill(1 | (k << 4)) != FILLS[k]:
            print(f"zoom_chain: k={k}: fill {fill(k)} (NumPy), "
                  f"{model.hth_mz_fill(1 | (k << 4))} (C), table {FILLS[k]}")
            failures += 1
    print("zoom_chain: fill lengths checked for k = 0 to 8")

    # Oscillator of both models at drawn and edge phases
    drawn = np.concatenate([rng.integers(0, 2**32, 20000, dtype=np.uint64),
                            np.array([0, 2**30, 2**31, 3 * 2**30, 2**32 - 1], np.uint64)])
    cos, sin = oscillator(drawn)
    worst = 0.0
    for p, c, s in zip(drawn, cos, sin):
        if model.hth_mz_osc_re(int(p)) != c or model.hth_mz_osc_im(int(p)) != s:
            failures += 1
        angle = 2.0 * np.pi * float(p) / 2.0**32
        worst = max(worst, abs(complex(c, s) - 131071.0 * np.exp(1j * angle)))
    print(f"zoom_chain: oscillator compared at {len(drawn)} phases, "
          f"largest error {worst:.3f} of 131071")
    if worst > 0.90:
        failures += 1

    # Whole chain, every k, with saturating GAIN now and then
    for k in range(9):
        for trial in range(2):
            gain = int(rng.integers(0, 8)) if trial else 0
            freq = int(rng.integers(0, 2**32))
            count = fill(k) + (samples - 1) * (1 << k)
            amplitude = 32767 if trial else 20000
            i_in = rng.integers(-amplitude, amplitude + 1, count)
            q_in = rng.integers(-amplitude, amplitude + 1, count)
            a_i, a_q, a_sat = chain_int(i_in, q_in, k, gain, freq)
            b_i, b_q, b_sat = model_chain(model, i_in, q_in, k, gain, freq)
            same = (len(a_i) == len(b_i) == samples and np.array_equal(a_i, b_i) and
                    np.array_equal(a_q, b_q) and np.array_equal(a_sat, b_sat))
            print(f"zoom_chain: k={k} GAIN {gain} FREQ 0x{freq:08x}: {len(b_i)} zoomed samples, "
                  f"{int(b_sat.sum())} saturated, {'same' if same else 'DIFFERENT'}")
            failures += 0 if same else 1
    print(f"RESULT zoom_model_crosscheck {failures} differences (target 0)")
    return 0 if failures == 0 else 1


def main():
    parser = argparse.ArgumentParser(
        description="Compare the C zoom model with an independent NumPy copy of the chain")
    parser.add_argument("--build", default=os.path.join(tempfile.gettempdir(), "zoom_chain"))
    parser.add_argument("--samples", type=int, default=400, help="zoomed samples per run")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    return selftest(args.build, args.samples, args.seed)


if __name__ == "__main__":
    sys.exit(main())
