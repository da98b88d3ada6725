#!/usr/bin/env python3

import argparse
import concurrent.futures
import importlib.util
import pathlib
import sys
import threading

import yaml

ROOT = pathlib.Path(__file__).resolve().parent.parent
RUN_LIST = ROOT / "dv" / "top" / "port_compare.list"
RECORDER = ROOT / "dv" / "top" / "lgn_port_record.sv"
REGISTERS = ROOT / "doc" / "registers.yaml"

# reads of these registers return a clock count, so their values are compared as a shift
STAMP_REGISTERS = ("TIME", "EVENT_TIME")


def load_runner(checkout, side):
    """The test runner of one checkout, whose paths then point into that checkout."""
    scripts = checkout / "scripts"
    sys.path.insert(0, str(scripts))
    try:
        spec = importlib.util.spec_from_file_location(f"run_tests_{side}", scripts / "run_tests.py")
        module = importlib.util.module_from_spec(spec)
        spec.loader.exec_module(module)
    finally:
        sys.path.remove(str(scripts))
    return module


def read_run_list(quick):
    names = []
    for line in RUN_LIST.read_text().splitlines():
        words = line.split("#", 1)[0].split()
        if words and (not quick or "quick" in words[1:]):
            names.append(words[0])
    return names


def stamp_addresses():
    table = yaml.safe_load(REGISTERS.read_text())
    return {int(r["offset"]) for r in table["registers"] if r["name"] in STAMP_REGISTERS}


def prepare_tests(runner, checkout, names, side_build):
    """The named runs of a checkout, each writing its port record.

    A checkout whose testbench does not list the recorder gets this one added
    to the end of its file list.
    """
    by_name = {t["pass_name"]: t for t in runner.top_tests()}
    missing = [n for n in names if n not in by_name]
    if missing:
        sys.exit(f"{checkout}: no top-level test named {', '.join(missing)}")
    tb_list = checkout / "dv" / "top" / "tb.f"
    filelist = tb_list
    if RECORDER.name not in tb_list.read_text():
        filelist = side_build / "tb_record.f"
        filelist.write_text(tb_list.read_text().rstrip("\n") + f"\n{RECORDER}\n")
    tests = []
    for name in names:
        test = dict(by_name[name])
        record = side_build / "test" / test["name"] / "ports.txt"
        record.unlink(missing_ok=True)
        test["filelist"] = filelist
        test["args"] = list(test["args"]) + [f"+port_record={record}"]
        test["record"] = record
        tests.append(test)
    return tests


def run_side(side, runner, tests, pool, args, side_build, results):
    build = side_build / "test"
    build.mkdir(parents=True, exist_ok=True)
    if hasattr(runner, "run_by_build"):
        finished = runner.run_by_build(pool, tests, runner.run_one, args.sim, args.sim_random,
                                       build, args.timeout)
    else:
        jobs = [pool.submit(runner.run_one, t, args.sim, args.sim_random, build, args.timeout)
                for t in tests]
        finished = (job.result() for job in concurrent.futures.as_completed(jobs))
    for test, ok, why, seconds in finished:
        results[test["pass_name"]] = (ok, why, seconds, test["record"])
        print(f"{side} {'pass' if ok else 'FAIL'} {test['pass_name']} ({seconds:.0f} s)", flush=True)


def parse_record(path, stamps):
    """Streams of one record: name -> [(clock, content)].

    Reads of the time-stamp registers form the stream 'stamp', whose clock is
    the value read.
    """
    streams = {}
    for line in path.read_text().splitlines():
        words = line.split()
        if not words:
            continue
        name, clock, content = words[0], int(words[1]), tuple(words[2:])
        if name == "read" and int(content[0], 16) in stamps:
            name, clock, content = "stamp", int(content[1], 16), (content[0], content[2])
        streams.setdefault(name, []).append((clock, content))
    return streams


def compare_stream(ref, dut):
    """First index where the contents part, or None, and the shifts before it."""
    common = min(len(ref), len(dut))
    first = next((i for i in range(common) if ref[i][1] != dut[i][1]), None)
    if first is None and len(ref) != len(dut):
        first = common
    matched = common if first is None else first
    return first, [dut[i][0] - ref[i][0] for i in range(matched)]


def signed32(value):
    value &= 0xFFFF_FFFF
    return value - (1 << 32) if value & 0x8000_0000 else value


def describe_item(stream, items, index):
    if index >= len(items):
        return "none"
    clock, content = items[index]
    text = f"clock {clock} " + " ".join(content)
    if stream == "out":
        frame = sum(1 for c in items[:index] if c[1][2] == "1")
        start = max((i + 1 for i in range(index) if items[i][1][2] == "1"), default=0)
        text += f" (frame {frame}, beat {index - start})"
    return text


def stream_order(name):
    order = ["reset", "in", "gain", "out", "read", "stamp", "write", "irq"]
    stem = name.rstrip("0123456789")
    return (order.index(stem) if stem in order else len(order), name)


def compare_test(name, ref_result, dut_result, stamps, lines):
    """Prints one test's comparison and returns (identical, {stream: largest shift})."""
    status = ["pass" if r[0] else f"FAIL ({r[1]})" for r in (ref_result, dut_result)]
    lines.append(f"{name}: ref {status[0]}, dut {status[1]}")
    records = [ref_result[3], dut_result[3]]
    absent = [str(p) for p in records if not p.exists()]
    if absent:
        lines.append(f"  no port record: {', '.join(absent)}")
        return False, {}
    ref, dut = (parse_record(p, stamps) for p in records)
    identical = True
    largest = {}
    lines.append(f"  {'stream':<8} {'ref':>8} {'dut':>8}  {'content':<9} shift")
    for stream in sorted(set(ref) | set(dut), key=stream_order):
        ref_items, dut_items = ref.get(stream, []), dut.get(stream, [])
        if stream.startswith("end"):
            continue
        first, shifts = compare_stream(ref_items, dut_items)
        if stream == "stamp":
            shifts = [signed32(s) for s in shifts]
        if shifts:
            low, high = min(shifts), max(shifts)
            largest[stream] = max(abs(low), abs(high))
            span = f"{low:+d}" if low == high else f"{low:+d} to {high:+d}"
        else:
            span = "-"
        verdict = "same" if first is None else "DIFFERS"
        lines.append(f"  {stream:<8} {len(ref_items):>8} {len(dut_items):>8}  {verdict:<9} {span}")
        if first is not None:
            identical = False
            lines.append(f"    first difference at item {first}:")
            lines.append(f"      ref {describe_item(stream, ref_items, first)}")
            lines.append(f"      dut {describe_item(stream, dut_items, first)}")
    totals = []
    for stream in sorted(s for s in set(ref) | set(dut) if s.startswith("end")):
        (ref_end, ref_count), (dut_end, dut_count) = (
            (items[-1][0], items[-1][1][0]) if items else (0, "-")
            for items in (ref.get(stream, []), dut.get(stream, [])))
        totals.append(f"antenna {stream[3:]} {ref_count}/{dut_count}")
    if totals:
        lines.append(f"  samples accepted by the end of the run (ref/dut): {', '.join(totals)}")
    return identical, largest


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--ref", required=True, help="reference checkout")
    parser.add_argument("--dut", required=True, help="checkout under comparison")
    parser.add_argument("--sim", required=True)
    parser.add_argument("--sim-random", default="")
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--quick", action="store_true", help="the short list")
    parser.add_argument("--only", default="", help="comma-separated test names")
    args = parser.parse_args()

    names = args.only.split(",") if args.only else read_run_list(args.quick)
    build = pathlib.Path(args.build).resolve()
    stamps = stamp_addresses()

    sides = {}
    for side in ("ref", "dut"):
        checkout = pathlib.Path(getattr(args, side)).resolve()
        if not (checkout / "scripts" / "run_tests.py").exists():
            sys.exit(f"{checkout} is not a checkout of the receiver")
        side_build = build / side
        side_build.mkdir(parents=True, exist_ok=True)
        runner = load_runner(checkout, side)
        sides[side] = (runner, prepare_tests(runner, checkout, names, side_build), side_build)

    results = {"ref": {}, "dut": {}}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        threads = [threading.Thread(target=run_side, args=(side, runner, tests, pool, args,
                                                           side_build, results[side]))
                   for side, (runner, tests, side_build) in sides.items()]
        for thread in threads:
            thread.start()
        for thread in threads:
            thread.join()

    lines = [f"ref {pathlib.Path(args.ref).resolve()}", f"dut {pathlib.Path(args.dut).resolve()}"]
    same, largest = [], {}
    for name in names:
        if name not in results["ref"] or name not in results["dut"]:
            lines.append(f"{name}: not run")
            continue
        identical, shifts = compare_test(name, results["ref"][name], results["dut"][name],
                                         stamps, lines)
        if identical:
            same.append(name)
        for stream, shift in shifts.items():
            largest[stream] = max(largest.get(stream, 0), shift)
    lines.append("")
    lines.append(f"{len(same)} of {len(names)} tests identical in content at the ports")
    if largest:
        lines.append("largest shift in clocks: " + ", ".join(
            f"{s} {largest[s]}" for s in sorted(largest, key=stream_order)))
    text = "\n".join(lines) + "\n"
    (build / "report.txt").write_text(text)
    print(text, end="")
    return 0 if len(same) == len(names) else 1


if __name__ == "__main__":
    sys.exit(main())
