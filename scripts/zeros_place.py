#!/usr/bin/env python3
"""Zeros and noise dropouts at random places in the data symbols, on many seeds.

Each configuration runs the top-level zeros_place test on consecutive seeds
from its own block. Every run holds six frames with one 200-sample span
each. The frames that sent a symbol with wrong bits at |LLR| >= 20 are
printed with the span's place, and a run that failed another check (the
model comparison, the beat order, the clean last frame) is named as such.
"""
import argparse
import concurrent.futures
import pathlib
import sys

import run_tests

ROOT = run_tests.ROOT

# label, FFT size exponent, guard code, form, first seed
CONFIGURATIONS = [
    ("256_g4", 8, 0, "zeros", 20000),
    ("256_g16", 8, 2, "zeros", 21000),
    ("1024_g16", 10, 2, "zeros", 22000),
    ("256_g4_noise", 8, 0, "noise", 23000),
    ("256_g16_noise", 8, 2, "noise", 24000),
    ("1024_g16_noise", 10, 2, "noise", 25000),
]


def make_test(label, log2n, guard, form, seed):
    name = f"zeros_place_{label}_{seed}"
    args = ["-GNUM_ANT=2", f"+test={name}", f"+log2n={log2n}", f"+guard={guard}", "+const=2",
            "+snr=30"]
    if form == "noise":
        args.append("+noise")
    test = run_tests.top_test(f"zeros.{label}.{seed}", name, seed, args)
    test["label"] = label
    return test


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", default=str(ROOT / "build" / "zeros_place"))
    parser.add_argument("--runs", type=int, default=20, help="seeds per configuration")
    parser.add_argument("--only", default="", help="labels, comma-separated")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    wanted = [w for w in args.only.split(",") if w]
    tests = [make_test(label, log2n, guard, form, first + run)
             for label, log2n, guard, form, first in CONFIGURATIONS
             if not wanted or label in wanted
             for run in range(args.runs)]
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    frames = {}
    failing = {}
    broken = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, ok, why, seconds in run_tests.run_by_build(pool, tests, run_tests.run_one,
                                                             args.sim, "", build, args.timeout):
            label = test["label"]
            lines = (build / test["name"] / "sim.log").read_text(errors="replace").splitlines()
            spans = [line for line in lines if line.startswith("zeros: frame ")]
            bad = [line for line in spans if line.endswith(" FAILING")]
            frames[label] = frames.get(label, 0) + len(spans)
            failing[label] = failing.get(label, 0) + len(bad)
            other = [line[len("check failed: "):] for line in lines
                     if line.startswith("check failed: ") and " sent with " not in line]
            if not spans or other or (not ok and not bad):
                broken.append((test["name"], other[0] if other else why))
            print(f"{'pass' if ok else 'FAIL'}  {test['name']} ({seconds:.0f} s)", flush=True)
            for line in bad:
                print(f"      {line}", flush=True)

    for label in frames:
        print(f"{label}: {failing[label]} of {frames[label]} frames sent a symbol over the bound")
    for name, why in broken:
        print(f"{name}: {why}")
    return 1 if broken or any(failing.values()) or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
