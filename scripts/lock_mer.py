#!/usr/bin/env python3
"""Post-equalizer MER of the sampling-clock and bad-symbol runs.

The runs are simulated with the equalizer probe of `make mer`. A sampling-clock
run (sco_*) is simulated again with the same seed and no offset, and its long
frame must keep its MER within 1.0 dB of that run. A bad-symbol run
(bad_symbol_*) must give the three symbols on each side of the bad ones a MER
within 1.0 dB of the frame's symbols further away.
"""
import argparse
import concurrent.futures
import copy
import pathlib
import re
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import mer_compare  # noqa: E402
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
DEFAULT_RUNS = "sco_256_p50,sco_256_m50,sco_1024_p50,sco_1024_m50,bad_symbol_single,bad_symbol_pair"
MARGIN = 1.0
BAD_SYMBOL = 10


def mean_mer(values):
    return -10 * np.log10(np.mean([10 ** (-v / 10) for v in values]))


def frame_of_length(rows, length):
    rows = [r for r in rows if r[1]["num_data"] == length]
    return rows[0] if rows else None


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
    args = parser.parse_args()

    wanted = args.only.split(",")
    tests = [t for t in run_tests.top_tests() if t["pass_name"] in wanted]
    runs = []
    for test in tests:
        runs.append(test)
        if test["pass_name"].startswith("sco_"):
            reference = copy.deepcopy(test)
            reference["name"] += ".no_offset"
            reference["args"] = [a for a in test["args"] if not a.startswith("+sco_ppm=")]
            reference["args"].append("+sco_ppm=0")
            runs.append(reference)
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    rows = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(mer_compare.run_one, t, args.sim, build, args.timeout) for t in runs]
        for job in concurrent.futures.as_completed(jobs):
            test, result, why = job.result()
            rows[test["name"]] = (result, why)

    failed = 0
    for test in tests:
        name = test["name"]
        result, why = rows[name]
        if not result:
            print(f"FAIL  {name}: {why or 'no frame measured'}")
            failed += 1
            continue
        length = 255 if test["pass_name"].startswith("sco_") else 24
        row = frame_of_length(result, length)
        if not row:
            print(f"FAIL  {name}: the frame of {length} data symbols was not measured")
            failed += 1
            continue
        _, sent, mer, per_symbol, _ = row
        if test["pass_name"].startswith("sco_"):
            reference, why = rows[name + ".no_offset"]
            reference = frame_of_length(reference or [], length)
            if not reference:
                print(f"FAIL  {name}: reference run without the offset: {why or 'no long frame'}")
                failed += 1
                continue
            ref_mer = reference[2]
            verdict = "pass" if mer >= ref_mer - MARGIN else "FAIL"
            print(f"{verdict}  {name}: L {sent['num_data']} mer {mer:.2f} dB, "
                  f"same run without the offset {ref_mer:.2f} dB, difference {mer - ref_mer:+.2f} dB")
        else:
            run = 2 if test["pass_name"].endswith("pair") else 1
            erased = erased_symbols(build / name / "sim.log")
            if erased is None:
                print(f"FAIL  {name}: no erased-symbol line in the simulation log")
                failed += 1
                continue
            # erased symbols carry no equalized value worth measuring
            bad = set(range(BAD_SYMBOL, BAD_SYMBOL + run)) | erased
            near = [s for s in range(BAD_SYMBOL - 3, BAD_SYMBOL + run + 3) if s not in bad]
            far = [s for s in per_symbol if s not in bad and s not in near]
            if not near or not far:
                print(f"FAIL  {name}: erased symbols {sorted(erased)} leave nothing to compare")
                failed += 1
                continue
            near_mer = mean_mer([per_symbol[s] for s in near])
            far_mer = mean_mer([per_symbol[s] for s in far])
            verdict = "pass" if near_mer >= far_mer - MARGIN else "FAIL"
            print(f"{verdict}  {name}: neighbours of the bad symbols {near_mer:.2f} dB, "
                  f"other symbols {far_mer:.2f} dB, difference {near_mer - far_mer:+.2f} dB")
        failed += verdict == "FAIL"
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
