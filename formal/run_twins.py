#!/usr/bin/env python3

import argparse
import concurrent.futures
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "scripts"))

import run_tests  # noqa: E402

TESTS = [
    "unit.agc",
    "unit.header_decoder",
    "top.e2e_256_g16",
    "top.dp_reset_stall",
    "top.b2b_frames",
    "top.hdr_errors",
]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--sim-random", default="")
    parser.add_argument("--build", required=True)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    build = pathlib.Path(args.build).resolve()
    checks = (ROOT / "formal" / "twins.f").read_text()
    tests = [t for t in run_tests.unit_tests() + run_tests.top_tests() if t["name"] in TESTS]
    missing = set(TESTS) - {t["name"] for t in tests}
    if missing:
        print("missing tests: " + " ".join(sorted(missing)))
        return 1

    # the testbench list with the bound checks appended
    for test in tests:
        out = build / test["name"]
        out.mkdir(parents=True, exist_ok=True)
        combined = out / "with_checks.f"
        combined.write_text(test["filelist"].read_text() + "\n" + checks)
        test["filelist"] = combined

    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(tests)) as pool:
        jobs = [pool.submit(run_tests.run_one, t, args.sim, args.sim_random, build, args.timeout)
                for t in tests]
        for job in concurrent.futures.as_completed(jobs):
            test, passed, reason, seconds = job.result()
            print(f"{'PASS' if passed else 'FAIL'} {test['name']} {seconds:.0f} s {reason}".rstrip())
            failed += not passed
    print(f"checks in simulation: {len(tests) - failed} of {len(tests)} passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
