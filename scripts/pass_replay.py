#!/usr/bin/env python3
"""Replay of the receiver model's passes beside the floating-point passes.

RUN is the folder of a make mer run simulated with LGN_PASS_DUMP=pass_dump.txt
set (see make pass-replay). Every data symbol's passes are run twice on the
design's own inputs (carrier values, pilot estimate and noise variances):
by the model's pass code, bit for bit, and by float_rx.reestimate in floating
point. The MER of each pass, frame by frame, then shows whether the fixed-point
passes lose against the same algorithm in floating point.
"""
import argparse
import json
import pathlib
import subprocess
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv" / "model"))

import float_rx  # noqa: E402

MODEL = ROOT / "dv" / "model"
EQ_SCALE = 2048.0


def build_replay(folder):
    folder.mkdir(parents=True, exist_ok=True)
    program = folder / "lgn_pass_replay"
    sources = [MODEL / "replay" / "lgn_pass_replay.cc", MODEL / "lgn_pass_model.cc",
               MODEL / "lgn_waveform.cc"]
    subprocess.run(["c++", "-std=c++17", "-O2", f"-I{MODEL}", "-o", str(program)]
                   + [str(s) for s in sources], check=True)
    return program


def read_dump(path):
    symbols = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words or words[0] != "symbol":
                continue
            d = {"frame": int(words[1]), "sym": int(words[2]), "kind": int(words[4]),
                 "log2n": int(words[6]), "guard": int(words[8]), "constellation": int(words[10]),
                 "erase": int(words[12]), "noise": (int(words[16]), int(words[17])),
                 "exponent": (int(words[19]), int(words[20])), "shift": int(words[22]),
                 "antennas": int(words[24])}
            k = float_rx.active_carriers(1 << d["log2n"])
            rows = np.array([[int(v) for v in handle.readline().split()] for _ in range(k)])
            ants = d["antennas"]
            d["y"] = np.array([rows[:, 2 * a] + 1j * rows[:, 2 * a + 1] for a in range(ants)])
            d["h"] = np.array([rows[:, 4 + 2 * a] + 1j * rows[:, 5 + 2 * a] for a in range(ants)])
            d["h_exp"] = int(rows[0, 8])
            symbols.append(d)
    return symbols


def read_replay(text):
    passes, current, lines, i = {}, None, text.splitlines(), 0
    while i < len(lines):
        words = lines[i].split()
        if words[0] == "symbol":
            k = float_rx.active_carriers(1 << int(words[4]))
            current = passes[(int(words[1]), int(words[2]))] = []
            i += 1
        elif words[0] == "pass":
            rows = np.array([[int(v) for v in line.split()] for line in lines[i + 1:i + 1 + k]])
            current.append(np.where(rows[:, 0] != 0, rows[:, 1] + 1j * rows[:, 2], 0) / EQ_SCALE)
            i += 1 + k
        else:
            i += 1
    return passes


def floating_inputs(d):
    """The design's values in the floating-point receiver's units and window."""
    n = 1 << d["log2n"]
    k = float_rx.active_carriers(n)
    frequency = np.arange(k) - (k - 1) // 2
    back = n >> (5 + d["guard"])
    ramp = np.exp(2j * np.pi * frequency * (back - d["shift"]) / n)
    y = np.array([d["y"][a] * 2.0 ** d["exponent"][a] for a in range(len(d["y"]))]) * ramp
    h = d["h"] * 2.0 ** d["h_exp"] * ramp
    noise = np.array([256.0 * v * 2.0 ** (2 * d["h_exp"]) for v in d["noise"][:len(d["y"])]])
    return y, h, noise


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("run", help="folder of the mer run, with pass_dump.txt and record.json")
    parser.add_argument("--iterations", type=int, default=3)
    args = parser.parse_args()
    run = pathlib.Path(args.run)
    program = build_replay(ROOT / "build" / "pass_replay")
    replayed = read_replay(subprocess.run([str(program), str(run / "pass_dump.txt"),
                                           str(args.iterations)], check=True,
                                          capture_output=True, text=True).stdout)
    record = json.loads((run / "record.json").read_text())

    frames = {}
    for d in read_dump(run / "pass_dump.txt"):
        if d["kind"] == 2 and not d["erase"]:
            frames.setdefault(d["frame"], []).append(d)
    for model_frame, symbols in frames.items():
        # the transmitted frame whose points the first pass fits best
        def fit(index):
            sent = record["frames"][index]
            if sent["num_data"] < max(d["sym"] for d in symbols):
                return -np.inf
            error = power = 0.0
            for d in symbols[:4]:
                row = sent["symbols"][d["sym"] + 1]
                points = float_rx.map_points(sent["constellation"], np.array(row["bits"]))
                error += np.sum(np.abs(replayed[(model_frame, d["sym"])][0][row["carriers"]]
                                       - points) ** 2)
                power += np.sum(np.abs(points) ** 2)
            return power / max(error, 1e-30)
        index = max(range(len(record["frames"])), key=fit)
        sent = record["frames"][index]

        errors = np.zeros((2, args.iterations + 1))
        power = 0.0
        for d in symbols:
            row = sent["symbols"][d["sym"] + 1]
            points = float_rx.map_points(sent["constellation"], np.array(row["bits"]))
            y, h, noise = floating_inputs(d)
            passes = []
            float_rx.reestimate(y, h, noise, d["constellation"], 1 << d["log2n"], d["sym"],
                                args.iterations, passes)
            for p, (estimate, variance) in enumerate(passes):
                x, rho = float_rx.combine(y, estimate, variance)
                x = np.where(rho >= float_rx.RHO_FLOOR, x, 0.0)
                errors[0, p] += np.sum(np.abs(replayed[(model_frame, d["sym"])][p][row["carriers"]]
                                              - points) ** 2)
                errors[1, p] += np.sum(np.abs(x[row["carriers"]] - points) ** 2)
            power += np.sum(np.abs(points) ** 2)
        mer = 10 * np.log10(power / np.maximum(errors, 1e-30))
        text = ", ".join(f"pass {p} {mer[0, p]:.2f}/{mer[1, p]:.2f}" for p in range(mer.shape[1]))
        print(f"frame {index}, {len(symbols)} symbols not erased, model/floating point dB: {text}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
