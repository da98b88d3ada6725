#!/usr/bin/env python3
"""Post-equalizer MER of the sampling-clock and bad-symbol runs.

The runs are simulated with the equalizer probe of `make mer` bound into the
pass pipeline. A sampling-clock run (sco_*) is simulated again with the same
seed and no offset, and its long frame must keep its MER within 1.0 dB of that
run. The long frame has 255 symbols, or with --ci the run's own length from
its list line, which CI shortens at N = 1024. A bad-symbol run (bad_symbol_*)
must give the three symbols on each side of the bad ones a MER within 1.0 dB of
the frame's symbols further away. The held-symbol runs (bad_symbol_held_*)
are bad-symbol runs under fading whose neighbours hold pilots over the bad
symbol, one with three iterations and one without on the same seed: the
neighbours' MER with the iterations must not be below that without them.
Every run, the one without the offset included, also fails on a failed
comparison with the model or any other failed check of the testbench but
its header, bit error and erasure checks.
"""
import argparse
import concurrent.futures
import copy
import json
import pathlib
import re
import shlex
import subprocess
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "dv" / "model"))

import run_tests  # noqa: E402
import sim_checks  # noqa: E402
from float_rx import map_points  # noqa: E402

ROOT = run_tests.ROOT
PROBE = ROOT / "dv" / "top" / "lgn_mer_probe.sv"
EQ_SCALE = 2048.0
DEFAULT_RUNS = ("sco_256_p50,sco_256_m50,sco_1024_p50,sco_1024_m50,bad_symbol_single,"
                "bad_symbol_pair,bad_symbol_held_1024_it0,bad_symbol_held_1024_it3")
MARGIN = 1.0
BAD_SYMBOL = 10


def simulate(test, sim, build, timeout):
    out = build / test["name"]
    out.mkdir(parents=True, exist_ok=True)
    rtl, tbf = out / "rtl.f", out / "tb.f"
    run_tests.absolute_list(ROOT / "rtl" / "lgn.f", rtl)
    run_tests.absolute_list(test["filelist"], tbf)
    record, probe = out / "record.json", out / "equalized.txt"
    for path in (record, probe):
        path.unlink(missing_ok=True)
    command = shlex.split(sim) + ["-f", str(rtl), "-f", str(tbf), str(PROBE)]
    command += run_tests.dpi_arguments(test["dpi"], build)
    command += ["--top", "tb_top", "--top", "lgn_mer_bind", "--seed", str(test["seed"])]
    command += test["args"] + [f"+record={record}", f"+mer_log={probe}"]
    with (out / "sim.log").open("w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=out,
                           timeout=timeout)
        except subprocess.TimeoutExpired:
            return test, None, f"wall-clock time-out after {timeout} s"
    if not record.exists() or not probe.exists():
        return test, None, "no record or probe output"
    return test, (json.loads(record.read_text()), probe, out / "sim.log"), ""


def probe_frames(path):
    """Equalized data carriers per delivered frame, by symbol and carrier."""
    frames, current = [], None
    for line in path.read_text().splitlines():
        fields = [int(v) for v in line.split()]
        start, sym, carrier, re_part, im_part = fields[:5]
        if start:
            current = {}
            frames.append(current)
        if current is not None:
            current.setdefault(sym, {})[carrier] = complex(re_part, im_part) / EQ_SCALE
    return frames


def symbol_mers(frame, sent):
    mers = {}
    for s in range(1, sent["num_data"] + 1):
        if s not in frame:
            continue
        record = sent["symbols"][s + 1]
        points = map_points(sent["constellation"], np.array(record["bits"]))
        x = np.array([frame[s].get(c, 0.0) for c in record["carriers"]])
        error = float(np.sum(np.abs(x - points) ** 2))
        mers[s] = 10 * np.log10(float(np.sum(np.abs(points) ** 2)) / max(error, 1e-30))
    return mers


def frame_of_length(result, length):
    """Per-symbol MER of the delivered frame of the given length."""
    sent, probe, _ = result
    record = [f for f in sent["frames"] if f["num_data"] == length]
    frames = [f for f in probe_frames(probe) if f and max(f) == length]
    if len(record) != 1 or len(frames) != 1:
        return None
    return symbol_mers(frames[0], record[0])


def mean_mer(values):
    return -10 * np.log10(np.mean([10 ** (-v / 10) for v in values]))


def erased_symbols(log):
    """Symbols the scoreboard saw erased, from the line the bad-symbol test prints."""
    for line in log.read_text(errors="replace").splitlines():
        match = re.match(r"bad symbols: .* erased symbols([\d ]*)$", line)
        if match:
            return {int(v) for v in match.group(1).split()}
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", default=str(ROOT / "build" / "lock_mer"))
    parser.add_argument("--only", default=DEFAULT_RUNS)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=3600)
    parser.add_argument("--ci", action="store_true",
                        help="keep each sampling-clock run's own frame length")
    args = parser.parse_args()

    wanted = args.only.split(",")
    tests = run_tests.select(run_tests.top_tests(), wanted, lambda t: t["pass_name"], prefix=False)
    runs = []
    for test in tests:
        runs.append(test)
        test["length"] = 24
        if test["pass_name"].startswith("sco_"):
            # the full frame of 255 symbols, which CI shortens at N = 1024
            test["length"] = 255
            if args.ci:
                for arg in test["args"]:
                    if arg.startswith("+sco_symbols="):
                        test["length"] = int(arg.partition("=")[2])
            else:
                test["args"] = [a for a in test["args"]
                                if not a.startswith(("+sco_symbols=", "+watchdog="))]
                test["args"] += ["+sco_symbols=255", "+watchdog=6000000"]
            reference = copy.deepcopy(test)
            reference["name"] += ".no_offset"
            reference["args"] = [a for a in test["args"] if not a.startswith("+sco_ppm=")]
            reference["args"].append("+sco_ppm=0")
            runs.append(reference)
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    results, neighbours = {}, {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, result, why in run_tests.run_by_build(pool, runs, simulate, args.sim, build,
                                                        args.timeout):
            results[test["name"]] = (result, why)

    # a listed run is reported with its reason and does not fail the target
    known = run_tests.known_failures()
    failed = 0
    for test in runs:
        name = test["name"]
        short = name.removeprefix("top.")
        log = build / name / "sim.log"
        text = log.read_text(errors="replace") if log.exists() else ""
        model, channel, other = sim_checks.classify(text)
        if not re.search(rf"^(PASS|FAIL) {re.escape(test['pass_name'])}\b", text, re.M):
            other.append("no result line")
        if channel:
            print(f"note  {short}: {len(channel)} channel checks failed: "
                  f"{sim_checks.first(channel)}")
        if model or other:
            print(f"FAIL  {short}: {len(model)} model comparisons and {len(other)} other "
                  f"testbench checks failed: {sim_checks.first(model + other, 4)}")
            reason = known.get(f"lockmer.{short}.model")
            if reason:
                print(f"known {short}.model: {reason}")
            else:
                failed += 1

    for test in tests:
        name = test["name"]
        result, why = results[name]
        length = test["length"]
        mers = frame_of_length(result, length) if result else None
        if not mers:
            print(f"FAIL  {name}: the frame of {length} data symbols was not measured {why}")
            failed += 1
            continue
        if test["pass_name"].startswith("sco_"):
            reference, why = results[name + ".no_offset"]
            reference = frame_of_length(reference, length) if reference else None
            if not reference:
                print(f"FAIL  {name}: the run without the offset gave no long frame {why}")
                failed += 1
                continue
            mer, ref_mer = mean_mer(mers.values()), mean_mer(reference.values())
            verdict = "pass" if mer >= ref_mer - MARGIN else "FAIL"
            print(f"{verdict}  {name}: mer {mer:.2f} dB over {len(mers)} symbols, same run "
                  f"without the offset {ref_mer:.2f} dB, difference {mer - ref_mer:+.2f} dB")
        else:
            run = 2 if test["pass_name"].endswith("pair") else 1
            erased = erased_symbols(result[2])
            if erased is None:
                print(f"FAIL  {name}: no erased-symbol line in the simulation log")
                failed += 1
                continue
            # erased symbols carry no equalized value worth measuring
            bad = set(range(BAD_SYMBOL, BAD_SYMBOL + run)) | erased
            near = [s for s in range(BAD_SYMBOL - 3, BAD_SYMBOL + run + 3)
                    if s not in bad and s in mers]
            far = [s for s in mers if s not in bad and s not in near]
            if not near or not far:
                print(f"FAIL  {name}: erased symbols {sorted(erased)} leave nothing to compare")
                failed += 1
                continue
            near_mer = mean_mer([mers[s] for s in near])
            far_mer = mean_mer([mers[s] for s in far])
            neighbours[test["pass_name"]] = near_mer
            verdict = "pass" if near_mer >= far_mer - MARGIN else "FAIL"
            print(f"{verdict}  {name}: neighbours of the bad symbols {near_mer:.2f} dB, "
                  f"other symbols {far_mer:.2f} dB, difference {near_mer - far_mer:+.2f} dB")
        if verdict == "FAIL":
            reason = known.get(f"lockmer.{test['pass_name']}")
            if reason:
                print(f"known {name}: {reason}")
            else:
                failed += 1

    # iterations must not make the held neighbours worse
    for name, mer in sorted(neighbours.items()):
        if not name.startswith("bad_symbol_held_") or not name.endswith("_it3"):
            continue
        without = neighbours.get(name.removesuffix("_it3") + "_it0")
        if without is None:
            print(f"FAIL  {name}: the run without iterations gave no figure")
            failed += 1
            continue
        verdict = "pass" if mer >= without else "FAIL"
        print(f"{verdict}  {name}: neighbours of the bad symbol {mer:.2f} dB with three "
              f"iterations, {without:.2f} dB without, difference {mer - without:+.2f} dB")
        if verdict == "FAIL":
            reason = known.get(f"lockmer.{name}.iterations")
            if reason:
                print(f"known {name}.iterations: {reason}")
            else:
                failed += 1
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
