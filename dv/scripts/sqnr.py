#!/usr/bin/env python3
# Multitone SQNR of a set of FFT bins

import argparse
import os
import sys

import numpy as np

SIZES = (4096, 8192)
POINTS = 4096
TARGET_DB = 78.0
BIN_MIN = -(1 << 17)
BIN_MAX = (1 << 17) - 1
CASES = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")


class InputError(Exception):
    pass


def data_lines(path):
    try:
        with open(path) as f:
            lines = f.read().splitlines()
    except OSError as err:
        raise InputError(f"cannot read {path}: {err.strerror}")
    for number, line in enumerate(lines, 1):
        text = line.strip()
        if text and not text.startswith("#") and not text.startswith("//"):
            yield number, text


def read_hex(path, count, bits):
    values = []
    for number, text in data_lines(path):
        try:
            value = int(text, 16)
        except ValueError:
            raise InputError(f"{path}:{number}: not a hex word: {text!r}")
        if value >> bits:
            raise InputError(f"{path}:{number}: wider than {bits} bits")
        values.append(value)
    if len(values) != count:
        raise InputError(f"{path}: {len(values)} words, expected {count}")
    return np.array(values, dtype=np.int64)


def signed(values, bits):
    return np.where(values >= 1 << (bits - 1), values - (1 << bits), values)


def read_bins(path, points=POINTS):
    lines = list(data_lines(path))
    if not lines:
        raise InputError(f"{path}: empty")
    number, text = lines[0]
    fields = text.split()
    if len(fields) != 2 or fields[0] != "bexp":
        raise InputError(f"{path}:{number}: expected 'bexp <E>', got {text!r}")
    try:
        bexp = int(fields[1])
    except ValueError:
        raise InputError(f"{path}:{number}: bad exponent {fields[1]!r}")
    if len(lines) - 1 != points:
        raise InputError(f"{path}: {len(lines) - 1} bins, expected {points}")

    bins = np.zeros(points, dtype=np.complex128)
    for k, (number, text) in enumerate(lines[1:]):
        fields = text.split()
        try:
            re_part, im_part = (int(v) for v in fields)
        except ValueError:
            raise InputError(f"{path}:{number}: expected '<re> <im>', got {text!r}")
        if not (BIN_MIN <= re_part <= BIN_MAX and BIN_MIN <= im_part <= BIN_MAX):
            raise InputError(f"{path}:{number}: bin outside 18 bits")
        bins[k] = complex(re_part, im_part)
    return bexp, bins


def reference(cases, points=POINTS):
    words = read_hex(os.path.join(cases, f"multitone_{points}_iq.hex"), points, 32)
    half = read_hex(os.path.join(cases, f"multitone_{points}_win.hex"), points // 2, 16)
    i_part = signed(words >> 16, 16)
    q_part = signed(words & 0xFFFF, 16)
    w_int = np.concatenate([half, half[::-1]])
    x = (i_part + 1j * q_part) * (w_int / 65536.0)
    return np.fft.fft(x.astype(np.complex128))


def main():
    parser = argparse.ArgumentParser(
        description="Print the multitone SQNR of FFT bins. The bins file has a line "
        "'bexp <E>' and then N lines '<re> <im>' in decimal, bin 0 first. Lines "
        "starting with # or // are ignored. The target applies at 4096 points, and "
        "the 8192-point figure is reported without one."
    )
    parser.add_argument("bins", help="file of bins and block exponent")
    parser.add_argument("--cases", default=CASES, help="folder of the multitone stimulus")
    parser.add_argument("--points", type=int, choices=SIZES, default=POINTS, help="frame size N")
    args = parser.parse_args()
    points = args.points

    try:
        print(f"sqnr: reading the {points}-point stimulus from {os.path.normpath(args.cases)}")
        x_ref = reference(args.cases, points)
        print(f"sqnr: reading bins from {args.bins}")
        bexp, bins = read_bins(args.bins, points)
    except InputError as err:
        print(f"sqnr: error: {err}", file=sys.stderr)
        return 2

    noise = np.sum(np.abs(bins * 2.0**bexp - x_ref) ** 2)
    signal = np.sum(np.abs(x_ref) ** 2)
    sqnr = float("inf") if noise == 0 else 10.0 * np.log10(signal / noise)
    print(f"sqnr: block exponent {bexp}")
    if points != POINTS:
        print(f"RESULT sqnr_{points} {sqnr:.2f} dB (target none, reported)")
        return 0
    print(f"RESULT sqnr_{points} {sqnr:.2f} dB (target >= {TARGET_DB:.0f})")
    return 0 if sqnr >= TARGET_DB else 1


if __name__ == "__main__":
    sys.exit(main())
