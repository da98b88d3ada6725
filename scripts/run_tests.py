#!/usr/bin/env python3

import argparse
import concurrent.futures
import hashlib
import os
import pathlib
import re
import shlex
import subprocess
import sys
import threading
import time

from job_slots import SLOTS

ROOT = pathlib.Path(__file__).resolve().parent.parent
MODEL_DIR = ROOT / "dv" / "model"
CXX_FLAGS = ["-std=c++17", "-O2", "-fPIC"]
LIBRARY_LOCK = threading.Lock()
LIBRARIES = {}


def absolute_list(src, dst):
    lines = []
    for line in src.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("//") or line.startswith("#"):
            continue
        if line.startswith("+incdir+"):
            lines.append("+incdir+" + str(ROOT / line[len("+incdir+"):]))
        elif line.startswith("+") or line.startswith("-"):
            lines.append(line)
        else:
            lines.append(str(ROOT / line))
    dst.write_text("\n".join(lines) + "\n")


def model_library(build):
    """Build the C++ models once per content into a shared library for DPI-C.

    Compiling them into every simulation took about 20 s a run. The name
    carries a hash of the sources, so parallel targets share one build and a
    changed source gets a new library. Each compile writes a name of its own
    and renames it, so two builds that race leave one whole file.
    """
    sources = sorted(MODEL_DIR.glob("*.cc"))
    digest = hashlib.sha256()
    # the models also include the register header for software
    for path in sources + sorted(MODEL_DIR.glob("*.h")) + [ROOT / "sw" / "lgn_cofdm_regs.h"]:
        digest.update(path.name.encode() + b"\0" + path.read_bytes())
    folder = pathlib.Path(build).resolve().parent / "model"
    library = folder / f"liblgn_model_{digest.hexdigest()[:16]}.so"
    if library.exists():
        return library
    objects = folder / f"objects.{os.getpid()}"
    objects.mkdir(parents=True, exist_ok=True)
    compiler = os.environ.get("CXX", "c++")

    def compile_one(path):
        target = objects / (path.stem + ".o")
        subprocess.run([compiler] + CXX_FLAGS + ["-c", str(path), "-o", str(target)], check=True)
        return target

    with concurrent.futures.ThreadPoolExecutor(max_workers=os.cpu_count() or 2) as pool:
        targets = list(pool.map(compile_one, sources))
    partial = folder / f"{library.name}.{os.getpid()}"
    subprocess.run([compiler, "-shared", "-o", str(partial)] + [str(t) for t in targets], check=True)
    os.replace(partial, library)
    for target in targets:
        target.unlink()
    objects.rmdir()
    return library


def dpi_arguments(paths, build):
    """Simulator arguments for a test's C and C++ files.

    The models shared by every top-level test come as one library through the
    standard -sv_lib switch (named without its suffix); a unit's own files are
    compiled with its run.
    """
    paths = sorted(pathlib.Path(p) for p in paths)
    if paths and paths == sorted(MODEL_DIR.glob("*.cc")):
        # the first run of a process builds or finds the library, and the others wait for it
        with LIBRARY_LOCK:
            if build not in LIBRARIES:
                LIBRARIES[build] = model_library(build)
        return ["-sv_lib", str(LIBRARIES[build].with_suffix(""))]
    return [str(path) for path in paths]


def unit_tests():
    tests = []
    for unit_dir in sorted((ROOT / "dv" / "unit").glob("*")):
        tb = unit_dir / f"tb_{unit_dir.name}.sv"
        if tb.exists() and (unit_dir / "tb.f").exists():
            tests.append({
                "name": f"unit.{unit_dir.name}",
                "pass_name": unit_dir.name,
                "dir": unit_dir,
                "top": f"tb_{unit_dir.name}",
                "filelist": unit_dir / "tb.f",
                "dpi": sorted(list(unit_dir.glob("*.c")) + list(unit_dir.glob("*.cc"))),
                "seed": 1,
                "args": [],
            })
    return tests


def top_tests():
    tests = []
    lines = []
    for listing in sorted((ROOT / "dv" / "top").glob("tests*.list")):
        lines += listing.read_text().splitlines()
    for line in lines:
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = shlex.split(line)
        name, seed, rest = words[0], int(words[1]), words[2:]
        tests.append(top_test(f"top.{name}", name, seed, rest))
    return tests


def top_test(name, pass_name, seed, args):
    """One run of the top-level testbench, as the runners take it."""
    return {
        "name": name,
        "pass_name": pass_name,
        "dir": ROOT / "dv" / "top",
        "top": "tb_top",
        "filelist": ROOT / "dv" / "top" / "tb.f",
        "dpi": sorted((ROOT / "dv" / "model").glob("*.cc")),
        "seed": seed,
        "args": args,
    }


def select(items, wanted, name, prefix=True):
    """The items whose name matches one of the wanted names, or starts with one.

    A wanted name that matches nothing ends the run, so a mistyped name is
    never taken for a selection that passed.
    """
    def hit(item, want):
        return name(item).startswith(want) if prefix else name(item) == want
    unmatched = [w for w in wanted if not any(hit(item, w) for item in items)]
    if unmatched:
        sys.exit(f"nothing matches {', '.join(unmatched)}")
    return [item for item in items if any(hit(item, w) for w in wanted)]


def known_failures():
    known = {}
    path = ROOT / "dv" / "known_failures.txt"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


STAGE_LINE = re.compile(r"^model stage (.+): (\d+) compared, (\d+) mismatches$")


def stage_counts(log):
    """Counts of the FFT and pilot estimator comparison in a top-level log."""
    counts = {}
    if log.exists():
        for line in log.read_text(errors="replace").splitlines():
            match = STAGE_LINE.match(line)
            if match:
                counts[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    return counts


def print_stage_totals(tests, build):
    totals = {}
    missing = []
    for test in tests:
        if test["top"] != "tb_top":
            continue
        counts = stage_counts(build / test["name"] / "sim.log")
        if not counts:
            missing.append(test["name"])
        for name, (compared, mismatches) in counts.items():
            entry = totals.setdefault(name, [0, 0, 0, 0])
            entry[0] += compared
            entry[1] += mismatches
            entry[2] += compared > 0
            entry[3] += mismatches > 0
    if not totals and not missing:
        return
    print("model stage comparisons over the top-level runs:")
    for name, (compared, mismatches, runs, failing) in totals.items():
        print(f"  {name}: {compared} compared in {runs} runs, {mismatches} mismatches in {failing} runs")
    if missing:
        print(f"  no stage comparison counts in {len(missing)} runs: {', '.join(missing)}")


def compile_key(test):
    """Runs with the same key compile the same design, and only their plusargs differ."""
    return (test.get("top"), str(test["filelist"]), "+random_init" in test["args"],
            tuple(a for a in test["args"] if not a.startswith("+")))


def run_by_build(pool, tests, function, *args):
    """Results of function(test, *args) for every test, as they finish.

    The first run of each build goes alone, and the others of that build
    start when it ends, so that they find the simulator's compile cache
    filled instead of all compiling the same design at once.
    """
    groups = {}
    for test in tests:
        groups.setdefault(compile_key(test), []).append(test)
    pending = {pool.submit(SLOTS.call, function, group[0], *args): group[1:]
               for group in groups.values()}
    while pending:
        done, _ = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
        for job in done:
            for test in pending.pop(job):
                pending[pool.submit(SLOTS.call, function, test, *args)] = []
            yield job.result()


def run_one(test, sim, random_flags, build, timeout):
    out = build / test["name"]
    out.mkdir(parents=True, exist_ok=True)
    log = out / "sim.log"
    rtl = out / "rtl.f"
    tbf = out / "tb.f"
    absolute_list(ROOT / "rtl" / "lgn.f", rtl)
    absolute_list(test["filelist"], tbf)
    prepare = test["dir"] / "prepare.py"
    start = time.time()
    with log.open("w") as handle:
        if prepare.exists():
            result = subprocess.run([sys.executable, str(prepare), str(out)], stdout=handle,
                                    stderr=subprocess.STDOUT, cwd=out, timeout=timeout)
            if result.returncode != 0:
                return test, False, "prepare step failed", time.time() - start
        command = shlex.split(sim) + ["-f", str(rtl), "-f", str(tbf)]
        command += dpi_arguments(test["dpi"], build)
        args = [a for a in test["args"] if a != "+random_init"]
        if "+random_init" in test["args"]:
            args += shlex.split(random_flags) + ["+random_init"]
        command += ["--top", test["top"], "--seed", str(test["seed"])] + args
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=out,
                                    timeout=timeout)
        except subprocess.TimeoutExpired:
            return test, False, f"wall-clock time-out after {timeout} s", time.time() - start
    text = log.read_text(errors="replace").splitlines()
    results = [line for line in text if line.startswith("PASS ") or line.startswith("FAIL ")]
    if result.returncode != 0:
        return test, False, f"exit code {result.returncode}", time.time() - start
    if not results:
        return test, False, "no result line", time.time() - start
    if results[-1].split()[:2] != ["PASS", test["pass_name"]]:
        return test, False, results[-1], time.time() - start
    return test, True, "", time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", required=True)
    parser.add_argument("--sim-random", default="")
    parser.add_argument("--build", default=str(ROOT / "build" / "test"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--only", default="")
    args = parser.parse_args()

    tests = unit_tests() + top_tests()
    if args.only:
        tests = select(tests, args.only.split(","), lambda t: t["name"])
    known = known_failures()
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    passed, failed, known_failed, fixed = [], [], [], []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, ok, why, seconds in run_by_build(pool, tests, run_one, args.sim,
                                                   args.sim_random, build, args.timeout):
            name = test["name"]
            if ok:
                passed.append(name)
                if name in known:
                    fixed.append(name)
                print(f"pass  {name} ({seconds:.0f} s)", flush=True)
            elif name in known:
                known_failed.append(name)
                print(f"known {name}: {why} ({known[name]})", flush=True)
            else:
                failed.append(name)
                print(f"FAIL  {name}: {why}, log {build / name / 'sim.log'}", flush=True)

    for name in fixed:
        print(f"note: {name} passes but is listed as a known failure")
    print_stage_totals(tests, build)
    if not tests:
        print("no tests found")
        return 1
    print(f"{len(known_failed)} known failures listed in the README, not counted below")
    print(f"{len(passed)} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
