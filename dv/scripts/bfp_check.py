#!/usr/bin/env python3
# Block floating-point FFT in numpy, checked against the model's bins

import argparse
import sys

import numpy as np

import sqnr

BIN_MAX = 131071


def twiddles(exact):
    angle = 2.0 * np.pi * np.arange(4096) / 4096
    if exact:
        return 65536.0 * np.cos(angle), -65536.0 * np.sin(angle)
    re = np.round(65536.0 * np.cos(angle)).astype(np.int64)
    im = np.round(-65536.0 * np.sin(angle)).astype(np.int64)

    # Pull both parts in until the magnitude is at most one
    over = re * re + im * im > 1 << 32
    while over.any():
        re[over] -= np.sign(re[over])
        im[over] -= np.sign(im[over])
        over = re * re + im * im > 1 << 32
    return re, im


def round_even(value, drop):
    """Round to nearest with ties to even, dropping drop bits."""
    biased = value + (1 << (drop - 1))
    quotient = biased >> drop
    tie = (biased & ((1 << drop) - 1)) == 0
    return np.where(tie, quotient & ~1, quotient)


def butterflies(parts, radix):
    a = parts
    if radix == 2:
        return [(a[0][0] + a[1][0], a[0][1] + a[1][1]), (a[0][0] - a[1][0], a[0][1] - a[1][1])]
    return [
        (a[0][0] + a[1][0] + a[2][0] + a[3][0], a[0][1] + a[1][1] + a[2][1] + a[3][1]),
        (a[0][0] + a[1][1] - a[2][0] - a[3][1], a[0][1] - a[1][0] - a[2][1] + a[3][0]),
        (a[0][0] - a[1][0] + a[2][0] - a[3][0], a[0][1] - a[1][1] + a[2][1] - a[3][1]),
        (a[0][0] - a[1][1] - a[2][0] + a[3][1], a[0][1] + a[1][0] - a[2][1] - a[3][0]),
    ]


def transform(p_re, p_im, log2n, exact_twiddles=False, rounding=True):
    """Run the stage recursion; integer arithmetic unless a variant is asked for."""
    integer = rounding and not exact_twiddles
    n_points = 1 << log2n
    stages = (log2n + 1) // 2
    t_re, t_im = twiddles(exact_twiddles)

    # Round the products to the 18-bit stage-1 input
    if integer:
        x_re = round_even(p_re.astype(np.int64), 14)
        x_im = round_even(p_im.astype(np.int64), 14)
    elif rounding:
        x_re = np.round(p_re / 2.0**14)
        x_im = np.round(p_im / 2.0**14)
    else:
        x_re = p_re / 2.0**14
        x_im = p_im / 2.0**14
    shift = 3
    shifts = []

    for s in range(1, stages + 1):
        block = n_points >> (2 * (s - 1))
        radix = 4 if block >= 4 else 2
        quarter = block // radix
        xr = x_re.reshape(-1, radix, quarter)
        xi = x_im.reshape(-1, radix, quarter)
        sums = butterflies([(xr[:, q, :], xi[:, q, :]) for q in range(radix)], radix)
        out_re = np.empty_like(xr)
        out_im = np.empty_like(xi)
        n = np.arange(quarter)

        # Rotate and round each output quarter
        for k in range(radix):
            index = (n * k * (4096 // block)) % 4096 if radix == 4 else np.zeros(quarter, dtype=np.int64)
            y_re, y_im = sums[k]
            v_re = y_re * t_re[index] - y_im * t_im[index]
            v_im = y_re * t_im[index] + y_im * t_re[index]
            if integer:
                out_re[:, k, :] = round_even(v_re, 16 + shift)
                out_im[:, k, :] = round_even(v_im, 16 + shift)
            elif rounding:
                out_re[:, k, :] = np.round(v_re / 2.0 ** (16 + shift))
                out_im[:, k, :] = np.round(v_im / 2.0 ** (16 + shift))
            else:
                out_re[:, k, :] = v_re / 2.0 ** (16 + shift)
                out_im[:, k, :] = v_im / 2.0 ** (16 + shift)
        x_re = out_re.reshape(-1)
        x_im = out_im.reshape(-1)
        shifts.append(shift)

        # Choose the next shift from the bound of this stage
        if s < stages:
            a = np.abs(x_re)
            b = np.abs(x_im)
            bound = (np.maximum(a, b) + np.floor((7 * np.minimum(a, b) + 15) / 16)).max()
            gain = 4 if (block >> 2) >= 4 else 2
            shift = 0
            while gain * bound > BIN_MAX * 2**shift:
                shift += 1

    # Undo the digit reversal
    pos = np.arange(n_points)
    freq = np.zeros(n_points, dtype=np.int64)
    weight = 1
    for s in range(1, stages + 1):
        block = n_points >> (2 * (s - 1))
        radix = 4 if block >= 4 else 2
        freq += ((pos % block) // (block // radix)) * weight
        weight *= radix
    bins = np.empty(n_points, dtype=np.complex128)
    bins[freq] = x_re + 1j * x_im
    return bins, sum(shifts) - 2, shifts


def main():
    parser = argparse.ArgumentParser(description="Check the model's multitone bins against numpy")
    parser.add_argument("bins", help="model bins in the format of sqnr.py")
    parser.add_argument("--cases", default=sqnr.CASES)
    args = parser.parse_args()

    try:
        model_bexp, model_bins = sqnr.read_bins(args.bins)
        words = sqnr.read_hex(f"{args.cases}/multitone_4096_iq.hex", sqnr.POINTS, 32)
        half = sqnr.read_hex(f"{args.cases}/multitone_4096_win.hex", sqnr.POINTS // 2, 16)
        x_ref = sqnr.reference(args.cases)
    except sqnr.InputError as err:
        print(f"bfp_check: error: {err}", file=sys.stderr)
        return 2

    w_int = np.concatenate([half, half[::-1]])
    p_re = sqnr.signed(words >> 16, 16) * w_int
    p_im = sqnr.signed(words & 0xFFFF, 16) * w_int
    signal = np.sum(np.abs(x_ref) ** 2)
    failed = False

    for name, options in (
        ("specified", {}),
        ("exact twiddles", {"exact_twiddles": True}),
        ("exact twiddles, no rounding", {"exact_twiddles": True, "rounding": False}),
    ):
        bins, bexp, shifts = transform(p_re, p_im, 12, **options)
        noise = np.sum(np.abs(bins * 2.0**bexp - x_ref) ** 2)
        print(f"bfp_check: {name}: shifts {shifts}, E {bexp}, SQNR {10 * np.log10(signal / noise):.2f} dB")
        if not options:
            same = bexp == model_bexp and np.array_equal(bins, model_bins)
            print(f"bfp_check: model bins {'identical' if same else 'DIFFER'}")
            failed = not same
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
