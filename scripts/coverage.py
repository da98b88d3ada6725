#!/usr/bin/env python3

import argparse
import collections
import concurrent.futures
import fnmatch
import functools
import os
import pathlib
import re
import shlex
import subprocess
import sys
import time

from job_slots import SLOTS
from run_tests import ROOT, absolute_list, known_failures, top_tests, unit_tests

# large generated files are split so that the C++ compile runs in parallel
VERILATE = ["verilator", "--binary", "--timing", "--assert", "--coverage-line",
            "--coverage-user", "-Wno-fatal", "-Wno-lint",
            "-Wno-style", "--timescale", "1ns/1ps",
            "--output-split", "20000", "--output-split-cfuncs", "2000"]

# the slowest builds, started first
SLOW_BUILDS = ("unit.pilot_estimator",)

# The pilot estimator's testbench, with its reference model of the automatic time
# interpolation, verilates to about 1.5 GB of C++, whose compile at the default
# optimization took over 40 minutes. It is compiled without optimization instead.
UNOPTIMIZED_BUILDS = ("unit.pilot_estimator",)
UNOPTIMIZED_FLAGS = ["-MAKEFLAGS", "OPT_FAST=-O0", "-MAKEFLAGS", "OPT_SLOW=-O0",
                     "-MAKEFLAGS", "OPT_GLOBAL=-O0"]

TOP_DEFAULTS = {"NUM_ANT": "2", "N_MAX": "1024", "IN_W": "12"}


# building and running

def build_key(test):
    values = dict(TOP_DEFAULTS) if test["top"] == "tb_top" else {}
    for arg in test["args"]:
        if arg.startswith("-G"):
            name, _, value = arg[2:].partition("=")
            values[name] = value
    return tuple(f"-G{name}={values[name]}" for name in sorted(values))


def build_name(test, key):
    if test["top"] != "tb_top":
        return test["name"]
    return "top" + "".join("." + a[2:].replace("=", "") for a in key)


def build_one(name, test, key, build, jobs):
    out = build / "obj" / name
    out.mkdir(parents=True, exist_ok=True)
    absolute_list(ROOT / "rtl" / "lgn.f", out / "rtl.f")
    absolute_list(test["filelist"], out / "tb.f")
    command = VERILATE + ["-j", str(jobs), "--Mdir", str(out / "model"), "-o", "sim",
                          "-f", str(out / "rtl.f"), "-f", str(out / "tb.f")]
    if name in UNOPTIMIZED_BUILDS:
        command += UNOPTIMIZED_FLAGS
    command += [str(p) for p in test["dpi"]] + ["--top-module", test["top"]] + list(key)
    start = time.time()
    with (out / "build.log").open("w") as log:
        log.write(" ".join(command) + "\n")
        log.flush()
        result = subprocess.run(command, stdout=log, stderr=subprocess.STDOUT, cwd=out)
    return name, result.returncode == 0, time.time() - start


def run_one(test, binary, build, timeout):
    out = build / "run" / test["name"]
    out.mkdir(parents=True, exist_ok=True)
    data = out / "coverage.dat"
    data.unlink(missing_ok=True)
    log = out / "sim.log"
    start = time.time()
    with log.open("w") as handle:
        prepare = test["dir"] / "prepare.py"
        if prepare.exists():
            result = subprocess.run([sys.executable, str(prepare), str(out)], stdout=handle,
                                    stderr=subprocess.STDOUT, cwd=out)
            if result.returncode != 0:
                return test, "prepare step failed", time.time() - start
        # runs marked +random_init start from random values, the others from zeros
        args = [a for a in test["args"] if not a.startswith("-G")]
        initial = ["+verilator+rand+reset+2"] if "+random_init" in args else []
        command = [str(binary), f"+verilator+seed+{test['seed']}",
                   f"+verilator+coverage+file+{data}"] + initial + args
        handle.write(" ".join(command) + "\n")
        handle.flush()
        try:
            result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, cwd=out,
                                    timeout=timeout)
        except subprocess.TimeoutExpired:
            return test, f"wall-clock time-out after {timeout} s", time.time() - start
    lines = [x for x in log.read_text(errors="replace").splitlines()
             if x.startswith("PASS ") or x.startswith("FAIL ")]
    if result.returncode != 0:
        return test, f"exit code {result.returncode}", time.time() - start
    if not lines or lines[-1].split()[:2] != ["PASS", test["pass_name"]]:
        return test, lines[-1] if lines else "no result line", time.time() - start
    return test, "", time.time() - start


def run(args):
    build = pathlib.Path(args.build).resolve()
    wanted_top = set(args.top_tests.split())
    tests = unit_tests() + [t for t in top_tests() if t["pass_name"] in wanted_top]
    missing = wanted_top - {t["pass_name"] for t in tests}
    if missing:
        print("unknown top-level tests: " + " ".join(sorted(missing)))
        return 1

    builds = {}
    for test in tests:
        key = build_key(test)
        name = build_name(test, key)
        test["build"] = name
        test["binary"] = build / "obj" / name / "model" / "sim"
        builds.setdefault(name, (test, key))

    start = time.time()
    failed = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # The top-level builds take longest, so they start first. A build is
        # handed to the pool only while a worker is free, so the tests of a
        # finished build never queue behind builds not yet started.
        order = sorted(builds, key=lambda name: (name not in SLOW_BUILDS,
                                                 not name.startswith("top")))
        compiles = set()
        pending = set()
        while pending or order:
            while order and len(pending) < args.jobs:
                name = order.pop(0)
                job = pool.submit(SLOTS.call, build_one, name, *builds[name], build,
                                  4 if name in SLOW_BUILDS else 2)
                compiles.add(job)
                pending.add(job)
            done, pending = concurrent.futures.wait(
                pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for job in done:
                if job in compiles:
                    name, ok, seconds = job.result()
                    print(f"{'built' if ok else 'BUILD FAILED'} {name} ({seconds:.0f} s)",
                          flush=True)
                    if not ok:
                        failed.append(name)
                        continue
                    pending |= {pool.submit(SLOTS.call, run_one, t, t["binary"], build,
                                            args.timeout)
                                for t in tests if t["build"] == name}
                    continue
                test, why, seconds = job.result()
                print(f"{'pass ' if not why else 'FAIL '} {test['name']} ({seconds:.0f} s) {why}",
                      flush=True)
                if why:
                    failed.append(test["name"])
    print(f"builds and runs took {time.time() - start:.0f} s")

    data = sorted(str(p) for p in (build / "run").glob("*/coverage.dat"))
    subprocess.run(["verilator_coverage", "--write", str(build / "merged.dat")] + data,
                   check=True)
    # a run listed as coverage.NAME is reported with its reason and does not fail the target
    known = known_failures()
    listed = [name for name in failed if f"coverage.{name}" in known]
    for name in sorted(listed):
        print(f"known {name} under coverage: {known['coverage.' + name]}")
    failed = [name for name in failed if name not in listed]
    if failed:
        print("failed under coverage: " + " ".join(sorted(failed)))
    return 1 if failed else 0


# figures

def read_points(path):
    points = []
    for line in pathlib.Path(path).read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        keys, _, count = line[3:].rpartition("' ")
        fields = {}
        for part in keys.split("\001")[1:]:
            name, _, value = part.partition("\002")
            fields[name] = value
        fields["count"] = int(count)
        fields["text"] = line
        points.append(fields)
    return points


def read_exclusions(path):
    rules = []
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        where, reason = line.split(None, 1)
        if reason.startswith('"'):
            text, _, reason = reason[1:].partition('"')
            rules.append((where, text, reason.strip()))
            continue
        pattern, _, span = where.partition(":")
        if span == "return":
            rules.append((pattern, span, reason))
            continue
        first, _, last = span.partition("-")
        rules.append((pattern, (int(first), int(last or first)) if first else None, reason))
    return rules


RETURN = re.compile(r"\breturn\b")


@functools.lru_cache(maxsize=None)
def source_lines(source):
    path = ROOT / source
    return path.read_text().splitlines() if path.exists() else []


def excluded(rule, source, point):
    pattern, span, _ = rule
    if not fnmatch.fnmatch(source, pattern):
        return False
    if span is None:
        return True
    line = int(point.get("l", 0))
    if isinstance(span, str) and span != "return":
        text = source_lines(source)
        held = line_span(point.get("S", "")) | {line}
        return any(text[n - 1].strip() == span for n in held if 0 < n <= len(text))
    if span == "return":
        text = source_lines(source)
        held = [text[n - 1] for n in line_span(point.get("S", "")) if n <= len(text)]
        return point.get("o") in ("case", "if", "elsif", "else") and any(
            RETURN.search(t) for t in held)
    return span[0] <= line <= span[1]


def line_span(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# cover points and covergroups of the test plan, named in its table
PLAN_NAME = re.compile(r"``((?:c|cg)_\w+)``")
LISTED_NAME = re.compile(r"``([^`]+)``")


def rst_table(path, section, caption=None):
    """Rows of the first list-table under a section heading, as lists of cell texts."""
    lines = pathlib.Path(path).read_text().splitlines()
    rows, inside, in_table = [], False, False
    for number, line in enumerate(lines):
        underline = number + 1 < len(lines) and set(lines[number + 1]) == {"-"}
        if underline:
            if inside and in_table:
                break
            inside = line.strip() == section
            continue
        if not inside:
            continue
        if line.startswith(".. list-table::"):
            if in_table:
                break
            in_table = caption is None or line.partition("::")[2].strip() == caption
            continue
        if not in_table:
            continue
        if line.startswith("   * - "):
            rows.append([line[7:]])
        elif line.startswith("     - ") and rows:
            rows[-1].append(line[7:])
        elif line.startswith("       ") and rows:
            rows[-1][-1] += " " + line.strip()
        elif line.strip() and not line.startswith(" "):
            break
    return rows[1:]


def plan_points(covers, plan_names):
    """The plan's points found in the data, and the plan names with none."""
    points, missing = {}, []
    for name in plan_names:
        found = {key: count for key, count in covers.items()
                 if key == name or key.startswith(name + ".")}
        if not found:
            missing.append(name)
        points.update(found)
    return points, missing


def check_plan(covers, args):
    plan_names = []
    for row in rst_table(args.plan, "Cover points"):
        for name in PLAN_NAME.findall(row[-1]):
            if name not in plan_names:
                plan_names.append(name)
    listed = {}
    for row in rst_table(args.unreached, "Cover points", "Cover points not reached"):
        for name in LISTED_NAME.findall(row[0]):
            listed[name] = row[-1]
    if not plan_names:
        print(f"no cover points of the test plan found in {args.plan}")
        return 1
    points, missing = plan_points(covers, plan_names)
    for name in missing:
        print(f"cover point of the plan not collected: {name}")
    hit, excused, neither = 0, 0, 0
    for key, count in sorted(points.items()):
        # a covergroup listed by its name stands for each of its bins not reached
        group = key.split(".")[0] if "." in key else None
        if count:
            hit += 1
            if key in listed:
                print(f"note: cover point {key} is listed as not reached but was reached "
                      f"{count} times")
        elif key in listed:
            excused += 1
        elif group in listed:
            excused += 1
            print(f"not reached, listed with {group}: {key}")
        else:
            neither += 1
            print(f"cover point of the plan not reached and not listed: {key}")
    groups = {key.split(".")[0] for key in points if "." in key}
    for name in sorted(set(listed) - set(points) - groups):
        print(f"note: listed cover point {name} is not in the data")
    print(f"cover points of the plan: {hit} of {len(points)} reached, {excused} listed with "
          f"their reason, {neither} neither")
    return 1 if neither or missing else 0


def cover_key(point):
    # a covergroup bin is named by its group, point and bin, a cover property by its label
    if point.get("t") == "covergroup":
        return point.get("h", "")
    return point.get("o") or point.get("h", "")


def report(args):
    rules = read_exclusions(args.exclusions)
    used = collections.Counter()
    kept = []
    covers = collections.Counter()
    for point in read_points(args.data):
        source = os.path.relpath(point.get("f", ""), ROOT)
        kind = point.get("page", "").split("/")[0]
        if kind not in ("v_line", "v_branch"):
            covers[cover_key(point)] += point["count"]
            continue
        if not source.startswith("rtl/"):
            continue
        rule = next((r for r in rules if excluded(r, source, point)), None)
        if rule:
            used[rule[:2]] += 1
            continue
        point["source"] = source
        kept.append(point)

    # every parameter set of a module has its own points, so a line or branch
    # counts once and is covered when any instance reached it
    lines = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    for point in kept:
        hit = point["count"] > 0
        held = lines[point["source"]]
        for number in line_span(point.get("S", point["l"])):
            held[number] = held.get(number, False) or hit
        if point["page"].startswith("v_branch"):
            arm = (point["l"], point.get("n"), point.get("o"))
            taken = branches[point["source"]]
            taken[arm] = taken.get(arm, False) or hit

    rows = []
    for source in sorted(lines):
        rows.append((source, sum(lines[source].values()), len(lines[source]),
                     sum(branches[source].values()), len(branches[source])))
    total = [sum(r[i] for r in rows) for i in range(1, 5)]
    areas = collections.defaultdict(lambda: [0, 0, 0, 0])
    for row in rows:
        for i in range(4):
            areas[os.path.dirname(row[0]) + "/"][i] += row[i + 1]

    def percent(hit, count):
        return 100.0 * hit / count if count else 100.0

    with open(args.summary, "w") as out:
        out.write(f"{'file':50} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}\n")
        for source, line_hit, line_count, branch_hit, branch_count in rows:
            out.write(f"{source:50} {line_hit:>6}/{line_count:<6} "
                      f"{percent(line_hit, line_count):6.1f} {branch_hit:>6}/{branch_count:<6} "
                      f"{percent(branch_hit, branch_count):6.1f}\n")
        for source, figures in sorted(areas.items()) + [("total", total)]:
            out.write(f"{source:50} {figures[0]:>6}/{figures[1]:<6} "
                      f"{percent(*figures[:2]):6.1f} {figures[2]:>6}/{figures[3]:<6} "
                      f"{percent(*figures[2:]):6.1f}\n")
        out.write("\ncover points\n")
        for name, count in sorted(covers.items()):
            out.write(f"{name} {count}\n")
        for rule in rules:
            if not used[rule[:2]]:
                out.write(f"note: exclusion {rule[0]} {rule[1] or ''} matched no point\n")
    print(pathlib.Path(args.summary).read_text(), end="")

    with open(args.kept, "w") as out:
        out.write("# SystemC::Coverage-3\n")
        out.writelines(p["text"] + "\n" for p in kept)

    status = check_plan(covers, args)
    line_figure = percent(*total[:2])
    branch_figure = percent(*total[2:])
    if min(line_figure, branch_figure) < args.minimum:
        print(f"coverage below {args.minimum}%: lines {line_figure:.1f}%, "
              f"branches {branch_figure:.1f}%")
        return 1
    return status


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    runner = commands.add_parser("run")
    runner.add_argument("--build", required=True)
    runner.add_argument("--top-tests", default="")
    runner.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    runner.add_argument("--timeout", type=int, default=900)
    figures = commands.add_parser("report")
    figures.add_argument("--data", required=True)
    figures.add_argument("--exclusions", required=True)
    figures.add_argument("--summary", required=True)
    figures.add_argument("--kept", required=True)
    figures.add_argument("--minimum", type=float, default=90.0)
    figures.add_argument("--plan", required=True, help="document with the plan's cover points")
    figures.add_argument("--unreached", required=True,
                         help="document that lists the cover points not reached")
    args = parser.parse_args()
    return run(args) if args.command == "run" else report(args)


if __name__ == "__main__":
    sys.exit(main())
