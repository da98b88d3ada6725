#!/usr/bin/env python3
"""Post-equalizer MER of the receiver against the floating-point receiver.

Each selected top-level run is simulated with the equalizer probe bound into
the pass pipeline, the ADC sample log and the transmitter record. The
floating-point receiver then runs on the same samples, and both MERs are
printed per frame and per run. A run fails when its MER is more than the
allowed margin below the floating-point receiver's.
"""
import argparse
import concurrent.futures
import json
import pathlib
import re
import shlex
import subprocess
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "scripts"))
sys.path.insert(0, str(ROOT / "dv" / "model"))

import run_tests  # noqa: E402
from float_rx import map_points  # noqa: E402

DEFAULT_RUNS = "e2e_256_64qam,e2e_256_one_ant,e2e_256_one_ant_64qam,e2e_256_16qam,b2b_frames"
PROBE = ROOT / "dv" / "top" / "lgn_mer_probe.sv"
EQ_SCALE = 2048.0


def read_probe(path):
    """Equalized data carriers, grouped into frames by the frame-start flag."""
    frames, current = [], None
    for line in path.read_text().splitlines():
        start, sym, carrier, re_part, im_part, reliable = (int(v) for v in line.split())
        if start:
            current = {}
            frames.append(current)
        if current is None:
            continue
        current.setdefault(sym, {})[carrier] = complex(re_part, im_part) / EQ_SCALE
    return frames


def dut_mer(frame, sent):
    """Per-symbol and whole-frame MER of the receiver's frame against the record."""
    error, power, per_symbol = 0.0, 0.0, {}
    for s in range(1, sent["num_data"] + 1):
        record = sent["symbols"][s + 1]
        points = map_points(sent["constellation"], np.array(record["bits"]))
        got = frame.get(s, {})
        x = np.array([got.get(c, 0.0) for c in record["carriers"]])
        e = float(np.sum(np.abs(x - points) ** 2))
        p = float(np.sum(np.abs(points) ** 2))
        per_symbol[s] = 10 * np.log10(p / e)
        error += e
        power += p
    return 10 * np.log10(power / error), per_symbol


def float_mer(samples, record):
    result = subprocess.run([sys.executable, str(ROOT / "dv" / "model" / "float_rx.py"),
                             str(samples), str(record)], capture_output=True, text=True)
    mers = {}
    for line in result.stdout.splitlines():
        match = re.match(r"frame (\d+): .* mer ([-\d.]+) dB", line)
        if match:
            mers[int(match.group(1))] = float(match.group(2))
    return mers


def run_one(test, sim, build, timeout):
    out = build / test["name"]
    out.mkdir(parents=True, exist_ok=True)
    rtl, tbf = out / "rtl.f", out / "tb.f"
    run_tests.absolute_list(ROOT / "rtl" / "lgn.f", rtl)
    run_tests.absolute_list(test["filelist"], tbf)
    samples, record, probe = out / "samples.bin", out / "record.json", out / "equalized.txt"
    args = [a for a in test["args"] if a != "+random_init"]
    command = shlex.split(sim) + ["-f", str(rtl), "-f", str(tbf), str(PROBE)]
    command += [str(path) for path in test["dpi"]]
    command += ["--top", "tb_top", "--top", "lgn_mer_bind", "--seed", str(test["seed"])] + args
    command += [f"+sample_log={samples}", f"+record={record}", f"+mer_log={probe}"]
    with (out / "sim.log").open("w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=out, timeout=timeout)
    if not record.exists() or not probe.exists():
        return test, None, "no record or probe output"
    sent = json.loads(record.read_text())
    reference = float_mer(samples, record)
    # a frame that was not delivered is skipped by its length
    rows, index = [], 0
    for frame in read_probe(probe):
        while index < len(sent["frames"]) and sent["frames"][index]["num_data"] != max(frame):
            index += 1
        if index == len(sent["frames"]):
            break
        mer, per_symbol = dut_mer(frame, sent["frames"][index])
        rows.append((index, sent["frames"][index], mer, per_symbol, reference.get(index)))
        index += 1
    return test, rows, ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--build", default=str(ROOT / "build" / "mer"))
    parser.add_argument("--only", default=DEFAULT_RUNS)
    parser.add_argument("--margin", type=float, default=1.0)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    wanted = [f"top.{name}" if not name.startswith("top.") else name
              for name in args.only.split(",")]
    tests = [t for t in run_tests.top_tests() if t["name"] in wanted]
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_one, t, args.sim, build, args.timeout) for t in tests]
        for job in concurrent.futures.as_completed(jobs):
            test, rows, why = job.result()
            name = test["name"]
            if rows is None:
                print(f"FAIL  {name}: {why}")
                failed += 1
                continue
            dut_power, ref_power = [], []
            for index, sent, mer, per_symbol, reference in rows:
                symbols = " ".join(f"{s}:{v:.1f}" for s, v in per_symbol.items())
                ref_text = "-" if reference is None else f"{reference:.2f}"
                print(f"{name} frame {index}: constellation {sent['constellation']} "
                      f"L {sent['num_data']} mer {mer:.2f} dB float {ref_text} dB "
                      f"(symbols {symbols})")
                if reference is not None:
                    dut_power.append(10 ** (-mer / 10))
                    ref_power.append(10 ** (-reference / 10))
            if not dut_power:
                print(f"FAIL  {name}: no frame measured by both receivers")
                failed += 1
                continue
            mer = -10 * np.log10(np.mean(dut_power))
            reference = -10 * np.log10(np.mean(ref_power))
            verdict = "pass" if mer >= reference - args.margin else "FAIL"
            failed += verdict == "FAIL"
            print(f"{verdict}  {name}: mer {mer:.2f} dB, float {reference:.2f} dB, "
                  f"difference {mer - reference:+.2f} dB over {len(dut_power)} frames", flush=True)
    return 1 if failed or not tests else 0


if __name__ == "__main__":
    sys.exit(main())
