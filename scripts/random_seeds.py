#!/usr/bin/env python3
"""Runs the constrained-random top-level test on a range of seeds."""
import argparse
import concurrent.futures
import pathlib
import sys

import run_tests


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", default=str(run_tests.ROOT / "build" / "random"))
    parser.add_argument("--first", type=int, default=1000)
    parser.add_argument("--count", type=int, default=40)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--long", action="store_true", help="frames of up to 128 data symbols")
    args = parser.parse_args()

    tests = []
    for seed in range(args.first, args.first + args.count):
        name = f"random_s{seed}"
        extra = ["+long"] if args.long else []
        tests.append(run_tests.top_test(f"top.{name}", name, seed,
                                        ["-GNUM_ANT=2", f"+test={name}"] + extra))
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_tests.run_one, t, args.sim, "", build, args.timeout) for t in tests]
        for job in concurrent.futures.as_completed(jobs):
            test, ok, why, seconds = job.result()
            log = build / test["name"] / "sim.log"
            scenario = next((line[len("scenario: "):] for line in
                             log.read_text(errors="replace").splitlines()
                             if line.startswith("scenario: ")), "no scenario line")
            print(f"{'pass' if ok else 'FAIL'}  seed {test['seed']} ({seconds:.0f} s): {scenario}",
                  flush=True)
            if not ok:
                print(f"      {why}, log {log}", flush=True)
                failed.append(test["seed"])
    print(f"{len(tests) - len(failed)} of {len(tests)} seeds passed"
          + (f", failed: {' '.join(str(s) for s in sorted(failed))}" if failed else ""))
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
