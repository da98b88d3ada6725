#!/usr/bin/env python3
"""Write the stimulus and expected responses of the cross-correlator testbench.

Each case is a preamble with its cyclic prefix after noise, already derotated,
with the gain tags of an AGC step placed before, inside or after the reference
window. The expected response comes from a model of the cross-correlation as
the detector specification gives it, gain compensation included.
"""

import math
import os
import sys

import numpy as np

IN_W = 12
NUM_ANT = 2
REF_LEN = 64

rng = np.random.default_rng(7)


# waveform

def preamble_bits(count):
    state = 0x1FF
    bits = []
    for _ in range(count):
        bits.append((state >> 8) & 1)
        state = ((state << 1) & 0x1FF) | (((state >> 8) ^ (state >> 3)) & 1)
    return bits


def preamble_useful(n):
    active = 3 * n // 4 + 1
    half = (active - 1) // 2
    bits = preamble_bits((active + 1) // 2)
    spectrum = np.zeros(n, dtype=complex)
    for c in range(0, active, 2):
        spectrum[(c - half) % n] = math.sqrt(2.0) * (1 - 2 * bits[c // 2])
    return np.fft.ifft(spectrum) * n / math.sqrt(active)


def reference_signs(n):
    x = preamble_useful(n)
    ref = np.array([x[i % n] for i in range(REF_LEN)])
    limit = 1e-9 * np.max(np.abs(ref))
    return np.where(ref.real < -limit, -1, 1), np.where(ref.imag < -limit, -1, 1)


# gain table of the FFT specification

def gain_shift(g):
    return math.floor(g * math.log2(10) / 20)


def gain_mantissa(g):
    return int(round(2 ** 15 * 10 ** (-g / 20) * 2 ** gain_shift(g)))


def compensate(x, g, g0):
    shift = 15 + gain_shift(g) - gain_shift(g0)
    y = (x * gain_mantissa(g) + (1 << (shift - 1))) >> shift
    limit = 1 << (IN_W + 3)
    return max(-limit, min(limit - 1, y))


# stimulus

def stream(n, guard, start, total, level, snr_db, steps, echo, loud=(0, 1.0)):
    """Samples of both antennas with tags. steps lists (index, tag) from the first.

    loud scales the whole input before the given index, as a louder stretch of
    a previous frame does."""
    useful = preamble_useful(n)
    symbol = np.concatenate([useful[n - guard:], useful])
    noise_rms = level * 10 ** (-snr_db / 20)
    tags = np.zeros(total, dtype=int)
    for index, tag in steps:
        tags[index:] = tag
    reference_tag = tags[-1]
    out = []
    for a in range(NUM_ANT):
        x = np.zeros(total, dtype=complex)
        x[start:start + len(symbol)] += level * symbol
        x[start + echo[0]:start + echo[0] + len(symbol)] += level * echo[1] * symbol[:total - start - echo[0]]
        x += noise_rms * (rng.standard_normal(total) + 1j * rng.standard_normal(total)) / math.sqrt(2)
        x *= np.exp(2j * math.pi * rng.random())
        x[:loud[0]] *= loud[1]
        # the tags scale the input against the last tag, then the converter clips
        x *= 10 ** ((tags - reference_tag) / 20)
        full = (1 << (IN_W - 1)) - 1
        re = np.clip(np.round(x.real), -full - 1, full).astype(int)
        im = np.clip(np.round(x.imag), -full - 1, full).astype(int)
        out.append([re, im, tags.copy()])
    return out


def rotate_corners(samples, indices):
    """Put full-scale corners turned by 45 degrees at the given indices, as the rotator can."""
    full = (1 << (IN_W - 1)) - 1
    corner = int(round(full * math.sqrt(2)))
    for a in range(NUM_ANT):
        for k, index in enumerate(indices):
            samples[a][0][index] = corner if (k + a) % 2 == 0 else -corner
            samples[a][1][index] = 0


# model

LOG_TABLE = [round(256 * math.log2(1 + i / 32)) for i in range(32)]
NO_LOG = -(1 << 15)
OK_LOG = 1174
FIRST_LOG = 1430


def log2_fixed(value):
    """log2 in 1/256 from the leading one and the five bits below it."""
    msb = max(0, value.bit_length() - 1)
    mant = (value >> (msb - 5)) & 31 if msb >= 5 else (value << (5 - msb)) & 31
    return 256 * msb + LOG_TABLE[mant]


def wrap16(value):
    return ((value + (1 << 15)) & 0xFFFF) - (1 << 15)


def xcorr_model(samples, position, n, guard, window, threshold):
    cand = max(1, window)
    d0 = (guard >> 1) - (cand >> 1)
    span = cand + REF_LEN - 1
    log2len = next(l for l in (6, 7, 8, 9) if (1 << l) >= span)
    length = 1 << log2len
    lead = length - span
    first = position + d0 - lead
    sr, si = reference_signs(n)
    corr_w = IN_W + 11
    trunc = max(0, corr_w - 18)
    energy_shift = 2 * trunc + 1
    term_shift = max(0, energy_shift - 6)
    combined = [0] * cand
    energy = [0] * cand
    signs = [0] * cand
    for a in range(NUM_ANT):
        re, im, tags = samples[a]
        g0 = int(tags[first + lead])
        xr = [compensate(int(re[first + i]), int(tags[first + i]), g0) for i in range(length)]
        xi = [compensate(int(im[first + i]), int(tags[first + i]), g0) for i in range(length)]
        terms = [(r * r + i * i) >> term_shift for r, i in zip(xr, xi)]
        # signs of the compensated beats, zero counting as positive
        xr_s = [-1 if r < 0 else 1 for r in xr]
        xi_s = [-1 if i < 0 else 1 for i in xi]
        for j in range(cand):
            yr = yi = sr_sum = si_sum = 0
            for k in range(REF_LEN):
                r, i = xr[lead + j + k], xi[lead + j + k]
                yr += int(sr[k]) * r + int(si[k]) * i
                yi += int(sr[k]) * i - int(si[k]) * r
                r, i = xr_s[lead + j + k], xi_s[lead + j + k]
                sr_sum += int(sr[k]) * r + int(si[k]) * i
                si_sum += int(sr[k]) * i - int(si[k]) * r
            yr >>= trunc
            yi >>= trunc
            combined[j] += yr * yr + yi * yi
            signs[j] += sr_sum * sr_sum + si_sum * si_sum
            energy[j] += sum(terms[lead + j:lead + j + REF_LEN]) >> (energy_shift - term_shift)
    linear = [NO_LOG if c == 0 or e == 0 else log2_fixed(c) - log2_fixed(e)
              for c, e in zip(combined, energy)]
    # the uncorrelated sign power 4 REF_LEN NUM_ANT is placed at log2(4) like the linear ratio
    bias = 256 * (int(math.log2(4 * REF_LEN * NUM_ANT)) - 2)
    ratio = [max(lin, NO_LOG if c == 0 else log2_fixed(c) - bias)
             for lin, c in zip(linear, signs)]
    peak = max(ratio)
    if threshold == 0:
        level = NO_LOG
    else:
        tmsb = threshold.bit_length() - 1
        normalized = (threshold << (7 - tmsb)) & 0xFF
        level = wrap16(peak + 256 * tmsb + LOG_TABLE[(normalized >> 2) & 31] - 2048)
    # the first path lies at most one guard before the peak
    start = max(0, ratio.index(peak) - guard)
    # a path more than G/2 ahead of the peak must also reach twice the acceptance margin
    j_peak = ratio.index(peak)
    found = [j for j in range(start, cand)
             if j == j_peak or (ratio[j] >= level and
                                ratio[j] >= (OK_LOG if j >= j_peak - guard // 2 else FIRST_LOG))]
    j = found[0] if found else 0
    ok = int(bool(found) and peak >= OK_LOG)
    return ok, d0 + j, (position + d0 + j) % (1 << 32)


def main():
    outdir = sys.argv[1] if len(sys.argv) > 1 else "."
    os.makedirs(outdir, exist_ok=True)
    total = 4000
    start = 1000
    # name, log2n, guard code, window, threshold, coarse offset from the useful start,
    # steps, corners, level, snr, position must be exact, louder stretch before the preamble
    cases = [
        ("step_in_prefix", 9, 2, 96, 128, -30, [(0, 43), (start + 18, 30)], [], 300, 25, True),
        ("step_down_1024", 10, 2, 96, 128, -36, [(0, 50), (start + 10, 30)], [], 250, 25, True),
        ("step_up", 9, 1, 96, 128, -20, [(0, 20), (start + 40, 26)], [], 400, 20, True),
        ("constant_tag", 8, 2, 32, 64, -4, [(0, 37)], [], 300, 15, True),
        ("saturating", 8, 0, 96, 128, -28, [(0, 60), (start + 20, 20)], [], 120, 25, False),
        ("rotated_corners", 9, 2, 96, 128, -10, [(0, 30)], [start + 40, start + 70, start + 75],
         300, 25, True),
        ("noise_only", 9, 2, 96, 128, -10, [(0, 45), (start + 200, 30)], [], 0, 0, False),
        ("guard_quarter_1024", 10, 0, 96, 128, -100, [(0, 33)], [], 300, 25, True),
        ("reach_late_512", 9, 2, 193, 128, -16 + 96, [(0, 33)], [], 300, 20, True),
        ("reach_early_512", 9, 0, 193, 128, -64 - 96, [(0, 33)], [], 300, 20, True),
        ("reach_early_1024", 10, 0, 255, 128, -128 - 127, [(0, 33)], [], 300, 20, True),
        ("reach_late_1024", 10, 0, 255, 128, -128 + 127, [(0, 33)], [], 300, 20, True),
        ("reach_late_256", 8, 2, 121, 128, -8 + 60, [(0, 33)], [], 300, 20, True),
        ("louder_before", 8, 2, 121, 128, -6, [(0, 40)], [], 100, 0, True, (1000, 10.0)),
        ("reach_early_256", 8, 0, 121, 128, -32 - 60, [(0, 33)], [], 300, 20, True),
        ("louder_before_1024", 10, 2, 255, 128, -30, [(0, 40)], [], 100, 0, True, (1020, 10.0)),
    ]
    lines = []
    for name, log2n, guard_code, window, threshold, coarse, steps, corners, level, snr, exact, *loud in cases:
        n = 1 << log2n
        guard = n >> (2 + guard_code)
        if level == 0:
            samples = stream(n, guard, start, total, 1, -40, steps, (1, 0.0))
        else:
            samples = stream(n, guard, start, total, level, snr, steps, (2, 0.4), *loud)
        rotate_corners(samples, corners)
        useful = start + guard
        position = useful + coarse
        ok, offset, refined = xcorr_model(samples, position, n, guard, window, threshold)
        with open(os.path.join(outdir, f"{name}_in.txt"), "w", encoding="ascii") as handle:
            handle.write(f"{total}\n")
            for i in range(total):
                row = []
                for a in range(NUM_ANT):
                    row += [int(samples[a][0][i]), int(samples[a][1][i]), int(samples[a][2][i])]
                handle.write(" ".join(str(v) for v in row) + "\n")
        lines.append(f"{name} {log2n} {guard_code} {window} {threshold} {position} {useful} "
                     f"{int(exact)} {ok} {offset} {refined}")
    with open(os.path.join(outdir, "cases.txt"), "w", encoding="ascii") as handle:
        handle.write(f"{len(lines)}\n" + "\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
