#!/usr/bin/env python3
"""Combining at the top level against ideal maximal-ratio combining.

Runs every combining and deep-null line of dv/top/tests_random.list, and a
one-antenna run of each size for the single-branch figure, with more frames
and several seeds, and prints the figures each run reports: the MER, and for
the combining runs the SNR that the hard decisions imply, on which the
testbench judges them. A run fails on any failed check of the testbench, and
a failed comparison with the model is named as such.
"""
import argparse
import concurrent.futures
import pathlib
import re
import shlex
import sys

import run_tests
import sim_checks

SUMMARY = re.compile(r"^(combining|null): (.*)$")


def reference_runs():
    runs = []
    for size in (8, 10):
        name = f"combining_flat_{1 << size}_one_antenna"
        runs.append((name, ["-GNUM_ANT=1", f"+test={name}", "--top", "lgn_mer_bind",
                            "+mer_log=equalized.txt", f"+log2n={size}", "+guard=2", "+paths=1",
                            "+snr0=20", "+const=2", "+num_data=8", "+iterations=3"]))
    return runs


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", default=str(run_tests.ROOT / "build" / "combining"))
    parser.add_argument("--seeds", type=int, default=3)
    parser.add_argument("--frames", type=int, default=6)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    runs = []
    listing = run_tests.ROOT / "dv" / "top" / "tests_random.list"
    for line in listing.read_text().splitlines():
        words = shlex.split(line.split("#", 1)[0])
        if words and (words[0].startswith("combining_") or words[0].startswith("deep_null_")):
            runs.append((words[0], words[2:]))
    runs += reference_runs()

    tests = []
    for name, words in runs:
        for seed in range(1, args.seeds + 1):
            # a repeated plusarg would not count, because the testbench reads the first
            if name.startswith("combining_"):
                words = [w for w in words if not w.startswith("+frames=")]
                words.append(f"+frames={args.frames}")
            tests.append(run_tests.top_test(f"top.{name}.{seed}", name, 500 + seed, words))
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_tests.run_one, t, args.sim, "", build, args.timeout) for t in tests]
        for job in concurrent.futures.as_completed(jobs):
            test, ok, why, seconds = job.result()
            log = build / test["name"] / "sim.log"
            figures = [m.group(0) for m in map(SUMMARY.match, log.read_text(
                errors="replace").splitlines()) if m and "dB" in m.group(2)
                and ("ideal" in m.group(2) or "alone" in m.group(2))]
            print(f"{'pass' if ok else 'FAIL'}  {test['name']} seed {test['seed']}: "
                  + ("; ".join(figures) if figures else "no figure"), flush=True)
            if not ok:
                model, channel, other = sim_checks.classify(log.read_text(errors="replace")) \
                    if log.exists() else ([], [], [])
                if model:
                    why = f"{len(model)} model comparisons failed: {sim_checks.first(model)}"
                elif channel or other:
                    why = sim_checks.first(other + channel)
                print(f"      {why}", flush=True)
                failed += 1
    print(f"{len(tests) - failed} of {len(tests)} runs pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
