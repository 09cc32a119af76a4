#!/usr/bin/env python3
# Zoom figures: stimuli for the simulator and scores of what it wrote

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import zoom_chain  # noqa: E402

FULL_SCALE = 32767
PEAK = 0.999
CHAIN_TARGET_DB = 85.0
FRAME_TARGET_DB = 78.0
RIPPLE_TARGET_DB = 0.01
REJECTION_TARGET_DB = 90.0
SPUR_TARGET_DBC = -100.0
USABLE = 0.4


class InputError(Exception):
    pass


def words_to_iq(words):
    words = np.asarray(words, dtype=np.int64) & 0xFFFFFFFF
    i_part = (words >> 16) & 0xFFFF
    q_part = words & 0xFFFF
    return (np.where(i_part >= 32768, i_part - 65536, i_part),
            np.where(q_part >= 32768, q_part - 65536, q_part))


def read_words(path):
    try:
        with open(path) as f:
            text = f.read().split()
    except OSError as err:
        raise InputError(f"cannot read {path}: {err.strerror}")
    try:
        return np.array([int(t, 16) for t in text], dtype=np.int64)
    except ValueError as err:
        raise InputError(f"{path}: {err}")


def write_words(path, i_part, q_part):
    with open(path, "w") as f:
        for a, b in zip(i_part, q_part):
            f.write(f"{((int(a) & 0xFFFF) << 16) | (int(b) & 0xFFFF):08x}\n")


def tone_sum(count, d, freq, bins, points, amplitudes, phases):
    """Tones at output bins b of a coherent run: input frequency FREQ + b / (points * D)."""
    n = np.arange(count, dtype=np.float64)
    turn = (freq & 0xFFFFFFFF) / 2.0**32
    x = np.zeros(count, dtype=np.complex128)
    for b, a, p in zip(bins, amplitudes, phases):
        x += a * np.exp(1j * (2.0 * np.pi * (turn + b / (points * d)) * n + p))
    return x


def quantize(x):
    return (np.clip(np.round(x.real), -32768, 32767).astype(np.int64),
            np.clip(np.round(x.imag), -32768, 32767).astype(np.int64))


def alias_bins(k, points, bands, places):
    """Input bins of tones at evenly spread places of each band that folds into the usable band.

    Each band's tones are moved inwards by a few bins of their own, so that no two tones fold
    onto one output bin and every alias stays in the usable band.
    """
    d = 1 << k
    result = []
    for index, m in enumerate(bands):
        if m < 1 or m > d // 2:
            continue
        for sign in (1, -1):
            for place in np.linspace(-USABLE, USABLE, places):
                offset = 4 * index + (2 if sign < 0 else 0)
                folded = int(round(place * points)) - int(np.sign(place)) * offset
                b = sign * m * points + folded
                if -d * points // 2 <= b < d * points // 2:
                    result.append(b)
    return result


def mixer_ties(count, freq, rng):
    """Inputs whose mixer sums fall exactly halfway, I's sum on even samples and Q's on odd ones."""
    cos, sin = zoom_chain.oscillator(zoom_chain.phases(count, freq))
    i_part = rng.integers(-32768, 32768, count)
    q_part = rng.integers(-32768, 32768, count)
    half = 1 << 14
    for n in range(count):
        c, s = int(cos[n]), int(sin[n])
        if n % 2 == 0 and c % 2:
            value = (half - int(q_part[n]) * s) * pow(c, -1, 1 << 15) % (1 << 15)
            i_part[n] = value - (1 << 15) * int(rng.integers(0, 2))
        elif n % 2 == 1 and c % 2:
            value = (half + int(i_part[n]) * s) * pow(c, -1, 1 << 15) % (1 << 15)
            q_part[n] = value - (1 << 15) * int(rng.integers(0, 2))
    re = i_part * cos + q_part * sin
    im = q_part * cos - i_part * sin
    ties = int(np.sum((re & 0x7FFF) == half) + np.sum((im & 0x7FFF) == half))
    print(f"zoom_figures: {ties} of {2 * count} mixer sums are ties")
    return i_part, q_part


def stage_ties(count, freq, rng):
    """Impulses 64 samples apart that put H_L's sums exactly halfway at k = 1 with GAIN 2.

    With FREQ a multiple of 2^26 every impulse sees the same phase, and an impulse whose mixer
    output is 1 modulo 4 in I and Q, alone on the centre tap, gives a sum halfway between two
    odd and even outputs.
    """
    if freq % (1 << 26):
        raise InputError("stage ties need FREQ a multiple of 2^26")
    phase = np.array([(29 * freq) & 0xFFFFFFFF], np.uint64)
    cos, sin = (int(v[0]) for v in zoom_chain.oscillator(phase))
    for _ in range(200000):
        a, b = (int(v) for v in rng.integers(-9000, 9000, 2))
        re = int(zoom_chain.round_even(np.array([a * cos + b * sin]), 15)[0])
        im = int(zoom_chain.round_even(np.array([b * cos - a * sin]), 15)[0])
        if re % 4 == 1 and im % 4 == 1:
            break
    else:
        raise InputError(f"no impulse gives stage ties at FREQ 0x{freq:08x}")
    i_part = np.zeros(count, dtype=np.int64)
    q_part = np.zeros(count, dtype=np.int64)
    i_part[29::64] = a
    q_part[29::64] = b
    print(f"zoom_figures: impulses ({a}, {b}) give mixer outputs ({re}, {im})")
    return i_part, q_part


def stimulus(args):
    rng = np.random.default_rng(args.seed)
    d = 1 << args.k
    points = args.points
    count = zoom_chain.fill(args.k) + (points - 1) * d
    if args.kind == "multitone":
        bins = rng.choice(np.arange(-int(USABLE * points), int(USABLE * points) + 1), 40,
                          replace=False)
    elif args.kind == "ripple":
        bins = np.round(np.linspace(-USABLE, USABLE, 9) * points).astype(int)
    elif args.kind == "alias":
        bands = args.bands if args.bands else list(range(1, d // 2 + 1))
        every = alias_bins(args.k, points, bands, args.places)
        bins = np.array(every[args.group * args.per_run:(args.group + 1) * args.per_run], dtype=int)
        if len(bins) == 0:
            raise InputError(f"k={args.k}: no tone in group {args.group} of {len(every)} tones")
    else:
        bins = np.array([], dtype=int)
    phases = rng.uniform(0.0, 2.0 * np.pi, len(bins))
    if args.kind in ("ties", "stage_ties"):
        if args.kind == "ties":
            i_part, q_part = mixer_ties(count, args.freq, rng)
        else:
            i_part, q_part = stage_ties(count, args.freq, rng)
        write_words(args.out, i_part, q_part)
        with open(args.out + ".json", "w") as f:
            json.dump({"kind": args.kind, "k": args.k, "freq": args.freq & 0xFFFFFFFF,
                       "points": points, "bins": [], "count": count}, f)
        print(f"zoom_figures: {args.kind} stimulus, {count} input samples, written to {args.out}")
        return 0
    if args.kind == "constant":
        x = np.full(count, FULL_SCALE + 0j)
    elif args.kind == "alias":
        # Keep the output's rounding busy with in-band tones away from the folded bins, so that
        # an alias below one LSB is not rounded away
        x = tone_sum(count, d, args.freq, bins, points, np.ones(len(bins)), phases)
        folded = np.mod(bins, points)
        usable = np.arange(-int(USABLE * points), int(USABLE * points) + 1)
        quiet = np.array([b for b in usable if np.min(np.abs((b - folded + points // 2) % points - points // 2)) > 3])
        dither = tone_sum(count, d, args.freq, quiet, points, np.ones(len(quiet)),
                          rng.uniform(0.0, 2.0 * np.pi, len(quiet)))
        x = x / np.max(np.abs(x)) + 0.3 * dither / np.max(np.abs(dither))
        x *= PEAK * FULL_SCALE / np.max(np.abs(x))
    else:
        x = tone_sum(count, d, args.freq, bins, points, np.ones(len(bins)), phases)
        x *= PEAK * FULL_SCALE / np.max(np.abs(x))
    i_part, q_part = quantize(x)
    write_words(args.out, i_part, q_part)
    with open(args.out + ".json", "w") as f:
        json.dump({"kind": args.kind, "k": args.k, "freq": args.freq & 0xFFFFFFFF,
                   "points": points, "bins": [int(b) for b in bins], "count": count}, f)
    print(f"zoom_figures: {args.kind} stimulus for k={args.k}, {len(bins)} tones, "
          f"{count} input samples, written to {args.out}")
    return 0


def read_run(args):
    i_in, q_in = words_to_iq(read_words(args.input))
    i_out, q_out = words_to_iq(read_words(args.output))
    try:
        with open(args.input + ".json") as f:
            info = json.load(f)
    except (OSError, ValueError) as err:
        raise InputError(f"cannot read the tones of {args.input}: {err}")
    return i_in, q_in, i_out + 1j * q_out, info


def score_chain(args):
    i_in, q_in, out, info = read_run(args)
    ref = zoom_chain.chain_float(i_in + 1j * q_in, args.k, args.gain, info["freq"])
    count = min(len(ref), len(out))
    if count < 256:
        raise InputError(f"only {count} zoomed samples to score")
    ref = ref[:count]
    out = out[:count]
    sqnr = 10.0 * np.log10(np.sum(np.abs(ref)**2) / np.sum(np.abs(out - ref)**2))
    print(f"zoom_figures: k={args.k}: {count} zoomed samples against the complex128 chain")
    print(f"RESULT zoom_chain_sqnr_k{args.k} {sqnr:.2f} dB (target >= {CHAIN_TARGET_DB:.0f})")
    return 0 if sqnr >= CHAIN_TARGET_DB else 1


def tone_levels(out, points, bins):
    spectrum = np.fft.fft(out[:points]) / points
    return spectrum, np.abs(spectrum[np.mod(bins, points)])


def score_ripple(args):
    i_in, q_in, out, info = read_run(args)
    points = info["points"]
    if len(out) < points:
        raise InputError(f"{len(out)} zoomed samples, {points} needed")
    bins = np.array(info["bins"])
    _, levels = tone_levels(out, points, bins)
    inputs = input_levels(i_in, q_in, info["freq"], points, 1 << args.k, bins)
    gains = 20.0 * np.log10(levels / inputs)
    ripple = float(np.max(gains) - np.min(gains))
    print(f"zoom_figures: k={args.k}: gains of {len(bins)} tones from "
          f"{np.min(gains):.5f} to {np.max(gains):.5f} dB")
    print(f"RESULT zoom_ripple_k{args.k} {ripple:.5f} dB p-p (target <= {RIPPLE_TARGET_DB})")
    return 0 if ripple <= RIPPLE_TARGET_DB else 1


def input_levels(i_in, q_in, freq, points, d, bins):
    """Level of each tone at the input, from one period of the input shifted by FREQ."""
    x = (np.asarray(i_in, dtype=np.float64) + 1j * np.asarray(q_in, dtype=np.float64))[:points * d]
    if len(x) < points * d:
        raise InputError(f"{len(x)} input samples, one period is {points * d}")
    shifted = x * np.exp(-2j * np.pi * (freq / 2.0**32) * np.arange(points * d))
    spectrum = np.fft.fft(shifted) / (points * d)
    return np.abs(spectrum[np.mod(bins, points * d)])


def score_alias(args):
    i_in, q_in, out, info = read_run(args)
    points = info["points"]
    d = 1 << args.k
    if len(out) < points:
        raise InputError(f"{len(out)} zoomed samples, {points} needed")
    bins = np.array(info["bins"])

    # Each tone's own level at the input
    inputs = input_levels(i_in, q_in, info["freq"], points, d, bins)

    # Alias of each tone at its folded bin, against the floor of the bins with no tone
    spectrum, levels = tone_levels(out, points, bins)
    folded = np.mod(bins, points)
    near = np.unique(np.mod(np.concatenate([folded + o for o in (-3, -2, -1, 1, 2, 3)]), points))
    floor = float(np.sqrt(np.mean(np.abs(spectrum[np.setdiff1d(near, folded)])**2)))
    rejection = 20.0 * np.log10(inputs / np.maximum(levels, 1e-30))
    limit = 20.0 * np.log10(inputs / max(floor, 1e-30))
    worst = int(np.argmin(rejection))
    print(f"zoom_figures: k={args.k}: {len(bins)} tones in the bands that fold into the usable "
          f"band, worst at input bin {bins[worst]} ({bins[worst] / points:+.3f} of the output rate)")
    print(f"zoom_figures: k={args.k}: floor of the bins beside the aliases "
          f"{20 * np.log10(max(floor, 1e-30)):.1f} dB, so rejections above {np.min(limit):.1f} dB "
          f"are not resolved")
    print(f"RESULT {args.name or f'zoom_rejection_k{args.k}'} {rejection[worst]:.2f} dB "
          f"(target >= {REJECTION_TARGET_DB:.0f})")
    return 0 if rejection[worst] >= REJECTION_TARGET_DB else 1


def read_bins(path, points):
    with open(path) as f:
        lines = [line.split() for line in f if line.strip() and not line.startswith("#")]
    if not lines or lines[0][0] != "bexp" or len(lines) != points + 1:
        raise InputError(f"{path}: expected 'bexp E' and {points} bins")
    bexp = int(lines[0][1])
    bins = np.array([complex(int(a), int(b)) for a, b in lines[1:]])
    return bexp, bins


def score_frame(args):
    i_in, q_in, out, info = read_run(args)
    points = args.points
    bexp, bins = read_bins(args.bins, points)
    window = read_words(args.window)[:points // 2]
    w = np.concatenate([window, window[::-1]]) / 65536.0
    start = args.start
    if len(out) < start + points:
        raise InputError(f"{len(out)} zoomed samples, frame needs {start + points}")
    ref16 = np.fft.fft(out[start:start + points] * w)
    chain = zoom_chain.chain_float(i_in + 1j * q_in, args.k, args.gain, info["freq"])
    ref128 = np.fft.fft(chain[start:start + points] * w)
    seen = bins * 2.0**bexp
    frame = 10.0 * np.log10(np.sum(np.abs(ref16)**2) / np.sum(np.abs(seen - ref16)**2))
    whole = 10.0 * np.log10(np.sum(np.abs(ref128)**2) / np.sum(np.abs(seen - ref128)**2))
    print(f"zoom_figures: k={args.k}: frame of zoomed samples {start} to {start + points - 1}, "
          f"block exponent {bexp}")
    print(f"RESULT zoom_frame_sqnr_k{args.k} {frame:.2f} dB (target >= {FRAME_TARGET_DB:.0f})")
    print(f"RESULT zoom_frame_sqnr_chain_k{args.k} {whole:.2f} dB (target none, reported)")
    print(f"RESULT zoom_frame_chain_cost_k{args.k} {frame - whole:.2f} dB (target none, reported)")
    return 0 if frame >= FRAME_TARGET_DB else 1


def score_spurs(args):
    rng = np.random.default_rng(args.seed)
    points = args.points
    window = np.kaiser(points, 20.0)
    lobe = 8
    worst = 0.0
    worst_freq = 0
    # Drawn values, and short periods, which gather the table's error into few spurs
    freqs = [int(f) for f in args.freq] + [int(f) for f in rng.integers(0, 2**32, args.draws)]
    freqs += [int(round(2.0**32 * j / q)) & 0xFFFFFFFF for q in range(3, 41) for j in (1, q // 2 - 1)
              if j > 0]
    for freq in freqs:
        cos, sin = zoom_chain.oscillator(zoom_chain.phases(points, freq))
        spectrum = np.abs(np.fft.fft((cos + 1j * sin) * window))
        peak = int(np.argmax(spectrum))
        mask = np.ones(points, bool)
        mask[np.mod(np.arange(peak - lobe, peak + lobe + 1), points)] = False
        spur = 20.0 * np.log10(np.max(spectrum[mask]) / spectrum[peak])
        if spur > worst or worst == 0.0:
            worst, worst_freq = spur, freq
    print(f"zoom_figures: oscillator at {len(freqs)} FREQ values, {points} points each, "
          f"Kaiser window (beta 20), worst FREQ 0x{worst_freq:08x}")
    print(f"RESULT zoom_osc_spur {worst:.1f} dBc (target <= {SPUR_TARGET_DBC:.0f})")
    return 0 if worst <= SPUR_TARGET_DBC else 1


def main():
    parser = argparse.ArgumentParser(description="Zoom stimuli and figures")
    sub = parser.add_subparsers(dest="command", required=True)

    p = sub.add_parser("stimulus", help="write a stimulus of hex words and its tones")
    p.add_argument("kind", choices=["multitone", "ripple", "alias", "constant", "ties",
                                          "stage_ties"])
    p.add_argument("--k", type=int, required=True)
    p.add_argument("--freq", type=lambda v: int(v, 0), required=True)
    p.add_argument("--points", type=int, default=1024, help="zoomed samples of the run")
    p.add_argument("--bands", type=int, nargs="*", default=[], help="folding bands, all if none")
    p.add_argument("--group", type=int, default=0, help="which tones of the bands, in groups")
    p.add_argument("--per-run", type=int, default=8, help="alias tones in a group")
    p.add_argument("--places", type=int, default=4, help="tones in each folding band")
    p.add_argument("--seed", type=int, default=1)
    p.add_argument("--out", required=True)

    for name in ("chain", "ripple", "alias", "frame"):
        p = sub.add_parser(name, help=f"score a {name} run")
        p.add_argument("input", help="stimulus file, as written by the stimulus command")
        p.add_argument("output", help="zoomed samples of the run as hex words")
        p.add_argument("--k", type=int, required=True)
        p.add_argument("--gain", type=int, default=0)
        if name == "alias":
            p.add_argument("--name", default="", help="name of the RESULT line")
        if name == "frame":
            p.add_argument("--bins", required=True)
            p.add_argument("--window", required=True, help="half window as hex words")
            p.add_argument("--points", type=int, default=4096)
            p.add_argument("--start", type=int, default=0)

    p = sub.add_parser("spurs", help="spurs of the oscillator over drawn FREQ values")
    p.add_argument("--freq", type=lambda v: int(v, 0), nargs="*", default=[])
    p.add_argument("--draws", type=int, default=64)
    p.add_argument("--points", type=int, default=65536)
    p.add_argument("--seed", type=int, default=1)

    args = parser.parse_args()
    handlers = {"stimulus": stimulus, "chain": score_chain, "ripple": score_ripple,
                "alias": score_alias, "frame": score_frame, "spurs": score_spurs}
    try:
        return handlers[args.command](args)
    except InputError as err:
        print(f"zoom_figures: error: {err}", file=sys.stderr)
        return 2


if __name__ == "__main__":
    sys.exit(main())
