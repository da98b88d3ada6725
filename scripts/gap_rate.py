#!/usr/bin/env python3
"""Rate of the FFT's gap check on clean, faded and weak blocks, and on runs of
missing samples.

The blocks are 3N/4 + 1 random 64QAM carriers, taken through a 12-bit
converter and the gain compensation at one tag, and judged by the rule of the
FFT document, section Gap check.

    scripts/gap_rate.py clean 256 400000
    scripts/gap_rate.py fade 1024 20000
    scripts/gap_rate.py weak -30 1024 100000
    scripts/gap_rate.py runs 256 400
"""

import argparse

import numpy as np

FULL = 2048
TARGET_DBFS = -16.0
SAMPLE_RATE = 10e6


def gap_flags(y):
    """Gap flag of each block (one row of compensated samples)."""
    p = (y.real.astype(np.int64) ** 2 + y.imag.astype(np.int64) ** 2) >> 7
    blocks, n = p.shape
    c = np.zeros((blocks, n + 1), dtype=np.int64)
    c[:, 1:] = np.cumsum(p, axis=1)
    t = np.arange(71, n)

    def total(first, last):
        return c[:, last + 1] - c[:, first]

    before = total(t - 71, t - 8)
    after = total(t - 63, t)
    hit = ((total(t - 7, t) < (before >> 9)) | (total(t - 3, t) < (before >> 14))
           | (total(t - 71, t - 64) < (after >> 9)) | (total(t - 71, t - 68) < (after >> 14)))
    return hit.any(axis=1)


def ofdm(rng, blocks, n):
    active = 3 * n // 4 + 1
    bins = (np.arange(active) - (active - 1) // 2) % n
    levels = np.arange(-7, 8, 2)
    spectrum = np.zeros((blocks, n), complex)
    spectrum[:, bins] = rng.choice(levels, (blocks, active)) + 1j * rng.choice(levels, (blocks, active))
    x = np.fft.ifft(spectrum, axis=1)
    return x / np.sqrt(np.mean(np.abs(x) ** 2))


def noise(rng, shape, snr_db):
    scale = 10 ** (-snr_db / 20) / np.sqrt(2)
    return scale * (rng.standard_normal(shape) + 1j * rng.standard_normal(shape))


def convert(x, level_dbfs, mantissa):
    """Converter at a mean power of level_dbfs, then the compensation at one tag."""
    rms = FULL * 10 ** (level_dbfs / 20) / np.sqrt(2)
    parts = [np.clip(np.round(part * rms), -FULL, FULL - 1) for part in (x.real, x.imag)]
    return np.round(parts[0] * mantissa / 4096) + 1j * np.round(parts[1] * mantissa / 4096)


def rayleigh(rng, samples, doppler, paths=16):
    """Flat Rayleigh gain by a sum of sinusoids."""
    t = np.arange(samples) / SAMPLE_RATE
    gain = np.zeros(samples, complex)
    for _ in range(paths):
        angle = rng.uniform(0, 2 * np.pi)
        phase = rng.uniform(0, 2 * np.pi)
        gain += np.exp(1j * (2 * np.pi * doppler * np.cos(angle) * t + phase))
    return gain / np.sqrt(paths)


def flagged(args, rng, blocks):
    x = ofdm(rng, blocks, args.n)
    if args.case == "clean":
        return gap_flags(convert(x + noise(rng, x.shape, args.snr), TARGET_DBFS, 24576))
    if args.case == "fade":
        # consecutive windows at guard 1/16, so the fade runs on across blocks
        period = args.n + args.n // 16
        gain = rayleigh(rng, blocks * period, args.doppler).reshape(blocks, period)[:, :args.n]
        return gap_flags(convert(gain * x + noise(rng, x.shape, args.snr), TARGET_DBFS, 24576))
    if args.case == "weak":
        # the top gain code 63, whose mantissa is 23,760
        return gap_flags(convert(x + noise(rng, x.shape, args.snr), args.level, 23760))
    raise ValueError(args.case)


def runs(args, rng):
    for length in (2, 3, 4, 6, 8, 11):
        x = ofdm(rng, args.blocks, args.n) + noise(rng, (args.blocks, args.n), args.snr)
        starts = rng.integers(0, args.n - length, args.blocks)
        for row, start in enumerate(starts):
            x[row, start:start + length] = 0
        share = gap_flags(convert(x, TARGET_DBFS, 24576)).mean()
        print(f"N={args.n} zeros over {length}: {share:.3f} of blocks flagged")
    for length, down in ((4, 35), (6, 30), (8, 20), (8, 16), (10, 30)):
        x = ofdm(rng, args.blocks, args.n) + noise(rng, (args.blocks, args.n), args.snr)
        starts = rng.integers(0, args.n - length, args.blocks)
        for row, start in enumerate(starts):
            x[row, start:start + length] = noise(rng, length, down)
        share = gap_flags(convert(x, TARGET_DBFS, 24576)).mean()
        print(f"N={args.n} noise {down} dB down over {length}: {share:.3f} of blocks flagged")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("case", choices=["clean", "fade", "weak", "runs"])
    parser.add_argument("args", nargs="+", type=float, help="[level dBFS for weak] N blocks")
    parser.add_argument("--snr", type=float, default=None)
    parser.add_argument("--doppler", type=float, default=1600.0)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    values = list(args.args)
    if args.case == "weak":
        args.level = values.pop(0)
    args.n, args.blocks = int(values[0]), int(values[1])
    if args.snr is None:
        args.snr = 20.0 if args.case == "fade" else 30.0
    rng = np.random.default_rng(args.seed)

    if args.case == "runs":
        runs(args, rng)
        return
    count = 0
    for first in range(0, args.blocks, 2000):
        count += int(flagged(args, rng, min(2000, args.blocks - first)).sum())
    print(f"{args.case} N={args.n} at {args.snr:g} dB: {count} of {args.blocks} blocks flagged")


if __name__ == "__main__":
    main()
