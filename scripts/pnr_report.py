#!/usr/bin/env python3
"""Judges the results of the pnr target and prints them as tables for the
synthesis notes. Exits 1 if any figure is missing or missed."""

import math
import pathlib
import re
import sys

CORNERS = ("slow", "fast")
TOP = "lgn_build"
GATE_LINE = re.compile(r"^gate run: (\d+) clocks compared, (\d+) mismatches, reset released at"
                       r" clock (-?\d+), (\d+) clocks")
PROOF_LINE = re.compile(r"^(\S+) exit (\d+) seconds \d+ golden_x \S+$")
MODULE_LINE = re.compile(r"^module\s+([A-Za-z_][A-Za-z0-9_$]*)")
RTL_TOP = pathlib.Path(__file__).resolve().parent.parent / "rtl" / "top" / "lgn_cofdm_rx.sv"
INSTANCE_LINE = re.compile(r"^\s*(lgn_\w+)\s*(#|\w+\s*\()")

# lines of a unit's result file; anything else is a fault
RESULT_KEYS = {"cells", "macros", "layout_minutes", "unrouted_nets", "nets", "route_drc",
               "power_grid_VDD", "power_grid_VSS", "stdcells", "equivalence_exit"}
RESULT_KEYS |= {f"{check}_{corner}" for check in ("setup", "hold") for corner in CORNERS}

# OpenSTA gives 1e30 for a check with no path, which would pass as a slack
NO_PATH_SLACK = 1e20


def read_result(path):
    values = {}
    faults = []
    if not path.exists():
        return values, ["no result file"]
    for line in path.read_text(errors="replace").splitlines():
        if not line.strip():
            continue
        key, _, value = line.strip().partition(" ")
        if key in ("layout", "signoff", "netlist"):
            faults.append(f"{key} {value}")
        elif key not in RESULT_KEYS:
            faults.append(f"unparsed result line '{line.strip()}'")
        elif key in values:
            faults.append(f"{key} given twice")
        else:
            values[key] = value.strip()
    return values, faults


def number(values, key):
    try:
        value = float(values[key])
    except (KeyError, ValueError):
        return None
    return value if math.isfinite(value) else None


def table(header, rows):
    lines = [".. list-table::", "   :header-rows: 1", ""]
    for row in [header] + rows:
        lines.append(f"   * - {row[0]}")
        lines += [f"     - {cell}" for cell in row[1:]]
    return "\n".join(lines)


def judge_block(values, faults):
    if not values:
        return list(faults) or ["empty result file"]
    faults = list(faults)
    cells = number(values, "cells")
    if cells is None or cells < 1:
        faults.append("no cells in the synthesized module")
    for corner in CORNERS:
        for check in ("setup", "hold"):
            slack = number(values, f"{check}_{corner}")
            if slack is None:
                faults.append(f"no {check} slack at the {corner} corner")
            elif slack >= NO_PATH_SLACK:
                faults.append(f"no timed {check} path at the {corner} corner")
            elif slack < 0:
                faults.append(f"{check} slack {slack:+.3f} ns at the {corner} corner")
    for key, what in (("unrouted_nets", "unrouted nets"), ("route_drc", "router violations")):
        count = number(values, key)
        if count is None or count < 0 or count != int(count):
            faults.append(f"no count of {what}")
        elif count != 0:
            faults.append(f"{int(count)} {what}")
    for net in ("VDD", "VSS"):
        if values.get(f"power_grid_{net}") != "connected":
            faults.append(f"power grid {net} {values.get(f'power_grid_{net}', 'not checked')}")
    if values.get("equivalence_exit") != "0":
        faults.append(f"equivalence exit {values.get('equivalence_exit', 'missing')}")
    return faults


def slack_cell(values, key):
    slack = number(values, key)
    return "not run" if slack is None else f"{slack:+.2f}"


def delay_cells(pnr_dir, block):
    netlist = pnr_dir / block / "results" / "ihp-sg13g2" / block / "base" / "6_final.v"
    if not netlist.exists():
        return "not run"
    count = sum(1 for line in netlist.read_text().splitlines()
                if line.lstrip().startswith("sg13g2_dlygate"))
    return f"{count:,}"


def count_cell(values, key):
    count = number(values, key)
    return values.get(key, "not run") if count is None else f"{int(count):,}"


def kept_units(pnr_dir):
    netlist = pnr_dir / "synth" / f"{TOP}.v"
    if not netlist.exists():
        return ["(no synthesized netlist)"]
    modules = []
    for line in netlist.read_text(errors="replace").splitlines():
        match = MODULE_LINE.match(line)
        if match and match.group(1) != TOP:
            modules.append(match.group(1))
    return modules


def rtl_units():
    units = []
    for line in RTL_TOP.read_text().splitlines():
        match = INSTANCE_LINE.match(line)
        if match:
            units.append(match.group(1))
    return units


def judge_proofs(summary, blocks):
    if not summary.exists():
        return 0, ["no summary of the proofs"]
    lines = [line for line in summary.read_text(errors="replace").splitlines() if line.strip()]
    faults = []
    verdicts = {}
    for line in lines:
        match = PROOF_LINE.match(line)
        if not match:
            faults.append(f"'{line}'")
        else:
            verdicts[match.group(1)] = match.group(2)
    for name in list(blocks) + ["top"]:
        if name not in verdicts:
            faults.append(f"no proof of {name}")
        elif verdicts[name] != "0":
            faults.append(f"{name} exit {verdicts[name]}")
    return len(lines), faults


def main():
    pnr_dir = pathlib.Path(sys.argv[1])
    blocks = sys.argv[2:]
    failures = []
    rows = []
    kept = kept_units(pnr_dir)
    missing = sorted(set(kept) - set(blocks))
    if missing:
        failures.append(f"units of the synthesized netlist not laid out: {', '.join(missing)}")
    flattened = sorted(set(rtl_units()) - set(kept))
    if flattened:
        failures.append(f"units of the RTL not kept apart in synthesis: {', '.join(flattened)}")
    for block in blocks:
        values, faults = read_result(pnr_dir / block / "result.txt")
        faults = judge_block(values, faults)
        if faults:
            failures.append(f"{block}: {', '.join(faults)}")
        rows.append([
            f"``{block}``",
            count_cell(values, "cells"),
            count_cell(values, "macros"),
            slack_cell(values, "setup_slow"),
            slack_cell(values, "hold_slow"),
            slack_cell(values, "setup_fast"),
            slack_cell(values, "hold_fast"),
            count_cell(values, "unrouted_nets"),
            count_cell(values, "route_drc"),
            delay_cells(pnr_dir, block),
            "equal" if values.get("equivalence_exit") == "0" else values.get("equivalence_exit", "not run"),
            "met" if not faults else "missed",
        ])
    header = ["block", "cells", "macros", "setup slow (ns)", "hold slow (ns)", "setup fast (ns)",
              "hold fast (ns)", "unrouted nets", "router violations", "delay cells after layout",
              "routed = synthesized",
              "result"]
    text = [table(header, rows), ""]

    equiv_exit = (pnr_dir / "equiv" / "exit.txt")
    equiv = equiv_exit.read_text().strip() if equiv_exit.exists() else "not run"
    if equiv != "0":
        failures.append(f"synthesized netlist against the RTL: exit {equiv}")
    proofs, proof_faults = judge_proofs(pnr_dir / "equiv" / "summary.txt", blocks)
    if proof_faults:
        failures.append(f"synthesized netlist against the RTL: {', '.join(proof_faults)}")
        if equiv == "0":
            equiv = "0 with proofs missing or failed"
    gate_exit = (pnr_dir / "gate" / "exit.txt")
    gate = gate_exit.read_text().strip() if gate_exit.exists() else "not run"
    if gate != "0":
        failures.append(f"gate-level run: exit {gate}")
    gate_lines = []
    gate_log = pnr_dir / "gate" / "run" / "gate.log"
    if gate_log.exists():
        gate_lines = [line for line in gate_log.read_text(errors="replace").splitlines()
                      if line.startswith("gate run:")]
    gate_result = "not run"
    gate_passed = False
    for line in gate_lines:
        match = GATE_LINE.match(line)
        if match:
            clocks, mismatches, released, unknown = (int(group) for group in match.groups())
            gate_result = (f"{clocks:,} clocks compared, {mismatches:,} mismatches; reset released"
                           f" at clock {released}, control outputs unknown in {unknown:,}"
                           " clocks after it")
            gate_passed = clocks > 0 and released >= 0 and mismatches == 0 and unknown == 0
    if gate == "0" and not (gate_passed and "gate run: PASS" in gate_lines):
        failures.append("gate-level run: no passing summary in its log")
        gate = "0 without a passing summary"
    text.append(table(["check", "result"], [
        ["synthesized netlist of the whole build equal to the RTL, unit by unit and the top"
         " with the units as boxes",
         (f"equal ({proofs} proofs)" if equiv == "0" else f"exit {equiv} ({proofs} proofs run)")],
        ["gate-level run", gate_result + ("" if gate == "0" else f" (exit {gate})")],
    ]))

    report = "\n".join(text) + "\n"
    (pnr_dir / "results.rst").write_text(report)
    print(report)
    for failure in failures:
        print(f"pnr: {failure}")
    if failures:
        print(f"pnr: {len(failures)} checks missed")
        return 1
    print("pnr: every check met")
    return 0


if __name__ == "__main__":
    sys.exit(main())
