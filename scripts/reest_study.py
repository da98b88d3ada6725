#!/usr/bin/env python3
"""Re-estimation candidates in the floating-point receiver.

Usage:
  reest_study.py faded RUN_DIR...
  reest_study.py static
  reest_study.py combining
  reest_study.py averaging

faded takes the folders of gain runs written by make mer (samples.bin,
record.json and the radio's channel.bin of a run with fading) and prints,
per run, the MER and the uncoded bit error rate of the final pass with ideal
channel knowledge, for pilot-only estimation and for each candidate, over the
same frames. static builds frequency-domain frames of a static two-path
channel and prints the same for the smoothing windows. combining builds
64QAM frames of one flat path per antenna at the branch SNRs of target 3
and prints, for ideal channel knowledge, pilots alone and the receiver's
passes, the MER and the SNR at which a Gaussian channel gives the same bit
error rate, beside the sum of the branch SNRs. averaging does the same for
estimates averaged over pilots or symbols, on those static channels and on
faded two-path channels.
"""
import argparse
import json
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "dv" / "model"))

import float_rx as fr  # noqa: E402

ITERATIONS = 3
WARM_UP_FRAMES = 1


def window_mean(values, half_width, own):
    """Mean over up to half_width carriers each side, cut at the band edges,
    with or without the carrier itself. The edge carriers keep their value."""
    num_ant, k = values.shape
    sums = np.concatenate([np.zeros((num_ant, 1)), np.cumsum(values, axis=1)], axis=1)
    out = values.copy()
    for c in range(1, k - 1):
        low, high = max(0, c - half_width), min(k, c + half_width + 1)
        total, count = sums[:, high] - sums[:, low], high - low
        if not own:
            total, count = total - values[:, c], count - 1
        out[:, c] = total / count
    return out


def reestimate(y, h, noise, constellation, n, symbol, half_width=1, own=False,
               reliability_power=1.0, merge_into="current"):
    """Re-estimation from hard decisions, which the receiver used before its
    soft symbols, with the candidates as options: each carrier's decided
    point merged into the estimate with a weight from its reliability and
    energy, then a mean over its neighbours."""
    k = y.shape[1]
    pilots = fr.pilot_mask(n, symbol)
    known = fr.pilot_values(k)
    data = ~pilots
    pilot_estimate = h
    for _ in range(ITERATIONS):
        x, rho = fr.combine(y, h, noise)
        llr, nearest = fr.max_log(x[data], rho[data], constellation)
        decided = np.zeros(k, dtype=complex)
        reliability = np.zeros(k)
        decided[pilots] = known[pilots]
        reliability[pilots] = 1.0
        decided[data] = fr.map_points(constellation, nearest)
        reliability[data] = np.min(np.tanh(np.abs(llr) / 2.0), axis=1) ** reliability_power
        reliability[data] *= rho[data] >= fr.RHO_FLOOR
        energy = np.abs(decided) ** 2
        weight = reliability * energy / (1.0 + energy)
        reference = h if merge_into == "current" else pilot_estimate
        merged = reference + weight[None, :] * (y / decided[None, :] - reference)
        if isinstance(half_width, tuple):
            # the width whose mean predicts the merged values best in this pass
            means = [window_mean(merged, width, own) for width in half_width]
            h = min(means, key=lambda mean: np.sum(np.abs(mean - merged) ** 2))
        else:
            h = window_mean(merged, half_width, own)
    return h


def local_fit(values, half_width, degree):
    """Leave-one-out polynomial fit over half_width carriers each side, cut at
    the band edges."""
    num_ant, k = values.shape

    def taps_at(c):
        taps = np.array([j for j in range(c - half_width, c + half_width + 1)
                         if 0 <= j < k and j != c])
        return taps, np.linalg.pinv(np.vander(taps - c, degree + 1))[-1]

    out = np.zeros_like(values)
    inner = slice(half_width, k - half_width)
    taps, weights = taps_at(half_width)
    for tap, weight in zip(taps - half_width, weights):
        out[:, inner] += weight * values[:, half_width + tap:k - half_width + tap]
    for c in list(range(half_width)) + list(range(k - half_width, k)):
        taps, weights = taps_at(c)
        out[:, c] = values[:, taps] @ weights
    return out


def transmitted(frame, n, symbol):
    """Every carrier's transmitted value, pilots included."""
    k = fr.active_carriers(n)
    carriers, points = frame["sent"][symbol - 1]
    values = np.zeros(k, dtype=complex)
    pilots = fr.pilot_mask(n, symbol)
    values[pilots] = fr.pilot_values(k)[pilots]
    values[carriers] = points
    return values


def faded_frames(run):
    run = pathlib.Path(run)
    record = json.loads((run / "record.json").read_text())
    rx = fr.load_samples(run / "samples.bin", record["num_ant"], record["in_w"])
    logged = fr.load_channel(run / "channel.bin", record)
    frames = []
    for index, frame in enumerate(record["frames"]):
        n = 1 << frame["log2n"]
        g = fr.guard_length(n, frame["guard"])
        if index < WARM_UP_FRAMES or frame["symbols"][-1]["start"] + 2 * n + g > rx.shape[1]:
            continue
        start, cfo, derotated = fr.acquire(rx, n, g, frame["start"])
        ideal = fr.ideal_channel(logged[index], record, n, g, start, cfo)
        if np.isnan(ideal[1:]).any():
            continue
        symbols = fr.demodulate(derotated, start, n, g, frame["num_data"])
        sent = []
        for s in range(1, frame["num_data"] + 1):
            record_symbol = frame["symbols"][s + 1]
            sent.append((np.array(record_symbol["carriers"]),
                         fr.map_points(frame["constellation"], np.array(record_symbol["bits"]))))
        frames.append({"n": n, "constellation": frame["constellation"], "symbols": symbols,
                       "pilot": {t: fr.estimate(symbols, n, t == 1) for t in (0, 1)},
                       "noise": fr.noise_variance(derotated, start, n, g), "sent": sent,
                       "ideal": ideal})
    return frames


def static_frames(rng, n, delay, echo_db=-6.0, snr_db=20.0, count=4, num_data=32):
    """Frames through a static two-path channel per antenna, without the
    window's back-off, in the frequency domain."""
    k = fr.active_carriers(n)
    frequency = np.arange(k) - (k - 1) // 2
    frames = []
    for _ in range(count):
        paths = np.exp(2j * np.pi * rng.random((2, 2))) * np.array([1.0, 10 ** (echo_db / 20)])
        channel = paths[:, :1] + paths[:, 1:] * np.exp(-2j * np.pi * frequency * delay / n)
        noise = np.full(2, 10 ** (-snr_db / 10))
        symbols = np.zeros((num_data + 1, 2, k), dtype=complex)
        sent = []
        for s in range(num_data + 1):
            pilots = fr.pilot_mask(n, s)
            values = np.where(pilots, fr.pilot_values(k), 0.0).astype(complex)
            carriers = np.nonzero(~pilots)[0]
            points = fr.map_points(1, rng.integers(0, 16, len(carriers)))
            values[carriers] = points
            if s > 0:
                sent.append((carriers, points))
            noise_values = rng.standard_normal((2, k)) + 1j * rng.standard_normal((2, k))
            symbols[s] = channel * values + np.sqrt(noise[:, None] / 2) * noise_values
        frames.append({"n": n, "constellation": 1, "symbols": symbols,
                       "pilot": {t: fr.estimate(symbols, n, t == 1) for t in (0, 1)},
                       "noise": noise, "sent": sent, "channel": channel})
    return frames


def received_symbol(rng, n, s, channel, noise, constellation):
    """Symbol s of a frame through the channel with independent noise per
    antenna, and its data carriers and sent points."""
    num_ant, k = channel.shape
    width = 2 * (constellation + 1)
    pilots = fr.pilot_mask(n, s)
    values = np.where(pilots, fr.pilot_values(k), 0.0).astype(complex)
    carriers = np.nonzero(~pilots)[0]
    points = fr.map_points(constellation, rng.integers(0, 1 << width, len(carriers)))
    values[carriers] = points
    noise_values = rng.standard_normal((num_ant, k)) + 1j * rng.standard_normal((num_ant, k))
    return channel * values + np.sqrt(noise[:, None] / 2) * noise_values, carriers, points


def flat_frames(rng, n, snrs_db, constellation=2, count=6, num_data=20):
    """Frames through one flat path of random phase per antenna with
    independent noise, in the frequency domain."""
    k = fr.active_carriers(n)
    num_ant = len(snrs_db)
    noise = np.array([10 ** (-snr / 10) for snr in snrs_db])
    frames = []
    for _ in range(count):
        channel = np.exp(2j * np.pi * rng.random((num_ant, 1))) * np.ones((1, k))
        symbols = np.zeros((num_data + 1, num_ant, k), dtype=complex)
        sent = []
        for s in range(num_data + 1):
            symbols[s], carriers, points = received_symbol(rng, n, s, channel, noise,
                                                           constellation)
            if s > 0:
                sent.append((carriers, points))
        frames.append({"n": n, "constellation": constellation, "symbols": symbols,
                       "pilot": {t: fr.estimate(symbols, n, t == 1) for t in (0, 1)},
                       "noise": noise, "sent": sent, "channel": channel})
    return frames


def gaussian_ber(constellation, snr_db):
    """Bit error rate of the Gray-mapped constellation on a Gaussian channel,
    one axis at a time."""
    width = 2 * (constellation + 1)
    half = width // 2
    words = np.arange(1 << half)
    levels = fr.map_points(constellation, words).real
    order = np.argsort(levels)
    levels, words = levels[order], words[order]
    bounds = np.concatenate([[-np.inf], (levels[1:] + levels[:-1]) / 2, [np.inf]])
    sigma = np.sqrt(10 ** (-snr_db / 10) / 2)
    tail = np.vectorize(lambda x: 0.5 * math.erfc(x / (sigma * math.sqrt(2))))
    errors = 0.0
    for i, level in enumerate(levels):
        landing = tail(bounds[:-1] - level) - tail(bounds[1:] - level)
        errors += sum(p * bin(int(words[i] ^ words[j])).count("1") for j, p in enumerate(landing))
    return errors / (len(levels) * half)


def gaussian_snr(constellation, ber):
    """The SNR at which the constellation gives this bit error rate."""
    low, high = -10.0, 40.0
    for _ in range(50):
        middle = (low + high) / 2
        low, high = (middle, high) if gaussian_ber(constellation, middle) > ber else (low, middle)
    return (low + high) / 2


def measure(frames, channel_of):
    """MER of the mean error power over frames, and the bit error rate."""
    mers, errors, bits = [], 0, 0
    for frame in frames:
        constellation = frame["constellation"]
        width = 2 * (constellation + 1)
        points = fr.map_points(constellation, np.arange(1 << width))
        error, power = 0.0, 0.0
        for s, (carriers, sent) in enumerate(frame["sent"], start=1):
            h = channel_of(frame, s)
            noise = frame["noise"]
            if isinstance(h, tuple):
                h, noise = h
            x, rho = fr.combine(frame["symbols"][s][:, carriers], h[:, carriers], noise)
            x = np.where(rho >= fr.RHO_FLOOR, x, 0.0)
            error += np.sum(np.abs(x - sent) ** 2)
            power += np.sum(np.abs(sent) ** 2)
            decided = np.argmin(np.abs(x[:, None] - points[None, :]), axis=1)
            words = np.argmin(np.abs(sent[:, None] - points[None, :]), axis=1)
            errors += sum(bin(v).count("1") for v in decided ^ words)
            bits += len(sent) * width
        mers.append(10 * np.log10(power / error))
    return -10 * np.log10(np.mean([10 ** (-v / 10) for v in mers])), errors / max(bits, 1)


def iterated(time_interp, **options):
    def channel_of(frame, s):
        return reestimate(frame["symbols"][s], frame["pilot"][time_interp][s], frame["noise"],
                          frame["constellation"], frame["n"], s, **options)
    return channel_of


def with_previous(share):
    """The previous symbol's final estimate, turned by the common phase
    against this symbol's pilot estimate at its pilots, averaged into the
    pilot estimate before the passes."""
    finals = {}

    def channel_of(frame, s):
        h = frame["pilot"][0][s]
        previous = finals.get((id(frame), s - 1))
        if previous is not None:
            pilots = fr.pilot_mask(frame["n"], s)
            phase = np.angle(np.sum(np.conj(previous[:, pilots]) * h[:, pilots]))
            h = (1 - share) * h + share * previous * np.exp(1j * phase)
        final = reestimate(frame["symbols"][s], h, frame["noise"], frame["constellation"],
                           frame["n"], s)
        finals[(id(frame), s)] = final
        return final
    return channel_of


def transmitted_fit(half_width, degree):
    def channel_of(frame, s):
        y = frame["symbols"][s]
        return local_fit(y / transmitted(frame, frame["n"], s)[None, :], half_width, degree)
    return channel_of


def soft(time_interp):
    """The receiver's own soft-symbol re-estimation, with its pass noise."""
    def channel_of(frame, s):
        return fr.reestimate(frame["symbols"][s], frame["pilot"][time_interp][s], frame["noise"],
                             frame["constellation"], frame["n"], s, ITERATIONS)
    return channel_of


def report(name, result):
    print(f"  {name:58s} {result[0]:6.2f} dB  ber {result[1]:.5f}", flush=True)


def study_faded(runs):
    for run in runs:
        frames = faded_frames(run)
        if not frames:
            print(f"{run}: no frame")
            return 1
        print(f"{run}: N {frames[0]['n']}, {len(frames)} frames")
        ideal = measure(frames, lambda f, s: f["ideal"][s])
        report("ideal channel knowledge", ideal)
        pilot_only = []
        for t in (0, 1):
            pilot_only.append(measure(frames, lambda f, s, t=t: f["pilot"][t][s]))
            report(f"pilots only, time interpolation {t}", pilot_only[-1])
        print(f"  ideal channel knowledge over the better pilot-only estimate: "
              f"{ideal[0] - max(m[0] for m in pilot_only):+.2f} dB", flush=True)
        for t in (0, 1):
            report(f"soft symbols (the receiver's), time interpolation {t}",
                   measure(frames, soft(t)))
        candidates = [
            ("decisions, 1 each side, own left out", {}),
            ("2 each side", {"half_width": 2}),
            ("4 each side", {"half_width": 4}),
            ("8 each side", {"half_width": 8}),
            ("1, 2, 4 or 8 each side, chosen per pass", {"half_width": (1, 2, 4, 8)}),
            ("own carrier in the window", {"own": True}),
            ("reliability squared", {"reliability_power": 2.0}),
            ("merged into the pilot estimate", {"merge_into": "pilot"}),
        ]
        for name, options in candidates:
            for t in (0, 1):
                report(f"{name}, time interpolation {t}", measure(frames, iterated(t, **options)))
        for share in (0.25, 0.5):
            report(f"previous symbol averaged in, share {share}", measure(frames, with_previous(share)))
        report("transmitted points as decisions, cubic fit 16 each side",
               measure(frames, transmitted_fit(16, 3)))
    return 0


def study_static():
    rng = np.random.default_rng(1)
    for n, guard, delays in ((256, 2, (2, 8, 16)), (1024, 2, (8, 32, 64)), (256, 0, (16, 64))):
        for delay in delays:
            frames = static_frames(rng, n, delay)
            print(f"static, N {n}, guard {fr.guard_length(n, guard)}, second path at {delay}")
            for t in (0, 1):
                report(f"pilots only, time interpolation {t}", measure(frames, lambda f, s, t=t: f["pilot"][t][s]))
            report("ideal channel knowledge", measure(frames, lambda f, s: f["channel"]))
            for half_width in (1, 2, 4, 8, (1, 2, 4, 8)):
                report(f"decisions, {half_width} each side, time interpolation 1",
                       measure(frames, iterated(1, half_width=half_width)))
            report("soft symbols (the receiver's), time interpolation 1", measure(frames, soft(1)))
    return 0


def study_combining():
    rng = np.random.default_rng(3)
    for n in (256, 1024):
        for snrs in ((20.0, 20.0), (20.0, 10.0), (20.0,)):
            frames = flat_frames(rng, n, snrs)
            total = 10 * np.log10(sum(10 ** (snr / 10) for snr in snrs))
            print(f"flat, N {n}, branch SNRs {'/'.join(f'{v:.0f}' for v in snrs)} dB, "
                  f"sum {total:.2f} dB, 64QAM", flush=True)
            for name, channel_of in (("ideal channel knowledge", lambda f, s: f["channel"]),
                                     ("pilots only, time interpolation 1",
                                      lambda f, s: f["pilot"][1][s]),
                                     ("soft symbols (the receiver's), time interpolation 1",
                                      soft(1))):
                mer, ber = measure(frames, channel_of)
                print(f"  {name:52s} mer {mer:6.2f} dB  hard decisions "
                      f"{gaussian_snr(2, ber):6.2f} dB  ber {ber:.5f}", flush=True)
    return 0


def faded_flat_frames(rng, n, snrs_db, doppler, constellation=2, count=4, num_data=40,
                      echo_db=-6.0, delay=3, rays=8):
    """Frames as flat_frames makes them, through two fading paths per antenna,
    each a sum of rays, doppler being the largest shift in cycles per symbol
    period."""
    k = fr.active_carriers(n)
    num_ant = len(snrs_db)
    noise = np.array([10 ** (-snr / 10) for snr in snrs_db])
    frequency = np.arange(k) - (k - 1) // 2
    gains = np.array([1.0, 10 ** (echo_db / 20)])
    gains /= np.sqrt(np.sum(gains ** 2))
    frames = []
    for _ in range(count):
        shifts = doppler * np.cos(2 * np.pi * rng.random((num_ant, 2, rays)))
        phases = 2 * np.pi * rng.random((num_ant, 2, rays))
        symbols = np.zeros((num_data + 1, num_ant, k), dtype=complex)
        channels = np.zeros((num_data + 1, num_ant, k), dtype=complex)
        sent = []
        for s in range(num_data + 1):
            taps = gains[None, :] * np.sum(np.exp(1j * (phases + 2 * np.pi * shifts * s)),
                                           axis=2) / np.sqrt(rays)
            channel = taps[:, :1] + taps[:, 1:] * np.exp(-2j * np.pi * frequency * delay / n)
            symbols[s], carriers, points = received_symbol(rng, n, s, channel, noise,
                                                           constellation)
            if s > 0:
                sent.append((carriers, points))
            channels[s] = channel
        frames.append({"n": n, "constellation": constellation, "symbols": symbols,
                       "pilot": {t: fr.estimate(symbols, n, t == 1) for t in (0, 1)},
                       "noise": noise, "sent": sent, "channels": channels})
    return frames


def preamble_curve(frame):
    """The curvature over 24 carriers that the pilot estimator measures on the
    preamble (float_rx.frequency_levels), on a preamble through the channel
    of the signaling symbol with the frame's noise."""
    n = frame["n"]
    channel = frame["channels"][0] if "channels" in frame else frame["channel"]
    rng = np.random.default_rng(len(frame["sent"]) + n)
    shape = channel.shape
    spectrum = channel * fr.preamble_values(n)[None, :] + np.sqrt(frame["noise"][:, None] / 2) * (
        rng.standard_normal(shape) + 1j * rng.standard_normal(shape))
    columns = np.arange(0, n // 4 + 1, 2)
    values = spectrum[:, 3 * columns] / fr.preamble_values(n)[3 * columns]

    def magnitude(v):
        return np.sum(np.abs(v.real) + np.abs(v.imag))

    levels = []
    for w in (1, 2):
        inner = values[:, w:-w]
        deviation = inner - (values[:, : -2 * w] + values[:, 2 * w:]) / 2.0
        levels.append(2.0 * np.log2(max(magnitude(deviation), 1e-30) / magnitude(inner)))
    if levels[1] > levels[0]:
        return min(0.0, np.log2((2.0 ** levels[1] - 2.0 ** levels[0]) * 16.0 / 15.0))
    return None


STATIC_LEVEL = -10.0
STATIC_SPAN = 8


def spans(frame):
    """Per symbol the number of symbols over which the final estimates are
    averaged: STATIC_SPAN where the residual level of the pilot estimator
    (log2 of the change over four symbols against the power) at the
    symbol's last report lies below STATIC_LEVEL, 1 elsewhere and before
    the first level."""
    symbols = frame["symbols"]
    count = symbols.shape[0]
    levels = fr.time_levels(symbols, frame["n"], None, preamble_curve(frame))
    chosen = np.ones(count, dtype=int)
    for s in range(1, count):
        level = levels[min(s + 3, count - 1)]
        if level is not None and level[1] < STATIC_LEVEL:
            chosen[s] = STATIC_SPAN
    return chosen


def averaged_pilots(symbols, n, span):
    """The pilot estimate with each carrier's pilot taken as the mean of its
    last span least-squares pilots up to s + 3, then frequency interpolation
    and each symbol's common phase as the pilot estimator takes them."""
    count, num_ant, k = symbols.shape
    known = fr.pilot_values(k)
    raw = np.full(symbols.shape, np.nan + 0j)
    for s in range(count):
        mask = fr.pilot_mask(n, s)
        raw[s][:, mask] = symbols[s][:, mask] / known[mask]
    channel = np.zeros(symbols.shape, dtype=complex)
    for s in range(1, count):
        newest = min(s + 3, count - 1)
        for a in range(num_ant):
            averaged = np.full(k, np.nan + 0j)
            for c in range(k):
                have = np.nonzero(~np.isnan(raw[: newest + 1, a, c]))[0][-span:]
                if len(have):
                    averaged[c] = np.mean(raw[have, a, c])
            have = np.nonzero(~np.isnan(averaged))[0]
            channel[s, a] = (np.interp(np.arange(k), have, averaged[have].real)
                             + 1j * np.interp(np.arange(k), have, averaged[have].imag))
        mask = fr.pilot_mask(n, s)
        error = np.sum(raw[s][:, mask] * np.conj(channel[s][:, mask]))
        channel[s] *= np.exp(1j * np.angle(error))
    return channel


def passes(y, h, noise, constellation, n, symbol, iterations=ITERATIONS, prior_from="previous"):
    """The receiver's soft-symbol passes, with the prior term taken from the
    previous pass or from the pass's input estimate."""
    return fr.reestimate(y, h, noise, constellation, n, symbol, iterations,
                         prior_from=prior_from)[0]


def pilot_average(span, iterations):
    def channel_of(frame, s):
        key = ("pilots", span, iterations)
        if key not in frame:
            pilot = averaged_pilots(frame["symbols"], frame["n"], span)
            frame[key] = {t: passes(frame["symbols"][t], pilot[t], frame["noise"],
                                    frame["constellation"], frame["n"], t, iterations)
                          for t in range(1, len(frame["symbols"]))}
        return frame[key][s]
    return channel_of


# A symbol's final estimate that lies off the mean of the m before it by
# more than CHANGE_LIMIT (1 + 1 / m) times the antenna's noise, in mean
# power over the carriers, restarts the mean. A static channel gives about
# 0.19 (1 + 1 / m).
CHANGE_LIMIT = 0.27


def final_average(span, prior_from="previous", gate=None):
    """The passes on the linear pilot estimate, then the mean of the final
    estimates of this symbol and the ones before it, each turned by the
    common phase against this symbol's, over up to span symbols. The gate
    level takes span only where the residual level allows it (spans), and
    the gate estimates restarts the mean at a symbol whose final estimate
    lies too far off the mean of the ones before it (restarts)."""
    def channel_of(frame, s):
        key = ("finals", prior_from)
        if key not in frame:
            frame[key] = {t: passes(frame["symbols"][t], frame["pilot"][1][t], frame["noise"],
                                    frame["constellation"], frame["n"], t, ITERATIONS, prior_from)
                          for t in range(1, len(frame["symbols"]))}
        finals = frame[key]
        if gate == "level":
            if "spans" not in frame:
                frame["spans"] = spans(frame)
            first = max(1, s - frame["spans"][s] + 1)
        elif gate == "estimates":
            if "restarts" not in frame:
                frame["restarts"] = restarts(finals, frame["noise"], span)
            first = max([1] + [t for t in frame["restarts"] if t <= s] + [s - span + 1])
        else:
            first = max(1, s - span + 1)
        total = finals[s].copy()
        for t in range(first, s):
            phase = np.angle(np.sum(np.conj(finals[t]) * finals[s]))
            total += finals[t] * np.exp(1j * phase)
        return total / (s - first + 1)
    return channel_of


def restarts(finals, noise, span):
    """The symbols whose final estimate lies off the mean of the ones before
    it, back to the last restart and over up to span symbols, by more than
    the limit on some antenna."""
    found = [1]
    for s in range(2, max(finals) + 1):
        first = max(found[-1], s - span)
        mean = sum(finals[t] * np.exp(1j * np.angle(np.sum(np.conj(finals[t]) * finals[s - 1])))
                   for t in range(first, s)) / (s - first)
        current = finals[s] * np.exp(-1j * np.angle(np.sum(np.conj(mean) * finals[s])))
        change = np.mean(np.abs(current - mean) ** 2, axis=1)
        if np.max(change / noise) > CHANGE_LIMIT * (1.0 + 1.0 / (s - first)):
            found.append(s)
    return found


def running_mean(limit):
    """The gated mean as one running value per carrier, which the design
    could hold in a single memory: the mean is turned by the common phase
    onto each new final estimate, restarted where the new one lies too far
    off it, and moved towards the new one by 1 / m, m counting the symbols
    since the restart up to limit."""
    def channel_of(frame, s):
        key = ("running", limit)
        if key not in frame:
            finals = final_average(1)
            noise = frame["noise"]
            means, mean, count = {}, None, 0
            for t in range(1, len(frame["symbols"])):
                new = finals(frame, t)
                if mean is not None:
                    mean = mean * np.exp(1j * np.angle(np.sum(np.conj(mean) * new)))
                    change = np.mean(np.abs(new - mean) ** 2, axis=1)
                    if np.max(change / noise) > CHANGE_LIMIT * (1.0 + 1.0 / count):
                        mean = None
                if mean is None:
                    mean, count = new.copy(), 1
                else:
                    count = min(count + 1, limit)
                    mean = mean + (new - mean) / count
                means[t] = mean
            frame[key] = means
        return frame[key][s]
    return channel_of


def study_averaging():
    rng = np.random.default_rng(5)
    candidates = (
        ("ideal channel knowledge", None),
        ("pilots only, time interpolation 1", lambda f, s: f["pilot"][1][s]),
        ("the receiver's passes, time interpolation 1", soft(1)),
        ("passes, prior from the pass's input", final_average(1, "input")),
        ("pilots averaged over 8 per carrier, no pass", pilot_average(8, 0)),
        ("pilots averaged over 8 per carrier, passes", pilot_average(8, ITERATIONS)),
        ("final estimates averaged over 8 symbols", final_average(8)),
        ("final estimates averaged over 8, prior from input", final_average(8, "input")),
        ("final estimates averaged over 8 where the residual level is low",
         final_average(STATIC_SPAN, gate="level")),
        ("final estimates averaged over 8 while they change little",
         final_average(STATIC_SPAN, gate="estimates")),
        ("the same as a running mean, 1 / 8 at most", running_mean(STATIC_SPAN)),
    )
    cases = [("flat", n, snrs, 40) for n in (256, 1024)
             for snrs in ((20.0, 20.0), (20.0, 10.0), (20.0,))]
    cases += [("flat", 256, snrs, 8) for snrs in ((20.0, 20.0), (20.0, 10.0))]
    # 30 Hz to 1.6 kHz at 10 Msps, guard 1/16
    cases += [("faded", n, (20.0, 20.0), hertz * (n + n // 16) / 10.0e6)
              for n, spread in ((256, (30.0, 100.0, 500.0, 1600.0)), (1024, (30.0, 100.0, 500.0)))
              for hertz in spread]
    for kind, n, snrs, detail in cases:
        if kind == "flat":
            frames = flat_frames(rng, n, snrs, count=4 * 40 // detail, num_data=detail)
            total = 10 * np.log10(sum(10 ** (snr / 10) for snr in snrs))
            print(f"flat, N {n}, branch SNRs {'/'.join(f'{v:.0f}' for v in snrs)} dB, "
                  f"sum {total:.2f} dB, 64QAM, frames of {detail} data symbols", flush=True)
        else:
            frames = faded_flat_frames(rng, n, snrs, detail)
            print(f"faded, N {n}, two paths, Doppler {detail:.4f} per symbol, 20/20 dB, 64QAM",
                  flush=True)
        for name, channel_of in candidates:
            if channel_of is None:
                if kind == "flat":
                    channel_of = lambda f, s: f["channel"]  # noqa: E731
                else:
                    channel_of = lambda f, s: f["channels"][s]  # noqa: E731
            mer, ber = measure(frames, channel_of)
            print(f"  {name:66s} mer {mer:6.2f} dB  hard decisions "
                  f"{gaussian_snr(2, ber):6.2f} dB  ber {ber:.5f}", flush=True)
        taken = np.concatenate([f["spans"][1:] for f in frames])
        restarted = sum(len(f["restarts"]) - 1 for f in frames)
        print(f"  symbols that the residual level lets average: {np.mean(taken > 1) * 100:.0f}%, "
              f"restarts of the mean by the change of the estimates: {restarted} in "
              f"{sum(len(f['sent']) for f in frames)} symbols", flush=True)
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("kind", choices=["faded", "static", "combining", "averaging"])
    parser.add_argument("runs", nargs="*")
    args = parser.parse_args()
    if args.kind == "faded":
        if not args.runs:
            parser.error("faded needs run folders")
        return study_faded(args.runs)
    if args.kind == "combining":
        return study_combining()
    if args.kind == "averaging":
        return study_averaging()
    return study_static()


if __name__ == "__main__":
    sys.exit(main())
