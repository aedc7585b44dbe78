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
HAD_LANE0 = 28
HAD_FLAG_BIT = 32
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
CLEAN_SCENARIOS = ("chip_clean", "chip_swap", "chip_mht", "chip_tall", "chip_pileup", "chip_clusters")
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


def reciprocal(count):
    return ((1 << 27) // count + 1) >> 1


RECIPROCAL = [0] + [reciprocal(n) for n in range(1, LANES + 1)]


def density_prefix(et, pu_cap, first):
    """Prefix of the row densities over the instance's 28 columns from global column first, P(r) at index r + 1.

    Each instance takes the row density over its own columns only, so A and
    B can subtract different pileup from windows over the same towers.
    """
    prefix = [0]
    for row in et[:, first : first + LANES]:
        below = [int(v) for v in row if v < pu_cap]
        density = (sum(below) * RECIPROCAL[len(below)]) >> 12 if below else 0
        prefix.append(prefix[-1] + density)
    return prefix


def check_config(config):
    if not 0 <= config["pu_cap"] <= 0x3FF:
        raise ValueError(f"PU_CAP {config['pu_cap']} does not fit its 10 bits")
    for s in range(SIZES):
        if not HALF[s] <= int(config["height"][s]) <= 6:
            raise ValueError(f"half height {int(config['height'][s])} of size {SIZE_NAMES[s]} is outside "
                             f"{HALF[s]} to 6")


def reference(plane, config, columns=GLOBAL_CORE, stats=None):
    """Jets of one crossing of the global plane: {(size, row, column): (ET, saturated, has-bad)}.

    The pileup of a jet comes from the row densities of the instance that
    owns its column. stats, when given, counts the jets with pileup, those
    clamped at zero and those whose rows hold a tower at exactly PU_CAP.
    """
    check_config(config)
    et, saturated, bad = condition(plane, config["noise"], config["mask"])
    prefixes = [density_prefix(et, config["pu_cap"], first) for first in INSTANCE_FIRST]
    jets = {}
    for s in range(SIZES):
        h, height = HALF[s], int(config["height"][s])
        sums = window_sum(et, h, height)
        has_saturated = window_sum(saturated.astype(np.int64), h, height) > 0
        has_bad = window_sum(bad.astype(np.int64), h, height) > 0
        found = candidates(et, sums, config["seed"][s], columns)
        for c, x in zip(*np.nonzero(found)):
            c, x = int(c), int(x)
            w = int(sums[c, x])

            # Subtract the pileup of the window's rows
            owner = 0 if x <= CORE_LAST else 1
            prefix = prefixes[owner]
            bottom, top = min(c + height, ROWS - 1), max(c - height, 0) - 1
            pileup = (2 * h + 1) * (prefix[bottom + 1] - prefix[top + 1])
            subtracted = max(0, (w << 14) - pileup)
            if stats is not None and pileup:
                first = INSTANCE_FIRST[owner]
                stats["subtracted"] += 1
                stats["clamped"] += subtracted == 0
                stats["at_cap"] += bool((et[top + 1 : bottom + 1, first : first + LANES] == config["pu_cap"]).any())

            # Calibrate and round once
            et_bin = int((config["edges"][s] <= w).sum())
            coef = int(config["coef"][80 * s + 8 * (c // 4) + et_bin])
            calibrated = int(round_half_even(subtracted * coef, 23))
            overflow = calibrated > JET_ET_MAX
            jets[(s, c, x)] = (min(calibrated, JET_ET_MAX), bool(overflow or has_saturated[c, x]), bool(has_bad[c, x]))
    return jets


# Cluster reference on a plane of any width
# The thresholds are keyed by their register offsets.

NOISE_EM, NOISE_HAD, ROI_THR, EG_THR, EG_HAD_VETO = 0x00A0, 0x00A4, 0x00A8, 0x00AC, 0x00B0
EG_EM_ISO, EG_HAD_ISO, TAU_THR, TAU_EM_ISO = 0x00B4, 0x00B8, 0x00BC, 0x00C0
CLUSTER_THRESHOLDS = (NOISE_EM, NOISE_HAD, ROI_THR, EG_THR, EG_HAD_VETO, EG_EM_ISO, EG_HAD_ISO, TAU_THR, TAU_EM_ISO)
CLUSTER_RESET = (0, 0, 10, 10, 0xFFF, 0, 0, 10, 0)
EG, TAU = 0, 1
LIST_NAMES = ("e/gamma", "tau")
SATURATED = 0x3FF


def layer_et(words, noise, mask):
    """Conditioned ET, saturated and bad flags of one layer's tower words."""
    words = np.asarray(words, np.int64)
    raw = words & 0x3FF
    saturated = (raw == SATURATED) & ~mask
    bad = ((words >> 10) & 1).astype(bool) & ~mask
    et = np.where(mask | (raw < noise), 0, raw)
    return et, saturated, bad


def shifted(values, rows_above=1, rows_below=2, cols_left=1, cols_right=2):
    """A function giving values[r + dr, x + dx] for every anchor (r, x), zero outside the plane."""
    rows, cols = values.shape
    padded = np.zeros((rows + rows_above + rows_below, cols + cols_left + cols_right), values.dtype)
    padded[rows_above : rows_above + rows, cols_left : cols_left + cols] = values

    def at(dr, dx):
        return padded[rows_above + dr : rows_above + dr + rows, cols_left + dx : cols_left + dx + cols]
    return at


def quantities(em, had):
    """E2, H2, R, Ei, Hi, Ec and Tc of every anchor (r, x) of a plane, towers outside it zero."""
    e, h = shifted(em), shifted(had)
    core = [(0, 0), (0, 1), (1, 0), (1, 1)]
    window = [(dr, dx) for dr in range(-1, 3) for dx in range(-1, 3)]
    e2 = sum(e(dr, dx) for dr, dx in core)
    h2 = sum(h(dr, dx) for dr, dx in core)
    ei = sum(e(dr, dx) for dr, dx in window) - e2
    hi = sum(h(dr, dx) for dr, dx in window) - h2
    ec = np.maximum.reduce([e(0, 0) + e(0, 1), e(1, 0) + e(1, 1), e(0, 0) + e(1, 0), e(0, 1) + e(1, 1)])
    return {"E2": e2, "H2": h2, "R": e2 + h2, "Ei": ei, "Hi": hi, "Ec": ec, "Tc": ec + h2}


def any_in(flags, places):
    at = shifted(flags.astype(np.int64))
    return sum(at(dr, dx) for dr, dx in places) > 0


def rois(values, threshold, columns):
    """RoI mask at the anchors of the given columns by the asymmetric rule on R over the 8 neighbours.

    Anchors exist at every column but the last of the plane; a neighbour
    outside the rows or the anchors imposes nothing.
    """
    rows, cols = values.shape
    exists = np.zeros((rows, cols), bool)
    exists[:, : cols - 1] = True
    near = shifted(values, 1, 1, 1, 1)
    present = shifted(exists, 1, 1, 1, 1)
    found = values >= threshold
    for dr in (-1, 0, 1):
        for dx in (-1, 0, 1):
            if dr == 0 and dx == 0:
                continue
            if dr < 0 or (dr == 0 and dx < 0):
                beats = values > near(dr, dx)
            else:
                beats = values >= near(dr, dx)
            found &= beats | ~present(dr, dx)
    chosen = np.zeros((rows, cols), bool)
    chosen[:, list(columns)] = True
    return found & chosen & exists


def cluster_reference(em_words, had_words, thresholds, errors, mask=None, columns=range(CORE_FIRST, CORE_LAST + 1)):
    """Candidates of one crossing: {(list, row, column): (ET, isolated, saturated, suspect)} and the quantities.

    errors[layer][c] is true when the lane of that layer and column was
    zeroed or failed its CRC. Anchors of columns outside the given ones are
    neighbours only.
    """
    em_words = np.asarray(em_words, np.int64)
    mask = np.zeros(em_words.shape, bool) if mask is None else mask
    t = thresholds
    em, em_sat, em_bad = layer_et(em_words, t[NOISE_EM], mask)
    had, had_sat, had_bad = layer_et(had_words, t[NOISE_HAD], mask)
    q = quantities(em, had)
    core = [(0, 0), (0, 1), (1, 0), (1, 1)]
    window = [(dr, dx) for dr in range(-1, 3) for dx in range(-1, 3)]
    eg_sat = any_in(em_sat, core)
    tau_sat = any_in(em_sat | had_sat, core)
    bad = any_in(em_bad | had_bad, window)
    lane_error = np.asarray(errors[0], bool) | np.asarray(errors[1], bool)
    # Decide the halo anchors beside the columns too, for the cases that look at them
    decided = range(max(min(columns) - 1, 0), min(max(columns) + 2, em_words.shape[1] - 1))
    found = rois(q["R"], t[ROI_THR], decided)
    listed = np.zeros(found.shape, bool)
    listed[:, list(columns)] = True
    result = {}
    for r, x in zip(*np.nonzero(found & listed)):
        r, x = int(r), int(x)
        suspect = bool(bad[r, x]) or bool(lane_error[max(x - 1, 0) : x + 3].any())
        if q["Ec"][r, x] >= t[EG_THR] and q["H2"][r, x] <= t[EG_HAD_VETO]:
            isolated = q["Ei"][r, x] <= t[EG_EM_ISO] and q["Hi"][r, x] <= t[EG_HAD_ISO]
            result[EG, r, x] = (int(q["Ec"][r, x]), bool(isolated), bool(eg_sat[r, x]), suspect)
        if q["Tc"][r, x] >= t[TAU_THR]:
            isolated = q["Ei"][r, x] <= t[TAU_EM_ISO]
            result[TAU, r, x] = (int(q["Tc"][r, x]), bool(isolated), bool(tau_sat[r, x]), suspect)
    return result, q, found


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

def read_frames(path, kind="F"):
    """Whole frames of one kind (F jet frames, G cluster frames) by the clock of beat 0."""
    frames = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split("#", 1)[0].split()
            if not fields or fields[0] != kind:
                continue
            if len(fields) != 14:
                raise ValueError(f"{path}:{number}: an {kind} record needs a clock and 12 beats")
            frames[int(fields[1])] = [int(beat, 16) for beat in fields[2:]]
    return frames


def lane_word(beat, lane):
    return (beat >> (64 * lane)) & ((1 << 64) - 1)


def listed_clusters(beats):
    """Counts and the valid entries of both lists as (list, entry, row, column, ET, isolated, saturated, suspect)."""
    counts = [(lane_word(beats[1], 0) >> (8 * k)) & 0xFF for k in range(4)]
    found = []
    for which in (EG, TAU):
        for entry in range(LIST_LENGTH):
            word = (lane_word(beats[2 + 2 * which + entry // 8], (entry % 8) // 2) >> (32 * (entry % 2))) & 0xFFFFFFFF
            if word >> 27 & 1:
                found.append((which, entry, (word >> 13) & 0x3F, (word >> 19) & 0x1F, word & 0x1FFF,
                              bool(word >> 24 & 1), bool(word >> 25 & 1), bool(word >> 26 & 1)))
    return counts, found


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
        self.compared_clusters = 0
        self.cluster_positions = 0
        self.cluster_suspect_needed = 0
        self.pileup = {"subtracted": 0, "clamped": 0, "at_cap": 0}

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

    def reach_errors(self, instance, slot, x_global, low, high, kinds):
        """Error columns of the instance, either layer, from x_global + low to x_global + high."""
        first = INSTANCE_FIRST[instance]
        columns = []
        for x in range(x_global + low, x_global + high + 1):
            lane = x - first
            if 0 <= lane < LANES and any(self.data[kind][instance, slot, lane + layer * HAD_LANE0]
                                         for kind in kinds for layer in (0, 1)):
                columns.append(x)
        return columns

    def check_flags(self, instance, slot, beats):
        """Lane error flags of beat 0 against the injected faults, EM lane i in bit i, hadronic in bit 32+i."""
        d = self.data
        missing = d["missing"][instance, slot]
        mismatch = d["mismatch"][instance, slot]
        badcrc = d["badcrc"][instance, slot]
        expected = [0, 0, 0]
        for lane in range(2 * LANES):
            place = lane % LANES + HAD_FLAG_BIT * (lane // LANES)
            expected[0] |= int(missing[lane]) << place
            expected[1] |= int(mismatch[lane]) << place
            expected[2] |= int(badcrc[lane] and not (missing[lane] or mismatch[lane])) << place
        seen = [lane_word(beats[0], 1), lane_word(beats[0], 2), lane_word(beats[0], 3)]
        if seen != expected:
            self.fail(f"slot {slot}, instance {INSTANCE_NAMES[instance]}: lane flags missing/mismatch/CRC "
                      f"{seen[0]:016x}/{seen[1]:016x}/{seen[2]:016x}, injected {expected[0]:016x}/"
                      f"{expected[1]:016x}/{expected[2]:016x}")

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
        ref = reference(plane, self.config(slot), stats=self.pileup)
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
                errors = self.reach_errors(instance, slot, x, -h - 2, h + 2, ("missing", "mismatch", "badcrc"))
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
            zeroed = self.reach_errors(owner, slot, x, -HALF[s] - 2, HALF[s] + 2, ("missing", "mismatch"))
            text = f"{where}: {SIZE_NAMES[s]} jet at (row {row}, global column {x}) of the clean plane"
            if strict or not zeroed:
                if full[owner, s]:
                    self.fail(f"{text} is not reported, and the list of {INSTANCE_NAMES[owner]} is full, "
                              f"so the generator let the occupancy get too high")
                else:
                    self.fail(f"{text} is not reported by {INSTANCE_NAMES[owner]}")


    def thresholds(self, slot):
        d = self.data
        values = d["cluster"][slot] if "cluster" in d else CLUSTER_RESET
        return dict(zip(CLUSTER_THRESHOLDS, (int(v) for v in values)))

    def clusters(self, slot, frames_by_instance, strict):
        """Each core cluster of the global plane in the lists and counts of the instance that owns its column."""
        d = self.data
        mask = d["mask"][slot].astype(bool)
        em, had = d["em"][slot], d["had"][slot]
        clean = [[False] * GLOBAL_COLS, [False] * GLOBAL_COLS]
        expected, _, _ = cluster_reference(em, had, self.thresholds(slot), clean, mask, GLOBAL_CORE)
        bad = ((np.where(mask, 0, em) | np.where(mask, 0, had)) >> 10) & 1
        where = f"slot {slot} (crossing {int(d['xnum'][slot])})"
        self.cluster_positions += len(expected)
        for instance, beats in enumerate(frames_by_instance):
            name = INSTANCE_NAMES[instance]
            first = INSTANCE_FIRST[instance]
            owned = {key: value for key, value in expected.items()
                     if (0 if key[2] <= CORE_LAST else 1) == instance}

            # Suspect of each owned cluster as this instance sees its lanes
            def suspect_of(row, x):
                window = bool(bad[max(row - 1, 0) : row + 3, x - 1 : x + 3].any())
                return window or bool(self.reach_errors(instance, slot, x, -1, 2, ("missing", "mismatch", "badcrc")))
            want = {}
            for (which, row, x), (et, isolated, saturated, _) in owned.items():
                want[which, row, x] = (et, isolated, saturated, suspect_of(row, x))
            counts, entries = listed_clusters(beats)
            want_counts = []
            for which in (EG, TAU):
                ranked = sorted(((row, x) + value for (kind, row, x), value in want.items() if kind == which),
                                key=lambda e: (-e[2], e[0], e[1]))
                want_counts += [len(ranked), sum(1 for e in ranked if e[3])]
                seen = [(row, column + first, et, iso, sat, sus)
                        for kind, _, row, column, et, iso, sat, sus in entries if kind == which]
                self.compared_clusters += len(seen)
                text = f"{where}: {LIST_NAMES[which]} list of {name}"
                for row, x, et, iso, sat, sus in seen:
                    if not CORE_FIRST <= x - first <= CORE_LAST:
                        self.fail(f"{text} holds column {x - first}, outside the core")
                        continue
                    rule = suspect_of(row, x)
                    if sus != rule:
                        self.fail(f"{text}: cluster at (row {row}, global column {x}) suspect {int(sus)}, "
                                  f"the rule gives {int(rule)}")
                if strict:
                    top = [tuple(e) for e in ranked[:LIST_LENGTH]]
                    if seen != top:
                        self.fail(f"{text} {seen}, the global plane gives {top}")
                    continue

                # With lane errors, a difference from the clean plane must be flagged or excused
                for row, x, et, iso, sat, sus in seen:
                    if want.get((which, row, x), (None,) * 4)[:3] != (et, iso, sat):
                        if sus:
                            self.cluster_suspect_needed += 1
                        else:
                            self.fail(f"{text}: cluster at (row {row}, global column {x}) ET {et} differs from the "
                                      f"clean global plane and is not suspect")
                listed = {(row, x) for row, x, *_ in seen}
                full = len(seen) == LIST_LENGTH
                for row, x, et, *_ in ranked[:LIST_LENGTH]:
                    zeroed = self.reach_errors(instance, slot, x, -1, 2, ("missing", "mismatch"))
                    if (row, x) not in listed and not zeroed and not full:
                        self.fail(f"{text}: cluster at (row {row}, global column {x}) of the clean plane is not "
                                  f"reported")
            if strict and counts != want_counts:
                self.fail(f"{where}: counts of {name} {counts}, the global plane gives {want_counts}")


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
    cluster_frames = [read_frames(args.received_a, "G"), read_frames(args.received_b, "G")]
    print(f"check_chip: {len(frames[0])} frames and {len(cluster_frames[0])} cluster frames from A, "
          f"{len(frames[1])} and {len(cluster_frames[1])} from B", flush=True)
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
        if not (clock in cluster_frames[0] and clock in cluster_frames[1]):
            checker.fail(f"slot {slot}: a cluster frame is missing in clock {clock}")
        else:
            checker.clusters(slot, [cluster_frames[0][clock], cluster_frames[1][clock]], strict)
        if checker.compared_crossings % 20 == 0:
            print(f"check_chip: {checker.compared_crossings} crossings, {checker.compared_jets} jets", flush=True)

    print(f"check_chip: compared {checker.compared_crossings} crossings, {checker.compared_positions} "
          f"candidates of the global plane, {checker.compared_jets} reported jets", flush=True)
    print(f"check_chip: compared {checker.cluster_positions} clusters of the global plane, "
          f"{checker.compared_clusters} listed clusters, {checker.cluster_suspect_needed} of them suspect "
          f"where they differ from the clean plane", flush=True)
    if strict:
        print(f"check_chip: compared the missing HT of {checker.compared_ht} crossings, "
              f"{checker.fraction_sums} sums with fraction bits", flush=True)
    else:
        print(f"check_chip: {checker.suspect_needed} reported jets differ from the clean plane and are "
              f"suspect; the missing HT is not compared", flush=True)
    pileup = checker.pileup
    print(f"check_chip: {pileup['subtracted']} candidates of the global plane had pileup subtracted, "
          f"{pileup['clamped']} of them clamped at zero and {pileup['at_cap']} with a tower at exactly PU_CAP in "
          f"their rows", flush=True)
    if scenario == "chip_pileup" and min(pileup.values()) == 0:
        print("check_chip: FAIL: no candidate with pileup, clamped at zero or beside a tower at the cap was "
              "compared", flush=True)
        return 1
    if scenario == "chip_mht" and checker.fraction_sums == 0:
        print("check_chip: FAIL: no missing-HT sum with fraction bits was compared", flush=True)
        return 1
    if scenario == "chip_clusters" and checker.compared_clusters == 0:
        print("check_chip: FAIL: no cluster was compared", flush=True)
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
