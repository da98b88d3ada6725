#!/usr/bin/env python3

import argparse
import csv
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"

sys.path.insert(0, str(ROOT / "scripts"))
from mutants import apply_mutant  # noqa: E402

# unit top and the files it needs besides its own, for each mutant with a proof
UNITS = {
    "13": ("lgn_lock_supervisor", ["rtl/lgn_pkg.sv", "rtl/common/lgn_fifo.sv"]),
    "14": ("lgn_output", ["rtl/lgn_pkg.sv"]),
    "35": ("lgn_reest_update", ["rtl/lgn_pkg.sv", "rtl/pass/lgn_demap_pkg.sv", "rtl/pass/lgn_recip.sv",
                                "rtl/pass/lgn_reest_error.sv", "rtl/pass/lgn_reest_solve.sv"]),
}

# the solver takes no memory cells, so the table ROMs of these units become logic
MAP_ROMS = {"35"}

# mutants of a reset value, proved by induction on a miter of the unit and its
# mutant in formal/: the miter, the files it needs besides the unit, the
# parameters, the engine and the depth
MITERS = {
    "28": ("lgn_agc_mutant_miter", ["rtl/lgn_pkg.sv", "rtl/frontend/lgn_agc_level.sv"],
           "-G IN_W=12", "smtbmc yices", 2),
    "41": ("lgn_hdr_combiner_mutant_miter",
           ["rtl/lgn_pkg.sv", "rtl/header/lgn_bch_tables_pkg.sv", "rtl/header/lgn_bch_pkg.sv"],
           "", "smtbmc bitwuzla", 1),
}

# Mutants of a register's next value whose new expression gives the same value
# as the old for every value of what it reads. The rest of the two designs is
# the same text, so the old and new expressions of the table are compared in a
# miter for every size listed: the ports of what the expression reads, with W
# the width of the register.
STATEMENTS = {
    # valid is declared [STAGES:1], as the lint's message about the mutant shows
    "50": ("input logic [W:1] valid, input logic in_valid", "localparam int STAGES = W;",
           range(2, 17)),
}

STATEMENT_TEMPLATE = """module size_{width} (
    {ports},
    output logic same
);
  {setup}
  logic [W:1] gold_value, gate_value;
  assign gold_value = {old};
  assign gate_value = {new};
  assign same = gold_value == gate_value;
endmodule
"""


def next_value(text):
    return text.partition("<=")[2].strip().rstrip(";")


def prove_statement(ident, row, work, timeout):
    ports, setup, widths = STATEMENTS[ident]
    modules, script = [], ["plugin -i slang"]
    for width in widths:
        text = STATEMENT_TEMPLATE.format(width=width, ports=ports, setup=setup,
                                         old=next_value(row["old"]), new=next_value(row["new"]))
        modules.append(text.replace("W", str(width)))
        # the new expression selects past the declared range, which the front end takes
        # only as a warning with this option
        script += [f"read_slang -Wno-range-oob --top size_{width} sizes.sv",
                   f"prep -top size_{width}", "sat -prove same 1 -verify", "design -reset"]
    (work / "sizes.sv").write_text("\n".join(modules))
    (work / "sizes.ys").write_text("\n".join(script) + "\n")
    try:
        result = subprocess.run(["yosys", "-q", "-l", "run.log", "sizes.ys"], cwd=work,
                                capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return "not proved (time-out)"
    log = (work / "run.log").read_text(errors="replace") if (work / "run.log").exists() else ""
    proved = log.count("SAT proof finished - no model found: SUCCESS!")
    if result.returncode == 0 and proved == len(widths):
        return "equivalent"
    return "not proved"


PROVED = set(UNITS) | set(MITERS) | set(STATEMENTS)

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


MITER_TEMPLATE = """[options]
mode prove
depth {depth}

[engines]
{engine}

[script]
read_slang --no-implicit-memories -D SYNTHESIS -D FORMAL {params} {names} --top {top}
prep -top {top}
memory_map
opt_clean

[files]
{files}
"""


def guard_assertions(text):
    # the formal front end takes no concurrent assertions, so a unit that keeps
    # them outside a SYNTHESIS guard gets one in its copy
    lines = text.splitlines(keepends=True)
    if any(line.strip().startswith("`ifndef SYNTHESIS") for line in lines):
        return text
    marks = [i for i, line in enumerate(lines) if line.strip() == "// assertions"]
    if not marks:
        return text
    end = max(i for i, line in enumerate(lines) if line.strip() == "endmodule")
    return "".join(lines[:marks[0] + 1] + ["`ifndef SYNTHESIS\n"] + lines[marks[0] + 1:end] +
                   ["`endif\n\n"] + lines[end:])


def mutate(row, source, target):
    mutated = apply_mutant(row, source.read_text())
    if mutated is None:
        return False
    target.write_text(mutated)
    return True


def prove_miter(ident, row, work, timeout):
    top, needs, params, engine, depth = MITERS[ident]
    source = ROOT / row["file"]
    unit = source.stem
    design = guard_assertions(source.read_text())
    mutated = apply_mutant(row, design)
    if mutated is None:
        return "line gone"
    mutated = re.sub(rf"^module {unit}$", f"module {unit}_mutant", mutated, count=1,
                     flags=re.MULTILINE)
    (work / f"{unit}.sv").write_text(design)
    (work / f"{unit}_mutant.sv").write_text(mutated)
    files = [str(ROOT / f) for f in needs] + [f"{unit}.sv", f"{unit}_mutant.sv",
                                              str(ROOT / "formal" / f"{top}.sv")]
    (work / "miter.sby").write_text(MITER_TEMPLATE.format(
        depth=depth, engine=engine, params=params, top=top,
        names=" ".join(pathlib.Path(f).name for f in files), files="\n".join(files)))
    try:
        result = subprocess.run(["sby", "-f", "miter.sby"], cwd=work, capture_output=True,
                                text=True, timeout=timeout)
        log = result.stdout
    except subprocess.TimeoutExpired:
        return "not proved (time-out)"
    (work / "run.log").write_text(log)
    if result.returncode == 0 and "DONE (PASS, rc=0)" in log:
        return "equivalent"
    return "not proved"


def prove(ident, rows, timeout):
    row = rows[ident]
    if ident in STATEMENTS:
        work = ROOT / "build" / "mutants" / "equiv" / f"m{ident}"
        if work.exists():
            shutil.rmtree(work)
        work.mkdir(parents=True)
        return prove_statement(ident, row, work, timeout)
    if ident in MITERS:
        work = ROOT / "build" / "mutants" / "equiv" / f"m{ident}"
        if work.exists():
            shutil.rmtree(work)
        work.mkdir(parents=True)
        return prove_miter(ident, row, work, timeout)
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
    parser.add_argument("--only", default=",".join(sorted(PROVED, key=int)))
    parser.add_argument("--timeout", type=int, default=1800)
    args = parser.parse_args()
    with TABLE.open(newline="") as handle:
        rows = {r["id"]: r for r in csv.DictReader(handle)}
    failed = 0
    for ident in args.only.split(","):
        if ident not in PROVED:
            sys.exit(f"mutant {ident}: no equivalence set-up")
        verdict = prove(ident, rows, args.timeout)
        print(f"mutant {ident} {rows[ident]['file']}:{rows[ident]['line']}: {verdict}", flush=True)
        failed += verdict != "equivalent"
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
