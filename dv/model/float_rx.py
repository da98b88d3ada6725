#!/usr/bin/env python3
"""Floating-point receiver of the Lagoon-COFDM algorithm, for MER references.

Usage: float_rx.py SAMPLES RECORD [--iterations I] [--time-interp T] [--channel LOG]

SAMPLES is the ADC log written by the testbench with +sample_log (six
16-bit words per sample pair: I0, Q0, I1, Q1 and the two gains in 1/16 dB),
RECORD the transmitter record written with +record. Each frame is acquired
blind within a window around its recorded start, then demodulated with
pilot estimates, I passes of decision-directed re-estimation and
maximal-ratio combining.
"""
import argparse
import json
import sys

import numpy as np


def active_carriers(n):
    return 3 * n // 4 + 1


def guard_length(n, guard):
    return n >> (2 + guard)


def bins(n):
    k = active_carriers(n)
    return (np.arange(k) - (k - 1) // 2) % n


def lfsr(width, tap, count):
    reg = (1 << width) - 1
    out = np.zeros(count, dtype=int)
    for i in range(count):
        top = (reg >> (width - 1)) & 1
        out[i] = top
        reg = ((reg << 1) | (top ^ ((reg >> tap) & 1))) & ((1 << width) - 1)
    return out


def preamble_values(n):
    k = active_carriers(n)
    p = lfsr(9, 3, k // 2 + 1)
    values = np.zeros(k, dtype=complex)
    values[0::2] = np.sqrt(2.0) * (1.0 - 2.0 * p[: len(values[0::2])])
    return values


def pilot_mask(n, symbol):
    k = active_carriers(n)
    c = np.arange(k)
    mask = (c % 12) == 3 * (symbol % 4)
    mask[0] = mask[-1] = True
    return mask


def map_points(constellation, words):
    m = 2 * (constellation + 1)
    half = m // 2
    scale = [1 / np.sqrt(2), 1 / np.sqrt(10), 1 / np.sqrt(42)][constellation]

    def axis(offset):
        value = np.zeros(len(words), dtype=int)
        for i in range(half):
            value = (value << 1) | ((words >> (offset + i)) & 1)
        sign = np.where((value >> (half - 1)) & 1, -1.0, 1.0)
        if constellation == 0:
            magnitude = np.ones(len(words))
        elif constellation == 1:
            magnitude = np.where(value & 1, 1.0, 3.0)
        else:
            magnitude = np.array([7.0, 5.0, 1.0, 3.0])[value & 3]
        return sign * magnitude

    return (axis(0) + 1j * axis(half)) * scale


def load_samples(path, num_ant, in_w):
    raw = np.fromfile(path, dtype=np.int16).reshape(-1, 6).astype(float)
    full_scale = 2.0 ** (in_w - 1)
    antennas = []
    for ant in range(num_ant):
        value = (raw[:, 2 * ant] + 1j * raw[:, 2 * ant + 1]) / full_scale
        antennas.append(value / 10.0 ** (raw[:, 4 + ant] / 16.0 / 20.0))
    return np.array(antennas)


def acquire(rx, n, g, around):
    """Coarse timing and fractional CFO from the halves, then integer CFO and fine timing."""
    half = n // 2
    first = max(0, around - n)
    last = min(rx.shape[1] - 2 * n, around + 2 * (n + g))
    metric = []
    for d in range(first, last):
        a = rx[:, d : d + half]
        b = rx[:, d + half : d + n]
        corr = np.sum(np.conj(a) * b)
        energy = 0.5 * np.sum(np.abs(a) ** 2 + np.abs(b) ** 2)
        metric.append((abs(corr) / max(energy, 1e-12), corr))
    values = np.array([m[0] for m in metric])
    above = np.nonzero(values > 0.9 * values.max())[0]
    plateau_mid = int((above[0] + above[-1]) // 2)
    coarse = first + plateau_mid + g // 2
    fraction = np.angle(metric[plateau_mid][1]) / np.pi

    index = np.arange(rx.shape[1])
    derotated = rx * np.exp(-2j * np.pi * fraction * index / n)

    # integer offset by differential correlation over the even carriers
    reference = preamble_values(n)
    spectrum = np.fft.fft(derotated[:, coarse : coarse + n], axis=1)
    carrier_bins = bins(n)
    even = np.arange(0, active_carriers(n) - 2, 2)
    best, integer = -1.0, 0
    for offset in range(-16, 17, 2):
        r0 = spectrum[:, (carrier_bins[even] + offset) % n]
        r1 = spectrum[:, (carrier_bins[even + 2] + offset) % n]
        score = abs(np.sum(r0 * np.conj(r1) * reference[even] * reference[even + 2]))
        if score > best:
            best, integer = score, offset
    total = fraction + integer
    derotated = rx * np.exp(-2j * np.pi * total * index / n)

    # fine timing against the preamble's time-domain reference
    spectrum = np.zeros(n, dtype=complex)
    spectrum[carrier_bins] = reference
    time_ref = np.fft.ifft(spectrum)
    # the earliest path within 6 dB of the strongest, antennas added in power
    candidates = np.arange(coarse - g, coarse + g + 1)
    scores = np.array([np.sum(np.abs(derotated[:, d : d + n] @ np.conj(time_ref)) ** 2)
                       for d in candidates])
    fine = int(candidates[np.nonzero(scores >= 0.25 * scores.max())[0][0]])
    return fine, total, derotated


def demodulate(derotated, start, n, g, num_data):
    """Carrier values of the signaling and data symbols, FFT window backed off by G/8."""
    carrier_bins = bins(n)
    backoff = g // 8
    symbols = []
    for s in range(num_data + 1):
        useful = start + (s + 1) * (n + g) - backoff
        spectrum = np.fft.fft(derotated[:, useful : useful + n], axis=1)
        ramp = np.exp(2j * np.pi * carrier_bins * backoff / n)
        symbols.append(spectrum[:, carrier_bins] * ramp)
    return np.array(symbols)


def pilot_values(k):
    return 4.0 / 3.0 * (1.0 - 2.0 * lfsr(11, 1, k))


def pilot_slopes(symbols, n):
    """Phase advance per 12 carriers across each symbol's scattered pilots,
    the edges left out, in radians."""
    count, _, k = symbols.shape
    pilots = pilot_values(k)
    slopes = np.zeros(count)
    for s in range(count):
        q = s % 4
        carriers = 3 * np.arange(4 if q == 0 else q, n // 4 - 4 + q + 1, 4)
        values = symbols[s][:, carriers] / pilots[carriers]
        slopes[s] = np.angle(np.sum(values[:, 1:] * np.conj(values[:, :-1])))
    return slopes


# smallest and largest drift rate taken from the slopes, in radians per
# carrier and symbol period (0.5 and 5 steps of 2^-16 turn, about 7 and
# 70 ppm at guard 1/16)
DRIFT_FLOOR = 0.5 * 2 * np.pi / 65536
DRIFT_LIMIT = 5 * 2 * np.pi / 65536


def drift_rates(slopes, last):
    """Delay drift per carrier and symbol period that the stream of each
    symbol uses, in radians. Candidates are the change of the slope since the
    signaling symbol over spans of 2, 4, .. 128 symbols, and a candidate
    agrees when it is within a quarter of itself from the one of half its
    span. The candidate of the longest span of 4 or more whose report
    precedes the stream (the reports up to s + 3) is taken when its size lies
    from DRIFT_FLOOR up to DRIFT_LIMIT and both it and the one before agree,
    and 0 is taken otherwise. Span 2 has none before it, so the first rate is
    that of span 8."""
    candidates = {}
    for span in (1 << l for l in range(1, 8)):
        if span <= last:
            change = np.angle(np.exp(1j * (slopes[span] - slopes[0])))
            candidates[span] = change / (12.0 * span)

    def agrees(span):
        before = candidates.get(span // 2) if span > 2 else None
        return before is not None and abs(candidates[span] - before) <= abs(candidates[span]) / 4

    rates = np.zeros(len(slopes))
    for s in range(1, len(slopes)):
        spans = [span for span in candidates if 4 <= span <= min(s + 3, last)]
        if spans:
            rate = candidates[spans[-1]]
            if (DRIFT_FLOOR <= abs(rate) < DRIFT_LIMIT and agrees(spans[-1])
                    and agrees(spans[-1] // 2)):
                rates[s] = rate
    return rates


def estimate(symbols, n, time_interp=True):
    """Least squares at the pilots, linear in time over the pilot cycle, linear in frequency."""
    count, num_ant, k = symbols.shape
    pilots = pilot_values(k)
    raw = np.full(symbols.shape, np.nan + 0j)
    for s in range(count):
        mask = pilot_mask(n, s)
        raw[s][:, mask] = symbols[s][:, mask] / pilots[mask]

    # time interpolation per carrier over the symbols that carry it, the
    # first pilot held backward before it and the last two extrapolated after
    # them; without it a data symbol has its own pilots alone. A symbol never
    # uses a pilot later than s + 3, as the pilot estimator's stream does. Each
    # pilot is first turned by the delay drift from its own symbol to the one
    # it serves.
    timed = raw.copy()
    times = np.arange(count)
    rates = drift_rates(pilot_slopes(symbols, n), count - 1)
    frequency = np.arange(k) - (k - 1) // 2
    for c in range(k if time_interp else 0):
        have = np.nonzero(~np.isnan(raw[:, 0, c]))[0]
        if len(have) == 0:
            continue
        for s in range(count):
            if len(have) == 1 or s <= have[0]:
                pair, weight = (have[0], have[0]), 0.0
            else:
                right = int(np.clip(np.searchsorted(have, s), 1, len(have) - 1))
                pair = (have[right - 1], have[right])
                weight = (s - pair[0]) / (pair[1] - pair[0])
            turned = [raw[t, :, c] * np.exp(1j * frequency[c] * rates[s] * (s - t)) for t in pair]
            timed[s, :, c] = turned[0] + (turned[1] - turned[0]) * weight

    # frequency interpolation over the carriers with an estimate
    channel = np.zeros(symbols.shape, dtype=complex)
    for s in range(count):
        have = np.nonzero(~np.isnan(timed[s, 0, :]))[0]
        for a in range(num_ant):
            channel[s, a] = np.interp(np.arange(k), have, timed[s, a, have].real) + 1j * np.interp(
                np.arange(k), have, timed[s, a, have].imag)

    # common phase of each symbol from its own pilots, which also covers the
    # symbols held at the ends of the frame where time interpolation has no
    # later pilot
    for s in range(count):
        mask = pilot_mask(n, s)
        error = np.sum(raw[s][:, mask] * np.conj(channel[s][:, mask]))
        channel[s] *= np.exp(1j * np.angle(error))
    return channel


# error terms of the choice of time interpolation, log2 of the squared error
# of each case relative to the time level, by its distance in symbols
INTERP4 = np.log2(np.array([d * d * (4 - d) ** 2 / 1024 for d in range(1, 4)]))
INTERP8 = np.log2(np.array([d * d * (8 - d) ** 2 / 1024 for d in range(1, 8)]))
EXTRAP3 = np.log2(np.array([d * d * (d + 4) ** 2 / 1024 for d in range(1, 4)]))
HOLD = np.log2(np.array([h * h / 16 for h in range(1, 9)]))


def frequency_levels(derotated, start, n):
    """Deviation of the preamble estimate from a straight line over 12 and
    over 24 carriers against its own level, in log2, with sums of
    magnitudes: whether it is flat over 12, the level over 24 divided by 16
    but at least the one over 12 divided by 8, and the curvature over 24
    without the preamble's noise, the power over 12 taken out and its
    sixteenth of the curvature put back (None where there is none)."""
    spectrum = np.fft.fft(derotated[:, start : start + n], axis=1)[:, bins(n)]
    columns = np.arange(0, n // 4 + 1, 2)
    values = spectrum[:, 3 * columns] / preamble_values(n)[3 * columns]

    def magnitude(v):
        return np.sum(np.abs(v.real) + np.abs(v.imag))

    levels = []
    for w in (1, 2):
        inner = values[:, w:-w]
        deviation = inner - (values[:, : -2 * w] + values[:, 2 * w :]) / 2.0
        levels.append(2.0 * np.log2(max(magnitude(deviation), 1e-30) / magnitude(inner))
                      if magnitude(inner) > 0 else np.inf)
    curve = None
    if np.isfinite(levels[1]) and np.isfinite(levels[0]) and levels[1] > levels[0]:
        curve = min(0.0, np.log2((2.0 ** levels[1] - 2.0 ** levels[0]) * 16.0 / 15.0))
    return levels[0] < -2.0, max(levels[1] - 4.0, levels[0] - 3.0), curve


def time_levels(symbols, n, level=None, curve=None):
    """The time and residual levels after the report of each symbol, as
    pairs: the change of the stronger antenna's pilots over four symbols,
    the common phase and the pilots' noise taken out, against their power
    (the residual level), or the square of that common phase advance where
    it is larger (the time level), in log2, each averaged by halves from
    report to report and carried over from the frame before. The noise
    leaves 3 T - 4 R, T being the residual across four symbols (the noise
    of two pilots) and R the one across 24 carriers (3/2 pilots) less the
    curvature that the preamble measured, which is taken down to T 24 dB
    down at most."""
    count = symbols.shape[0]
    pilots = pilot_values(active_carriers(n))
    levels = []
    for s in range(count):
        if s >= 4:
            q = s % 4
            columns = np.arange(4 if q == 0 else q, n // 4 - 4 + q + 1, 4)
            carriers = 3 * columns
            new = symbols[s][:, carriers] / pilots[carriers]
            old = symbols[s - 4][:, carriers] / pilots[carriers]
            advance = np.angle(np.sum(new * np.conj(old)))
            residual = np.sum(np.abs(new - old * np.exp(1j * advance))[:, 1:-1] ** 2, axis=1)
            curvature = np.sum(np.abs(new[:, 1:-1] - (new[:, :-2] + new[:, 2:]) / 2.0) ** 2, axis=1)
            power = np.sum(np.abs(new)[:, 1:-1] ** 2, axis=1)
            strong = int(np.argmax(power))
            if power[strong] > 0:
                preamble = 0.0 if curve is None else power[strong] * 2.0 ** curve
                change = 3.0 * residual[strong] - 4.0 * max(0.0, curvature[strong] - preamble)
                x_r = np.log2(max(change / 3.0, residual[strong] / 256.0, 1e-30) / power[strong])
                x = max(x_r, np.log2(max(advance * advance, 1e-30)))
                level = (x, x_r) if level is None else (level[0] + (x - level[0]) / 2.0,
                                                        level[1] + (x_r - level[1]) / 2.0)
        levels.append(level)
    return levels


def phase_steps(symbols, n):
    """Each symbol's common phase advance from the symbol before, on the
    previous symbol's own-pilot estimate at this symbol's pilots, less the
    advance per symbol measured over four symbols, in radians."""
    count = symbols.shape[0]
    k = active_carriers(n)
    pilots = pilot_values(k)
    steps = [None] * count
    for s in range(5, count):
        q = s % 4
        carriers = 3 * np.arange(4 if q == 0 else q, n // 4 - 4 + q + 1, 4)
        new = symbols[s][:, carriers] / pilots[carriers]
        previous = symbols[s - 1]
        mask = pilot_mask(n, s - 1)
        have = np.nonzero(mask)[0]
        before = np.array([np.interp(carriers, have, (previous[a, have] / pilots[have]).real)
                           + 1j * np.interp(carriers, have, (previous[a, have] / pilots[have]).imag)
                           for a in range(previous.shape[0])])
        advance = np.angle(np.sum(new * np.conj(before)))
        old = symbols[s - 4][:, carriers] / pilots[carriers]
        rate = np.angle(np.sum(new * np.conj(old))) / 4.0
        steps[s] = abs(np.angle(np.exp(1j * (advance - rate))))
    return steps


def linear_term(s, phase, reported, last):
    """The error term of one pilot phase in linear mode, or None, with every
    symbol good: the pilot times of the phase up to the last report, the
    preamble's seed before them."""
    times = [t for t in range(reported + 1) if t % 4 == phase]
    seed = -1
    if len(times) >= 2:
        newer, older, older_seed = times[-1], times[-2], False
    elif len(times) == 1:
        newer, older, older_seed = times[0], seed, True
    else:
        return None
    if newer > s and older_seed:
        return ("hold", newer - s)
    if newer > s:
        d = s - older
        if newer - older == 4 and 1 <= d <= 3:
            return ("interp4", d)
        if newer - older == 8 and 1 <= d <= 7:
            return ("interp8", d)
        return None
    if newer < s <= newer + 3 and newer + 4 > last and not older_seed and newer - older == 4:
        return ("extrap", s - newer)
    hold = s - newer
    return ("hold", hold) if hold >= 1 else None


def choose_linear(symbols, derotated, start, n, level=None):
    """Per symbol, whether linear time interpolation is taken: frequency-only
    interpolation needs a time level, a preamble estimate flat over 12
    carriers and a frequency level 3 dB under the largest error that linear
    mode would make. Returns the choice per symbol and the frame's last
    time and residual levels."""
    last = symbols.shape[0] - 1
    flat, frequency, curve = frequency_levels(derotated, start, n)
    levels = time_levels(symbols, n, level, curve)
    steps = phase_steps(symbols, n)
    linear = np.ones(symbols.shape[0], dtype=bool)
    for s in range(1, last + 1):
        if levels[min(s + 3, last)] is None:
            continue
        # holds are turned for the common phase, so they take the residual level
        x, x_r = levels[min(s + 3, last)]
        terms = []
        for phase in range(4):
            case = linear_term(s, phase, min(s + 3, last), last)
            if case is None:
                continue
            kind, d = case
            if kind == "hold":
                terms.append(x_r + HOLD[min(d, 8) - 1])
            elif kind == "interp4":
                terms.append(2 * x + INTERP4[d - 1])
            elif kind == "interp8":
                terms.append(2 * x + INTERP8[d - 1])
            else:
                terms.append(2 * x + EXTRAP3[d - 1])
        # the largest step of a single symbol's common phase over the last eight
        reported = min(s + 3, last)
        recent = [steps[t] for t in range(max(0, reported - 7), reported + 1) if steps[t] is not None]
        if terms and recent:
            terms.append(np.log2(max(max(recent) ** 2, 1e-30)))
        if terms and flat and frequency + 1.0 < max(terms):
            linear[s] = False
    return linear, levels[-1]


def combine(y, h, noise):
    """Noise-weighted MRC: the equalized point and the combined SNR rho per carrier."""
    rho = np.sum(np.abs(h) ** 2 / noise[:, None], axis=0)
    numerator = np.sum(np.conj(h) * y / noise[:, None], axis=0)
    x = numerator / np.where(rho > 0, rho, 1.0)
    return x, rho


def max_log(x, rho, constellation):
    """Max-log LLRs in nats (positive for bit 0) and the nearest point's index."""
    m = 2 * (constellation + 1)
    points = map_points(constellation, np.arange(1 << m))
    distance = np.abs(x[:, None] - points[None, :]) ** 2
    llr = np.zeros((len(x), m))
    for bit in range(m):
        has_one = ((np.arange(1 << m) >> bit) & 1).astype(bool)
        llr[:, bit] = rho * (distance[:, has_one].min(axis=1) - distance[:, ~has_one].min(axis=1))
    return llr, np.argmin(distance, axis=1)


# rho below 2^-6 marks a carrier unreliable, as the combiner's floor does
RHO_FLOOR = 2.0 ** -6


def soft_symbols(llr, constellation):
    """Expected symbol and expected energy from max-log LLRs in nats, taking
    the bits as independent, as the demapper's expected symbol does."""
    m = 2 * (constellation + 1)
    half = m // 2
    t = np.tanh(llr / 2.0)
    scale = [1 / np.sqrt(2), 1 / np.sqrt(10), 1 / np.sqrt(42)][constellation]

    def axis(offset):
        sign = t[:, offset]
        if constellation == 0:
            return sign, np.ones(len(t))
        if constellation == 1:
            t1 = t[:, offset + 1]
            return sign * (2.0 + t1), 5.0 + 4.0 * t1
        t1, t2 = t[:, offset + 1], t[:, offset + 2]
        return sign * (4.0 + t1 * (2.0 + t2)), 21.0 + 16.0 * t1 + 4.0 * t2 + 8.0 * t1 * t2

    level_i, energy_i = axis(0)
    level_q, energy_q = axis(half)
    return (level_i + 1j * level_q) * scale, (energy_i + energy_q) * scale ** 2


def first_pass_noise(noise):
    """A pass's noise variance is the noise plus the estimate's mean squared
    error, taken for the first pass as that of one least-squares pilot."""
    return noise * (1.0 + 9.0 / 16.0)


def reestimate(y, h, noise, constellation, n, symbol, iterations, passes=None,
               prior_from="previous"):
    """Soft-symbol passes: every carrier is a virtual pilot at its expected
    symbol xs (the pilots at their known value), and the new estimate of a
    carrier is sum(Y conj(xs) + W h) / sum(W + abs(xs)^2) over its two
    neighbours, with the prior weight W = 1 + var X. Each pass measures the
    error of the neighbours' virtual pilots at the interior pilots and
    raises the next pass's noise variance by it. The FFT windows here carry no back-off ramp, so the
    neighbours need no turn. Returns the estimate and the final pass's noise
    variances, and appends the estimate and variances of every pass to the
    list passes when one is given. With prior_from "input" the prior term
    takes the input estimate instead of the previous pass's, which keeps a
    carrier's own observation out of its estimate."""
    k = y.shape[1]
    pilots = pilot_mask(n, symbol)
    known = pilot_values(k)
    data = ~pilots
    interior = pilots.copy()
    interior[0] = interior[-1] = False
    variance = first_pass_noise(noise)
    start = h
    for _ in range(iterations):
        if passes is not None:
            passes.append((h.copy(), variance.copy()))
        x, rho = combine(y, h, variance)
        llr, _ = max_log(x[data], rho[data], constellation)
        soft = np.zeros(k, dtype=complex)
        energy = np.zeros(k)
        soft[pilots] = known[pilots]
        energy[pilots] = np.abs(known[pilots]) ** 2
        soft[data], energy[data] = soft_symbols(llr, constellation)
        reliable = rho[data] >= RHO_FLOOR
        soft[data] = np.where(reliable, soft[data], 0.0)
        energy[data] = np.where(reliable, energy[data], 1.0)
        power = np.abs(soft) ** 2
        prior = 1.0 + np.maximum(0.0, energy - power)
        virtual = y * np.conj(soft)[None, :]
        terms = virtual + prior[None, :] * (start if prior_from == "input" else h)
        weights = prior + power
        h = terms / weights[None, :]
        h[:, 1:-1] = (terms[:, :-2] + terms[:, 2:]) / (weights[:-2] + weights[2:])[None, :]

        # the neighbours' virtual pilots alone against each interior pilot,
        # weighted by their power, since the current estimate holds the
        # pilot's own observation
        index = np.nonzero(interior)[0]
        neighbours = power[index - 1] + power[index + 1]
        own = y[:, index] / known[index]
        difference = virtual[:, index - 1] + virtual[:, index + 1] - neighbours[None, :] * own
        total = np.sum(neighbours ** 2)
        error = np.sum(np.abs(difference) ** 2, axis=1) / total if total > 0 else 0.0 * noise
        variance = noise + np.maximum(0.0, error - 9.0 / 16.0 * noise)
    if passes is not None:
        passes.append((h.copy(), variance.copy()))
    return h, variance


def load_channel(path, record):
    """The radio's log of the true channel: per frame, the first converter
    sample of each signaling and data symbol's window (-1 where none was
    logged) and the one-tap channel over it, per antenna and active carrier."""
    values = np.fromfile(path, dtype=np.float64)
    num_ant, at, frames = record["num_ant"], 0, []
    for frame in record["frames"]:
        k = active_carriers(1 << frame["log2n"])
        count = frame["num_data"] + 1
        block = values[at : at + count * (1 + 2 * num_ant * k)].reshape(count, -1)
        at += block.size
        pairs = block[:, 1:].reshape(count, num_ant, k, 2)
        frames.append((block[:, 0].astype(np.int64), pairs[..., 0] + 1j * pairs[..., 1]))
    return frames


def ideal_channel(logged, record, n, g, start, cfo):
    """The logged channel as this receiver's own FFT sees it: its window
    (the phase slope of the distance from the logged window), the CFO left
    after its derotation, taken at the window's middle, and the transmitter's
    scale of a carrier through the unnormalized transforms."""
    first, channel = logged
    k = active_carriers(n)
    frequency = np.arange(k) - (k - 1) // 2
    residual = record["cfo"] - cfo / n
    ideal = np.zeros_like(channel)
    for s in range(channel.shape[0]):
        if first[s] < 0:
            ideal[s] = np.nan
            continue
        window = start + (s + 1) * (n + g) - g // 8
        turn = np.exp(2j * np.pi * (frequency * (window - first[s]) / n
                                    + residual * (window + (n - 1) / 2)))
        ideal[s] = channel[s] * turn[None, :] * np.sqrt(n / 0.75)
    return ideal


def pilot_error(symbols, ideal, n):
    """Least-squares pilots against the ideal channel, in dB of its power."""
    pilots = pilot_values(ideal.shape[2])
    error, power = 0.0, 0.0
    for s in range(1, ideal.shape[0]):
        if np.isnan(ideal[s]).any():
            continue
        mask = pilot_mask(n, s)
        error += np.sum(np.abs(symbols[s][:, mask] / pilots[mask] - ideal[s][:, mask]) ** 2)
        power += np.sum(np.abs(ideal[s][:, mask]) ** 2)
    return 10 * np.log10(max(error, 1e-30) / max(power, 1e-30))


# the output's LLR in half nats, its limit and the confident level
LLR_LIMIT = 31
CONFIDENT_LLR = 20


def frame_mer(symbols, channel, noise, frame, calibration=None):
    """MER of the equalized data carriers and their bit errors, with one
    noise variance per antenna or one per symbol and antenna. A list given
    as calibration gets the confident bits of the frame's max-log LLRs,
    rounded and limited as the output's, the wrong ones among them and the
    count of wrong ones that calibrated LLRs would give."""
    constellation = frame["constellation"]
    points = map_points(constellation, np.arange(1 << (2 * (constellation + 1))))
    error_power, signal_power, bit_errors, bits = 0.0, 0.0, 0, 0
    confident, wrong, expected = 0, 0, 0.0
    for s in range(1, frame["num_data"] + 1):
        carriers = np.array(frame["symbols"][s + 1]["carriers"])
        words = np.array(frame["symbols"][s + 1]["bits"])
        sent = map_points(constellation, words)
        variance = noise[s] if np.ndim(noise) == 2 else noise
        x, rho = combine(symbols[s][:, carriers], channel[s][:, carriers], variance)
        x = np.where(rho >= RHO_FLOOR, x, 0.0)
        error_power += np.sum(np.abs(x - sent) ** 2)
        signal_power += np.sum(np.abs(sent) ** 2)
        decided = np.argmin(np.abs(x[:, None] - points[None, :]), axis=1)
        bit_errors += int(sum(bin(v).count("1") for v in decided ^ words))
        bits += len(words) * 2 * (constellation + 1)
        if calibration is not None:
            llr, _ = max_log(x, rho, constellation)
            output = np.clip(np.round(2.0 * llr), -LLR_LIMIT, LLR_LIMIT)
            sent_bits = (words[:, None] >> np.arange(llr.shape[1])[None, :]) & 1
            sure = (np.abs(output) >= CONFIDENT_LLR) & (rho >= RHO_FLOOR)[:, None]
            confident += int(np.sum(sure))
            wrong += int(np.sum(sure & ((output < 0) != (sent_bits == 1))))
            expected += float(np.sum(1.0 / (1.0 + np.exp(np.abs(output[sure]) / 2.0))))
    if calibration is not None:
        calibration[:] = [confident, wrong, expected]
    return 10 * np.log10(signal_power / error_power), bit_errors, bits


def noise_variance(derotated, start, n, g):
    """Noise per bin from the preamble's odd carriers."""
    carrier_bins = bins(n)
    spectrum = np.fft.fft(derotated[:, start : start + n], axis=1)
    odd = carrier_bins[1::2]
    return np.mean(np.abs(spectrum[:, odd]) ** 2, axis=1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("samples")
    parser.add_argument("record")
    parser.add_argument("--iterations", type=int, default=0)
    parser.add_argument("--time-interp", type=int, default=1,
                        help="0 frequency only, 1 linear, 2 chosen per symbol")
    parser.add_argument("--channel", help="the radio's true channel log, for the MER with "
                        "ideal channel knowledge")
    args = parser.parse_args()
    record = json.load(open(args.record))
    rx = load_samples(args.samples, record["num_ant"], record["in_w"])
    logged = load_channel(args.channel, record) if args.channel else None
    results, level = [], None
    for index, frame in enumerate(record["frames"]):
        n = 1 << frame["log2n"]
        g = guard_length(n, frame["guard"])
        num_data = frame["num_data"]
        end = frame["symbols"][-1]["start"] + n + g
        if end + n > rx.shape[1]:
            continue
        start, cfo, derotated = acquire(rx, n, g, frame["start"])
        symbols = demodulate(derotated, start, n, g, num_data)
        noise = noise_variance(derotated, start, n, g)
        channel = estimate(symbols, n, args.time_interp != 0)
        if args.time_interp >= 2:
            linear, level = choose_linear(symbols, derotated, start, n, level)
            none = estimate(symbols, n, False)
            channel[~linear] = none[~linear]
        variances = np.zeros((num_data + 1, len(noise)))
        for s in range(1, num_data + 1):
            channel[s], variances[s] = reestimate(symbols[s], channel[s], noise,
                                                  frame["constellation"], n, s, args.iterations)

        calibration = []
        mer, bit_errors, bits = frame_mer(symbols, channel, variances, frame, calibration)
        offset = start - (frame["start"] + g)
        results.append(mer)
        ideal_text = ""
        if logged is not None:
            ideal = ideal_channel(logged[index], record, n, g, start, cfo)
            if not np.isnan(ideal[1:]).any():
                ideal_mer = frame_mer(symbols, ideal, noise, frame)[0]
                ideal_text = (f" ideal {ideal_mer:.2f} dB pilot error "
                              f"{pilot_error(symbols, ideal, n):.2f} dB")
        print(f"frame {index}: N {n} G {g} constellation {frame['constellation']} L {num_data} "
              f"timing {offset:+d} cfo {cfo:+.3f} mer {mer:.2f} dB bit errors {bit_errors}/{bits}"
              f" confident {calibration[1]}/{calibration[0]} expected {calibration[2]:.3f}"
              f"{ideal_text}")
    if results:
        print(f"mean mer {np.mean(results):.2f} dB over {len(results)} frames")
    return 0


if __name__ == "__main__":
    sys.exit(main())
