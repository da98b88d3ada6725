#!/usr/bin/env python3

import argparse
import concurrent.futures
import os
import csv
import pathlib
import re
import shlex
import shutil
import subprocess
import sys

import run_tests
from job_slots import SLOTS

ROOT = pathlib.Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
FIELDS = ["id", "file", "line", "kind", "old", "new", "test"]

# files whose lines count as control logic
CONTROL_FILES = {
    "rtl/control/lgn_sequencer.sv",
    "rtl/control/lgn_seq_config.sv",
    "rtl/control/lgn_seq_flush.sv",
    "rtl/control/lgn_seq_slots.sv",
    "rtl/control/lgn_seq_window.sv",
    "rtl/control/lgn_seq_boundary.sv",
    "rtl/control/lgn_seq_agc.sv",
    "rtl/control/lgn_seq_jobs.sv",
    "rtl/control/lgn_seq_timeline.sv",
    "rtl/control/lgn_pass_scheduler.sv",
    "rtl/control/lgn_lock_supervisor.sv",
    "rtl/control/lgn_output.sv",
    "rtl/control/lgn_regs.sv",
    "rtl/frontend/lgn_input_pair.sv",
    "rtl/common/lgn_burst_arbiter.sv",
}

# the test that a mutant of a file is run against, by folder then by file
TEST_BY_FILE = {
    "rtl/frontend/lgn_input_pair.sv": "unit.input_pair",
    "rtl/frontend/lgn_agc.sv": "unit.agc",
    "rtl/frontend/lgn_agc_level.sv": "unit.agc",
    "rtl/frontend/lgn_sample_buffer.sv": "unit.sample_buffer",
    "rtl/frontend/lgn_xcorr.sv": "unit.xcorr",
    "rtl/frontend/lgn_xcorr_energy.sv": "unit.xcorr",
    "rtl/frontend/lgn_xcorr_score.sv": "unit.xcorr",
    "rtl/frontend/lgn_nco.sv": "unit.freq_recovery",
    "rtl/frontend/lgn_cordic_rotate.sv": "unit.freq_recovery",
    "rtl/frontend/lgn_cfo_search.sv": "unit.freq_recovery",
    "rtl/frontend/lgn_freq_recovery.sv": "unit.freq_recovery",
    "rtl/control/lgn_output.sv": "unit.output",
    "rtl/control/lgn_regs.sv": "unit.regs",
    "rtl/fft/lgn_symbol_buffer.sv": "unit.symbol_buffer",
    "rtl/common/lgn_burst_arbiter.sv": "unit.burst_arbiter",
    "rtl/common/lgn_reset_sync.sv": "unit.burst_arbiter",
    "rtl/common/lgn_fifo.sv": "unit.pass_pipeline",
}
TEST_BY_FOLDER = {
    "rtl/fft": "unit.fft",
    "rtl/header": "unit.header_decoder",
    "rtl/pass": "unit.pass_pipeline",
    "rtl/chest": "unit.pilot_estimator",
    "rtl/frontend": "unit.detector",
    "rtl/common": "unit.ram",
    "rtl/control": "top.e2e_256_qpsk",
    "rtl/top": "top.e2e_256_qpsk",
}

# fault operators, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", "<"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=-])>(?![>=])", ">="),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"<<", ">>"),
    (r">>", "<<"),
    (r"(?<![&|])&(?![&])", "|"),
    (r"(?<![&|])\|(?![|])", "&"),
    (r"!(?!=)", ""),
    (r"~", ""),
]

SKIP = re.compile(r"^\s*(//|assert|a_\w+:|cover|property|input|output|parameter|localparam|"
                  r"logic|typedef|import|module|endmodule|function|task|`)")


def candidate_lines(only=None):
    files = [line.strip() for line in (ROOT / "rtl" / "lgn.f").read_text().splitlines()]
    files = [f for f in files if f.endswith(".sv") and not f.endswith("_pkg.sv")]
    if only:
        files = [f for f in files if f in only]
    files = [f for f in files if "/sram/" not in f and "_rom.sv" not in f]
    control, data = [], []
    for name in files:
        text = (ROOT / name).read_text().splitlines()
        in_assert = False
        for number, line in enumerate(text, start=1):
            stripped = line.strip()
            if stripped.startswith("// assertions"):
                in_assert = True
            if in_assert or not stripped or SKIP.match(line):
                continue
            if mutate(stripped) is not None:
                entry = f"{name}:{number}"
                (control if name in CONTROL_FILES else data).append(entry)
    return control, data


def shuf(entries, count, seed):
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}", "-nosalt"],
                            input=b"\0" * 65536, capture_output=True, check=True).stdout
    seed_file = ROOT / "build" / "mutants" / "seed.bin"
    seed_file.parent.mkdir(parents=True, exist_ok=True)
    seed_file.write_bytes(source)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                            input="\n".join(entries) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.split()


ASSIGNMENT = re.compile(r"^\s*[A-Za-z_][\w.\[\]:+\-' ]*?\s*(<=|=)(?!=)")


def mutate(line):
    # the assignment operator itself is left alone, only the expression is changed
    assign = ASSIGNMENT.match(line)
    start = assign.end() if assign else 0
    for pattern, replacement in OPERATORS:
        match = re.compile(pattern).search(line, start)
        if match:
            return line[:match.start()] + replacement + line[match.end():]
    return None


def test_for(name):
    if name in TEST_BY_FILE:
        return TEST_BY_FILE[name]
    return TEST_BY_FOLDER.get(str(pathlib.Path(name).parent), "top.e2e_256_qpsk")


def draw(args):
    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle))
    taken = {f"{r['file']}:{r['line']}" for r in rows}
    control, data = candidate_lines(args.files.split(",") if args.files else None)
    control = [c for c in control if c not in taken]
    data = [d for d in data if d not in taken]
    # a draw limited to files of one kind takes all its lines from that kind
    half = args.count // 2 if control and data else (args.count if control else 0)
    picked = [("control", e) for e in shuf(control, half, args.seed)]
    picked += [("data", e) for e in shuf(data, args.count - half, args.seed + 1)]
    next_id = max([int(r["id"]) for r in rows], default=0) + 1
    for kind, entry in picked:
        name, number = entry.rsplit(":", 1)
        old = (ROOT / name).read_text().splitlines()[int(number) - 1]
        new = mutate(old)
        rows.append({"id": next_id, "file": name, "line": number, "kind": kind,
                     "old": old.strip(), "new": new.strip(), "test": test_for(name)})
        next_id += 1
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(picked)} mutants added, {len(rows)} in the table")
    return 0


def apply_mutant(row, text):
    lines = text.splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # the line may have moved since the draw; its text must still stand once
        matches = [i for i, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) != 1:
            return None
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    return "".join(lines)


def listed(path):
    entries = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                ident, _, reason = line.partition(" ")
                entries[ident] = reason.strip()
    return entries


COMPILE_ERROR = re.compile(r"^\S+:\d+: error: ", re.MULTILINE)


def run_one(row, args):
    work = ROOT / "build" / "mutants" / f"m{row['id']}"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    # the top-level testbench also reads the frame order check from formal/
    for item in ["rtl", "dv", "scripts", "syn", "sw", "formal"]:
        shutil.copytree(ROOT / item, work / item)
    (work / "model").mkdir()
    shutil.copy2(args.model_library, work / "model" / args.model_library.name)
    target = work / row["file"]
    mutated = apply_mutant(row, target.read_text())
    if mutated is None:
        return "line gone"
    target.write_text(mutated)
    files = [str(work / f.strip()) for f in (work / "rtl" / "lgn.f").read_text().split()]
    check = subprocess.run(shlex.split(args.sim) + ["--lint-only"] + files +
                           [str(work / "syn" / "lgn_build.sv"), "--top", "lgn_build"],
                           capture_output=True, text=True)
    if check.returncode != 0:
        return "not built"
    command = [sys.executable, str(work / "scripts" / "run_tests.py"), "--sim", args.sim,
               "--build", str(work / "build"), "--only", row["test"], "--jobs", "1",
               "--timeout", str(args.timeout)]
    log = subprocess.run(command, capture_output=True, text=True).stdout
    if f"pass  {row['test']}" in log:
        return "survived"
    if f"FAIL  {row['test']}" in log and "time-out" not in log:
        # a testbench that does not compile in the copy has not run, so it kills nothing
        sim_log = work / "build" / row["test"] / "sim.log"
        text = sim_log.read_text(errors="replace") if sim_log.exists() else ""
        if not text or COMPILE_ERROR.search(text):
            return "test not built"
        return "killed"
    return "not judged"


def prove_one(row, args):
    import mutant_equiv
    verdict = mutant_equiv.prove(row["id"], {row["id"]: row}, args.timeout)
    return "equivalent, proved" if verdict == "equivalent" else verdict


def run(args):
    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle))
    if args.only:
        wanted = set(args.only.split(","))
        rows = [r for r in rows if r["id"] in wanted or r["test"] in wanted]
    known = listed(ROOT / "dv" / "known_failures.txt")
    waived = listed(ROOT / "dv" / "mutants" / "waivers.txt")
    # mutants left open are listed with a reason and stay out of the run that CI makes
    opened = listed(ROOT / "dv" / "mutants" / "open.txt") if args.skip_open else {}
    sys.path.insert(0, str(ROOT / "scripts"))
    import mutant_equiv
    todo = []
    results = {}
    for row in rows:
        if row["test"] in known:
            print(f"mutant {row['id']}: its test {row['test']} is a known failure, not in this run")
        elif row["id"] in waived:
            print(f"mutant {row['id']}: waived, {waived[row['id']]}")
        elif row["id"] in opened:
            print(f"mutant {row['id']}: open, not in this run: {opened[row['id']]}")
        else:
            todo.append(row)
    # the long runs start first
    slow = {"unit.header_decoder", "unit.detector"}
    todo.sort(key=lambda r: 0 if r["id"] in mutant_equiv.PROVED or r["test"] in slow else 1)
    # every copy leaves the models untouched, so they share one build of the model library
    if any(row["id"] not in mutant_equiv.PROVED for row in todo):
        args.model_library = run_tests.model_library(ROOT / "build" / "mutants" / "test")
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(SLOTS.call, prove_one if row["id"] in mutant_equiv.PROVED
                               else run_one, row, args): row for row in todo}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            verdict = future.result()
            results[row["id"]] = verdict
            test = "equivalence proof" if row["id"] in mutant_equiv.PROVED else row["test"]
            print(f"mutant {row['id']} {row['file']}:{row['line']} {test}: {verdict}",
                  flush=True)
    counts = {}
    for verdict in results.values():
        counts[verdict] = counts.get(verdict, 0) + 1
    print("mutants: " + ", ".join(f"{n} {v}" for v, n in sorted(counts.items())))
    bad = [i for i, v in results.items() if v not in ("killed", "equivalent, proved")]
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--seed", type=int, default=20261220)
    d.add_argument("--files", default="", help="draw only from these files, comma-separated")
    r = sub.add_parser("run")
    r.add_argument("--sim", required=True)
    r.add_argument("--only", default="")
    r.add_argument("--timeout", type=int, default=900)
    r.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    r.add_argument("--skip-open", action="store_true")
    args = parser.parse_args()
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
