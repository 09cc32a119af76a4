#!/usr/bin/env python3
"""Zoom filter and oscillator tables"""

import math
import pathlib
import sys

import numpy as np
from scipy import signal

ROOT = pathlib.Path(__file__).resolve().parents[2]
PKG_OUT = ROOT / "rtl" / "zoom" / "hth_zoom_tables_pkg.sv"
HDR_OUT = ROOT / "dv" / "units" / "zoom" / "zoom_arith_tables.h"

# Fixed-point formats
IN_W = 16
LINE_W = 20
LINE_FRAC = 2
LINE_MAX = (1 << (LINE_W - 1)) - 1
COEF_FRAC = 18
COEF_W = 18
OSC_W = 18
OSC_AMP = (1 << (OSC_W - 1)) - 1
OSC_IDX_W = 10
OSC_TAB_FRAC = 2
OSC_TAB_W = OSC_W - 1 + OSC_TAB_FRAC
OSC_OFS_W = 15
OSC_TURN_SHIFT = 12
OSC_TURN = int(math.floor(2.0 * math.pi * (1 << OSC_TURN_SHIFT) + 0.5))
OSC_STEP_W = 18
OSC_PROD_SHIFT = 27
OSC_DROP = OSC_PROD_SHIFT + OSC_TAB_FRAC
MIX_DROP = OSC_W - 1 - LINE_FRAC
GAIN_DROP = LINE_FRAC
OUT_MAX = (1 << (IN_W - 1)) - 1
LOG2D_MAX = 8

# Pipeline latencies of the arithmetic's modules, in clocks from input valid to output valid
LATENCY = {"MIX": 6, "EARLY": 5, "FINAL": 6, "GAIN": 2}

# Filter plan: (name, taps, passband edge, stopband edge), edges in units of the input rate
FILTERS = {
    "S": (11, 0.05, 0.45),
    "M": (19, 0.10, 0.40),
    "L": (59, 0.20, 0.30),
}
RIPPLE_MAX_DB = 0.01
REJECT_MIN_DB = 90.0
SPUR_MAX_DBC = -100.0
SQNR_MIN_DB = 85.0
USABLE = 0.4
PEAK = 0.999
GRID = 1 << 17

failures = []


def check(ok, text):
    print(f"  {'pass' if ok else 'FAIL'}: {text}")
    if not ok:
        failures.append(text)


# Halfband filters
def design_halfband(taps, fpass):
    half = (taps + 1) // 4
    g = signal.remez(2 * half, [0.0, 2.0 * fpass, 0.5, 0.5], [1.0, 0.0], fs=1.0)
    h = np.zeros(taps)
    h[0::2] = g / 2.0
    h[2 * half - 1] = 0.5
    return h


def quantize(h):
    q = np.round(h * (1 << COEF_FRAC)).astype(np.int64)
    centre = (len(h) - 1) // 2
    q[centre] = 1 << (COEF_FRAC - 1)
    return q


def magnitude(h, points=GRID):
    spectrum = np.abs(np.fft.fft(h, points))
    freqs = np.fft.fftfreq(points)
    return freqs, spectrum


def upsample(h, factor):
    out = np.zeros((len(h) - 1) * factor + 1)
    out[::factor] = h
    return out


def chain_filters(k, coefs):
    names = ["S"] * max(k - 2, 0) + (["M"] if k >= 2 else []) + (["L"] if k >= 1 else [])
    return names, [coefs[n] for n in names]


# Oscillator
def osc_table():
    index = np.arange(1 << OSC_IDX_W)
    angle = (2 * index + 1) * math.pi / (1 << (OSC_IDX_W + 2))
    scale = OSC_AMP * (1 << OSC_TAB_FRAC)
    cos_t = np.floor(scale * np.cos(angle) + 0.5).astype(np.int64)
    sin_t = np.floor(scale * np.sin(angle) + 0.5).astype(np.int64)
    return cos_t, sin_t


def osc_first_quadrant(cos_t, sin_t, index, fine):
    offset = 2 * fine + 1 - (1 << (OSC_OFS_W - 1))
    step = (offset * OSC_TURN) >> OSC_TURN_SHIFT
    half = 1 << (OSC_DROP - 1)
    sin_v = ((sin_t[index] << OSC_PROD_SHIFT) + step * cos_t[index] + half) >> OSC_DROP
    cos_v = ((cos_t[index] << OSC_PROD_SHIFT) - step * sin_t[index] + half) >> OSC_DROP
    return cos_v, sin_v


def osc(cos_t, sin_t, phase):
    phase = phase.astype(np.int64)
    quadrant = (phase >> 30) & 3
    index = (phase >> 20) & ((1 << OSC_IDX_W) - 1)
    fine = (phase >> 6) & ((1 << (OSC_OFS_W - 1)) - 1)
    c1, s1 = osc_first_quadrant(cos_t, sin_t, index, fine)
    c = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [c1, -s1, -c1], s1)
    s = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [s1, c1, -s1], -c1)
    return c, s


def round_even(value, drop):
    biased = value + (1 << (drop - 1))
    q = biased >> drop
    tie = (biased & ((1 << drop) - 1)) == 0
    return np.where(tie, q & ~np.int64(1), q)


# Bit-exact chain
def mix(cos_t, sin_t, xi, xq, freq):
    n = np.arange(len(xi), dtype=np.uint64)
    phase = (n * np.uint64(freq & 0xFFFFFFFF)) & np.uint64(0xFFFFFFFF)
    c, s = osc(cos_t, sin_t, phase)
    return round_even(xi * c + xq * s, MIX_DROP), round_even(xq * c - xi * s, MIX_DROP)


def stage(x, coef):
    full = np.convolve(x, coef[::-1])[len(coef) - 1 : len(x)]
    return round_even(full[0::2], COEF_FRAC)


def gain_out(v, gain):
    r = round_even(v << gain, GAIN_DROP)
    return np.clip(r, -OUT_MAX - 1, OUT_MAX)


def main():
    print("gen_zoom_tables: designing the halfband filters")
    real = {}
    coefs = {}
    for name, (taps, fpass, fstop) in FILTERS.items():
        real[name] = design_halfband(taps, fpass)
        coefs[name] = quantize(real[name])
        big = np.abs(np.delete(coefs[name], (taps - 1) // 2)).max()
        check(big < (1 << (COEF_W - 1)), f"H_{name} outer coefficients fit {COEF_W} bits (largest {big})")

    # Single filters, quantized, against their own input rate
    print("gen_zoom_tables: checking the quantized filters")
    results = {}
    for name, (taps, fpass, fstop) in FILTERS.items():
        freqs, spectrum = magnitude(coefs[name] / float(1 << COEF_FRAC))
        af = np.abs(freqs)
        passband = spectrum[af <= fpass]
        ripple = 20 * np.log10(passband.max()) - 20 * np.log10(passband.min())
        reject = -20 * np.log10(spectrum[af >= fstop].max())
        l1 = np.abs(coefs[name]).sum() / float(1 << COEF_FRAC)
        results[name] = (ripple, reject, l1)
        print(f"  H_{name}: {taps} taps, L1 gain {l1:.6f}, ripple {ripple:.6f} dB p-p up to {fpass}, "
              f"rejection {reject:.2f} dB from {fstop} to 0.5")
        check(reject >= REJECT_MIN_DB, f"H_{name} rejects {fstop} to 0.5 by at least {REJECT_MIN_DB} dB")
    check(results["L"][0] <= RIPPLE_MAX_DB, f"H_L ripple at most {RIPPLE_MAX_DB} dB p-p up to 0.2")

    # Whole chain per k: ripple in the usable band and rejection of every alias of it
    print("gen_zoom_tables: checking the chain at every k")
    chain_rows = []
    for k in range(1, LOG2D_MAX + 1):
        names, filt = chain_filters(k, {n: coefs[n] / float(1 << COEF_FRAC) for n in coefs})
        eq = np.array([1.0])
        for j, h in enumerate(filt):
            eq = np.convolve(eq, upsample(h, 1 << j))
        points = max(GRID, 1 << (k + 14))
        freqs, spectrum = magnitude(eq, points)
        fo = 1.0 / (1 << k)
        folded = np.mod(freqs, fo)
        folded = np.minimum(folded, fo - folded)
        passband = np.abs(freqs) <= USABLE * fo
        alias = (folded <= USABLE * fo) & ~passband
        gain = spectrum[passband]
        ripple = 20 * np.log10(gain.max() / gain.min())
        reject = -20 * np.log10(spectrum[alias].max())
        chain_rows.append((k, "".join(names), ripple, reject))
        print(f"  k = {k} ({'-'.join('H_' + n for n in names)}): ripple {ripple:.6f} dB p-p, "
              f"alias rejection {reject:.2f} dB")
        check(reject >= REJECT_MIN_DB, f"k = {k} chain rejects every alias of the usable band by {REJECT_MIN_DB} dB")
        check(ripple <= RIPPLE_MAX_DB, f"k = {k} chain ripple at most {RIPPLE_MAX_DB} dB p-p")

    # Oscillator: exhaustive range and error bound, then spurs of drawn and worst-case FREQ
    print("gen_zoom_tables: checking the oscillator")
    cos_t, sin_t = osc_table()
    check(int(max(cos_t.max(), sin_t.max())) < (1 << OSC_TAB_W), f"table entries fit {OSC_TAB_W} bits unsigned")
    angle = (2 * np.arange(1 << OSC_IDX_W) + 1) * math.pi / (1 << (OSC_IDX_W + 2))
    scaled = OSC_AMP * (1 << OSC_TAB_FRAC) * np.concatenate([np.cos(angle), np.sin(angle)])
    margin = float(np.abs(scaled - np.floor(scaled) - 0.5).min())
    check(margin > 1e-6, f"no table entry lies within 1e-6 of a rounding tie (closest {margin:.2e})")
    worst_err = 0.0
    lo, hi = OSC_AMP, 0
    fine_all = np.arange(1 << (OSC_OFS_W - 1), dtype=np.int64)
    for index in range(1 << OSC_IDX_W):
        idx = np.full_like(fine_all, index)
        c1, s1 = osc_first_quadrant(cos_t, sin_t, idx, fine_all)
        lo = min(lo, int(c1.min()), int(s1.min()))
        hi = max(hi, int(c1.max()), int(s1.max()))
        centre = ((index << 20) + (fine_all << 6) + 31.5) * (2.0 * math.pi / 2.0**32)
        err = np.abs((c1 + 1j * s1) - OSC_AMP * np.exp(1j * centre))
        worst_err = max(worst_err, float(err.max()))
    in_bucket = OSC_AMP * 31.5 * 2.0 * math.pi / 2.0**32
    bound = worst_err + in_bucket
    bound_dbc = 20 * math.log10(bound / OSC_AMP)
    print(f"  first-quadrant outputs span {lo} to {hi}; largest error magnitude {bound:.4f} LSB "
          f"({worst_err:.4f} at bucket centres plus {in_bucket:.4f} within a bucket)")
    check(lo >= 0 and hi <= OSC_AMP, f"sine and cosine stay within 0 to {OSC_AMP} before the quadrant fold")
    check(bound_dbc < SPUR_MAX_DBC, f"error bound {bound_dbc:.2f} dBc keeps every spur of every FREQ below {SPUR_MAX_DBC} dBc")

    rng = np.random.default_rng(20)
    drawn = [int(f) for f in rng.integers(-(1 << 31), 1 << 31, 48)]
    worst = [1, 64, 1 << 19, 1 << 20, (1 << 20) + (1 << 19), (1 << 30) + 1, 1 << 31, -(1 << 31) + 1, -1, 0x40000000 - 31]
    worst += [int(round(m * 2.0**32 / p)) for p in (3, 5, 6, 7, 9, 11, 12, 13, 24, 48, 96, 1000) for m in (1,)]
    worst += [int(round(2.0**32 / p)) + (1 << 19) for p in (17, 100, 4095)]
    points = 1 << 16
    window = signal.windows.blackmanharris(points)
    n = np.arange(points, dtype=np.uint64)
    spur_worst = -300.0
    spur_freq = 0
    for freq in drawn + worst:
        phase = (n * np.uint64(freq & 0xFFFFFFFF)) & np.uint64(0xFFFFFFFF)
        c, s = osc(cos_t, sin_t, phase)
        ideal = OSC_AMP * np.exp(2j * np.pi * phase.astype(np.float64) / 2.0**32)
        err = np.fft.fft(((c + 1j * s) - ideal) * window) / window.sum()
        carrier = int(round((freq % (1 << 32)) / 2.0**32 * points)) % points
        near = (np.arange(points) - carrier) % points
        near = np.minimum(near, points - near) <= 8
        level = 20 * np.log10(np.abs(err[~near]).max() / OSC_AMP)
        if level > spur_worst:
            spur_worst, spur_freq = level, freq
    print(f"  {len(drawn)} drawn and {len(worst)} worst-case FREQ values, {points} samples each, "
          f"Blackman-Harris window: largest spur {spur_worst:.2f} dBc (FREQ {spur_freq})")
    check(spur_worst < SPUR_MAX_DBC, f"largest measured spur below {SPUR_MAX_DBC} dBc")

    # No-overflow bounds, from the L1 gains of the chain up to each stage
    print("gen_zoom_tables: computing the no-overflow bounds")
    mix_max = (2 * (1 << (IN_W - 1)) * OSC_AMP) >> MIX_DROP
    l1 = {n: np.abs(coefs[n]).sum() for n in coefs}
    in_max = {n: 0 for n in coefs}
    out_max = {n: 0 for n in coefs}
    bound_rows = []
    for k in range(1, LOG2D_MAX + 1):
        names, filt = chain_filters(k, {n: coefs[n] / float(1 << COEF_FRAC) for n in coefs})
        row = []
        feed = mix_max
        for j in range(len(names)):
            # Gains from the mixer and from each earlier rounding to stage j
            gains = []
            for first in range(j + 1):
                eq = np.array([1.0])
                for step, h in enumerate(filt[first : j + 1]):
                    eq = np.convolve(eq, upsample(h, 1 << step))
                gains.append(np.abs(eq).sum())
            stage_bound = gains[0] * mix_max + 0.5 * sum(gains[1:]) + 0.5
            bound = int(math.floor(stage_bound))
            in_max[names[j]] = max(in_max[names[j]], feed)
            out_max[names[j]] = max(out_max[names[j]], bound)
            row.append(bound)
            feed = bound
        bound_rows.append((k, row, gains[0]))
        print(f"  k = {k}: stage output bounds {row}, L1 gain from the mixer to the output {gains[0]:.6f}")
    worst_line = max(max(r[1]) for r in bound_rows)
    check(worst_line <= LINE_MAX, f"every stage output within +/-{worst_line} fits {LINE_W} bits (+/-{LINE_MAX})")
    check(mix_max <= LINE_MAX, f"mixer output within +/-{mix_max} fits {LINE_W} bits")
    acc_max = {n: int(l1[n]) * in_max[n] for n in coefs}
    for name in coefs:
        print(f"  H_{name}: input bound {in_max[name]}, output bound {out_max[name]}, "
              f"L1 gain {l1[name] / float(1 << COEF_FRAC):.6f}, accumulator bound {acc_max[name]}")
    full_acc = max(int(l1[n]) for n in coefs) * (LINE_MAX + 1)
    acc_w = full_acc.bit_length() + 1
    check(all(acc_max[n] < full_acc for n in coefs), "every accumulator bound lies below that of a full-range input")
    print(f"  accumulator width {acc_w} bits, sized for any {LINE_W}-bit input")

    # Chain SQNR against a complex128 model of the same chain
    print("gen_zoom_tables: measuring the chain SQNR on full-scale multitones")
    sqnr_rows = []
    freq = 0x1234567
    for k in range(0, LOG2D_MAX + 1):
        names, filt_int = chain_filters(k, coefs)
        fill = 1 + sum((len(h) - 1) << j for j, h in enumerate(filt_int))
        outputs = 2048
        count = fill + ((outputs - 1) << k)
        fo = 1.0 / (1 << k)
        tones = rng.uniform(-USABLE * fo, USABLE * fo, 40) + freq / 2.0**32
        phases = rng.uniform(0, 2 * math.pi, len(tones))
        t = np.arange(count)
        x = np.zeros(count, complex)
        for f, p in zip(tones, phases):
            x += np.exp(1j * (2 * math.pi * f * t + p))
        # Peak magnitude just below full scale, so no rotation of the mixer saturates
        x *= PEAK * OUT_MAX / np.abs(x).max()
        xi = np.round(x.real).astype(np.int64)
        xq = np.round(x.imag).astype(np.int64)
        yi, yq = mix(cos_t, sin_t, xi, xq, freq)
        for h in filt_int:
            yi, yq = stage(yi, h), stage(yq, h)
        oi, oq = gain_out(yi, 0), gain_out(yq, 0)
        phase = (t.astype(np.uint64) * np.uint64(freq)) & np.uint64(0xFFFFFFFF)
        ref = (xi + 1j * xq) * np.exp(-2j * np.pi * phase.astype(np.float64) / 2.0**32) * (OSC_AMP / 2.0 ** (OSC_W - 1))
        for h in filt_int:
            ref = np.convolve(ref, h[::-1] / float(1 << COEF_FRAC))[len(h) - 1 : len(ref)][0::2]
        out = oi + 1j * oq
        clipped = int(np.sum((np.abs(oi) >= OUT_MAX) | (np.abs(oq) >= OUT_MAX)))
        sqnr = 10 * np.log10(np.sum(np.abs(ref) ** 2) / np.sum(np.abs(out - ref) ** 2))
        sqnr_rows.append((k, sqnr))
        print(f"  k = {k}: {len(out)} outputs after a fill of {fill} inputs, SQNR {sqnr:.2f} dB")
        check(len(out) == outputs, f"k = {k} gives {outputs} outputs")
        check(clipped == 0, f"k = {k} output never reaches full scale ({clipped} samples did)")
        check(sqnr >= SQNR_MIN_DB, f"k = {k} chain SQNR at least {SQNR_MIN_DB} dB")

    if failures:
        print(f"gen_zoom_tables: {len(failures)} checks FAILED, nothing written")
        for text in failures:
            print(f"  failed: {text}")
        return 1

    write_package(coefs, cos_t, sin_t, mix_max, in_max, out_max, acc_max, acc_w)
    write_header(coefs, cos_t, sin_t)
    print(f"gen_zoom_tables: all checks passed, wrote {PKG_OUT.relative_to(ROOT)} and {HDR_OUT.relative_to(ROOT)}")
    return 0


def sv_array(name, width, values, per_line=6, signed=True):
    kind = "logic signed" if signed else "logic"
    lines = [f"  localparam {kind} [ZOOM_COEF_W-1:0] {name}[{len(values)}] = '{{"]
    for start in range(0, len(values), per_line):
        chunk = values[start : start + per_line]
        text = ", ".join(
            (f"-{width}'sd{-v}" if v < 0 else f"{width}'sd{v}") if signed else f"{width}'d{v}" for v in chunk
        )
        end = "," if start + per_line < len(values) else ""
        lines.append(f"      {text}{end}")
    lines.append("  };")
    return lines


def write_package(coefs, cos_t, sin_t, mix_max, in_max, out_max, acc_max, acc_w):
    out = [
        "// Zoom filter and oscillator tables",
        "// Generated by rtl/zoom/gen_zoom_tables.py; edit the generator, not this file.",
        "",
        "package hth_zoom_tables_pkg;",
        "",
        "  // Line samples: I and Q with LINE_FRAC bits below the input LSB",
        f"  localparam int unsigned ZOOM_LINE_W = {LINE_W};",
        f"  localparam int unsigned ZOOM_LINE_FRAC = {LINE_FRAC};",
        f"  localparam int signed ZOOM_LINE_MAX = {LINE_MAX};",
        "",
        "  typedef struct packed {",
        "    logic signed [ZOOM_LINE_W-1:0] re;",
        "    logic signed [ZOOM_LINE_W-1:0] im;",
        "  } zline_t;",
        "",
        "  // Oscillator",
        f"  localparam int unsigned ZOOM_OSC_W = {OSC_W};",
        f"  localparam int signed ZOOM_OSC_AMP = {OSC_AMP};",
        f"  localparam int unsigned ZOOM_OSC_IDX_W = {OSC_IDX_W};",
        f"  localparam int unsigned ZOOM_OSC_TAB_W = {OSC_TAB_W};",
        f"  localparam int unsigned ZOOM_OSC_OFS_W = {OSC_OFS_W};",
        f"  localparam int unsigned ZOOM_OSC_TURN = {OSC_TURN};",
        f"  localparam int unsigned ZOOM_OSC_TURN_SHIFT = {OSC_TURN_SHIFT};",
        f"  localparam int unsigned ZOOM_OSC_STEP_W = {OSC_STEP_W};",
        f"  localparam int unsigned ZOOM_OSC_PROD_SHIFT = {OSC_PROD_SHIFT};",
        f"  localparam int unsigned ZOOM_OSC_DROP = {OSC_DROP};",
        "",
        "  // Mixer and output rounding",
        f"  localparam int unsigned ZOOM_MIX_DROP = {MIX_DROP};",
        f"  localparam int signed ZOOM_MIX_MAX = {mix_max};",
        f"  localparam int unsigned ZOOM_GAIN_DROP = {GAIN_DROP};",
        "",
        "  // Halfband filters: outer coefficients h[2p] of pair p, oldest tap first",
        f"  localparam int unsigned ZOOM_COEF_W = {COEF_W};",
        f"  localparam int unsigned ZOOM_COEF_FRAC = {COEF_FRAC};",
        f"  localparam int unsigned ZOOM_ACC_W = {acc_w};",
    ]
    for name in ("S", "M", "L"):
        taps = len(coefs[name])
        pairs = (taps + 1) // 4
        out += [
            f"  localparam int unsigned ZOOM_H{name}_TAPS = {taps};",
            f"  localparam int unsigned ZOOM_H{name}_PAIRS = {pairs};",
        ]
    out += ["", "  // verilog_format: off"]
    for name in ("S", "M", "L"):
        pairs = (len(coefs[name]) + 1) // 4
        out += sv_array(f"ZOOM_H{name}_COEF", COEF_W, [int(coefs[name][2 * p]) for p in range(pairs)])
    out += [
        "  // verilog_format: on",
        "",
        "  // No-overflow bounds of inputs and outputs by filter, over every k",
    ]
    for name in ("S", "M", "L"):
        out += [
            f"  localparam int signed ZOOM_H{name}_IN_MAX = {in_max[name]};",
            f"  localparam int signed ZOOM_H{name}_OUT_MAX = {out_max[name]};",
            f"  localparam longint ZOOM_H{name}_ACC_MAX = 64'sd{acc_max[name]};",
        ]
    out += ["", "  // Latencies from input valid to output valid, in clocks"]
    for name, clocks in LATENCY.items():
        out.append(f"  localparam int unsigned ZOOM_{name}_LAT = {clocks};")
    out += [
        "",
        "  // Quarter-wave table: cosine over sine at the centre of each of 1024 steps",
        "  // verilog_format: off",
    ]
    entries = [(int(c) << OSC_TAB_W) | int(s) for c, s in zip(cos_t, sin_t)]
    out.append(f"  localparam logic [2*ZOOM_OSC_TAB_W-1:0] ZOOM_OSC_TABLE[{len(entries)}] = '{{")
    for start in range(0, len(entries), 4):
        chunk = entries[start : start + 4]
        end = "," if start + 4 < len(entries) else ""
        out.append("      " + ", ".join(f"38'h{v:010x}" for v in chunk) + end)
    out += ["  };", "  // verilog_format: on", "", "endpackage", ""]
    PKG_OUT.write_text("\n".join(out))


def write_header(coefs, cos_t, sin_t):
    out = [
        "/* Zoom arithmetic tables for the testbench's reference */",
        "/* Generated by rtl/zoom/gen_zoom_tables.py; edit the generator, not this file. */",
        "",
        "#ifndef ZOOM_ARITH_TABLES_H",
        "#define ZOOM_ARITH_TABLES_H",
        "",
    ]
    for name in ("S", "M", "L"):
        values = ", ".join(str(int(v)) for v in coefs[name])
        out.append(f"static const long long zoom_h{name.lower()}[{len(coefs[name])}] = {{{values}}};")
    out.append("")
    for label, table in (("cos", cos_t), ("sin", sin_t)):
        out.append(f"static const long long zoom_osc_{label}[{len(table)}] = {{")
        for start in range(0, len(table), 12):
            out.append("    " + ", ".join(str(int(v)) for v in table[start : start + 12]) + ",")
        out.append("};")
    out += ["", "#endif", ""]
    HDR_OUT.parent.mkdir(parents=True, exist_ok=True)
    HDR_OUT.write_text("\n".join(out))


if __name__ == "__main__":
    sys.exit(main())
