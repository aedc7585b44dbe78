#!/usr/bin/env python3
"""Datapath corner cases in the model's candidates

Usage: corner_cases.py EVENTS [--require CASE ...]
"""

import argparse
import os
import sys
from collections import defaultdict

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import sfj_events  # noqa: E402
import sfj_model  # noqa: E402
from sfj_events import COLUMNS  # noqa: E402
from sfj_model import CORE_FIRST, CORE_COLS, HALF, JET_ET_MAX, LIST_LENGTH, RECIPROCAL, ROWS, SIZES  # noqa: E402

LANES = COLUMNS

CORE = range(CORE_FIRST, CORE_FIRST + CORE_COLS)
GROUP_ROWS = 4

# Cases found per window size
SIZED_CASES = [
    "group of 12",
    "list drops jets",
    "later group pushes a listed jet out",
    "tie across groups, both listed",
    "tie across groups at places 12 and 13",
    "tie in a group by eta",
    "tie in a group by phi",
    "tie in a group at places 12 and 13",
    "tie of different window sums at places 12 and 13",
    "plateau with one candidate",
    "plateau across row groups",
    "seed-gated neighbour at an eta edge",
    "seed-gated neighbour across row groups",
    "row 0",
    "row 39",
    "column 6",
    "column 21",
    "pileup above the window sum",
    "pileup equal to the window sum",
    *[f"ET bin {b}" for b in range(8)],
    *[f"eta bin {g}" for g in range(10)],
    "every ET bin in every eta bin",
    "calibrated ET overflow with its flag",
    "calibrated ET of 16383 without overflow",
    "overflow by rounding half to even",
    "counts in every threshold band",
    "count exactly at a threshold",
    "sum threshold with jets on both sides",
    "sum threshold met exactly",
    "bad CRC at x-h-2 flags",
    "bad CRC at x+h+2 flags",
    "bad CRC at x-h-3 does not flag",
    "bad CRC at x+h+3 does not flag",
    "saturated halo tower flags a core jet",
]

# Cases of the crossing as a whole
CROSSING_CASES = [
    "swap on a crossing with a bad CRC",
    "swap request held by swap_enable low",
]


def column_flags(flags):
    """Flags of the 28 sector columns: a column's flag is that of either of its lanes."""
    flags = np.asarray(flags, bool)
    if flags.shape[-1] == 2 * COLUMNS:
        return flags[..., :COLUMNS] | flags[..., COLUMNS:]
    return flags


def conditioned(raw, config):
    et = raw & 0x3FF
    masked = config.mask
    saturated = (et == 0x3FF) & ~masked
    bad = ((raw >> 10) & 1).astype(bool) & ~masked
    et = np.where(masked | (et < config.noise), 0, et)
    return et, saturated, bad


def window_sums(values, h, H):
    """Sums over every window of half width h and half height H, clipped at the rows and columns."""
    padded = np.zeros((ROWS + 2 * H, LANES + 2 * h), np.int64)
    padded[H : H + ROWS, h : h + LANES] = values
    area = np.zeros((ROWS + 2 * H + 1, LANES + 2 * h + 1), np.int64)
    area[1:, 1:] = padded.cumsum(axis=0).cumsum(axis=1)
    tall, wide = 2 * H + 1, 2 * h + 1
    return (area[tall:, wide:] - area[:-tall, wide:] - area[tall:, :-wide] + area[:-tall, :-wide])


def pileup_of(et, config, row, h, H):
    below = et < config.pu_cap
    occupancy = below.sum(axis=1)
    total = np.where(below, et, 0).sum(axis=1)
    density = (total * RECIPROCAL[occupancy]) >> 12
    prefix = np.concatenate([[0], density.cumsum()])
    return (2 * h + 1) * (prefix[min(row + H, ROWS - 1) + 1] - prefix[max(row - H, 0)])


def calibrate(et_sub, coef):
    product = int(et_sub) * int(coef)
    quotient, remainder = divmod(product, 1 << 23)
    if remainder > (1 << 22) or (remainder == (1 << 22) and quotient & 1):
        quotient += 1
    return quotient


def neighbours(row, col):
    for dc in range(-2, 3):
        for dx in range(-2, 3):
            if (dc or dx) and 0 <= row + dc < ROWS:
                yield row + dc, col + dx, dc < 0 or (dc == 0 and dx < 0)


class Finder:
    def __init__(self, model):
        self.model = model
        self.found = {s: defaultdict(list) for s in range(SIZES)}
        self.crossing_found = defaultdict(list)
        self.disagreements = []

    def add(self, s, case, where):
        self.found[s][case].append(where)

    def run(self):
        model = self.model
        for position, crossing in enumerate(model.live):
            config = model.configs[crossing.config]
            raw = model.towers[position]
            et, saturated, bad = conditioned(raw, config)
            errors = column_flags(model.missing[position] | model.mismatch[position] | model.badcrc[position])
            for s in range(SIZES):
                self.size(s, position, crossing, config, et, saturated, bad, errors)
        self.crossings()
        return self

    def size(self, s, position, crossing, config, et, saturated, bad, errors):
        h = HALF[s]
        H = config.height[s]
        where = f"crossing {crossing.xnum} (issued in clock {crossing.start})"
        rows = self.model.results[position][s]
        if not len(rows):
            return
        sums = window_sums(et, h, H)
        sat_windows = window_sums(saturated.astype(np.int64), h, H)
        bad_windows = window_sums(bad.astype(np.int64), h, H)
        seed = et >= config.seed[s]
        key = sums * 1024 + et
        jets = [dict(zip(("row", "x", "w", "et", "sat", "suspect", "et_sub", "coef"), map(int, r))) for r in rows]

        # Groups and the list
        groups = defaultdict(int)
        for jet in jets:
            groups[jet["row"] // GROUP_ROWS] += 1
        for group, count in groups.items():
            if count > 12:
                self.disagreements.append(f"size {s}, {where}: {count} candidates in group {group}")
            if count == 12:
                self.add(s, "group of 12", f"{where}, group {group}")
        if len(jets) > LIST_LENGTH:
            self.add(s, "list drops jets", f"{where}, {len(jets)} candidates")
        def order(jet):
            return (-jet["et"], jet["row"], jet["x"])

        ranked = sorted(jets, key=order)
        final = {order(j) for j in ranked[:LIST_LENGTH]}
        for group in sorted(groups):
            running = sorted((j for j in jets if j["row"] // GROUP_ROWS <= group), key=order)[:LIST_LENGTH]
            dropped = [j for j in running if order(j) not in final]
            if dropped:
                self.add(s, "later group pushes a listed jet out",
                         f"{where}, ({dropped[0]['row']},{dropped[0]['x']}) listed after group {group}")
                break
        for place in range(min(len(ranked) - 1, LIST_LENGTH)):
            first, second = ranked[place], ranked[place + 1]
            if first["et"] != second["et"]:
                continue
            pair = f"{where}, ET {first['et']}, ({first['row']},{first['x']}) before ({second['row']},{second['x']})"
            boundary = place == LIST_LENGTH - 1
            if boundary and first["w"] < second["w"]:
                sums_text = f"{pair}, W {first['w']} and {second['w']}"
                self.add(s, "tie of different window sums at places 12 and 13", sums_text)
            if first["row"] // GROUP_ROWS != second["row"] // GROUP_ROWS:
                name = "tie across groups at places 12 and 13" if boundary else "tie across groups, both listed"
                self.add(s, name, pair)
            else:
                if boundary:
                    self.add(s, "tie in a group at places 12 and 13", pair)
                self.add(s, "tie in a group by eta" if first["row"] != second["row"] else "tie in a group by phi", pair)

        # Local maxima
        for jet in jets:
            row, x = jet["row"], jet["x"]
            at = f"{where}, ({row},{x})"
            if row == 0:
                self.add(s, "row 0", at)
            if row == ROWS - 1:
                self.add(s, "row 39", at)
            if x == CORE_FIRST:
                self.add(s, "column 6", at)
            if x == CORE_FIRST + CORE_COLS - 1:
                self.add(s, "column 21", at)
            if sums[row, x] != jet["w"]:
                self.disagreements.append(f"size {s}, {at}: window sum {jet['w']} against {sums[row, x]}")

            # A plateau: seed-passing positions of equal key linked within 2, one candidate among them
            plateau = {(row, x)}
            frontier = [(row, x)]
            while frontier:
                r, c = frontier.pop()
                for rr, cc, _ in neighbours(r, c):
                    if 0 <= cc < LANES and (rr, cc) not in plateau and seed[rr, cc] and key[rr, cc] == key[row, x]:
                        plateau.add((rr, cc))
                        frontier.append((rr, cc))
            others = [j for j in jets if (j["row"], j["x"]) in plateau and (j["row"], j["x"]) != (row, x)]
            if len(plateau) > 1 and not others:
                self.add(s, "plateau with one candidate", f"{at}, {len(plateau)} positions")

            # A neighbour without a seed that would win if it competed
            if row in (0, ROWS - 1):
                for rr, cc, earlier in neighbours(row, x):
                    larger = key[rr, cc] >= key[row, x] if earlier else key[rr, cc] > key[row, x]
                    if not seed[rr, cc] and larger and sums[rr, cc] > sums[row, x]:
                        self.add(s, "seed-gated neighbour at an eta edge", f"{at}, neighbour ({rr},{cc})")
                        break

            # Neighbours in another row group
            for rr, cc, earlier in neighbours(row, x):
                if rr // GROUP_ROWS == row // GROUP_ROWS:
                    continue
                if not earlier and seed[rr, cc] and key[rr, cc] == key[row, x]:
                    self.add(s, "plateau across row groups", f"{at}, neighbour ({rr},{cc})")
                larger = key[rr, cc] >= key[row, x] if earlier else key[rr, cc] > key[row, x]
                if (row < H or row > ROWS - 1 - H) and not seed[rr, cc] and larger:
                    self.add(s, "seed-gated neighbour across row groups", f"{at}, neighbour ({rr},{cc})")

            # Pileup clamp
            pileup = pileup_of(et, config, row, h, H)
            if pileup > (jet["w"] << 14):
                self.add(s, "pileup above the window sum", f"{at}, W {jet['w']}")
                if jet["et_sub"] != 0:
                    self.disagreements.append(f"size {s}, {at}: pileup above the sum but ET_sub {jet['et_sub']}")
            if jet["w"] and pileup == (jet["w"] << 14):
                self.add(s, "pileup equal to the window sum", f"{at}, W {jet['w']}")
                if jet["et_sub"] != 0:
                    self.disagreements.append(f"size {s}, {at}: pileup equal to the sum but ET_sub {jet['et_sub']}")

            # Bins and calibration
            et_bin = int((config.edges[s] <= jet["w"]).sum())
            eta_bin = row // 4
            self.add(s, f"ET bin {et_bin}", at)
            self.add(s, f"eta bin {eta_bin}", at)
            self.add(s, "bins", (eta_bin, et_bin))
            quotient = calibrate(jet["et_sub"], jet["coef"])
            if divmod(jet["et_sub"] * jet["coef"], 1 << 22) == (2 * JET_ET_MAX + 1, 0):
                self.add(s, "overflow by rounding half to even", at)
            if quotient > JET_ET_MAX:
                if jet["et"] == JET_ET_MAX and jet["sat"]:
                    self.add(s, "calibrated ET overflow with its flag", f"{at}, {quotient} before the limit")
                else:
                    self.disagreements.append(f"size {s}, {at}: overflow {quotient} not flagged")
            elif quotient == JET_ET_MAX:
                self.add(s, "calibrated ET of 16383 without overflow",
                         f"{at}, saturated flag {jet['sat']} from the window")

            # Suspect reach of a single error column
            reach = [L for L in range(max(x - h - 3, 0), min(x + h + 3, LANES - 1) + 1) if errors[L]]
            if len(reach) == 1 and not bad_windows[row, x]:
                offset = reach[0] - x
                names = {-(h + 2): ("bad CRC at x-h-2 flags", 1), h + 2: ("bad CRC at x+h+2 flags", 1),
                         -(h + 3): ("bad CRC at x-h-3 does not flag", 0), h + 3: ("bad CRC at x+h+3 does not flag", 0)}
                if offset in names and column_flags(self.model.badcrc[position])[reach[0]]:
                    name, flagged = names[offset]
                    if jet["suspect"] != flagged:
                        self.disagreements.append(f"size {s}, {at}: lane {reach[0]} gives suspect {jet['suspect']}")
                    else:
                        self.add(s, name, f"{at}, lane {reach[0]}")

            # Saturated towers of the window in the halo alone
            if jet["sat"] and quotient <= JET_ET_MAX and sat_windows[row, x]:
                columns = range(x - h, x + h + 1)
                rows_in = slice(max(row - H, 0), min(row + H, ROWS - 1) + 1)
                core = [c for c in columns if c in CORE and saturated[rows_in, c].any()]
                if not core:
                    self.add(s, "saturated halo tower flags a core jet", at)

        # Sums and counts
        values = [j["et"] for j in jets]
        thresholds = config.cnt_thr[s]
        if 0 < thresholds[0] < thresholds[1] < thresholds[2] < thresholds[3]:
            edges = [0] + list(thresholds) + [JET_ET_MAX + 1]
            if all(any(edges[k] <= v < edges[k + 1] for v in values) for k in range(5)):
                self.add(s, "counts in every threshold band", f"{where}, thresholds {list(thresholds)}")
            exact = [t for t in thresholds if t in values]
            if exact:
                self.add(s, "count exactly at a threshold", f"{where}, thresholds {exact}")
        limit = config.sum_thr[s]
        if limit > 0 and any(v >= limit for v in values) and any(v < limit for v in values):
            self.add(s, "sum threshold with jets on both sides", f"{where}, threshold {limit}")
            if limit in values:
                self.add(s, "sum threshold met exactly", f"{where}, threshold {limit}")

    def crossings(self):
        model = self.model
        status = model.status_at
        marker = model.streams.marker
        swap_enable = model.streams.swap_enable
        previous = None
        for position, crossing in enumerate(model.live):
            where = f"crossing {crossing.xnum} (issued in clock {crossing.start})"
            if previous is not None and crossing.config != previous and model.badcrc[position].any():
                lanes = np.flatnonzero(model.badcrc[position]).tolist()
                suspect = sum(int(rows[:, 5].sum()) for rows in model.results[position].values())
                if suspect:
                    self.crossing_found["swap on a crossing with a bad CRC"].append(
                        f"{where}, bad CRC on lanes {lanes}, {suspect} suspect jets")
            previous = crossing.config
            pending = status(crossing.start) >> sfj_model.STATUS_PENDING & 1
            if crossing.xnum == 0 and marker[crossing.start] and pending and not swap_enable[crossing.start]:
                if crossing.config == (model.live[position - 1].config if position else 0):
                    self.crossing_found["swap request held by swap_enable low"].append(where)

    def report(self, required, log=print):
        cross = {s: len(set(self.found[s].pop("bins", []))) for s in range(SIZES)}
        for s in range(SIZES):
            if cross[s] == 80:
                self.found[s]["every ET bin in every eta bin"].append("80 pairs")
        missing = []
        for case in SIZED_CASES:
            counts = [len(self.found[s][case]) for s in range(SIZES)]
            log(f"corner_cases: {case}: " + ", ".join(f"size {s} {counts[s]}" for s in range(SIZES)))
            for s in range(SIZES):
                if self.found[s][case]:
                    log(f"corner_cases:   size {s}: {self.found[s][case][0]}")
                elif case in required:
                    missing.append(f"{case} (size {s})")
        for case in CROSSING_CASES:
            log(f"corner_cases: {case}: {len(self.crossing_found[case])}")
            if self.crossing_found[case]:
                log(f"corner_cases:   {self.crossing_found[case][0]}")
            elif case in required:
                missing.append(case)
        for text in self.disagreements:
            log(f"corner_cases: ERROR: model and corner check disagree: {text}")
        for case in missing:
            log(f"corner_cases: ERROR: missing {case}")
        return not missing and not self.disagreements


def confirm(path, required, log=print):
    """Run the model on an event file and look for the required cases; True when all are there."""
    unknown = [case for case in required if case not in SIZED_CASES + CROSSING_CASES]
    if unknown:
        raise ValueError(f"unknown corner cases: {unknown}")
    log(f"corner_cases: running the model on {path}")
    model = sfj_model.Model(sfj_events.read(path), log=lambda text: None).run()
    return Finder(model).run().report(set(required), log)


def main():
    parser = argparse.ArgumentParser(description="datapath corner cases in the model's candidates")
    parser.add_argument("events")
    parser.add_argument("--require", nargs="*", default=[])
    args = parser.parse_args()
    return 0 if confirm(args.events, args.require) else 1


if __name__ == "__main__":
    sys.exit(main())
