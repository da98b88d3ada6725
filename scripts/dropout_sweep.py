#!/usr/bin/env python3
"""Worst loss-of-lock and reacquisition figures over many dropout placements.

Each configuration (FFT size, dropout form, placement, antenna count,
absorbed stall) runs the top-level dropout test on several seeds. The
200-sample dropout is placed at random in the frame, or at random over its
last data symbol and the next frame's preamble, where a slip can hide that
preamble. The worst symbol periods to the loss-of-lock flag and the worst
frames to the next correct header are printed per configuration and
overall, against the limits of 4 periods and 2 frames, with the count of
frames that a detection in holdover ended early. A run fails on any failed
check of the testbench, and a failed comparison with the model is named as
such. A run listed in the known failures by its name here
(dropout.LABEL.SEED) is reported with its reason and not counted.
"""
import argparse
import concurrent.futures
import pathlib
import re
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import run_tests  # noqa: E402
import sim_checks  # noqa: E402

ROOT = run_tests.ROOT
LINE = re.compile(r"^dropout: .* flag (-?[\d.]+) periods, header (-?\d+) frames, "
                  r"erased \d+, ended in holdover (\d)")
FLAG_LIMIT = 4.0
HEADER_LIMIT = 2


def configurations():
    for log2n in (8, 9, 10):
        for form in ("signal", "slip"):
            for place in ("random", "end"):
                for antennas in (2, 1):
                    for stall in (False, True):
                        yield log2n, form, place, antennas, stall


def seed_block(log2n, form, place, antennas, stall):
    return (16 * (log2n - 8) + 8 * (form == "slip") + 4 * (place == "end") + 2 * (antennas == 1)
            + stall)


def make_test(log2n, form, place, antennas, stall, seed):
    label = (f"{1 << log2n}_{form}{'_end' if place == 'end' else ''}_{antennas}ant"
             f"{'_stall' if stall else ''}")
    name = f"dropout_{label}"
    args = [f"-GNUM_ANT={antennas}", f"+test={name}", f"+log2n={log2n}", "+guard=2",
            f"+dropout={form}", f"+place={place}"]
    if stall:
        args.append("+absorbed_stall")
    return label, run_tests.top_test(f"dropout.{label}.{seed}", name, seed, args)


def figures(log):
    for line in log.read_text(errors="replace").splitlines():
        match = LINE.match(line)
        if match:
            return float(match.group(1)), int(match.group(2)), line, int(match.group(3))
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", default=str(ROOT / "build" / "dropout"))
    parser.add_argument("--runs", type=int, default=3)
    parser.add_argument("--seed", type=int, default=7000)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1200)
    args = parser.parse_args()

    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    tests = []
    for config in configurations():
        for run in range(args.runs):
            tests.append(make_test(*config, args.seed + 100 * seed_block(*config) + run))

    known = run_tests.known_failures()
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = {pool.submit(run_tests.run_one, test, args.sim, "", build, args.timeout): label
                for label, test in tests}
        for job in concurrent.futures.as_completed(jobs):
            label = jobs[job]
            test, ok, why, seconds = job.result()
            log = build / test["name"] / "sim.log"
            found = figures(log)
            state = "pass" if ok else "FAIL"
            if not ok and log.exists():
                model, channel, other = sim_checks.classify(log.read_text(errors="replace"))
                if model:
                    why = f"{len(model)} model comparisons failed: {sim_checks.first(model)}"
                elif channel or other:
                    why = sim_checks.first(other + channel)
            if not ok and test["name"] in known:
                state, ok = "known", True
                why += f"; {known[test['name']]}"
            results.setdefault(label, []).append((test, ok, why, found))
            detail = found[2] if found else "no dropout line"
            print(f"{state:5} {test['name']} ({seconds:.0f} s): {detail}"
                  + (f" [{why}]" if why else ""), flush=True)

    print()
    print(f"{'configuration':28} {'runs':>4} {'failed':>6} {'worst flag':>11} {'worst header':>13} "
          f"{'ended early':>12}")
    worst_flag, worst_header, failures, unmeasured = 0.0, 0, 0, 0
    for label in sorted(results):
        rows = results[label]
        flags = [r[3][0] for r in rows if r[3] and r[3][0] >= 0]
        headers = [r[3][1] for r in rows if r[3] and r[3][1] >= 0]
        failed = sum(1 for r in rows if not r[1])
        missing = sum(1 for r in rows if not r[3] or r[3][0] < 0 or r[3][1] < 0)
        flag = max(flags) if flags else float("nan")
        header = max(headers) if headers else -1
        early = sum(1 for r in rows if r[3] and r[3][3])
        print(f"{label:28} {len(rows):4d} {failed:6d} {flag:11.2f} {header:13d} {early:12d}"
              + (f"  ({missing} without a flag or header)" if missing else ""))
        failures += failed
        unmeasured += missing
        if flags:
            worst_flag = max(worst_flag, flag)
        if headers:
            worst_header = max(worst_header, header)
    print(f"worst over {len(tests)} runs: loss of lock flagged after {worst_flag:.2f} symbol "
          f"periods (limit {FLAG_LIMIT:.0f}), correct header within {worst_header} frames "
          f"(limit {HEADER_LIMIT}), {failures} runs failed, {unmeasured} runs with no flag "
          f"or no correct header, which the worst figures leave out")
    ok = (failures == 0 and unmeasured == 0 and worst_flag <= FLAG_LIMIT
          and worst_header <= HEADER_LIMIT)
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
