#!/usr/bin/env python3
"""Stimulus and expected results for the detector testbench.

Writes the received sample streams, the detections that the detector
specification gives for them, the true preamble positions, and the
cross-correlation requests with their expected responses.
"""

import math
import os
import sys

import numpy as np

IN_W = 12
NUM_ANT = 2
N_MAX_LOG2 = 10
REF_LEN = 64
FULL_SCALE = (1 << (IN_W - 1)) - 1
SAMPLE_LIMIT = 512
CUT_FRACTION = [3, 13, 24, 34, 43, 52, 61, 69, 77, 85, 92, 99, 105, 112, 118, 124,
                129, 135, 140, 145, 150, 154, 158, 163, 166, 170, 174, 177, 181, 184, 187, 190,
                193, 195, 198, 200, 203, 205, 207, 209, 211, 213, 215, 217, 218, 220, 221, 223,
                224, 226, 227, 228, 229, 231, 232, 233, 234, 235, 235, 236, 237, 238, 239, 239]
CUT_SLOPE = [round(32 * math.log2(2 ** (max(x, 0.5) / 32) - 1)) for x in range(128)]
VEC_ATAN = [131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
            652, 326, 163, 81, 41, 20, 10, 5]

rng = np.random.default_rng(20261220)


# waveform

def preamble_bits(count):
    state = 0x1FF
    bits = []
    for _ in range(count):
        bits.append((state >> 8) & 1)
        feedback = ((state >> 8) ^ (state >> 3)) & 1
        state = ((state << 1) & 0x1FF) | feedback
    return bits


def preamble_spectrum(n):
    k_active = 3 * n // 4 + 1
    half = (k_active - 1) // 2
    bits = preamble_bits((k_active + 1) // 2)
    spectrum = np.zeros(n, dtype=complex)
    for c in range(0, k_active, 2):
        spectrum[(c - half) % n] = np.sqrt(2.0) * (1 - 2 * bits[c // 2])
    return spectrum


def data_spectrum(n):
    k_active = 3 * n // 4 + 1
    half = (k_active - 1) // 2
    spectrum = np.zeros(n, dtype=complex)
    for c in range(k_active):
        spectrum[(c - half) % n] = (rng.choice([-1, 1]) + 1j * rng.choice([-1, 1])) / np.sqrt(2)
    return spectrum


def symbol(spectrum, guard):
    n = len(spectrum)
    x = np.fft.ifft(spectrum) * np.sqrt(n)
    return np.concatenate([x[n - guard:], x])


def frame(n, guard, data_symbols):
    parts = [symbol(preamble_spectrum(n), guard)]
    for _ in range(data_symbols):
        parts.append(symbol(data_spectrum(n), guard))
    return np.concatenate(parts)


def quantize(x):
    re = np.clip(np.round(x.real), -FULL_SCALE - 1, FULL_SCALE).astype(np.int64)
    im = np.clip(np.round(x.imag), -FULL_SCALE - 1, FULL_SCALE).astype(np.int64)
    return re + 1j * im, re, im


def noise(count):
    return (rng.normal(size=count) + 1j * rng.normal(size=count)) / np.sqrt(2)


def received_stream(n, guard, num_frames, snr_db, gain_steps, blank_len, with_frames=True,
                    total=None, first_gap=None):
    """Frames with gaps, two-path channel, CFO, noise and 20 dB gain steps."""
    clean = [np.zeros(0, dtype=complex) for _ in range(NUM_ANT)]
    truth = []
    position = 0
    if with_frames:
        for index in range(num_frames):
            gap = int(rng.integers(2 * n, 4 * n))
            if index == 0 and first_gap is not None:
                gap = first_gap
            # a negative first gap starts the stream inside the frame
            skip = max(0, -gap)
            for a in range(NUM_ANT):
                clean[a] = np.concatenate([clean[a], np.zeros(max(0, gap), dtype=complex)])
            position += gap
            tx = frame(n, guard, 3)
            cfo = rng.uniform(-0.9, 0.9)
            delay = int(rng.integers(1, max(2, guard // 2)))
            t = np.arange(len(tx)) + position
            rotation = np.exp(2j * np.pi * cfo * t / n)
            for a in range(NUM_ANT):
                h0 = np.exp(2j * np.pi * rng.uniform())
                h1 = np.exp(2j * np.pi * rng.uniform()) * 0.5
                delayed = np.concatenate([np.zeros(delay, dtype=complex), tx[:-delay]])
                rx = (h0 * tx + h1 * delayed) / np.sqrt(1.25) * rotation
                clean[a] = np.concatenate([clean[a], rx[skip:]])
            truth.append((position + guard, cfo, guard))
            position += len(tx)
        tail = 2 * n
        for a in range(NUM_ANT):
            clean[a] = np.concatenate([clean[a], np.zeros(tail, dtype=complex)])
        total = len(clean[0])
    else:
        clean = [np.zeros(total, dtype=complex) for _ in range(NUM_ANT)]
    noise_scale = 10 ** (-snr_db / 20) if with_frames else 1.0
    level = np.ones(total)
    blank = np.zeros(total, dtype=np.int64)
    low = 40.0
    high = low * 10.0
    current = low if rng.integers(2) else high
    level[:] = current
    steps = sorted(int(s) for s in rng.integers(n, total - n, size=gain_steps))
    for step in steps:
        current = high if current == low else low
        level[step:] = current
        blank[step:step + blank_len] = 1
    streams = []
    for a in range(NUM_ANT):
        x = (clean[a] + noise_scale * noise(total)) * level
        streams.append(quantize(x))
    return streams, blank, truth


# detector model

def bitlen(value):
    return int(value).bit_length()


def floor_shift(value, shift):
    return int(value) >> shift


def vector_angle(re, im):
    if re < 0:
        x, y, z = -re, -im, 1 << 19
    else:
        x, y, z = re, im, 0
    for i in range(16):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + VEC_ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - VEC_ATAN[i]
    angle = ((z + 8) >> 4) & 0xFFFF
    return angle - 0x10000 if angle & 0x8000 else angle


def peak_power(re, im):
    # |P|^2 from 17-bit mantissas and a common shift, as the run peak compares it
    a, b = abs(re), abs(im)
    shift = max(0, bitlen(a | b) - 17)
    return ((a >> shift) ** 2 + (b >> shift) ** 2) << (2 * shift)


def level_shifts(streams, base, antennas):
    """Shift of every sample from the level table as it stands at the sample's own tap set."""
    total = len(streams[0][1])
    power = np.zeros(total, dtype=np.int64)
    for a in range(antennas):
        power += streams[a][1] * streams[a][1] + streams[a][2] * streams[a][2]
    reference = 2 * (SAMPLE_LIMIT.bit_length() - 1) + 5 + (antennas - 1)
    table = [0] * 64
    energy = 0
    last = 0
    shifts = np.zeros(total, dtype=np.int64)
    for i in range(total):
        index = (base + i) % (1 << 32)
        shifts[i] = table[((index >> 5) - 1) % 64]
        energy = int(power[i]) if index % 32 == 0 else energy + int(power[i])
        if index % 32 == 31:
            excess = reference - bitlen(energy)
            if not 2 * last <= excess <= 2 * last + 2:
                last = min(7, max(-8, excess >> 1))
            table[(index >> 5) % 64] = last
    return shifts


def normalized(parts, shifts):
    out = np.where(shifts >= 0, parts << np.maximum(shifts, 0), parts >> np.maximum(-shifts, 0))
    return np.clip(out, -SAMPLE_LIMIT, SAMPLE_LIMIT - 1)


def cut_distance(n, threshold, run_best, best_offset, span):
    """Distance of a cut run's end from the window ending on the last useful sample."""
    excess = ((2048 - log2_fixed(threshold)) >> 3) - run_best
    index = excess - 4
    # rho also from the fall of the trailing edge when the best sample is early in the run
    if best_offset < n // 16:
        slope = (CUT_SLOPE[min(127, max(0, excess))] + 32 * (n.bit_length() - 2) -
                 (log2_fixed(span + 1) >> 3))
        index = max(index, slope)
    return (CUT_FRACTION[min(127, max(0, index)) >> 1] * n) >> 9


def detector_model(streams, blank, log2n, guard_code, threshold, plateau_min, base,
                   antennas=NUM_ANT):
    n = 1 << log2n
    half = n // 2
    total = len(blank)
    # the testbench sets the AGC target so that samples are limited to +-512
    shifts = level_shifts(streams, base, antennas)
    re = [normalized(st[1], shifts) for st in streams]
    im = [normalized(st[2], shifts) for st in streams]

    def delayed(arr, lag):
        out = np.zeros(total, dtype=np.int64)
        out[lag:] = arr[:total - lag]
        return out

    c_re = np.zeros(total, dtype=np.int64)
    c_im = np.zeros(total, dtype=np.int64)
    e_cur = np.zeros(total, dtype=np.int64)
    e_half = np.zeros(total, dtype=np.int64)
    for a in range(antennas):
        hr, hi = delayed(re[a], half), delayed(im[a], half)
        c_re += re[a] * hr + im[a] * hi
        c_im += im[a] * hr - re[a] * hi
        e_cur += re[a] * re[a] + im[a] * im[a]
        e_half += hr * hr + hi * hi

    def window_sum(arr):
        csum = np.cumsum(arr)
        out = csum.copy()
        out[half:] = csum[half:] - csum[:total - half]
        return out

    p_re, p_im = window_sum(c_re), window_sum(c_im)
    r1, r2 = window_sum(e_cur), window_sum(e_half)
    thr_sq = threshold * threshold
    mark = blank.copy()
    mark[1:] |= blank[:-1]
    run_max = (1 << (N_MAX_LOG2 + 2)) - 1
    plateau = max(1, plateau_min)
    detections = []
    in_run = cut = False
    # every valid metric so far above the threshold, blanked or not
    all_above = True
    run_start = run_len = 0
    run_re = run_im = peak = 0
    run_best = 255
    best_at = last_at = 0
    for i in range(total):
        above = False
        level = 255
        if i >= n - 1:
            either = int(r1[i]) | int(r2[i])
            shift = max(0, bitlen(either) - 17)
            pr, pi = floor_shift(p_re[i], shift), floor_shift(p_im[i], shift)
            e1, e2 = int(r1[i]) >> shift, int(r2[i]) >> shift
            power = pr * pr + pi * pi
            above = e1 != 0 and e2 != 0 and (power << 16) >= thr_sq * e1 * e2
            if e1 != 0 and e2 != 0 and power != 0:
                q = log2_fixed(e1) + log2_fixed(e2) - log2_fixed(power)
                level = 0 if q < 0 else min(255, q >> 4)
            all_above = all_above and above
        if above and not (mark[i] and not in_run):
            if not in_run:
                in_run, run_start, run_len = True, base + i, 1
                cut = all_above
                run_re, run_im = int(p_re[i]), int(p_im[i])
                peak = peak_power(run_re, run_im)
                run_best, best_at = level, i
            else:
                run_len = min(run_len + 1, run_max)
                if level < run_best:
                    run_best, best_at = level, i
                power = peak_power(int(p_re[i]), int(p_im[i]))
                if power > peak:
                    peak, run_re, run_im = power, int(p_re[i]), int(p_im[i])
            last_at = i
        else:
            if in_run and run_len >= plateau:
                # a cut run is placed back from its end by the distance that its own metric gives
                distance = cut_distance(n, threshold, run_best, best_at + base - run_start,
                                        last_at - best_at)
                cut_len = 2 * (distance + (n >> 6)) + (n >> (2 + guard_code))
                used = cut_len if cut else min(run_len, n + n // 4)
                centre = run_start + (run_len - used) + ((used - 1) >> 1)
                position = (centre - (n - 1) + (n >> 6)) % (1 << 32)
                magnitude = (run_re if run_re >= 0 else ~run_re) | (run_im if run_im >= 0 else ~run_im)
                shift = max(0, bitlen(magnitude) - 17)
                angle = vector_angle(run_re >> shift, run_im >> shift)
                detections.append((position, angle))
            in_run = False
    return detections


# cross-correlation model

def reference_signs(log2n):
    n = 1 << log2n
    x = np.fft.ifft(preamble_spectrum(n)) * n
    ref = np.array([x[i % n] for i in range(REF_LEN)])
    limit = 1e-9 * np.max(np.abs(ref))
    sr = np.where(ref.real < -limit, -1, 1)
    si = np.where(ref.imag < -limit, -1, 1)
    return sr, si


LOG_TABLE = [round(256 * math.log2(1 + i / 32)) for i in range(32)]
NO_LOG = -(1 << 15)
OK_LOG = 1174
FIRST_LOG = 1430


def log2_fixed(value):
    """log2 in 1/256 from the leading one and the five bits below it."""
    msb = max(0, value.bit_length() - 1)
    mant = (value >> (msb - 5)) & 31 if msb >= 5 else (value << (5 - msb)) & 31
    return 256 * msb + LOG_TABLE[mant]


def xcorr_model(streams, index_base, position, log2n, guard_code, window, threshold,
                antennas=NUM_ANT, in_w=IN_W):
    n = 1 << log2n
    cand = max(1, window)
    guard = n >> (2 + guard_code)
    d0 = (guard >> 1) - (cand >> 1)
    span = cand + REF_LEN - 1
    log2len = 6 if span <= 64 else 7 if span <= 128 else 8 if span <= 256 else 9
    length = 1 << log2len
    lead = length - span
    start = position + d0 - lead - index_base
    sr, si = reference_signs(log2n)
    corr_w = in_w + 11
    trunc = max(0, corr_w - 18)
    energy_shift = 2 * trunc + 1
    term_shift = max(0, energy_shift - 6)
    combined = [0] * cand
    energy = [0] * cand
    signs = [0] * cand
    for a in range(antennas):
        xr = streams[a][1][start:start + length]
        xi = streams[a][2][start:start + length]
        terms = [(int(r) * int(r) + int(i) * int(i)) >> term_shift for r, i in zip(xr, xi)]
        # signs of the beats, zero counting as positive
        xr_s = np.where(xr < 0, -1, 1)
        xi_s = np.where(xi < 0, -1, 1)
        for j in range(cand):
            window_re = xr[lead + j:lead + j + REF_LEN]
            window_im = xi[lead + j:lead + j + REF_LEN]
            yr = int(np.sum(sr * window_re + si * window_im))
            yi = int(np.sum(sr * window_im - si * window_re))
            tr, ti = yr >> trunc, yi >> trunc
            combined[j] += tr * tr + ti * ti
            window_re = xr_s[lead + j:lead + j + REF_LEN]
            window_im = xi_s[lead + j:lead + j + REF_LEN]
            yr = int(np.sum(sr * window_re + si * window_im))
            yi = int(np.sum(sr * window_im - si * window_re))
            signs[j] += yr * yr + yi * yi
            energy[j] += sum(terms[lead + j:lead + j + REF_LEN]) >> (energy_shift - term_shift)
    linear = [NO_LOG if c == 0 or e == 0 else log2_fixed(c) - log2_fixed(e)
              for c, e in zip(combined, energy)]
    # the uncorrelated sign power 4 REF_LEN antennas is placed at log2(4) like the linear ratio
    bias = 256 * (int(math.log2(4 * REF_LEN * antennas)) - 2)
    ratio = [max(lin, NO_LOG if c == 0 else log2_fixed(c) - bias)
             for lin, c in zip(linear, signs)]
    peak = max(ratio)
    tmsb = threshold.bit_length() - 1
    normalized = (threshold << (7 - tmsb)) & 0xFF
    level = peak + 256 * tmsb + LOG_TABLE[(normalized >> 2) & 31] - 2048
    # the first path lies at most one guard before the peak
    start = max(0, ratio.index(peak) - guard)
    # a path more than G/2 ahead of the peak must also reach twice the acceptance margin
    j_peak = ratio.index(peak)
    first = next((j for j in range(start, cand)
                  if j == j_peak or (ratio[j] >= level and
                                     ratio[j] >= (OK_LOG if j >= j_peak - guard // 2 else FIRST_LOG))),
                 None)
    ok = first is not None and peak >= OK_LOG
    offset = d0 + (first if first is not None else 0)
    return int(ok), offset, (position + offset) % (1 << 32)


# files

def write_stream(path, streams, blank):
    with open(path, "w", encoding="ascii") as handle:
        handle.write(f"{len(blank)}\n")
        for i in range(len(blank)):
            values = []
            for a in range(NUM_ANT):
                values += [int(streams[a][1][i]), int(streams[a][2][i])]
            handle.write(" ".join(str(v) for v in values) + f" {int(blank[i])}\n")


def write_rows(path, rows):
    with open(path, "w", encoding="ascii") as handle:
        handle.write(f"{len(rows)}\n")
        for row in rows:
            handle.write(" ".join(str(int(v)) for v in row) + "\n")


def truth_rows(truth, base):
    rows = []
    for start, cfo, guard in truth:
        angle = int(round(cfo * 32768)) & 0xFFFF
        angle = angle - 0x10000 if angle & 0x8000 else angle
        rows.append(((base + start) % (1 << 32), angle, guard))
    return rows


def main():
    outdir = sys.argv[1] if len(sys.argv) > 1 else "."
    os.makedirs(outdir, exist_ok=True)
    cases = []
    threshold = 51
    threshold_one = 77

    # detection at every size, 0 dB per antenna, two paths, gain steps
    sizes = [(8, 24), (9, 12), (10, 8)]
    for log2n, frames in sizes:
        n = 1 << log2n
        guard = n // 16
        streams, blank, truth = received_stream(n, guard, frames, 0.0, frames // 2, 32)
        name = f"ac{log2n}"
        base = 0xFFFFF000 if log2n == 8 else 1000
        plateau_min = n // 16
        detections = detector_model(streams, blank, log2n, 2, threshold, plateau_min, base)
        write_stream(os.path.join(outdir, f"{name}_in.txt"), streams, blank)
        write_rows(os.path.join(outdir, f"{name}_exp.txt"), detections)
        write_rows(os.path.join(outdir, f"{name}_exp1.txt"),
                   detector_model(streams, blank, log2n, 2, threshold_one, plateau_min, base, 1))
        write_rows(os.path.join(outdir, f"{name}_truth.txt"), truth_rows(truth, base))
        cases.append(f"ac {name} {log2n} 2 {threshold} {plateau_min} {base} 0 {threshold_one} 0")

    # detections held in the fifo while the sequencer is busy
    streams, blank, truth = received_stream(256, 16, 6, 10.0, 0, 32)
    detections = detector_model(streams, blank, 8, 2, threshold, 16, 0)
    write_stream(os.path.join(outdir, "fifo_in.txt"), streams, blank)
    write_rows(os.path.join(outdir, "fifo_exp.txt"), detections)
    write_rows(os.path.join(outdir, "fifo_exp1.txt"),
               detector_model(streams, blank, 8, 2, threshold_one, 16, 0, 1))
    write_rows(os.path.join(outdir, "fifo_truth.txt"), truth_rows(truth, 0))
    cases.append(f"ac fifo 8 2 {threshold} 16 0 1 {threshold_one} 0")

    # noise with gain steps, no detection allowed
    total = 200000
    for log2n in (8, 10):
        streams, blank, _ = received_stream(1 << log2n, 0, 0, 0.0, 40, 32, with_frames=False,
                                            total=total // 2)
        name = f"noise{log2n}"
        detections = detector_model(streams, blank, log2n, 2, threshold, (1 << log2n) // 16, 0)
        write_stream(os.path.join(outdir, f"{name}_in.txt"), streams, blank)
        write_rows(os.path.join(outdir, f"{name}_exp.txt"), detections)
        write_rows(os.path.join(outdir, f"{name}_exp1.txt"),
                   detector_model(streams, blank, log2n, 2, threshold_one, (1 << log2n) // 16,
                                  0, 1))
        write_rows(os.path.join(outdir, f"{name}_truth.txt"), [])
        cases.append(f"ac {name} {log2n} 2 {threshold} {(1 << log2n) // 16} 0 0 {threshold_one} 0")

    # cross-correlation around a coarse position
    xc_rows = []
    for log2n, guard_code, window, snr in [(8, 2, 32, 0.0), (8, 0, 64, 10.0), (9, 1, 48, 0.0),
                                            (10, 0, 64, 0.0), (10, 2, 100, 3.0), (8, 2, 255, 20.0),
                                            (8, 2, 32, -40.0)]:
        n = 1 << log2n
        guard = n >> (2 + guard_code)
        streams, blank, truth = received_stream(n, guard, 1, snr, 0, 0)
        start = truth[0][0]
        derotated = []
        t = np.arange(len(blank))
        for a in range(NUM_ANT):
            x = (streams[a][0]) * np.exp(-2j * np.pi * truth[0][1] * t / n)
            derotated.append(quantize(x))
        name = f"xc{len(xc_rows)}"
        write_stream(os.path.join(outdir, f"{name}_in.txt"), derotated, blank)
        coarse = start - guard // 2 + (n >> 6) + int(rng.integers(-4, 5))
        ok, offset, refined = xcorr_model(derotated, 0, coarse, log2n, guard_code, window, 128)
        ok1, offset1, refined1 = xcorr_model(derotated, 0, coarse, log2n, guard_code, window, 128,
                                             1)
        ok16, offset16, refined16 = xcorr_model(derotated, 0, coarse, log2n, guard_code, window,
                                                128, NUM_ANT, 16)
        xc_rows.append(name)
        cases.append(f"xc {name} {log2n} {guard_code} {window} 128 {coarse} {start} "
                     f"{ok} {offset} {refined} {ok1} {offset1} {refined1} "
                     f"{ok16} {offset16} {refined16}")

    # Preambles whose runs start at the first valid metric after the restart and are placed
    # by their end: from sample 126 at guard 1/8 and 35 dB, the same with sample N - 1 blanked
    # (the run starts two samples later) and with samples N - 1 to N + 14 blanked, from
    # sample 120 at 0 dB and guard 1/16, from sample 193 at 35 dB and guard 1/4, and from
    # sample -410 at 35 dB and guard 1/8, whose run starts on the trailing edge (u = -282).
    allowed = 127
    streams, blank, truth = received_stream(1024, 128, 2, 35.0, 0, 0, first_gap=126)
    one_blank = blank.copy()
    one_blank[1023] = True
    long_blank = blank.copy()
    long_blank[1023:1023 + 16] = 1
    cut_cases = [("cut10", 1, streams, blank, truth), ("cutblank10", 1, streams, one_blank, truth),
                 ("cutb10", 1, streams, long_blank, truth)]
    cut_cases.append(("cutlo10", 2) + received_stream(1024, 64, 2, 0.0, 0, 0, first_gap=120))
    cut_cases.append(("cutg4_10", 0) + received_stream(1024, 256, 2, 35.0, 0, 0, first_gap=193))
    cut_cases.append(("cuttrail10", 1) + received_stream(1024, 128, 2, 35.0, 0, 0, first_gap=-410))

    # Preambles whose useful part began before the restart: the stream starts 100 samples
    # into it at guard 1/8 and 35 dB, and 40 samples into it at guard 1/16 and 0 dB.
    for name, guard_code, snr, skip in [("cutu100_10", 1, 35.0, 228), ("cutlou40_10", 2, 0.0, 104)]:
        streams, blank, truth = received_stream(1024, 1024 >> (2 + guard_code), 2, snr, 0, 0,
                                                first_gap=0)
        streams = [tuple(part[skip:] for part in stream) for stream in streams]
        truth = [(start - skip, cfo, guard) for start, cfo, guard in truth]
        cut_cases.append((name, guard_code, streams, blank[skip:], truth))
    # indices start at 1000, so the first useful sample of the first frame stays positive
    for name, guard_code, streams, blank, truth in cut_cases:
        base = 1000 if name.startswith(("cutu", "cutlou")) else 0
        write_stream(os.path.join(outdir, f"{name}_in.txt"), streams, blank)
        write_rows(os.path.join(outdir, f"{name}_exp.txt"),
                   detector_model(streams, blank, 10, guard_code, threshold, 128, base))
        write_rows(os.path.join(outdir, f"{name}_exp1.txt"),
                   detector_model(streams, blank, 10, guard_code, threshold_one, 128, base, 1))
        write_rows(os.path.join(outdir, f"{name}_truth.txt"), truth_rows(truth, base))
        cases.append(f"ac {name} 10 {guard_code} {threshold} 128 {base} 0 {threshold_one} "
                     f"{allowed}")

    with open(os.path.join(outdir, "cases.txt"), "w", encoding="ascii") as handle:
        handle.write(f"{len(cases)}\n")
        handle.write("\n".join(cases) + "\n")


if __name__ == "__main__":
    main()
