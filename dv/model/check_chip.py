#!/usr/bin/env python3
"""sandflat-jf two-instance check

Usage: check_chip.py GLOBAL RECEIVED_A RECEIVED_B

GLOBAL is the global.npz that gen_chip.py writes next to the two event
files, and RECEIVED_A and RECEIVED_B are the frames that the testbench
received from each instance.
"""

import argparse
import sys

import numpy as np

ROWS = 40
LANES = 28
GLOBAL_COLS = 44
SIZES = 3
HALF = (2, 3, 4)
SIZE_NAMES = ("5x5", "7x7", "9x9")
CORE_FIRST = 6
CORE_LAST = 21
LIST_LENGTH = 12
FIRST_BEAT = 50
JET_ET_MAX = 0x3FFF
INSTANCE_NAMES = ("A", "B")
INSTANCE_FIRST = (0, 16)
GLOBAL_CORE = range(CORE_FIRST, CORE_FIRST + 32)
CLEAN_SCENARIOS = ("chip_clean", "chip_swap", "chip_mht", "chip_tall")
CORE_COLS = 16
MHT_BITS = 33
ERROR_SCENARIOS = ("chip_halo_missing", "chip_halo_badcrc")
PRINT_LIMIT = 30


# Reference on the global plane

def condition(raw, noise, mask):
    """Conditioned ET, saturated and bad flags of tower words."""
    et = (raw & 0x3FF).astype(np.int64)
    saturated = (et == 0x3FF) & ~mask
    bad = ((raw >> 10) & 1).astype(bool) & ~mask
    et = np.where(mask | (et < noise), 0, et)
    return et, saturated, bad


def window_sum(values, h, height=None):
    """Sum over rows c-H to c+H (clipped) and columns x-h to x+h, by shifted adds; H is h unless given."""
    height = h if height is None else height
    rows, cols = values.shape[-2:]
    padded = np.zeros(values.shape[:-2] + (rows + 2 * height, cols + 2 * h), np.int64)
    padded[..., height : height + rows, h : h + cols] = values
    total = np.zeros(values.shape, np.int64)
    for dr in range(2 * height + 1):
        for dx in range(2 * h + 1):
            total += padded[..., dr : dr + rows, dx : dx + cols]
    return total


def candidates(et, sums, seed_threshold, columns):
    """Candidate mask at the given columns by the asymmetric rule on {W, central ET}.

    et and sums are rows by columns of one crossing. A neighbour outside the
    rows does not exist, and one that fails the seed imposes nothing.
    """
    rows, cols = et.shape
    key = sums * 1024 + et
    seeded = et >= seed_threshold
    result = np.zeros((rows, cols), bool)
    for c in range(rows):
        for x in columns:
            if not seeded[c, x]:
                continue
            winner = True
            for dc in range(-2, 3):
                for dx in range(-2, 3):
                    r, y = c + dc, x + dx
                    if (dc == 0 and dx == 0) or not 0 <= r < rows or not seeded[r, y]:
                        continue
                    earlier = dc < 0 or (dc == 0 and dx < 0)
                    if key[c, x] < key[r, y] or (earlier and key[c, x] == key[r, y]):
                        winner = False
                        break
                if not winner:
                    break
            result[c, x] = winner
    return result


def round_half_even(numerator, shift):
    quotient = numerator >> shift
    remainder = numerator - (quotient << shift)
    half = 1 << (shift - 1)
    up = (remainder > half) | ((remainder == half) & (quotient & 1 == 1))
    return quotient + up


def reference(plane, config, columns=GLOBAL_CORE):
    """Jets of one crossing of the global plane: {(size, row, column): (ET, saturated, has-bad)}.

    Only PU_CAP 0 is handled, where the subtracted ET is the window sum.
    """
    if config["pu_cap"] != 0:
        raise ValueError("the reference handles PU_CAP 0 only")
    et, saturated, bad = condition(plane, config["noise"], config["mask"])
    jets = {}
    for s in range(SIZES):
        h, height = HALF[s], int(config["height"][s])
        sums = window_sum(et, h, height)
        has_saturated = window_sum(saturated.astype(np.int64), h, height) > 0
        has_bad = window_sum(bad.astype(np.int64), h, height) > 0
        found = candidates(et, sums, config["seed"][s], columns)
        for c, x in zip(*np.nonzero(found)):
            w = int(sums[c, x])
            et_bin = int((config["edges"][s] <= w).sum())
            coef = int(config["coef"][80 * s + 8 * (c // 4) + et_bin])
            calibrated = int(round_half_even(np.int64(w * coef), 9))
            overflow = calibrated > JET_ET_MAX
            jets[(s, int(c), int(x))] = (min(calibrated, JET_ET_MAX),
                                         bool(overflow or has_saturated[c, x]), bool(has_bad[c, x]))
    return jets


def signed_codes(codes):
    codes = np.asarray(codes, np.int64) & 0xFFF
    return np.where(codes & 0x800, codes - 0x1000, codes)


def missing_ht(jets, config, instance=None):
    """Exact MHTx, MHTy and saturated flag per size over the core columns of one or both instances."""
    cos = signed_codes(config["mht_cos"])
    sin = signed_codes(config["mht_sin"])
    vectors = []
    for s in range(SIZES):
        x = y = 0
        flag = False
        for (size, _, column), (et, saturated, _) in jets.items():
            owner = 0 if column <= CORE_LAST else 1
            if size != s or et < config["sum_thr"][s] or instance not in (None, owner):
                continue
            x -= et * int(cos[column - CORE_FIRST])
            y -= et * int(sin[column - CORE_FIRST])
            flag |= saturated
        vectors.append((x, y, flag))
    return vectors


def received_ht(beats):
    """MHTx, MHTy and the saturated flag per size from beats 8 and 9."""
    vectors = []
    for s in range(SIZES):
        fields = []
        for beat in (8, 9):
            value = lane_word(beats[beat], s) & ((1 << MHT_BITS) - 1)
            fields.append(value - (1 << MHT_BITS) if value >> (MHT_BITS - 1) else value)
        vectors.append((fields[0], fields[1], bool(lane_word(beats[8], s) >> 63)))
    return vectors


def per_instance_counts(jets):
    """Candidates of each instance and size."""
    counts = np.zeros((2, SIZES), int)
    for s, _, x in jets:
        counts[0 if x <= CORE_LAST else 1, s] += 1
    return counts


# Received frames

def read_frames(path):
    frames = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split("#", 1)[0].split()
            if not fields or fields[0] != "F":
                continue
            if len(fields) != 14:
                raise ValueError(f"{path}:{number}: an F record needs a clock and 12 beats")
            frames[int(fields[1])] = [int(beat, 16) for beat in fields[2:]]
    return frames


def lane_word(beat, lane):
    return (beat >> (64 * lane)) & ((1 << 64) - 1)


def listed_jets(beats):
    """Valid list entries as (size, entry, row, column, ET, saturated, suspect)."""
    found = []
    for s in range(SIZES):
        for entry in range(LIST_LENGTH):
            word = (lane_word(beats[2 + 2 * s + entry // 8], (entry % 8) // 2) >> (32 * (entry % 2))) & 0xFFFFFFFF
            if word >> 27 & 1:
                found.append((s, entry, (word >> 14) & 0x3F, (word >> 20) & 0x1F, word & 0x3FFF,
                              bool(word >> 25 & 1), bool(word >> 26 & 1)))
    return found


# Check

class Checker:
    def __init__(self, data):
        self.data = data
        self.failures = 0
        self.compared_crossings = 0
        self.compared_jets = 0
        self.compared_positions = 0
        self.suspect_needed = 0
        self.compared_ht = 0
        self.fraction_sums = 0

    def fail(self, text):
        self.failures += 1
        if self.failures <= PRINT_LIMIT:
            print(f"check_chip: FAIL: {text}", flush=True)
        elif self.failures == PRINT_LIMIT + 1:
            print("check_chip: further failures are counted but not printed", flush=True)

    def config(self, slot):
        d = self.data
        return {"noise": int(d["noise"][slot]), "pu_cap": int(d["pu_cap"][slot]), "seed": d["seed"][slot],
                "edges": d["edges"][slot], "coef": d["coef"][slot],
                "mask": d["mask"][slot].astype(bool), "sum_thr": d["sum_thr"][slot],
                "mht_cos": d["mht_cos"][slot], "mht_sin": d["mht_sin"][slot],
                "height": d["height"][slot] if "height" in d else HALF}

    def reach_errors(self, instance, slot, x_global, h, kinds):
        """Error columns of the instance within the reach of a jet at x_global."""
        first = INSTANCE_FIRST[instance]
        columns = []
        for x in range(x_global - h - 2, x_global + h + 3):
            lane = x - first
            if 0 <= lane < LANES and any(self.data[kind][instance, slot, lane] for kind in kinds):
                columns.append(x)
        return columns

    def check_flags(self, instance, slot, beats):
        """Lane error flags of beat 0 against the injected faults."""
        d = self.data
        missing = d["missing"][instance, slot]
        mismatch = d["mismatch"][instance, slot]
        badcrc = d["badcrc"][instance, slot]
        expected = [0, 0, 0]
        for lane in range(LANES):
            expected[0] |= int(missing[lane]) << lane
            expected[1] |= int(mismatch[lane]) << lane
            expected[2] |= int(badcrc[lane] and not (missing[lane] or mismatch[lane])) << lane
        seen = [lane_word(beats[0], 1) & 0xFFFFFFF, lane_word(beats[0], 2) & 0xFFFFFFF,
                lane_word(beats[0], 3) & 0xFFFFFFF]
        if seen != expected:
            self.fail(f"slot {slot}, instance {INSTANCE_NAMES[instance]}: lane flags missing/mismatch/CRC "
                      f"{seen[0]:07x}/{seen[1]:07x}/{seen[2]:07x}, injected {expected[0]:07x}/{expected[1]:07x}/"
                      f"{expected[2]:07x}")

    def check_ht(self, slot, where, ref, frames_by_instance):
        config = self.config(slot)
        received = [received_ht(beats) for beats in frames_by_instance]
        for instance in range(2):
            expected = missing_ht(ref, config, instance)
            for s in range(SIZES):
                if received[instance][s] != expected[s]:
                    self.fail(f"{where}: {SIZE_NAMES[s]} missing HT of {INSTANCE_NAMES[instance]} "
                              f"(x, y, flag) {received[instance][s]}, its core jets give {expected[s]}")
        for s, (x, y, flag) in enumerate(missing_ht(ref, config)):
            total = (received[0][s][0] + received[1][s][0], received[0][s][1] + received[1][s][1],
                     received[0][s][2] or received[1][s][2])
            if total != (x, y, flag):
                self.fail(f"{where}: {SIZE_NAMES[s]} missing HT summed over A and B {total}, the global "
                          f"plane gives {(x, y, flag)}")
            if x % 1024 or y % 1024:
                self.fraction_sums += 1
        self.compared_ht += 1

    def crossing(self, slot, frames_by_instance, strict):
        d = self.data
        plane = d["towers"][slot]
        ref = reference(plane, self.config(slot))
        _, _, bad = condition(plane, 0, self.config(slot)["mask"])
        reported = {}
        full = np.zeros((2, SIZES), bool)
        for instance, beats in enumerate(frames_by_instance):
            self.check_flags(instance, slot, beats)
            jets = listed_jets(beats)
            for s in range(SIZES):
                full[instance, s] = sum(1 for jet in jets if jet[0] == s) == LIST_LENGTH
            for s, entry, row, column, et, sat, suspect in jets:
                if not CORE_FIRST <= column <= CORE_LAST:
                    self.fail(f"slot {slot}, instance {INSTANCE_NAMES[instance]}: size {SIZE_NAMES[s]} entry "
                              f"{entry} has column {column}, outside the core")
                    continue
                position = (s, row, column + INSTANCE_FIRST[instance])
                reported.setdefault(position, []).append((instance, entry, et, sat, suspect))
        self.compared_crossings += 1
        self.compared_positions += len(ref)
        where = f"slot {slot} (crossing {int(d['xnum'][slot])})"

        for position, reports in sorted(reported.items()):
            s, row, x = position
            h, height = HALF[s], int(self.config(slot)["height"][s])
            owner = 0 if x <= CORE_LAST else 1
            expected = ref.get(position)
            for instance, entry, et, sat, suspect in reports:
                self.compared_jets += 1
                name = INSTANCE_NAMES[instance]
                text = f"{where}: {SIZE_NAMES[s]} jet at (row {row}, global column {x}) from {name} entry {entry}"
                if instance != owner:
                    self.fail(f"{text} lies in the core of {INSTANCE_NAMES[owner]}")

                # Suspect rule of the instance that reported it
                errors = self.reach_errors(instance, slot, x, h, ("missing", "mismatch", "badcrc"))
                window_bad = bool(bad[max(row - height, 0) : row + height + 1, x - h : x + h + 1].any())
                rule = window_bad or bool(errors)
                if suspect != rule:
                    self.fail(f"{text}: suspect {int(suspect)}, the rule gives {int(rule)} "
                              f"(bad tower in window {int(window_bad)}, error columns in reach {errors})")

                # Against the clean global reference
                duplicated = len(reports) > 1
                if expected is None:
                    if strict or not suspect:
                        self.fail(f"{text} (ET {et}, suspect {int(suspect)}) is not a candidate of the clean "
                                  f"global plane")
                    else:
                        self.suspect_needed += 1
                elif duplicated:
                    if strict or not suspect:
                        self.fail(f"{text} is reported by both instances")
                    else:
                        self.suspect_needed += 1
                elif (et, sat) != expected[:2]:
                    if strict or not suspect:
                        self.fail(f"{text}: ET {et} saturated {int(sat)}, the clean global plane gives ET "
                                  f"{expected[0]} saturated {int(expected[1])}")
                    else:
                        self.suspect_needed += 1

        # Compare the missing HT of each instance and of both together
        if strict:
            self.check_ht(slot, where, ref, frames_by_instance)

        # Every core jet of the clean plane is reported, unless its owner zeroed a column in reach
        for position in sorted(set(ref) - set(reported)):
            s, row, x = position
            owner = 0 if x <= CORE_LAST else 1
            zeroed = self.reach_errors(owner, slot, x, HALF[s], ("missing", "mismatch"))
            text = f"{where}: {SIZE_NAMES[s]} jet at (row {row}, global column {x}) of the clean plane"
            if strict or not zeroed:
                if full[owner, s]:
                    self.fail(f"{text} is not reported, and the list of {INSTANCE_NAMES[owner]} is full, "
                              f"so the generator let the occupancy get too high")
                else:
                    self.fail(f"{text} is not reported by {INSTANCE_NAMES[owner]}")


def main():
    parser = argparse.ArgumentParser(description="sandflat-jf two-instance check")
    parser.add_argument("global_events")
    parser.add_argument("received_a")
    parser.add_argument("received_b")
    args = parser.parse_args()

    data = dict(np.load(args.global_events))
    scenario = str(data["scenario"])
    base = int(data["base"])
    slots = len(data["xnum"])
    print(f"check_chip: {scenario}, {slots} slots of {GLOBAL_COLS} columns from {args.global_events}", flush=True)
    if scenario in CLEAN_SCENARIOS:
        strict = True
        print("check_chip: reported jets must equal the local maxima of the global plane at columns 6 to 37, "
              "each from the instance that owns the column, with the same ET and flags", flush=True)
    elif scenario in ERROR_SCENARIOS:
        strict = False
        print("check_chip: every jet missing from, moved from or duplicated against the clean global plane "
              "must be suspect, and every suspect flag must follow the reach rule", flush=True)
    else:
        print(f"check_chip: FAIL: no check is defined for scenario {scenario}", flush=True)
        return 1

    frames = [read_frames(args.received_a), read_frames(args.received_b)]
    print(f"check_chip: {len(frames[0])} frames from A, {len(frames[1])} frames from B", flush=True)
    checker = Checker(data)
    trailing = 0
    for instance in range(2):
        for clock in frames[instance]:
            offset = clock - FIRST_BEAT - base
            if offset % 12 != 0 or offset < 0:
                checker.fail(f"instance {INSTANCE_NAMES[instance]}: frame in clock {clock} belongs to no slot")
            elif offset // 12 >= slots:
                trailing += 1
    if trailing:
        print(f"check_chip: {trailing} frames of crossings issued after the last slot carry no event data "
              f"and are not compared", flush=True)

    for slot in range(slots):
        clock = base + 12 * slot + FIRST_BEAT
        present = [clock in frames[0], clock in frames[1]]
        if not data["issued"][slot]:
            continue
        if not all(present):
            missing = " and ".join(INSTANCE_NAMES[i] for i in range(2) if not present[i])
            checker.fail(f"slot {slot}: no frame from {missing} in clock {clock}")
            continue
        beats = [frames[0][clock], frames[1][clock]]
        for instance in range(2):
            number = lane_word(beats[instance][0], 0) & 0xFFF
            if number != int(data["xnum"][slot]):
                checker.fail(f"slot {slot}: instance {INSTANCE_NAMES[instance]} frame carries crossing {number}, "
                             f"the slot is crossing {int(data['xnum'][slot])}")
        checker.crossing(slot, beats, strict)
        if checker.compared_crossings % 20 == 0:
            print(f"check_chip: {checker.compared_crossings} crossings, {checker.compared_jets} jets", flush=True)

    print(f"check_chip: compared {checker.compared_crossings} crossings, {checker.compared_positions} "
          f"candidates of the global plane, {checker.compared_jets} reported jets", flush=True)
    if strict:
        print(f"check_chip: compared the missing HT of {checker.compared_ht} crossings, "
              f"{checker.fraction_sums} sums with fraction bits", flush=True)
    else:
        print(f"check_chip: {checker.suspect_needed} reported jets differ from the clean plane and are "
              f"suspect; the missing HT is not compared", flush=True)
    if scenario == "chip_mht" and checker.fraction_sums == 0:
        print("check_chip: FAIL: no missing-HT sum with fraction bits was compared", flush=True)
        return 1
    if checker.compared_crossings == 0 or checker.compared_jets == 0:
        print("check_chip: FAIL: nothing was compared", flush=True)
        return 1
    if checker.failures:
        print(f"check_chip: FAIL: {checker.failures} failures", flush=True)
        return 1
    print(f"check_chip: PASS {scenario}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
