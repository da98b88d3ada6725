#!/usr/bin/env python3
"""Preamble detection rate and noise-only false detections at the top level.

Runs the acquisition tests of dv/top/tb_tests_acq.svh at full length: frames at
0 dB SNR per antenna on a two-path channel with a 20 dB level step placed at
random in each frame at every FFT size, the one-antenna build at N = 256 and
1024, antenna 1 in a 30 dB null at N = 1024, and noise alone with level steps
at every FFT size. The
required figures are at least 99% of the frames detected and no detection,
false alarm or header in the noise. A run also fails on every failed
comparison with the model, which is reported on its own line and can be
listed in the known failures as detect.NAME.model. A run that misses its own
figure can be listed as detect.NAME.
"""
import argparse
import concurrent.futures
import pathlib
import re
import shlex
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "scripts"))

import run_tests  # noqa: E402
import sim_checks  # noqa: E402

COMMON = ["+guard=2", "+snr=0", "+watchdog=400000000"]
CHANNEL = ["+no_header_check", "+echo=8", "+echo_db=-3"]
RUNS = [
    ("detect_256", 301, ["-GNUM_ANT=2", "+test=acq_detect_256", "+log2n=8"] + CHANNEL),
    ("detect_512", 306, ["-GNUM_ANT=2", "+test=acq_detect_512", "+log2n=9"] + CHANNEL),
    ("detect_1024", 302, ["-GNUM_ANT=2", "+test=acq_detect_1024", "+log2n=10"] + CHANNEL),
    ("detect_one_ant_256", 307, ["-GNUM_ANT=1", "+test=acq_detect_one_ant_256", "+log2n=8"]
     + CHANNEL),
    ("detect_one_ant_1024", 308, ["-GNUM_ANT=1", "+test=acq_detect_one_ant_1024", "+log2n=10"]
     + CHANNEL),
    ("detect_null_1024", 309, ["-GNUM_ANT=2", "+test=acq_detect_null_1024", "+log2n=10",
                               "+null_db=30"] + CHANNEL),
    ("noise_256", 303, ["-GNUM_ANT=2", "+test=acq_noise_256", "+log2n=8"]),
    ("noise_512", 304, ["-GNUM_ANT=2", "+test=acq_noise_512", "+log2n=9"]),
    ("noise_1024", 305, ["-GNUM_ANT=2", "+test=acq_noise_1024", "+log2n=10"]),
]


def run(name, seed, args, sim, build, frames):
    out = build / name
    out.mkdir(parents=True, exist_ok=True)
    rtl, tbf = out / "rtl.f", out / "tb.f"
    run_tests.absolute_list(ROOT / "rtl" / "lgn.f", rtl)
    run_tests.absolute_list(ROOT / "dv" / "top" / "tb.f", tbf)
    command = shlex.split(sim) + ["-f", str(rtl), "-f", str(tbf)]
    command += [str(p) for p in sorted((ROOT / "dv" / "model").glob("*.cc"))]
    command += ["--top", "tb_top", "--seed", str(seed)] + COMMON + args
    if name.startswith("detect"):
        command.append(f"+frames={frames}")
    log = out / "sim.log"
    with log.open("w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=out)
    return name, result.returncode, log.read_text(errors="replace")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", default=str(ROOT / "build" / "detect"))
    parser.add_argument("--frames", type=int, default=500)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--only", default="", help="comma-separated run names or prefixes")
    args = parser.parse_args()
    build = pathlib.Path(args.build).resolve()

    known = run_tests.known_failures()
    failed = False
    rows, notes = [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        wanted = [w for w in args.only.split(",") if w]
        runs = run_tests.select(RUNS, wanted, lambda r: r[0]) if wanted else RUNS
        jobs = [pool.submit(run, name, seed, extra, args.sim, build, args.frames)
                for name, seed, extra in runs]
        for job in concurrent.futures.as_completed(jobs):
            name, code, text = job.result()
            verdicts = re.findall(rf"^(PASS|FAIL) acq_{name}\b", text, re.M)
            model, _, other = sim_checks.classify(text)
            # the closing lines of the model comparisons follow the testbench's verdict
            passed = verdicts == ["PASS"] and not other
            if model:
                reason = known.get(f"detect.{name}.model")
                notes.append(f"{'known' if reason else 'FAIL '} {name}: {len(model)} model "
                             f"comparisons failed: {sim_checks.first(model, 4)}"
                             + (f" ({reason})" if reason else ""))
                failed |= not reason
            found = re.search(r"^detect: (\d+) of (\d+) frames detected at N = (\d+)", text, re.M)
            noise = re.search(r"^noise: (\d+) samples at N = (\d+) with (\d+) level steps", text,
                              re.M)
            stray = re.search(r"^detect: (\d+) detections taken, (\d+) away from every preamble, "
                              r"FALSE_ALARM (\d+)", text, re.M)
            if found:
                hit, total, size = (int(v) for v in found.groups())
                rows.append((name, f"N = {size}", f"{hit} of {total} frames detected "
                             f"({100.0 * hit / total:.1f}%)"))
                if stray:
                    taken, away, alarms = (int(v) for v in stray.groups())
                    rows[-1] = rows[-1] + (f"{taken} detections taken, {away} on data symbols, "
                                           f"{alarms} false alarms",)
            elif noise:
                samples, size, steps = (int(v) for v in noise.groups())
                rows.append((name, f"N = {size}", f"{samples} noise samples, {steps} level "
                             f"steps: {'no detection' if passed else 'detections, see log'}"))
            else:
                rows.append((name, "-", "no result line"))
            if not passed or (code != 0 and not model):
                reason = known.get(f"detect.{name}")
                if reason:
                    rows[-1] = rows[-1] + (f"known failure ({reason})",)
                else:
                    failed = True
                    rows[-1] = rows[-1] + (f"FAIL, log {build / name / 'sim.log'}",)
    for row in sorted(rows):
        print("  ".join(row))
    for note in notes:
        print(note)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
