#!/usr/bin/env python3
"""sandflat-jf ET accuracy against double precision

Usage: accuracy.py [--name TEST] EVENTS FRAMES
"""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import sfj_events  # noqa: E402
import sfj_model  # noqa: E402

TARGET_1_LSB = 0.999
TARGET_2_LSB = 1.0
MAKE_TARGET = "make accuracy"


def read_frames(path):
    frames = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split("#", 1)[0].split()
            if not fields or fields[0] != "F":
                continue
            if len(fields) != 14:
                raise ValueError(f"{path}:{number}: an F record needs a clock and 12 beats")
            frames.append((int(fields[1]), [int(beat, 16) for beat in fields[2:]]))
    return frames


def jets(beats):
    """Listed jets of a frame as (size, row, column, ET)."""
    found = []
    for s in range(sfj_model.SIZES):
        for entry in range(sfj_model.LIST_LENGTH):
            beat = beats[2 + 2 * s + entry // 8]
            lane = (entry % 8) // 2
            word = (beat >> (64 * lane + 32 * (entry % 2))) & 0xFFFFFFFF
            if word >> 27 & 1:
                found.append((s, (word >> 14) & 0x3F, (word >> 20) & 0x1F, word & 0x3FFF))
    return found


def exact_et(layers, config, s, row, col):
    """Calibrated, pileup-subtracted ET in 0.25 GeV steps with real row means, from the EM and hadronic towers."""
    h = sfj_model.HALF[s]
    H = config.height[s]
    total = (layers[0] & 0x3FF).astype(np.float64) + (layers[1] & 0x3FF)
    et = np.minimum(total, 1023.0)
    et[config.mask | (total < config.noise)] = 0.0
    top, bottom = max(row - H, 0), min(row + H, sfj_model.ROWS - 1)
    window = et[top : bottom + 1, col - h : col + h + 1].sum()

    below = et < config.pu_cap
    counts = below.sum(axis=1)
    sums = np.where(below, et, 0.0).sum(axis=1)
    means = np.divide(sums, counts, out=np.zeros_like(sums), where=counts > 0)
    pileup = (2 * h + 1) * means[top : bottom + 1].sum()

    et_bin = int((config.edges[s] <= window).sum())
    coef = config.coef[80 * s + 8 * (row // 4) + et_bin] / 1024.0
    return min(max(0.0, window - pileup) * coef * 2.0, float(sfj_model.JET_ET_MAX))


def main():
    parser = argparse.ArgumentParser(description="sandflat-jf ET accuracy")
    parser.add_argument("--name", default="accuracy", help="test whose frames these are, printed on every line")
    parser.add_argument("events")
    parser.add_argument("frames")
    args = parser.parse_args()

    print(f"{args.name}: reading {args.events}", flush=True)
    model = sfj_model.Model(sfj_events.read(args.events))
    model.run_control()
    starts = {c.start: c for c in model.crossings}
    frames = read_frames(args.frames)
    print(f"{args.name}: {len(frames)} frames in {args.frames}", flush=True)

    # Measure only a complete run, so that a run stopped early cannot pass
    issued = sum(1 for crossing in model.crossings if not crossing.dropped)
    if len(frames) != issued:
        print(f"{args.name}: FAIL: {len(frames)} frames received, the event file issues {issued}", flush=True)
        return 1

    errors = []
    for number, (clock, beats) in enumerate(frames):
        if number and number % 2000 == 0:
            print(f"{args.name}: frame {number}", flush=True)
        crossing = starts.get(clock - sfj_model.FIRST_BEAT)
        if crossing is None:
            print(f"{args.name}: FAIL: the frame in clock {clock} belongs to no issued crossing", flush=True)
            return 1
        layers = model.delivered_layers(np.array([crossing.index]))[0]
        config = model.configs[crossing.config]
        for s, row, col, reported in jets(beats):
            errors.append(abs(reported - exact_et(layers, config, s, row, col)))

    if not errors:
        print(f"{args.name}: FAIL: no jet was compared", flush=True)
        return 1
    errors = np.array(errors)
    within_1 = float((errors <= 1.0).mean())
    within_2 = float((errors <= 2.0).mean())
    print(f"{args.name} ({MAKE_TARGET}): {len(errors)} jets, largest difference {errors.max():.3f} LSB", flush=True)
    print(f"{args.name} ({MAKE_TARGET}): within 1 LSB {100 * within_1:.3f}% (target {100 * TARGET_1_LSB:.1f}%), "
          f"within 2 LSB {100 * within_2:.3f}% (target {100 * TARGET_2_LSB:.0f}%)", flush=True)
    if within_1 < TARGET_1_LSB or within_2 < TARGET_2_LSB:
        print(f"{args.name}: FAIL: target missed", flush=True)
        return 1
    print(f"{args.name}: PASS", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
