#!/usr/bin/env python3

import argparse
import csv
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"

# unit top and the files it needs besides its own, for each mutant with a proof
UNITS = {
    "13": ("lgn_lock_supervisor", ["rtl/lgn_pkg.sv", "rtl/common/lgn_fifo.sv"]),
    "14": ("lgn_output", ["rtl/lgn_pkg.sv"]),
    "35": ("lgn_reest_update", ["rtl/lgn_pkg.sv"]),
    "36": ("lgn_reest_update", ["rtl/lgn_pkg.sv"]),
    "37": ("lgn_reest_update", ["rtl/lgn_pkg.sv"]),
}

# the solver takes no memory cells, so the table ROMs of these units become logic
MAP_ROMS = {"35", "36", "37"}

EQY_TEMPLATE = """[gold]
plugin -i slang
read_slang --ignore-assertions --top {top} {files} {gold}
prep -top {top}{extra}

[gate]
plugin -i slang
read_slang --ignore-assertions --top {top} {files} {gate}
prep -top {top}{extra}

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
"""


def mutate(row, source, target):
    from mutants import apply_mutant
    mutated = apply_mutant(row, source.read_text())
    if mutated is None:
        return False
    target.write_text(mutated)
    return True


def prove(ident, rows, timeout):
    row = rows[ident]
    top, needs = UNITS[ident]
    work = ROOT / "build" / "mutants" / "equiv" / f"m{ident}"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    gate = work / pathlib.Path(row["file"]).name
    if not mutate(row, ROOT / row["file"], gate):
        return "line gone"
    (work / "mutant.eqy").write_text(EQY_TEMPLATE.format(
        top=top, files=" ".join(str(ROOT / f) for f in needs),
        gold=ROOT / row["file"], gate=gate,
        extra="\nmemory_map\nopt_clean" if ident in MAP_ROMS else ""))
    try:
        result = subprocess.run(["eqy", "-f", "mutant.eqy"], cwd=work, capture_output=True,
                                text=True, timeout=timeout)
        log = result.stdout
    except subprocess.TimeoutExpired:
        return "not proved (time-out)"
    (work / "run.log").write_text(log)
    if result.returncode == 0 and "Successfully proved designs equivalent" in log:
        return "equivalent"
    return "not proved"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--only", default=",".join(UNITS))
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()
    with TABLE.open(newline="") as handle:
        rows = {r["id"]: r for r in csv.DictReader(handle)}
    failed = 0
    for ident in args.only.split(","):
        if ident not in UNITS:
            sys.exit(f"mutant {ident}: no equivalence set-up")
        verdict = prove(ident, rows, args.timeout)
        print(f"mutant {ident} {rows[ident]['file']}:{rows[ident]['line']}: {verdict}", flush=True)
        failed += verdict != "equivalent"
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
