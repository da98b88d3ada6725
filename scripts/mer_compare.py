#!/usr/bin/env python3
"""Post-equalizer MER of the receiver against the floating-point receiver.

Each selected run of dv/top/mer_runs.list is simulated with the equalizer
probe bound into the pass pipeline, the ADC sample log and the transmitter
record. The floating-point receiver then runs on the same samples with the
run's iterations and time interpolation. A frame fails when its MER is more
than the margin below the floating-point receiver's, and a run fails when a
frame after the warm-up frame is not measured by both (a gain run needs
20 of its frames). A run also fails on every failed comparison with the
model and every other failed check of the testbench, except its header, bit
error and erasure checks, which count channel errors under fading and are
printed as notes. Runs named
mer_gain_<group>_it<I>_ti<T> form a group whose iteration gain, the better
iterated MER over the better pilot-only MER, must reach the required gain.
Runs named mer_llr_cal_<case> skip the floating-point receiver and check
the calibration of the output LLRs instead: among the bits with |LLR| at or
above the confident level, the wrong ones must not exceed the bound on the
count that calibrated LLRs give.
"""
import argparse
import concurrent.futures
import json
import pathlib
import re
import shlex
import subprocess
import sys
import time

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "scripts"))
sys.path.insert(0, str(ROOT / "dv" / "model"))

import run_tests  # noqa: E402
import sim_checks  # noqa: E402
from float_rx import map_points  # noqa: E402

RUNS = ROOT / "dv" / "top" / "mer_runs.list"
PROBE = ROOT / "dv" / "top" / "lgn_mer_probe.sv"
EQ_SCALE = 2048.0
WARM_UP_FRAMES = 1
GAIN_FRAMES = 20
# the automatic time interpolation against the better forced setting
CHOICE_MARGIN = 0.3
# confident output bits (|LLR| of 20 LSB, 10 nats) and the bound on their wrong ones
CONFIDENT_LLR = 20
CAL_FACTOR = 4.0
CAL_SLACK = 5.0


def mer_runs():
    runs = []
    for line in RUNS.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = shlex.split(line)
        runs.append({
            "name": words[0],
            "filelist": ROOT / "dv" / "top" / "tb.f",
            "dpi": sorted((ROOT / "dv" / "model").glob("*.cc")),
            "seed": int(words[1]),
            "args": words[2:],
        })
    return runs


def plusarg(args, name, default):
    for arg in args:
        if arg.startswith(f"+{name}="):
            return int(arg.split("=", 1)[1])
    return default


def read_probe(path):
    """Equalized data carriers, grouped into frames by the frame-start flag,
    each with the radio's sample index at its first carrier."""
    frames, current = [], None
    for line in path.read_text().splitlines():
        start, sym, carrier, re_part, im_part, _, sample = (int(v) for v in line.split())
        if start:
            current = {"sample": sample, "symbols": {}}
            frames.append(current)
        if current is None:
            continue
        current["symbols"].setdefault(sym, {})[carrier] = complex(re_part, im_part) / EQ_SCALE
    return frames


def arrived(sent, sample):
    """Whether a frame's first data symbol had begun to arrive."""
    return sent["symbols"][2]["start"] <= sample


def frame_mer(frame, sent, symbols=None):
    """MER of a delivered frame against the transmitted points, over all its
    data symbols or the ones given."""
    error, power = 0.0, 0.0
    for s in symbols or range(1, sent["num_data"] + 1):
        record = sent["symbols"][s + 1]
        points = map_points(sent["constellation"], np.array(record["bits"]))
        got = frame["symbols"].get(s, {})
        x = np.array([got.get(c, 0.0) for c in record["carriers"]])
        error += float(np.sum(np.abs(x - points) ** 2))
        power += float(np.sum(np.abs(points) ** 2))
    return 10 * np.log10(power / max(error, 1e-30))


def float_mer(samples, record, iterations, time_interp, channel):
    """The floating-point receiver's MER per frame, and with ideal channel
    knowledge where the radio logged the true channel."""
    command = [sys.executable, str(ROOT / "dv" / "model" / "float_rx.py"), str(samples),
               str(record), "--iterations", str(iterations), "--time-interp", str(time_interp)]
    if channel.exists():
        command += ["--channel", str(channel)]
    result = subprocess.run(command, capture_output=True, text=True)
    mers, ideals = {}, {}
    for line in result.stdout.splitlines():
        match = re.match(r"frame (\d+): .* mer ([-\d.]+) dB", line)
        if match:
            mers[int(match.group(1))] = float(match.group(2))
        match = re.match(r"frame (\d+): .* ideal ([-\d.]+) dB", line)
        if match:
            ideals[int(match.group(1))] = float(match.group(2))
    return mers, ideals, result.returncode


def calibration(text):
    """Confident bits, their wrong ones and the count of wrong ones that
    calibrated LLRs give, from the scoreboard's bits by |LLR|, or None."""
    match = re.search(r"^stats: checked/wrong bits by \|LLR\|:(.*)$", text, re.M)
    if not match:
        return None
    confident, wrong, expected = 0, 0, 0.0
    for bits, errors, magnitude in ((int(b), int(e), int(m)) for m, b, e in
                                    re.findall(r"(\d+):(\d+)/(\d+)", match.group(1))):
        if magnitude < CONFIDENT_LLR:
            continue
        confident += bits
        wrong += errors
        # one LSB is half a nat
        expected += bits / (1.0 + np.exp(magnitude / 2.0))
    return confident, wrong, expected


def float_calibration(samples, record, iterations, time_interp):
    """The same counts for the floating-point receiver's LLRs on the run's
    samples, summed over its frames, or None."""
    command = [sys.executable, str(ROOT / "dv" / "model" / "float_rx.py"), str(samples),
               str(record), "--iterations", str(iterations), "--time-interp", str(time_interp)]
    result = subprocess.run(command, capture_output=True, text=True)
    found = re.findall(r"confident (\d+)/(\d+) expected ([\d.]+)", result.stdout)
    if result.returncode != 0 or not found:
        return None
    return (sum(int(f[1]) for f in found), sum(int(f[0]) for f in found),
            sum(float(f[2]) for f in found))


def mean_mer(values):
    """MER of the mean error power of frames measured alike."""
    return -10 * np.log10(np.mean([10 ** (-v / 10) for v in values]))


def run_one(run, sim, build, timeout):
    start_time = time.time()
    out = build / run["name"]
    out.mkdir(parents=True, exist_ok=True)
    rtl, tbf = out / "rtl.f", out / "tb.f"
    run_tests.absolute_list(ROOT / "rtl" / "lgn.f", rtl)
    run_tests.absolute_list(run["filelist"], tbf)
    samples, record, probe = out / "samples.bin", out / "record.json", out / "equalized.txt"
    channel = out / "channel.bin"
    for path in (samples, record, probe, channel):
        path.unlink(missing_ok=True)
    command = shlex.split(sim) + ["-f", str(rtl), "-f", str(tbf), str(PROBE)]
    command += run_tests.dpi_arguments(run["dpi"], build)
    command += ["--top", "tb_top", "--top", "lgn_mer_bind", "--seed", str(run["seed"])]
    command += run["args"] + [f"+sample_log={samples}", f"+record={record}",
                              f"+mer_log={probe}", f"+channel_log={channel}"]
    result = {"run": run, "rows": [], "missing": [], "why": "", "sim": "",
              "checks": ([], [], [])}
    with (out / "sim.log").open("w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=out,
                           timeout=timeout)
        except subprocess.TimeoutExpired:
            result["why"] = f"wall-clock time-out after {timeout} s"
            return result
    text = (out / "sim.log").read_text(errors="replace")
    verdicts = [line for line in text.splitlines()
                if line.startswith("PASS ") or line.startswith("FAIL ")]
    result["sim"] = verdicts[-1] if verdicts else "no result line"
    result["checks"] = sim_checks.classify(text)
    result["losses"] = sim_checks.lock_losses(text)
    choice = re.search(r"(\d+) data streams chosen linear and (\d+) chosen without", text)
    result["choice"] = (int(choice.group(1)), int(choice.group(2))) if choice else None
    if not verdicts:
        result["checks"][2].append("no result line")
    if run["name"].startswith("mer_llr_cal_"):
        result["calibration"] = calibration(text)
        if result["calibration"] is None:
            result["why"] = "no count of bits by |LLR| in the log"
        if samples.exists() and record.exists():
            result["float_calibration"] = float_calibration(
                samples, record, plusarg(run["args"], "iterations", 0),
                plusarg(run["args"], "time_interp", 1))
        result["seconds"] = time.time() - start_time
        return result
    if not record.exists() or not probe.exists():
        result["why"] = "no record or probe output"
        return result

    sent = json.loads(record.read_text())
    iterations = plusarg(run["args"], "iterations", 0)
    time_interp = plusarg(run["args"], "time_interp", 1)
    reference, ideal, code = float_mer(samples, record, iterations, time_interp, channel)
    if code != 0:
        result["why"] = f"floating-point receiver exit code {code}"
        return result

    # Each delivered frame is matched to the transmitted frame of its length,
    # among the next four that had arrived when it left, whose points it fits
    # best. A frame lost before it then cannot shift the rest, even at a MER
    # too low to tell frames apart by their points alone.
    measured, tails, index = {}, {}, 0
    for frame in read_probe(probe):
        if not frame["symbols"]:
            continue
        length = max(frame["symbols"])
        candidates = [i for i in range(index, min(index + 4, len(sent["frames"])))
                      if sent["frames"][i]["num_data"] == length
                      and arrived(sent["frames"][i], frame["sample"])]
        if not candidates:
            continue
        best = max(candidates, key=lambda i: frame_mer(frame, sent["frames"][i]))
        measured[best] = frame_mer(frame, sent["frames"][best])
        if length > 1:
            tails[best] = (frame_mer(frame, sent["frames"][best], [length]),
                           frame_mer(frame, sent["frames"][best], range(1, length)))
        index = best + 1
    for i, frame in enumerate(sent["frames"]):
        if i < WARM_UP_FRAMES:
            continue
        if i in measured and i in reference:
            result["rows"].append((i, frame, measured[i], reference[i], ideal.get(i),
                                   tails.get(i)))
        else:
            result["missing"].append(i)
    result["seconds"] = time.time() - start_time
    return result


def gain_groups(results):
    """Per group and (iterations, time interpolation): frame -> (design, float) MER."""
    groups = {}
    for result in results:
        match = re.match(r"(mer_gain_.*)_it(\d)_ti(\d)$", result["run"]["name"])
        sent = len(result["rows"]) + len(result["missing"])
        if match and not result["why"] and len(result["rows"]) >= min(GAIN_FRAMES, sent) > 0:
            key = (int(match.group(2)), int(match.group(3)))
            groups.setdefault(match.group(1), {})[key] = {
                row[0]: (row[2], row[3], row[4]) for row in result["rows"]}
    return groups


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", default=str(ROOT / "build" / "mer"))
    parser.add_argument("--only", default="",
                        help="run name prefixes, comma-separated (default: every run but the "
                        "short CI versions and the diagnostic runs)")
    parser.add_argument("--margin", type=float, default=1.0)
    parser.add_argument("--gain", type=float, default=1.5)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200)
    args = parser.parse_args()

    if args.only:
        runs = run_tests.select(mer_runs(), args.only.split(","), lambda r: r["name"])
    else:
        runs = [r for r in mer_runs() if "_ci_" not in r["name"] and "_diag_" not in r["name"]]
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    if not runs:
        print("no run selected")
        return 1

    # a listed run or gain group is reported with its reason and does not fail the target
    known = run_tests.known_failures()
    failed = 0
    results = []

    def count_failure(name):
        nonlocal failed
        reason = known.get(f"mer.{name}")
        if reason:
            print(f"known {name}: {reason}", flush=True)
        else:
            failed += 1
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for result in run_tests.run_by_build(pool, runs, run_one, args.sim, build, args.timeout):
            results.append(result)
            name = result["run"]["name"]
            if result["why"]:
                print(f"FAIL  {name}: {result['why']} ({result['sim']})", flush=True)
                count_failure(name)
                continue
            if "calibration" in result:
                confident, wrong, expected = result["calibration"]
                bound = CAL_FACTOR * expected + CAL_SLACK
                verdict = "FAIL" if wrong > bound else "pass"
                print(f"{verdict}  {name}: {wrong} of {confident} bits at |LLR| >= "
                      f"{CONFIDENT_LLR} wrong, {expected:.2f} expected of calibrated LLRs, "
                      f"bound {bound:.1f}; {result['seconds']:.0f} s", flush=True)
                if verdict == "FAIL":
                    count_failure(name)
                reference = result.get("float_calibration")
                if reference:
                    print(f"note  {name}: floating point {reference[1]} of {reference[0]} bits "
                          f"at |LLR| >= {CONFIDENT_LLR} wrong, {reference[2]:.2f} expected",
                          flush=True)
                else:
                    print(f"note  {name}: no count from the floating-point receiver", flush=True)
                model, _, other = result["checks"]
                if model or other:
                    print(f"FAIL  {name}: {len(model)} model comparisons and {len(other)} "
                          f"other testbench checks failed: {sim_checks.first(model + other, 4)}",
                          flush=True)
                    count_failure(f"{name}.model")
                continue
            worst = None
            for index, sent, mer, reference, _, _ in result["rows"]:
                difference = mer - reference
                mark = "  below margin" if difference < -args.margin else ""
                print(f"{name} frame {index}: constellation {sent['constellation']} "
                      f"L {sent['num_data']} mer {mer:.2f} dB float {reference:.2f} dB "
                      f"difference {difference:+.2f} dB{mark}")
                worst = difference if worst is None else min(worst, difference)
            problems = []
            sent = len(result["rows"]) + len(result["missing"])
            # a gain run averages over 20 frames and sends a spare two, because a
            # header can fail in a deep fade on both antennas
            need = min(GAIN_FRAMES, sent) if name.startswith("mer_gain_") else sent
            if result["missing"]:
                text = f"frames {result['missing']} not measured by both receivers"
                if len(result["rows"]) < need:
                    problems.append(text)
                else:
                    print(f"note  {name}: {text}", flush=True)
            if not result["rows"]:
                problems.append("no frame measured")
            elif worst < -args.margin:
                problems.append(f"a frame {-worst:.2f} dB below the floating-point receiver")
            verdict = "FAIL" if problems else "pass"
            if problems:
                count_failure(name)
            summary = ""
            if result["rows"]:
                design = mean_mer([row[2] for row in result["rows"]])
                floating = mean_mer([row[3] for row in result["rows"]])
                summary = (f"mer {design:.2f} dB, float {floating:.2f} dB, difference "
                           f"{design - floating:+.2f} dB over {len(result['rows'])} frames, "
                           f"worst frame {worst:+.2f} dB, ")
            print(f"{verdict}  {name}: {summary}{result.get('seconds', 0):.0f} s"
                  f"{'; ' + '; '.join(problems) if problems else ''}", flush=True)
            model, channel, other = result["checks"]
            # a loss of lock erases symbols too, so it is named beside the channel notes
            if result.get("losses"):
                print(f"note  {name}: LOCK_LOSS reads {result['losses']}", flush=True)
            if channel:
                print(f"note  {name}: {len(channel)} channel checks failed: "
                      f"{sim_checks.first(channel)}", flush=True)
            if model or other:
                print(f"FAIL  {name}: {len(model)} model comparisons and {len(other)} other "
                      f"testbench checks failed: {sim_checks.first(model + other, 4)}",
                      flush=True)
                count_failure(f"{name}.model")

    # automatic time interpolation against both forced settings on the same seed
    settings = {}
    for result in results:
        match = re.match(r"(mer_(?:ti|dr1\d)_.*)_ti(\d)$", result["run"]["name"])
        if match and result["rows"] and not result["why"]:
            settings.setdefault(match.group(1), {})[int(match.group(2))] = result
    for group in sorted(settings):
        runs_of_group = settings[group]
        auto = runs_of_group.get(2)
        if auto is None:
            continue
        common = set.intersection(*({row[0] for row in r["rows"]} for r in runs_of_group.values()))
        figures = {t: mean_mer([row[2] for row in r["rows"] if row[0] in common])
                   for t, r in runs_of_group.items()}
        choice = auto.get("choice")
        chosen = f", {choice[1]} of {sum(choice)} data symbols without time interpolation" \
            if choice else ""
        forced = [figures[t] for t in (0, 1) if t in figures]
        problems = []
        if forced and figures[2] < max(forced) - CHOICE_MARGIN:
            problems.append(f"automatic choice {max(forced) - figures[2]:.2f} dB below the "
                            f"better forced setting")
        # two equal paths beyond N/12 samples must keep linear interpolation
        if group.startswith("mer_dr17_") and (choice is None or choice[1] != 0):
            problems.append("frequency-only interpolation was chosen" if choice
                            else "no count of the choice in the log")
        # the last data symbol against the frame's others, where its pilots are held
        tails = {}
        for t, r in runs_of_group.items():
            pairs = [row[5] for row in r["rows"] if row[0] in common and row[5]]
            if pairs:
                tails[t] = (mean_mer([p[0] for p in pairs]), mean_mer([p[1] for p in pairs]))
        if group.startswith("mer_dr18_") and 2 in tails and tails[2][0] < tails[2][1] - args.margin:
            problems.append(f"last symbol {tails[2][1] - tails[2][0]:.2f} dB below the others "
                            f"with the automatic choice")
        line = ", ".join(f"ti{t} {figures[t]:.2f}" for t in sorted(figures))
        tail_line = "; last symbol/others " + ", ".join(
            f"ti{t} {tails[t][0]:.2f}/{tails[t][1]:.2f}" for t in sorted(tails)) if tails else ""
        verdict = "FAIL" if problems else "pass"
        print(f"{verdict}  {group}: design MER {line} dB over {len(common)} frames{chosen}"
              f"{tail_line}{'; ' + '; '.join(problems) if problems else ''}", flush=True)
        if problems:
            count_failure(group)

    # iteration gain per group: the better iterated run over the better pilot-only run
    measured = gain_groups(results)
    groups = sorted({m.group(1) for m in (re.match(r"(mer_gain_.*)_it\d_ti\d$", r["name"])
                                          for r in runs) if m})
    for group in groups:
        runs_of_group = measured.get(group, {})
        wanted = [(3, 1), (3, 0), (0, 1), (0, 0)]
        if any(key not in runs_of_group for key in wanted):
            print(f"FAIL  {group}: gain not measured, runs {sorted(runs_of_group)} of {wanted}")
            count_failure(group)
            continue
        # the four runs see the same samples, and only frames measured in all count
        common = set.intersection(*(set(runs_of_group[key]) for key in wanted))
        if not common:
            print(f"FAIL  {group}: no frame measured in all four runs")
            count_failure(group)
            continue
        figures = {key: tuple(mean_mer([runs_of_group[key][f][which] for f in common])
                              for which in (0, 1)) for key in wanted}
        line = ", ".join(f"it{i} ti{t} {figures[(i, t)][0]:.2f}/{figures[(i, t)][1]:.2f}"
                         for i, t in wanted)
        gains = []
        for which in (0, 1):
            iterated = max(figures[(3, 1)][which], figures[(3, 0)][which])
            pilot_only = max(figures[(0, 1)][which], figures[(0, 0)][which])
            gains.append(iterated - pilot_only)
        need = min(GAIN_FRAMES, min(len(runs_of_group[key]) for key in wanted))
        verdict = "pass" if gains[0] >= args.gain and len(common) >= need else "FAIL"
        print(f"{verdict}  {group}: iteration gain {gains[0]:+.2f} dB, floating point "
              f"{gains[1]:+.2f} dB over {len(common)} frames (design/float dB: {line})",
              flush=True)
        # ideal channel knowledge in the floating-point receiver, on the same frames
        ideals = [runs_of_group[(0, 0)][f][2] for f in sorted(common)]
        if all(value is not None for value in ideals):
            ideal = mean_mer(ideals)
            pilot_only = max(figures[(0, 1)][1], figures[(0, 0)][1])
            print(f"note  {group}: ideal channel knowledge {ideal:.2f} dB, "
                  f"{ideal - pilot_only:+.2f} dB over the better pilot-only floating-point "
                  f"figure; the design's iteration gain is {gains[0] / max(ideal - pilot_only, 1e-9):.0%} "
                  f"of it", flush=True)
        else:
            print(f"note  {group}: no true channel logged for every frame, so no ideal figure",
                  flush=True)
        if verdict == "FAIL":
            count_failure(group)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
