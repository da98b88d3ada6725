#!/usr/bin/env python3
"""Cut runs of the detector model: where they end and where they are placed.

A frame (preamble, signaling symbol with a random codeword and two data
symbols) starts at a random sample from -(N/2 + G) to N/2 - 1 after the
restart of the running sums, so that the run on its preamble starts at the
first valid metric, on the plateau or on its trailing edge. It is
sent on one path or on the channel of the detector's unit testbench (a second
path at -6 dB up to G/2 late), to the two-antenna build, the one-antenna build
and the two-antenna build with antenna 1 in a 30 dB null. For every cut run
the script records its last sample against the first useful sample u, the
best level Q of the run and where its best sample lies,
places it by the Plateau rule of the Preamble detector
document, and prints the mean, the extremes and the share outside the allowed
error E for each case, then pooled over guards and channels, for the frames
that start on the plateau (u >= 0) and on the trailing edge (u < 0). With
--level-only the distance is taken from the best level alone.
"""
import argparse
import concurrent.futures
import json
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "dv" / "unit" / "detector"))
import prepare  # noqa: E402

ALLOWED = {8: 60, 9: 96, 10: 127}
BUILDS = {"two": (2, 51), "one": (1, 77), "null": (2, 51)}


def above_threshold(streams, log2n, threshold, antennas):
    """Metric comparison of every sample, as in the detector model."""
    n = 1 << log2n
    half = n // 2
    total = len(streams[0][1])
    shifts = prepare.level_shifts(streams, 0, antennas)
    c_re = np.zeros(total, dtype=np.int64)
    c_im = np.zeros(total, dtype=np.int64)
    e_cur = np.zeros(total, dtype=np.int64)
    e_half = np.zeros(total, dtype=np.int64)
    for a in range(antennas):
        re = prepare.normalized(streams[a][1], shifts)
        im = prepare.normalized(streams[a][2], shifts)
        hr = np.concatenate([np.zeros(half, dtype=np.int64), re[:total - half]])
        hi = np.concatenate([np.zeros(half, dtype=np.int64), im[:total - half]])
        c_re += re * hr + im * hi
        c_im += im * hr - re * hi
        e_cur += re * re + im * im
        e_half += hr * hr + hi * hi

    def window_sum(values):
        csum = np.cumsum(values)
        out = csum.copy()
        out[half:] = csum[half:] - csum[:total - half]
        return out

    p_re, p_im = window_sum(c_re), window_sum(c_im)
    r1, r2 = window_sum(e_cur), window_sum(e_half)
    either = r1 | r2
    length = np.zeros(total, dtype=np.int64)
    for b in range(64):
        length = np.where(either >> b != 0, b + 1, length)
    shift = np.maximum(0, length - 17)
    pr, pi = p_re >> shift, p_im >> shift
    e1, e2 = r1 >> shift, r2 >> shift
    power = pr * pr + pi * pi
    above = (e1 != 0) & (e2 != 0) & ((power << 16) >= threshold * threshold * e1 * e2)
    above[:n - 1] = False
    zero = (e1 == 0) | (e2 == 0) | (power == 0)
    excess = log2_fixed(e1) + log2_fixed(e2) - log2_fixed(power)
    level = np.where(zero, 255, np.clip(excess >> 4, 0, 255))
    return above, level


def log2_fixed(values):
    """Logarithm of the halves check, 8 fraction bits, of every element."""
    values = np.maximum(values, 1)
    msb = np.zeros(values.shape, dtype=np.int64)
    for b in range(1, 64):
        msb = np.where(values >> b != 0, b, msb)
    mantissa = np.where(msb >= 5, values >> np.maximum(msb - 5, 0),
                        values << np.maximum(5 - msb, 0)) & 31
    return 256 * msb + np.array(prepare.LOG_TABLE)[mantissa]


def cut_run(above, log2n, plateau_min):
    """First run of the trial when it is cut and long enough: its first and last sample."""
    n = 1 << log2n
    if not above[n - 1]:
        return None
    below = np.flatnonzero(~above[n - 1:])
    if len(below) == 0:
        return None
    last = n - 1 + int(below[0]) - 1
    if last - (n - 1) + 1 < max(1, plateau_min):
        return None
    return n - 1, last


def trial(job):
    log2n, guard_code, snr, build, channel, seed = job
    antennas, threshold = BUILDS[build]
    n = 1 << log2n
    guard = n >> (2 + guard_code)
    prepare.rng = np.random.default_rng(seed)
    lead = int(prepare.rng.integers(-(n // 2 + guard), n // 2))
    streams, truth = received(n, guard, snr, lead, channel == "two paths", build == "null")
    above, level = above_threshold(streams, log2n, threshold, antennas)
    run = cut_run(above, log2n, n // 8)
    if run is None:
        return None
    best = run[0] + int(np.argmin(level[run[0]:run[1] + 1]))
    return run[1] - truth[0][0], int(level[best]), run[1] - best, truth[0][0], best - run[0]


def pilot_sequence(count):
    state = 0x7FF
    bits = []
    for _ in range(count):
        bits.append((state >> 10) & 1)
        state = ((state << 1) & 0x7FF) | (((state >> 10) ^ (state >> 1)) & 1)
    return bits


def signaling_spectrum(n):
    """Pilot phase 0 and a random header codeword, repeated over the data carriers."""
    k_active = 3 * n // 4 + 1
    half = (k_active - 1) // 2
    w = pilot_sequence(k_active)
    codeword = prepare.rng.integers(0, 2, size=176 if n == 256 else 248)
    spectrum = np.zeros(n, dtype=complex)
    j = 0
    for c in range(k_active):
        if c % 12 == 0 or c == k_active - 1:
            value = 4.0 / 3.0 * (1 - 2 * w[c])
        else:
            value = (1 - 2 * int(codeword[j % len(codeword)])) * (1 - 2 * w[c])
            j += 1
        spectrum[(c - half) % n] = value
    return spectrum


def frame(n, guard):
    parts = [prepare.symbol(prepare.preamble_spectrum(n), guard),
             prepare.symbol(signaling_spectrum(n), guard)]
    for _ in range(2):
        parts.append(prepare.symbol(prepare.data_spectrum(n), guard))
    return np.concatenate(parts)


def received(n, guard, snr, lead, echo, null=False):
    """The frame from sample lead with CFO and noise, and a second path at -6 dB up to G/2 late.

    With null, the signal of antenna 1 is 30 dB down and its AGC brings its noise up to the
    level of antenna 0.
    """
    tx = frame(n, guard)
    cfo = prepare.rng.uniform(-0.9, 0.9)
    total = max(0, lead) + len(tx) + 2 * n
    tx = tx[max(0, -lead):]
    t = np.arange(len(tx)) + max(0, lead)
    streams = []
    for antenna in range(prepare.NUM_ANT):
        gain = 10 ** (-30 / 20) if null and antenna == 1 else 1.0
        clean = np.zeros(total, dtype=complex)
        path = np.exp(2j * np.pi * prepare.rng.uniform()) * tx
        if echo:
            delay = int(prepare.rng.integers(1, max(2, guard // 2)))
            late = np.concatenate([np.zeros(delay, dtype=complex), tx[:-delay]])
            path = (path + 0.5 * np.exp(2j * np.pi * prepare.rng.uniform()) * late) / np.sqrt(1.25)
        clean[max(0, lead):max(0, lead) + len(tx)] = path * np.exp(2j * np.pi * cfo * t / n)
        spread = 10 ** (-snr / 20)
        level = 40.0 * np.sqrt((1 + spread ** 2) / (gain ** 2 + spread ** 2))
        x = (gain * clean + spread * prepare.noise(total)) * level
        streams.append(prepare.quantize(x))
    return streams, [(lead + guard, cfo, guard)]


def cut_offset(level, span, lead, log2n, threshold):
    """Distance Dc of a cut run's end after the window that ends on u + N - 1."""
    excess = ((2048 - int(prepare.log2_fixed(threshold))) >> 3) - level
    index = excess - 4
    if SLOPE_RULE and lead < (1 << log2n) >> 4:
        # rho from the fall of the trailing edge, 2 rho / N per sample
        slope = (CUT_SLOPE[min(127, max(0, excess))] + 32 * (log2n - 1) -
                 (int(prepare.log2_fixed(span + 1)) >> 3))
        index = max(index, slope)
    index = min(127, max(0, index)) >> 1
    return (CUT_FRACTION[index] << log2n) >> 9


CUT_FRACTION = [round(256 * (1 - 2 ** (-(2 * k + 0.5) / 32))) for k in range(64)]
CUT_SLOPE = [round(32 * math.log2(2 ** (max(x, 0.5) / 32) - 1)) for x in range(128)]
SLOPE_RULE = True


def position_error(run, log2n, build):
    """Coarse position of a cut run less u - G/2, from its last sample less u."""
    end, level, span, _, lead = run
    n = 1 << log2n
    return end - (n - 1) - cut_offset(level, span, lead, log2n, BUILDS[build][1])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--trials", type=int, default=100, help="frames per case")
    parser.add_argument("--null-trials", type=int, default=500,
                        help="frames per case with antenna 1 in a null, at 0 dB")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--sizes", default="8,9,10")
    parser.add_argument("--builds", default="two,one,null")
    parser.add_argument("--save", help="file for the last samples and levels of every case")
    parser.add_argument("--level-only", action="store_true",
                        help="distance from the best level alone, without the trailing slope")
    parser.add_argument("--load", help="levels saved by --save, placed again without new frames")
    args = parser.parse_args()
    global SLOPE_RULE
    SLOPE_RULE = not args.level_only
    if args.load:
        pooled(json.loads(pathlib.Path(args.load).read_text()))
        return

    saved = []
    print("build N guard SNR channel: cut runs, last sample after u + N - 1 (mean, sd, in N), "
          "coarse error (mean, least, largest), share outside E")
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for build in args.builds.split(","):
            # few frames with a null antenna give a cut run at all
            snrs, trials = (0.0, 35.0), args.trials
            if build == "null":
                snrs, trials = (0.0,), args.null_trials
            for log2n in [int(s) for s in args.sizes.split(",")]:
                for guard_code in (0, 1, 2):
                    for snr in snrs:
                        for channel in ("one path", "two paths"):
                            case = (log2n, guard_code, snr, build, channel)
                            base = 100 * list(BUILDS).index(build) + 10 * log2n + guard_code
                            seed = (1000 * base + (500 if snr else 0) +
                                    (100000 if channel == "one path" else 0))
                            jobs = [case + (seed + k,) for k in range(trials)]
                            runs = [r for r in pool.map(trial, jobs, chunksize=10) if r is not None]
                            report(case, runs)
                            saved.append({"case": case, "runs": runs})
    if args.save:
        pathlib.Path(args.save).write_text(json.dumps(saved) + "\n")
    pooled(saved)


def pooled(saved):
    print("build N SNR start: cut runs, coarse error (mean, least, largest), share outside E")
    groups = {}
    for entry in saved:
        log2n, _, snr, build, _ = entry["case"]
        for run in entry["runs"]:
            start = "u < 0" if run[3] < 0 else "u >= 0"
            groups.setdefault((build, log2n, snr, start), []).append(
                position_error(run, log2n, build))
    for (build, log2n, snr, start), errors in sorted(groups.items()):
        errors = np.array(errors)
        outside = np.mean(np.abs(errors) > ALLOWED[log2n])
        print(f"{build:4s} {1 << log2n:4d} {snr:2.0f} dB {start:6s}: {len(errors):4d}, "
              f"{np.mean(errors):+4.0f} {np.min(errors):+4d} {np.max(errors):+4d}, "
              f"{100 * outside:.1f}%")


def report(case, runs):
    log2n, _, snr, build, channel = case
    n = 1 << log2n
    if not runs:
        print(f"{build:4s} {n:4d} 1/{4 << case[1]:<2d} {snr:2.0f} dB {channel:9s}: no cut run")
        return
    late = np.array([run[0] - (n - 1) for run in runs]) / n
    errors = np.array([position_error(run, log2n, build) for run in runs])
    outside = np.mean(np.abs(errors) > ALLOWED[log2n])
    print(f"{build:4s} {n:4d} 1/{4 << case[1]:<2d} {snr:2.0f} dB {channel:9s}: {len(runs):3d}, "
          f"{np.mean(late):.3f} {np.std(late):.3f}, {np.mean(errors):+6.1f} {np.min(errors):+4d} "
          f"{np.max(errors):+4d}, {100 * outside:.0f}%", flush=True)


if __name__ == "__main__":
    main()
