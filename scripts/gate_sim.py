#!/usr/bin/env python3
"""Runs one top-level test on the RTL with its ports traced, then replays the
trace into a synthesized netlist started from unknown values."""

import argparse
import pathlib
import shlex
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "scripts"))

import run_tests  # noqa: E402


def find_test(name):
    for test in run_tests.top_tests():
        if test["pass_name"] == name:
            return test
    raise SystemExit(f"gate run: no top-level test named {name}")


def run(command, log, cwd):
    with log.open("w") as handle:
        handle.write(" ".join(command) + "\n")
        handle.flush()
        return subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=cwd).returncode


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--gate-flags", default="")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--cells", required=True, nargs="+")
    parser.add_argument("--test", required=True)
    parser.add_argument("--build", required=True)
    args = parser.parse_args()

    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    test = find_test(args.test)
    trace = build / "ports.trace"

    # the test on the RTL, with its ports traced
    rtl_list = build / "rtl.f"
    tb_list = build / "tb.f"
    run_tests.absolute_list(ROOT / "rtl" / "lgn.f", rtl_list)
    run_tests.absolute_list(test["filelist"], tb_list)
    command = shlex.split(args.sim) + ["-f", str(rtl_list), "-f", str(tb_list),
                                       str(ROOT / "dv" / "gate" / "lgn_port_trace.sv")]
    command += run_tests.dpi_arguments(test["dpi"], build)
    command += ["--top", test["top"], "--seed", str(test["seed"])] + test["args"]
    command += [f"+port_trace={trace}"]
    rtl_log = build / "rtl.log"
    status = run(command, rtl_log, build)
    lines = rtl_log.read_text(errors="replace").splitlines()
    results = [line for line in lines if line.startswith("PASS ") or line.startswith("FAIL ")]
    if status != 0 or not results or results[-1].split()[:2] != ["PASS", test["pass_name"]]:
        print(f"gate run: the RTL run of {args.test} did not pass, log {rtl_log}")
        return 1
    print(f"RTL run: {results[-1]}")

    # the netlist from unknown values, on the traced inputs
    parameters = [a for a in test["args"] if a.startswith("-GNUM_ANT=")]
    sources = [str(ROOT / "rtl" / "lgn_pkg.sv"), str(ROOT / "rtl" / "common" / "sram" / "lgn_sram_model.sv")]
    sources += sorted(str(p) for p in (ROOT / "rtl" / "common" / "sram").glob("RM_*.sv"))
    sources += args.cells + [str(pathlib.Path(args.netlist).resolve()),
                             str(ROOT / "dv" / "gate" / "tb_gate.sv")]
    command = shlex.split(args.sim) + shlex.split(args.gate_flags) + sources
    command += ["--top", "tb_gate", "--seed", "1"] + parameters + [f"+port_trace={trace}"]
    gate_log = build / "gate.log"
    status = run(command, gate_log, build)
    lines = gate_log.read_text(errors="replace").splitlines()
    summary = [line for line in lines if line.startswith("gate run:")]
    for line in summary:
        print(line)
    if status != 0 or "gate run: PASS" not in summary:
        print(f"gate run: the netlist run failed, log {gate_log}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
