#!/usr/bin/env python3
"""sandflat-jf four-instance and merger scenario generator

Usage: gen_chip4.py --scenario NAME [--seed N] [--crossings K] --out-dir DIR [--model]

Instance p takes global columns 16p-6 to 16p+21 as its sector columns 0 to
27 and drives port p of the merger with its jet and its cluster frames. The
WORD and CWORD records of merge_events.txt are the frames that the instance
model expects, so the instance model always runs; --model adds the merger
model, its check and the global check of both merged frames.

Scenarios and their named seeds:

  chip4_clean  71  jets on the three boundaries between instances and
                   deposits across them, towers in the outer halos, more
                   than 12 jets in a crossing, then K random crossings
                   (default 8)
  chip4_reset  72  one instance reset in mid-traffic, its frame cut in
                   the slot of the reset and no frame after it
  chip4_delay  73  one instance's orbit marker and lanes late by k clocks
                   (1 to 7), the DELAY of the other three ports set to k
  chip4_layer_errors  79  bad CRCs and trailer markers on the EM or the
                   hadronic lane of one column while the other layer is
                   good, on core and halo lanes of every instance, and in
                   every fourth crossing one in the reach of the leading
                   cluster, the crossings of chip4_clean and K random ones
                   (default 8)
  chip4_clusters  75  cluster thresholds swapped in at the lock, e/gamma and
                   tau candidates on anchors 5, 6, 21 and 22 of every
                   instance, ties across the boundaries, more than 12
                   candidates of a list, then K random two-layer crossings
                   (default 12)

Every scenario but chip4_clusters splits each column's tower into two
layers that sum to it, and a fault goes to both lanes of its column unless
it names a layer.
"""

import argparse
import os
import subprocess
import sys
import zlib

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import check_chip  # noqa: E402
import gen_chip  # noqa: E402
import gen_scenario  # noqa: E402
import sfj_events  # noqa: E402
from gen_scenario import CNT_THR, CTRL, LATENCY, MHT_COS, MHT_SIN, RESYNC, STATUS, SUM_THR, SWAP_REQ  # noqa: E402
from sfj_events import COLUMNS, ROWS, SLOT_CLOCKS  # noqa: E402

LANES = COLUMNS

INSTANCES = 4
CORE_COLS = 16
HALO = 6
REGION_COLS = INSTANCES * CORE_COLS
PLANE_COLS = REGION_COLS + 2 * HALO
REGION_CORE = range(HALO, HALO + REGION_COLS)
# Global columns of anchors 6 and 21 of every instance, which are anchors 22 and 5 of its neighbours
BOUNDARY_COLUMNS = {CORE_COLS * p + offset for p in range(INSTANCES) for offset in (0, CORE_COLS - 1)}
SIZES = check_chip.SIZES
HALF = check_chip.HALF
LIST_LENGTH = 12
BEATS = 12
MERGE_LATENCY = 16
INSTANCE_FIRST_BEAT = check_chip.FIRST_BEAT
SEEDS = {"chip4_clean": 71, "chip4_reset": 72, "chip4_delay": 73, "chip4_layer_errors": 79, "chip4_clusters": 75}
CLEAN_LIMIT = gen_chip.CLEAN_LIMIT
MERGE_RESET_CLOCKS = 4
MERGE_APB_SPACING = 4
PRINT_LIMIT = 30

# Merger registers
SFM_ID = 0x0000
SFM_STATUS = 0x0008
SFM_CTRL = 0x0004
SFM_CLU_STATUS = 0x000C


def SFM_DELAY(p):
    return 0x0010 + 4 * p


def SFM_OFFSET(p):
    return 0x0020 + 4 * p


def SFM_ABSENT(p):
    return 0x0040 + 4 * p


def SFM_EXCLUDED(p):
    return 0x0050 + 4 * p


def SFM_BAD(p):
    return 0x0060 + 4 * p


def SFM_CLU_ABSENT(p):
    return 0x0070 + 4 * p


def SFM_CLU_EXCLUDED(p):
    return 0x0080 + 4 * p


def SFM_CLU_BAD(p):
    return 0x0090 + 4 * p


# Widen the plane of gen_chip's helpers, which read its width at call time. This
# holds for the whole process, so gen_chip's two-instance scenarios cannot run beside it.
gen_chip.GLOBAL_COLS = PLANE_COLS


def at(column):
    """Plane index of a global column, -6 to 69."""
    return column + HALO


def region_config():
    config = gen_chip.reset_config()
    config["mht_cos"] = np.zeros(REGION_COLS, np.int64)
    config["mht_sin"] = np.zeros(REGION_COLS, np.int64)
    config["cnt_thr"] = np.zeros((SIZES, 4), np.int64)
    return config


class Chip4(gen_chip.Chip):
    """One global event over 76 columns, split into the event files of four instances."""

    def __init__(self, name, seed, slots):
        super().__init__(name, seed, slots)
        self.skew = self.rng.integers(0, 7, (INSTANCES, LANES))
        self.had_skew = self.skew
        self.shadow = region_config()
        self.active = [region_config() for _ in range(slots)]
        # Write data of each instance where they differ, by slot, phase and address
        self.instance_data = {}
        self.delay = [0] * INSTANCES
        self.resets = {}
        self.merge = MergeEvents()

    def write(self, clock, addr, data):
        if 0x70 <= addr < 0xA0:
            self.shadow["cnt_thr"][(addr - 0x70) // 16, (addr - 0x70) % 16 // 4] = data
            return self.timing.write(clock, addr, data)
        return super().write(clock, addr, data)

    def write_table(self, clock, table, c, codes):
        """Missing-HT entry c of every instance, instance p for global column 16p + c."""
        addr = (MHT_COS if table == "mht_cos" else MHT_SIN)(c)
        for p in range(INSTANCES):
            self.shadow[table][CORE_COLS * p + c] = codes[p]
        self.instance_data[self.timing.events.locate(clock) + (addr,)] = list(codes)
        return self.timing.write(clock, addr, codes[0])

    def occupancy(self, slot, words):
        jets = check_chip.reference(words, self.active[slot], REGION_CORE)
        counts = np.zeros((INSTANCES, SIZES), int)
        for s, _, x in jets:
            counts[(x - HALO) // CORE_COLS, s] += 1
        return counts.max(), len(jets)

    def label(self, instance):
        return str(instance)

    def first_column(self, instance):
        return CORE_COLS * instance - HALO

    def instance_events(self, p):
        first = CORE_COLS * p
        events = self.layer_events(p, first, self.skew[p], self.had_skew[p])
        events.idle += self.delay[p]
        for k, slot in enumerate(events.slots):
            slot.apb = [(phase, kind, addr, self.instance_data.get((k, phase, addr), [data] * INSTANCES)[p], strobe)
                        for phase, kind, addr, data, strobe in slot.apb]
        if p in self.resets:
            slot, phase, count = self.resets[p]
            events.slots[slot].resets.append((phase, count))
            events.slots[slot].comments.append(f"instance {p} reset for {count} clocks from phase {phase}")
        events.comments = [f"generated by gen_chip4.py --scenario {self.name} --seed {self.seed}",
                           f"instance {p}: global columns {first - HALO} to {first - HALO + LANES - 1}"]
        if self.delay[p]:
            events.comments.append(f"orbit marker and lanes {self.delay[p]} clocks later than the other instances")
        return events

    def first_beat(self, slot, p):
        """Clock of beat 0 of instance p's frame of a slot, on its pins."""
        return self.clock(slot) + self.delay[p] + INSTANCE_FIRST_BEAT


class MergeEvents:
    """Reset and APB records of the merger; the WORD and CWORD records come from the instance frames."""

    def __init__(self):
        self.reset = [(0, MERGE_RESET_CLOCKS - 1)]
        self.apb = []

    def free(self, clock):
        while any(abs(clock - setup) < MERGE_APB_SPACING for setup, *_ in self.apb):
            clock += 1
        return clock

    def read(self, clock, addr):
        clock = self.free(clock)
        self.apb.append((clock, "R", addr, 0, 0))
        return clock + MERGE_APB_SPACING

    def write(self, clock, addr, data, strobe=0xF):
        clock = self.free(clock)
        self.apb.append((clock, "W", addr, data, strobe))
        return clock + MERGE_APB_SPACING

    def write_file(self, path, clocks, words, cluster_words, comments):
        records = [(t, 0, f"WORD {t} {p} {v} {f} {data:064x}") for t, p, v, f, data in words]
        records += [(t, 1, f"CWORD {t} {p} {v} {f} {data:064x}") for t, p, v, f, data in cluster_words]
        for clock, kind, addr, data, strobe in self.apb:
            if kind == "W":
                records.append((clock, 2, f"APB {clock} W {addr:04x} {data:08x} {strobe:x}"))
            else:
                records.append((clock, 2, f"APB {clock} R {addr:04x}"))
        records.sort()
        with open(path, "w") as out:
            for comment in comments:
                out.write(f"# {comment}\n")
            out.write(f"CLOCKS {clocks}\n")
            for first, last in self.reset:
                out.write(f"RESET {first} {last}\n")
            for _, _, text in records:
                out.write(text + "\n")


# Crossings

def lone_towers(cells):
    et = gen_chip.empty()
    for row, column, value in cells:
        et[row, at(column)] = value
    return et


def directed_clean():
    """Hand-placed crossings on the instance boundaries and in the outer halos."""
    cases = []
    et = gen_chip.empty()
    for row, column in ((20, 15), (10, 16), (20, 31), (30, 32), (5, 47), (15, 48)):
        gen_chip.compact(et, row, at(column), 300, 90)
    cases.append((et, "compact jets on both sides of the three boundaries"))
    et = gen_chip.empty()
    et[20, at(15) : at(17)] = 500
    et[8, at(31) : at(33)] = 400
    et[33, at(47) : at(49)] = 600
    cases.append((et, "plateaus of two towers across each boundary, one candidate on the lower column"))
    et = gen_chip.empty()
    et[10:12, at(15) : at(17)] = 300
    et[25:27, at(31) : at(33)] = 300
    et[3:5, at(47) : at(49)] = 300
    cases.append((et, "2x2 plateaus across each boundary"))
    et = gen_chip.empty()
    for row, column in ((20, 14), (20, 17), (6, 30), (6, 33), (30, 46), (30, 49)):
        gen_chip.compact(et, row, at(column), 400, 100)
    cases.append((et, "jets three columns apart across each boundary"))
    et = gen_chip.empty()
    for row, column in ((0, 16), (39, 15), (0, 31), (39, 32), (0, 48), (39, 47)):
        gen_chip.compact(et, row, at(column), 300, 80)
    cases.append((et, "jets at the eta edges on the boundaries"))
    et = gen_chip.empty()
    gen_chip.compact(et, 10, at(-3), 700, 150)
    gen_chip.compact(et, 10, at(0), 300, 80)
    gen_chip.compact(et, 25, at(66), 700, 150)
    gen_chip.compact(et, 25, at(63), 300, 80)
    et[33, at(-1)] = 1023
    gen_chip.compact(et, 33, at(1), 250, 60)
    et[5, at(64)] = 1023
    gen_chip.compact(et, 5, at(62), 250, 60)
    cases.append((et, "halo jets at -3 and 66 beside jets on 0 and 63, saturated halo towers at -1 and 64"))
    et = gen_chip.empty()
    for row, column in ((12, -6), (20, -4), (28, -1), (12, 69), (20, 67), (28, 64)):
        gen_chip.compact(et, row, at(column), 500, 100)
    gen_chip.compact(et, 20, at(1), 200, 40)
    gen_chip.compact(et, 20, at(62), 200, 40)
    cases.append((et, "jets on every kind of outer halo column, core jets on 1 and 62"))
    cells = []
    for p in range(INSTANCES):
        for k, (row, offset) in enumerate(((4, 2), (14, 8), (24, 13), (34, 5))):
            cells.append((row, CORE_COLS * p + offset, 40 + 20 * k + 5 * p))
    cases.append((lone_towers(cells), "16 lone towers, four an instance: the merged lists keep the best 12"))
    cells = [(18, CORE_COLS * p + 9, 333) for p in range(INSTANCES)]
    cells += [(30, CORE_COLS * p + 3, 333) for p in (3, 1)]
    cells += [(7, 63, 120), (7, 0, 120)]
    cases.append((lone_towers(cells), "equal ET in one row of every instance and across rows and the region edges"))
    words = [gen_scenario.pack(et) for et, _ in cases]
    words[0][20, at(16)] |= 1 << 10
    words[5][12, at(-2)] |= 1 << 10
    texts = [text for _, text in cases]
    texts[0] += ", a bad tower at (20,16) in two windows"
    texts[5] += ", a bad halo tower at (12,-2)"
    rng = np.random.default_rng(SEEDS["chip4_clean"])
    for row, column in ((14.3, 15.5), (26.0, 31.6), (8.6, 47.4), (31.2, 0.4), (17.0, 62.7)):
        et = rng.poisson(0.3, (ROWS, PLANE_COLS)).astype(np.int64)
        gen_chip.gaussian(et, row, at(column), 700, 1.1)
        words.append(gen_scenario.pack(et))
        texts.append(f"Gaussian jet at ({row},{column})")
    return list(zip(words, texts))


def random_crossing(rng):
    near = at(float(rng.choice([15.5, 31.5, 47.5, 0.0, 63.0])))
    return gen_chip.random_plane(rng, near=near, jets=(4, 12))


# Cluster crossings, as (em, had, text, listed, unlisted) with (list, row, global anchor) of candidates

EG, TAU = check_chip.EG, check_chip.TAU
EDGE_ANCHORS = [CORE_COLS * p + offset for p in range(INSTANCES) for offset in (-1, 0)] + [REGION_COLS - 1,
                                                                                            REGION_COLS]


def block(plane, row, column, values):
    values = np.asarray(values, np.int64)
    plane[row : row + values.shape[0], at(column) : at(column) + values.shape[1]] = values


def directed_clusters():
    cases = []
    em, had = gen_chip.empty(), gen_chip.empty()
    listed = []
    for k, anchor in enumerate(EDGE_ANCHORS):
        block(em, 1 + 4 * k, anchor, ((300 - 10 * k, 200), (100, 50)))
        if 0 <= anchor < REGION_COLS:
            listed += [(EG, 1 + 4 * k, anchor), (TAU, 1 + 4 * k, anchor)]
    unlisted = [(which, 1, -1) for which in (EG, TAU)] + [(which, 37, REGION_COLS) for which in (EG, TAU)]
    cases.append((em, had, "isolated electrons on anchors 5, 6, 21 and 22 of every instance, the two outside the "
                           "region unlisted", listed, unlisted))

    em, had = gen_chip.empty(), gen_chip.empty()
    listed = []
    for k, anchor in enumerate(EDGE_ANCHORS):
        had[2 + 4 * k, at(anchor + 1)] = 200 + 15 * k
        if 0 <= anchor < REGION_COLS:
            listed.append((TAU, 1 + 4 * k, anchor))
    unlisted = [(EG, 1 + 4 * k, anchor) for k, anchor in enumerate(EDGE_ANCHORS)]
    cases.append((em, had, "lone hadronic towers one column right of anchors 5, 6, 21 and 22 of every instance: "
                           "taus only", listed, unlisted))

    em, had = gen_chip.empty(), gen_chip.empty()
    listed, unlisted = [], []
    for j, boundary in enumerate(range(0, REGION_COLS + 1, CORE_COLS)):
        block(em, 2 + 8 * j, boundary - 1, [[100] * 3] * 2)
        block(had, 6 + 8 * j, boundary, [[80] * 3] * 2)
        unlisted += [(EG, 2 + 8 * j, boundary), (TAU, 2 + 8 * j, boundary), (TAU, 6 + 8 * j, boundary + 1)]
        if boundary > 0:
            listed += [(EG, 2 + 8 * j, boundary - 1), (TAU, 2 + 8 * j, boundary - 1)]
        if boundary < REGION_COLS:
            listed.append((TAU, 6 + 8 * j, boundary))
    cases.append((em, had, "equal anchors across every boundary: EM blocks on columns b-1 to b+1 kept on anchor "
                           "b-1, hadronic blocks on b to b+2 kept on anchor b", listed, unlisted))

    em, had = gen_chip.empty(), gen_chip.empty()
    columns = (2, 9, 18, 25, 34, 41, 50, 57)
    for k, column in enumerate(columns):
        for row in (2, 22):
            value = 120 + 20 * ((k + row) % 5)
            block(em, row, column, ((value, value // 2), (value // 4, 0)))
        for row in (12, 32):
            value = 100 + 25 * (k % 4)
            block(had, row, column, ((value, value // 2), (value // 2, value // 4)))
            block(em, row, column, ((20, 0), (0, 0)))
    listed = [(EG, row, column) for column in columns for row in (2, 22)]
    listed += [(TAU, row, column) for column in columns for row in (2, 12, 22, 32)]
    cases.append((em, had, "16 electrons and 16 taus over the four cores, equal ET across instances: both lists "
                           "cut at 12", listed, []))

    em, had = gen_chip.empty(), gen_chip.empty()
    block(em, 5, 15, ((250, 150), (90, 40)))
    em[5, at(17)] = 60
    had[6, at(14)] = 70
    block(em, 15, 31, ((0x3FF, 100), (50, 20)))
    block(had, 25, 48, ((0x3FF, 100), (60, 30)))
    block(em, 30, 16, ((220, 160), (70, 30)))
    em[31, at(15)] = 1 << 10
    block(em, 35, 47, ((210, 120), (60, 20)))
    had[36, at(49)] = 1 << 10
    listed = [(EG, 5, 15), (TAU, 5, 15), (EG, 15, 31), (TAU, 15, 31), (TAU, 25, 48), (EG, 30, 16), (TAU, 30, 16),
              (EG, 35, 47), (TAU, 35, 47)]
    cases.append((em, had, "an electron on anchor 15 with rings on both sides of the boundary, saturated EM on 31 and "
                           "hadronic on 48, bad towers of the other core in the windows of anchors 16 and 47",
                  listed, [(EG, 25, 48)]))
    return cases


def random_clusters(rng):
    """EM and hadronic towers with electrons, taus, split jets and saturated towers, most near a boundary."""
    em = rng.poisson(0.4, (ROWS, PLANE_COLS)).astype(np.int64)
    had = rng.poisson(0.4, (ROWS, PLANE_COLS)).astype(np.int64)
    for _ in range(rng.integers(8, 22)):
        if rng.random() < 0.7:
            centre = float(rng.choice([0.0, 15.5, 31.5, 47.5, 63.0]))
        else:
            centre = rng.uniform(0, REGION_COLS - 1)
        row = int(rng.integers(0, ROWS - 1))
        column = at(int(np.clip(round(centre + rng.uniform(-3, 3)), -HALO, REGION_COLS + HALO - 2)))
        kind = rng.random()
        if kind < 0.35:
            em[row : row + 2, column : column + 2] += rng.integers(0, 300, (2, 2))
        elif kind < 0.6:
            had[row : row + 2, column : column + 2] += rng.integers(0, 400, (2, 2))
            em[row : row + 2, column : column + 2] += rng.integers(0, 60, (2, 2))
        elif kind < 0.9:
            jet = gen_chip.empty()
            gen_chip.gaussian(jet, row + rng.random(), column + rng.random(), rng.uniform(50, 1200),
                              rng.uniform(0.6, 1.4))
            share = np.rint(jet * rng.uniform(0.1, 0.9)).astype(np.int64)
            em += share
            had += jet - share
        else:
            (em if rng.random() < 0.5 else had)[row, column] = 0x3FF
    em, had = np.minimum(em, 0x3FF), np.minimum(had, 0x3FF)
    for plane in (em, had):
        plane |= (rng.random(plane.shape) < 0.002).astype(np.int64) << 10
    return em, had


# Scenarios

def configure(chip, rng, extra=()):
    """Missing-HT tables, SUM_THR, CNT_THR and the extra pairs written before the lock; return the lock slot."""
    codes = {table: rng.integers(0, 0x1000, (INSTANCES, CORE_COLS)) for table in ("mht_cos", "mht_sin")}
    codes["mht_cos"][0, 3] = codes["mht_sin"][2, 9] = gen_scenario.MHT_NEGATIVE_MOST
    codes["mht_sin"][1, 0] = codes["mht_cos"][3, 15] = gen_scenario.MHT_POSITIVE_MOST
    pairs = [(SUM_THR(s), int(rng.integers(0, 200))) for s in range(SIZES)]
    for s in range(SIZES):
        thresholds = np.sort(rng.integers(0, 1500, 4))
        pairs += [(CNT_THR(s, k), int(thresholds[k])) for k in range(4)]
    pairs += list(extra)
    clock = chip.clock(0, 4)
    for table in ("mht_cos", "mht_sin"):
        for c in range(CORE_COLS):
            clock = chip.write_table(chip.timing.free(clock), table, c, [int(v) for v in codes[table][:, c]])
    clock = chip.writes(clock, pairs)
    request = chip.write(chip.timing.free(clock), CTRL, SWAP_REQ)
    return (request + 2 - chip.clock(0)) // SLOT_CLOCKS + 2


def start(name, seed, data_slots, extra=()):
    """A chip whose configuration is swapped in at the lock, and the slot of the lock."""
    probe = Chip4(name, seed, 64)
    lock = configure(probe, np.random.default_rng(seed + 1000), extra)
    chip = Chip4(name, seed, lock + data_slots + 1)
    if configure(chip, np.random.default_rng(seed + 1000), extra) != lock:
        raise ValueError(f"{name}: the configuration moved the lock")
    chip.timing.swen(lock, 1)
    chip.lock(lock)
    chip.swap(lock)
    chip.note(lock, "lock, tables and thresholds swapped in")
    chip.timing.read(chip.clock(lock, 5), STATUS)
    chip.timing.read(chip.clock(lock + 1, 5), MHT_COS(3))
    return chip, lock


def finish(chip):
    """Read ID and LATENCY, and end the traffic with a resync in the last slot so that the outputs go quiet."""
    last = chip.slots - 1
    chip.timing.read(chip.timing.free(chip.clock(last - 2, 3)), gen_chip.ID)
    chip.timing.read(chip.timing.free(chip.clock(last - 1, 3)), LATENCY)
    setup = chip.timing.free(chip.clock(last, 0))
    if chip.timing.events.locate(setup + 3)[0] != last:
        raise ValueError(f"{chip.name}: the RESYNC write does not act in the last slot")
    chip.write(setup, CTRL, RESYNC)
    chip.note(last, "RESYNC: the last crossing issued, no marker follows")


def fill(chip, first, cases, count):
    for k, (words, text) in enumerate(cases):
        most, _ = chip.occupancy(first + k, words)
        if most > CLEAN_LIMIT:
            raise ValueError(f"{chip.name}: directed case '{text}' has {most} candidates in one instance")
        chip.plane[first + k] = words
        chip.note(first + k, text)
    for k in range(first + len(cases), first + len(cases) + count):
        chip.place(k, lambda: random_crossing(chip.rng), CLEAN_LIMIT)


def merge_reads(chip, first_clock, last_clock):
    merge = chip.merge
    merge.read(MERGE_RESET_CLOCKS, SFM_ID)
    merge.read(first_clock + MERGE_LATENCY, SFM_STATUS)
    merge.read(first_clock + SLOT_CLOCKS + MERGE_LATENCY, SFM_STATUS)
    merge.read(first_clock + 2 * SLOT_CLOCKS + MERGE_LATENCY + 1, SFM_STATUS)
    merge.read(first_clock + 2 * SLOT_CLOCKS + MERGE_LATENCY + 1, SFM_CLU_STATUS)
    clock = last_clock
    for p in range(INSTANCES):
        for addr in (SFM_OFFSET(p), SFM_ABSENT(p), SFM_EXCLUDED(p), SFM_BAD(p), SFM_CLU_ABSENT(p),
                     SFM_CLU_EXCLUDED(p), SFM_CLU_BAD(p)):
            clock = merge.read(clock, addr)
    clock = merge.read(clock, SFM_CLU_STATUS)
    return merge.read(clock, SFM_STATUS)


def scenario_chip4_clean(name, seed, crossings):
    cases = directed_clean()
    count = 8 if crossings is None else crossings
    chip, lock = start(name, seed, len(cases) + count)
    fill(chip, lock, cases, count)
    finish(chip)
    merge_reads(chip, chip.first_beat(lock, 0), chip.first_beat(chip.slots - 1, 0) + 40)
    return chip


def scenario_chip4_reset(name, seed, crossings):
    count = 14 if crossings is None else crossings
    if count < 11:
        raise ValueError(f"{name}: the reset needs at least 11 crossings")
    chip, lock = start(name, seed, count)
    fill(chip, lock, [], count)
    rng = chip.rng
    instance = int(rng.integers(INSTANCES))
    cut_slot = lock + int(rng.integers(3, count - 7))
    beat = int(rng.integers(1, 10))
    length = int(rng.integers(1, 7))
    slot, phase = chip.timing.events.locate(chip.first_beat(cut_slot, instance) + beat)
    chip.resets[instance] = (slot, phase, length)
    chip.reset_instance = (instance, cut_slot, beat)
    chip.note(cut_slot, f"instance {instance} is reset in beat {beat} of this crossing's frame")
    finish(chip)
    first = chip.first_beat(lock, 0)
    cut = chip.first_beat(cut_slot, 0) + MERGE_LATENCY
    merge = chip.merge
    merge.read(cut + 1, SFM_BAD(instance))
    merge.read(cut + 5, SFM_STATUS)
    merge.read(cut + 9, SFM_CLU_BAD(instance))
    merge.read(cut + 12 + 1, SFM_ABSENT(instance))
    merge.read(cut + 12 + 5, SFM_CLU_ABSENT(instance))
    merge.read(cut + 12 + 9, SFM_CLU_STATUS)
    merge.write(cut + 40, SFM_CTRL, 1)
    merge.read(cut + 48, SFM_BAD(instance))
    merge.read(cut + 52, SFM_CLU_BAD(instance))
    merge_reads(chip, first, chip.first_beat(chip.slots - 1, 0) + 40)
    print(f"gen_chip4: instance {instance} reset in beat {beat} of the frame of slot {cut_slot} "
          f"for {length} clocks", flush=True)
    return chip


def scenario_chip4_delay(name, seed, crossings):
    count = 10 if crossings is None else crossings
    chip, lock = start(name, seed, count)
    fill(chip, lock, [], count)
    rng = chip.rng
    late = int(rng.integers(INSTANCES))
    delay = int(rng.integers(1, 8))
    chip.delay[late] = delay
    chip.note(lock, f"instance {late} runs {delay} clocks late, DELAY of the other ports {delay}")
    finish(chip)
    merge = chip.merge
    clock = MERGE_RESET_CLOCKS
    for p in range(INSTANCES):
        if p != late:
            clock = merge.write(clock, SFM_DELAY(p), delay)
    for p in range(INSTANCES):
        clock = merge.read(clock, SFM_DELAY(p))
    merge_reads(chip, chip.first_beat(lock, late), chip.first_beat(chip.slots - 1, late) + 40)
    print(f"gen_chip4: instance {late} late by {delay} clocks", flush=True)
    return chip


def scenario_chip4_layer_errors(name, seed, crossings):
    cases = directed_clean()
    count = 8 if crossings is None else crossings
    chip, lock = start(name, seed, len(cases) + count)
    fill(chip, lock, cases, count)
    rng = np.random.default_rng([seed, 3])

    # One or two faults a crossing, each on one layer, core and halo lanes of every instance
    for n, slot in enumerate(range(lock, lock + len(cases) + count)):
        for extra in range(1 + n % 2):
            instance = (n + extra) % INSTANCES
            column = int(rng.choice([int(rng.integers(0, HALO)), int(rng.integers(HALO, HALO + CORE_COLS)),
                                     int(rng.integers(HALO + CORE_COLS, LANES))]))
            chip.fault(slot, instance, column, ("crcbad", "trlm")[(n + extra) % 2], layer=(n + extra // 2) % 2)

    # A bad CRC on one layer at the far column of the leading cluster's reach, every fourth crossing
    chip.split_layers()
    clean = [[False] * PLANE_COLS, [False] * PLANE_COLS]
    for n, slot in enumerate(range(lock, lock + len(cases) + count)):
        if n % 4 != 3:
            continue
        config = chip.active[slot]
        found, _, _ = check_chip.cluster_reference(*chip.layers[slot], config["cluster"], clean, config["mask"],
                                                   REGION_CORE)
        if not found:
            continue
        _, _, column = min(found, key=lambda key: (-found[key][0], key[1], key[2]))
        instance = (column - HALO) // CORE_COLS
        chip.fault(slot, instance, column - CORE_COLS * instance + 2, "crcbad", layer=n // 4 % 2)
    finish(chip)
    merge_reads(chip, chip.first_beat(lock, 0), chip.first_beat(chip.slots - 1, 0) + 40)
    return chip


def scenario_chip4_clusters(name, seed, crossings):
    thresholds = {check_chip.NOISE_EM: 1, check_chip.NOISE_HAD: 1, check_chip.ROI_THR: 25, check_chip.EG_THR: 20,
                  check_chip.EG_HAD_VETO: 60, check_chip.EG_EM_ISO: 40, check_chip.EG_HAD_ISO: 40,
                  check_chip.TAU_THR: 30, check_chip.TAU_EM_ISO: 40}
    cases = directed_clusters()
    count = 12 if crossings is None else crossings
    chip, lock = start(name, seed, len(cases) + count, sorted(thresholds.items()))
    chip.had_skew = np.random.default_rng([seed, 7]).integers(0, 7, (INSTANCES, LANES))
    chip.note(lock, "cluster thresholds swapped in too, and hadronic lanes on skews of their own")
    clean = [[False] * PLANE_COLS, [False] * PLANE_COLS]

    # Directed crossings, each confirmed in the global cluster reference
    for k, (em, had, text, listed, unlisted) in enumerate(cases):
        slot = lock + k
        chip.set_layers(slot, em, had)
        most, _ = chip.occupancy(slot, chip.plane[slot])
        if most > CLEAN_LIMIT:
            raise ValueError(f"{name}: directed case '{text}' has {most} jets in one instance")
        config = chip.active[slot]
        found, _, _ = check_chip.cluster_reference(em, had, config["cluster"], clean, config["mask"], REGION_CORE)
        for which, row, anchor in listed:
            if (which, row, at(anchor)) not in found:
                raise ValueError(f"{name}: '{text}' has no {check_chip.LIST_NAMES[which]} candidate at "
                                 f"({row}, {anchor})")
        for which, row, anchor in unlisted:
            if (which, row, at(anchor)) in found:
                raise ValueError(f"{name}: '{text}' has a {check_chip.LIST_NAMES[which]} candidate at "
                                 f"({row}, {anchor})")
        chip.note(slot, f"{text}, {len(found)} candidates")

    # Random two-layer crossings
    rng = chip.rng
    for slot in range(lock + len(cases), lock + len(cases) + count):
        for _ in range(gen_chip.DRAW_TRIES):
            em, had = random_clusters(rng)
            most, total = chip.occupancy(slot, gen_chip.jet_words(em, had))
            if most <= CLEAN_LIMIT and total:
                chip.set_layers(slot, em, had)
                break
        else:
            raise ValueError(f"{name}: slot {slot}: no draw kept the jet occupancy at {CLEAN_LIMIT} or below")
    finish(chip)
    merge_reads(chip, chip.first_beat(lock, 0), chip.first_beat(chip.slots - 1, 0) + 40)
    return chip


SCENARIOS = {
    "chip4_clean": scenario_chip4_clean,
    "chip4_reset": scenario_chip4_reset,
    "chip4_delay": scenario_chip4_delay,
    "chip4_layer_errors": scenario_chip4_layer_errors,
    "chip4_clusters": scenario_chip4_clusters,
}


# Instance frames to merger words

def read_instance_frames(path):
    """Beats of every jet frame (F, C) and cluster frame (G, H) of an instance expected file, by the clock of beat 0."""
    kinds = {"F": "F", "C": "F", "G": "G", "H": "G"}
    frames = {"F": {}, "G": {}}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split("#", 1)[0].split()
            if not fields or fields[0] not in kinds:
                continue
            if fields[0] in ("F", "G"):
                if len(fields) != 2 + BEATS:
                    raise ValueError(f"{path}:{number}: an {fields[0]} record needs a clock and 12 beats")
                beats = fields[2:]
            else:
                count = int(fields[2])
                if len(fields) != 3 + count:
                    raise ValueError(f"{path}:{number}: a {fields[0]} record needs a clock, a count and its beats")
                beats = fields[3:]
            frames[kinds[fields[0]]][int(fields[1])] = [int(beat, 16) for beat in beats]
    return frames["F"], frames["G"]


def merge_words(frames):
    words = []
    for p, by_clock in enumerate(frames):
        for clock, beats in by_clock.items():
            for b, data in enumerate(beats):
                words.append((clock + b, p, 1, int(b == 0), data))
    return words


# Check of the merged frames against the global plane

def read_merged_frames(path, keyword="OUT"):
    """Merged frames of OUT (jet) or CLU (cluster) records by the clock of beat 0, and stray beats."""
    outputs = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split("#", 1)[0].split()
            if not fields or fields[0] != keyword:
                continue
            if len(fields) != 4 or len(fields[3]) != 64 or fields[2] not in ("0", "1"):
                raise ValueError(f"{path}:{number}: unparsed {keyword} record")
            outputs[int(fields[1])] = (int(fields[2]), int(fields[3], 16))
    frames = {}
    for clock in sorted(outputs):
        first, _ = outputs[clock]
        if first:
            frames[clock] = [outputs.get(clock + b, (0, None))[1] for b in range(BEATS)]
    stray = set(outputs) - {c + b for c in frames for b in range(BEATS)}
    return frames, sorted(stray)


def lane(beat, index):
    return (beat >> (64 * index)) & ((1 << 64) - 1)


def merged_entries(beats, s):
    entries = []
    for i in range(LIST_LENGTH):
        word = (lane(beats[2 + 2 * s + i // 8], (i % 8) // 2) >> (32 * (i % 2))) & 0xFFFFFFFF
        entries.append(word)
    return entries


def jet_word(et, row, column, saturated, suspect):
    return (1 << 28) | (int(suspect) << 27) | (int(saturated) << 26) | (column << 20) | (row << 14) | et


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def cluster_word(et, row, column, isolated, saturated, suspect):
    """Merged cluster word of a candidate at global column column."""
    return (1 << 28 | int(suspect) << 27 | int(saturated) << 26 | int(isolated) << 25 | column << 19 | row << 13
            | et)


def cluster_order(word):
    return -(word & 0x1FFF), word >> 13 & 0x3F, word >> 19 & 0x3F


def frame_crc(beats):
    return zlib.crc32(b"".join(beat.to_bytes(32, "little") for beat in beats[:11]))


class GlobalCheck:
    def __init__(self, chip):
        self.chip = chip
        flags = chip.lane_flags(INSTANCES)
        # Lane errors by instance, slot and sector column, either layer
        self.errors = np.zeros((INSTANCES, chip.slots, LANES), bool)
        self.flag_words = np.zeros((INSTANCES, chip.slots, 3), np.int64)
        for kind, name in enumerate(("missing", "mismatch", "badcrc")):
            columns = flags[name][:, :, :LANES] | flags[name][:, :, LANES:]
            self.errors |= columns
            weights = 1 << np.arange(CORE_COLS, dtype=np.int64)
            self.flag_words[:, :, kind] = (columns[:, :, HALO : HALO + CORE_COLS] * weights).sum(axis=2)
        self.suspect_from_lanes = 0
        self.failures = 0
        self.frames = 0
        self.jets = 0
        self.complete = 0
        self.truncated = 0
        self.fraction_sums = 0

        # Core lane flags of each layer apart for the cluster frame, EM in layer 0
        self.layer_flag_words = np.zeros((INSTANCES, chip.slots, 2, 3), np.int64)
        weights = 1 << np.arange(CORE_COLS, dtype=np.int64)
        for kind, name in enumerate(("missing", "mismatch", "badcrc")):
            for layer in range(2):
                first = LANES * layer + HALO
                columns = flags[name][:, :, first : first + CORE_COLS]
                self.layer_flag_words[:, :, layer, kind] = (columns * weights).sum(axis=2)
        self.cluster_frames = 0
        self.clusters = 0
        self.cluster_truncated = [0, 0]
        self.cluster_complete = 0
        self.cluster_suspect_from_lanes = 0
        self.listed_columns = set()
        self.layer_flags_seen = [False, False]

    def fail(self, text):
        self.failures += 1
        if self.failures <= PRINT_LIMIT:
            print(f"gen_chip4: FAIL: {text}", flush=True)

    def ports(self, slot):
        """Included and bad ports of a slot, from the scenario alone."""
        included, bad = [], []
        reset = getattr(self.chip, "reset_instance", None)
        for p in range(INSTANCES):
            if reset and reset[0] == p and slot >= reset[1]:
                if slot == reset[1]:
                    included.append(p)
                    bad.append(p)
                continue
            included.append(p)
        return included, bad

    def frame(self, slot, clock, beats):
        chip = self.chip
        config = chip.active[slot]
        jets = check_chip.reference(chip.plane[slot], config, REGION_CORE)
        included, bad = self.ports(slot)
        where = f"slot {slot}, merged frame at {clock}"
        header = lane(beats[0], 0)
        xnum = chip.timing.events.slots[slot].xnum
        present = sum(1 << p for p in included)
        halo = [p for p in included if self.errors[p, slot, :HALO].any() or self.errors[p, slot, HALO + CORE_COLS :].any()]
        expect = xnum | present << 16 | sum(1 << p for p in bad) << 24 | sum(1 << p for p in halo) << 28
        if header != expect:
            self.fail(f"{where}: beat 0 lane 0 {header:016x}, the scenario gives {expect:016x}")
        for index in (1, 2, 3):
            want = sum(int(self.flag_words[p, slot, index - 1]) << (CORE_COLS * p) for p in included)
            if lane(beats[0], index) != want:
                self.fail(f"{where}: beat 0 lane {index} {lane(beats[0], index):016x}, the lane faults give {want:016x}")
        owner = {key: (key[2] - HALO) // CORE_COLS for key in jets}

        # A jet is suspect when its window holds a bad tower or a lane of its columns x-h-2 to x+h+2 failed
        def suspect(key, has_bad):
            s, _, x = key
            local = x - CORE_COLS * owner[key]
            reach = self.errors[owner[key], slot, max(local - HALF[s] - 2, 0) : local + HALF[s] + 3].any()
            if reach and not has_bad:
                self.suspect_from_lanes += 1
            return has_bad or bool(reach)
        for s in range(SIZES):
            entries = merged_entries(beats, s)
            good = {key: value for key, value in jets.items()
                    if key[0] == s and owner[key] in included and owner[key] not in bad}
            expected = [jet_word(et, key[1], key[2] - HALO, sat, suspect(key, has_bad))
                        for key, (et, sat, has_bad) in good.items()]
            # Jets of a bad port count where they arrived, and must be real and suspect
            for word in entries:
                if not word >> 28 & 1:
                    continue
                column = word >> 20 & 0x3F
                if column // CORE_COLS not in bad:
                    continue
                key = (s, word >> 14 & 0x3F, column + HALO)
                if key not in jets:
                    self.fail(f"{where}: size {s} entry {word:08x} of bad port {column // CORE_COLS} "
                              f"is not a jet of the plane")
                    continue
                et, sat, _ = jets[key]
                expected.append(jet_word(et, key[1], column, sat, True))
            expected.sort(key=lambda w: (-(w & 0x3FFF), w >> 14 & 0x3F, w >> 20 & 0x3F))
            if len(expected) > LIST_LENGTH:
                self.truncated += 1
            else:
                self.complete += 1
            expected = (expected + [0] * LIST_LENGTH)[:LIST_LENGTH]
            for i, (seen, want) in enumerate(zip(entries, expected)):
                if seen != want:
                    self.fail(f"{where}: size {s} entry {i} is {seen:08x}, the global plane gives {want:08x}")
            self.jets += sum(1 for w in expected if w)
            if bad:
                continue

            # Sums, counts and vectors of the included cores
            counted = [(key, value) for key, value in good.items() if value[0] >= config["sum_thr"][s]]
            total = sum(value[0] for _, value in counted)
            counts = [sum(1 for value in good.values() if value[0] >= config["cnt_thr"][s][k]) for k in range(4)]
            sums = lane(beats[1], s)
            seen = [sums & 0x7FFFFF] + [sums >> (24 + 10 * k) & 0x3FF for k in range(4)]
            if seen != [total] + counts:
                self.fail(f"{where}: size {s} ET sum and counts {seen}, the global plane gives {[total] + counts}")
            cos = check_chip.signed_codes(config["mht_cos"])
            sin = check_chip.signed_codes(config["mht_sin"])
            vector_x = -sum(value[0] * int(cos[key[2] - HALO]) for key, value in counted)
            vector_y = -sum(value[0] * int(sin[key[2] - HALO]) for key, value in counted)
            flag = any(value[1] for _, value in counted)
            if vector_x % 1024 or vector_y % 1024:
                self.fraction_sums += 1
            want = (int(check_chip.round_half_even(vector_x, 10)), int(check_chip.round_half_even(vector_y, 10)),
                    flag)
            got = (signed(lane(beats[8], s), 26), signed(lane(beats[9], s), 26), bool(lane(beats[8], s) >> 63))
            if got != want:
                self.fail(f"{where}: size {s} missing HT (x, y, flag) {got}, the global plane gives {want}")
        self.frames += 1

    def cluster_frame(self, slot, clock, beats):
        chip = self.chip
        config = chip.active[slot]
        included, bad = self.ports(slot)
        where = f"slot {slot}, merged cluster frame at {clock}"
        em, had = chip.layers[slot]
        clean = [[False] * PLANE_COLS, [False] * PLANE_COLS]
        found, _, _ = check_chip.cluster_reference(em, had, config["cluster"], clean, config["mask"], REGION_CORE)
        owner = {key: (key[2] - HALO) // CORE_COLS for key in found}

        # Header and the lane flags of each layer
        xnum = chip.timing.events.slots[slot].xnum
        expect = xnum | sum(1 << p for p in included) << 16 | sum(1 << p for p in bad) << 24
        if lane(beats[0], 0) != expect:
            self.fail(f"{where}: beat 0 lane 0 {lane(beats[0], 0):016x}, the scenario gives {expect:016x}")
        for layer, beat in ((0, 0), (1, 6)):
            for index in (1, 2, 3):
                want = sum(int(self.layer_flag_words[p, slot, layer, index - 1]) << (CORE_COLS * p) for p in included)
                if lane(beats[beat], index) != want:
                    self.fail(f"{where}: beat {beat} lane {index} {lane(beats[beat], index):016x}, the "
                              f"{('EM', 'hadronic')[layer]} lane faults give {want:016x}")
                self.layer_flags_seen[layer] |= want != 0

        # A cluster is suspect when its window holds a bad tower or a lane of its columns x-1 to x+2 failed
        def suspect(key, has_bad):
            local = key[2] - CORE_COLS * owner[key]
            reach = bool(self.errors[owner[key], slot, local - 1 : local + 3].any())
            if reach and not has_bad:
                self.cluster_suspect_from_lanes += 1
            return has_bad or reach
        good = {key: value for key, value in found.items() if owner[key] in included and owner[key] not in bad}
        for which in (check_chip.EG, check_chip.TAU):
            name = check_chip.LIST_NAMES[which]
            entries = merged_entries(beats, which)
            expected = [cluster_word(et, key[1], key[2] - HALO, isolated, saturated, suspect(key, has_bad))
                        for key, (et, isolated, saturated, has_bad) in good.items() if key[0] == which]

            # Clusters of a bad port count where they arrived, and must be real and suspect
            for word in entries:
                column = word >> 19 & 0x3F
                if not word >> 28 & 1 or column // CORE_COLS not in bad:
                    continue
                key = (which, word >> 13 & 0x3F, column + HALO)
                if key not in found:
                    self.fail(f"{where}: {name} entry {word:08x} of bad port {column // CORE_COLS} is not a "
                              f"cluster of the plane")
                    continue
                et, isolated, saturated, _ = found[key]
                expected.append(cluster_word(et, key[1], column, isolated, saturated, True))
            expected.sort(key=cluster_order)
            if len(expected) > LIST_LENGTH:
                self.cluster_truncated[which] += 1
            else:
                self.cluster_complete += 1
            expected = (expected + [0] * LIST_LENGTH)[:LIST_LENGTH]
            for i, (seen, want) in enumerate(zip(entries, expected)):
                if seen != want:
                    self.fail(f"{where}: {name} entry {i} is {seen:08x}, the global plane gives {want:08x}")
            for word in expected:
                if word:
                    self.clusters += 1
                    self.listed_columns.add(word >> 19 & 0x3F)

        # Counts of the included cores, unless a bad port cut its own
        if not bad:
            counts = []
            for which in (check_chip.EG, check_chip.TAU):
                listed = [value for key, value in good.items() if key[0] == which]
                counts += [len(listed), sum(1 for value in listed if value[1])]
            want = sum(count << (10 * k) for k, count in enumerate(counts))
            if lane(beats[1], 0) != want:
                seen = [lane(beats[1], 0) >> (10 * k) & 0x3FF for k in range(4)]
                self.fail(f"{where}: counts {seen} (lane 0 of beat 1 {lane(beats[1], 0):016x}), the global plane "
                          f"gives {counts}")

        # Unused lanes and beats, and the CRC
        unused = [(1, 1), (1, 2), (1, 3), (3, 2), (3, 3), (5, 2), (5, 3), (6, 0)]
        unused += [(beat, index) for beat in range(7, 11) for index in range(4)]
        for beat, index in unused:
            if lane(beats[beat], index):
                self.fail(f"{where}: beat {beat} lane {index} is {lane(beats[beat], index):016x}, not zero")
        if beats[11] != frame_crc(beats):
            self.fail(f"{where}: beat 11 is {beats[11]:064x}, the CRC of beats 0 to 10 is {frame_crc(beats):08x}")
        self.cluster_frames += 1


def check_global(chip, path):
    frames, stray = read_merged_frames(path)
    cluster_frames, cluster_stray = read_merged_frames(path, "CLU")
    checker = GlobalCheck(chip)
    if stray:
        checker.fail(f"merged beats outside any frame in clocks {stray[:5]}")
    if cluster_stray:
        checker.fail(f"merged cluster beats outside any frame in clocks {cluster_stray[:5]}")
    late = max(chip.delay)
    expected_clocks = {}
    lock = next(k for k in range(chip.slots) if chip.issued[k])
    for slot in range(lock, chip.slots):
        included, _ = checker.ports(slot)
        if included:
            expected_clocks[chip.clock(slot) + late + INSTANCE_FIRST_BEAT + MERGE_LATENCY] = slot
    for kind, found in (("merged frame", frames), ("merged cluster frame", cluster_frames)):
        for clock in sorted(set(found) - set(expected_clocks)):
            checker.fail(f"{kind} at {clock} belongs to no slot at the constant latency")
    for clock, slot in sorted(expected_clocks.items()):
        if clock not in frames:
            checker.fail(f"slot {slot}: no merged frame in clock {clock}")
        elif None in frames[clock]:
            checker.fail(f"slot {slot}: merged frame at {clock} has fewer than 12 beats")
        else:
            checker.frame(slot, clock, frames[clock])
        if clock not in cluster_frames:
            checker.fail(f"slot {slot}: no merged cluster frame in clock {clock}")
        elif None in cluster_frames[clock]:
            checker.fail(f"slot {slot}: merged cluster frame at {clock} has fewer than 12 beats")
        else:
            checker.cluster_frame(slot, clock, cluster_frames[clock])
    print(f"gen_chip4: compared {checker.frames} merged frames with the global plane: {checker.jets} "
          f"jets, {checker.complete} lists holding every jet of the region and {checker.truncated} "
          f"lists cut at 12, {checker.fraction_sums} vector sums with fraction bits, "
          f"{checker.suspect_from_lanes} jets suspect from a lane error", flush=True)
    boundary = sorted(BOUNDARY_COLUMNS & checker.listed_columns)
    print(f"gen_chip4: compared {checker.cluster_frames} merged cluster frames with the global plane: "
          f"{checker.clusters} clusters, {checker.cluster_complete} lists holding every cluster of the region, "
          f"{checker.cluster_truncated[0]} e/gamma and {checker.cluster_truncated[1]} tau lists cut at 12, "
          f"{checker.cluster_suspect_from_lanes} clusters suspect from a lane error, listed on boundary "
          f"columns {boundary}", flush=True)
    if checker.frames == 0 or checker.jets == 0:
        checker.fail("nothing was compared")
    if checker.cluster_frames == 0 or checker.clusters == 0:
        checker.fail("no cluster was compared")
    if chip.name == "chip4_clean" and (checker.truncated == 0 or checker.fraction_sums == 0):
        checker.fail("no list was cut at 12 or no vector sum had fraction bits")
    if chip.name == "chip4_layer_errors" and checker.suspect_from_lanes == 0:
        checker.fail("no jet was made suspect by a lane error in one layer")
    if chip.name == "chip4_layer_errors" and (checker.cluster_suspect_from_lanes == 0
                                              or not all(checker.layer_flags_seen)):
        checker.fail("no cluster was made suspect by a lane error, or a layer's lane flags were never set")
    if chip.name == "chip4_clusters" and (0 in checker.cluster_truncated or boundary != sorted(BOUNDARY_COLUMNS)):
        checker.fail("a list was never cut at 12, or a boundary column held no listed cluster")
    return checker.failures


def run(command, what):
    print(f"gen_chip4: {what}: {' '.join(command[1:])}", flush=True)
    code = subprocess.call(command)
    if code != 0:
        print(f"gen_chip4: ERROR: {what} failed with status {code}", flush=True)
    return code


def main():
    parser = argparse.ArgumentParser(description="sandflat-jf four-instance and merger scenario generator")
    parser.add_argument("--scenario", required=True, choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, help="random seed (default: the scenario's own)")
    parser.add_argument("--crossings", type=int, help="random crossings")
    parser.add_argument("--out-dir", required=True)
    parser.add_argument("--model", action="store_true", help="also run the merger model and the checks")
    args = parser.parse_args()

    seed = SEEDS[args.scenario] if args.seed is None else args.seed
    print(f"gen_chip4: {args.scenario}, seed {seed}", flush=True)
    chip = SCENARIOS[args.scenario](args.scenario, seed, args.crossings)
    os.makedirs(args.out_dir, exist_ok=True)
    here = os.path.dirname(os.path.abspath(__file__))

    # Event files of equal length that cover the merger's last access
    every = [chip.instance_events(p) for p in range(INSTANCES)]
    clocks = max([events.clocks for events in every] + [clock + MERGE_APB_SPACING for clock, *_ in chip.merge.apb])
    for events in every:
        events.end += clocks - events.clocks

    # Expected frames of the instances
    frames = []
    cluster_frames = []
    for p, events in enumerate(every):
        path = os.path.join(args.out_dir, f"events_{p}.txt")
        sfj_events.write(events, path)
        expect = os.path.join(args.out_dir, f"expected_{p}.txt")
        if run([sys.executable, os.path.join(here, "sfj_model.py"), path, expect], f"instance {p} model"):
            return 1
        jets, clusters = read_instance_frames(expect)
        lengths = [{clock: len(beats) for clock, beats in found.items()} for found in (jets, clusters)]
        if lengths[0] != lengths[1]:
            print(f"gen_chip4: ERROR: instance {p}: the cluster frames do not take the clocks of the jet frames",
                  flush=True)
            return 1
        frames.append(jets)
        cluster_frames.append(clusters)
        print(f"gen_chip4: instance {p}: {len(jets)} frames and {len(clusters)} cluster frames, "
              f"{sum(len(b) < BEATS for b in jets.values())} of each cut by reset", flush=True)

    # Merger events
    words = merge_words(frames)
    cluster_words = merge_words(cluster_frames)
    merge_events = os.path.join(args.out_dir, "merge_events.txt")
    chip.merge.write_file(merge_events, clocks, words, cluster_words,
                          [f"generated by gen_chip4.py --scenario {chip.name} --seed {seed}",
                           "WORD and CWORD records are the expected jet and cluster frames of instances 0 to 3"])
    print(f"gen_chip4: wrote {merge_events}: {clocks} clocks, {len(words)} words, {len(cluster_words)} cluster "
          f"words, {len(chip.merge.apb)} APB accesses", flush=True)
    if not args.model:
        return 0

    # Merger model, its check and the global plane
    merge_expect = os.path.join(args.out_dir, "merge_expected.txt")
    if run([sys.executable, os.path.join(here, "sfm_model.py"), merge_events, merge_expect], "merger model"):
        return 1
    if run([sys.executable, os.path.join(here, "sfm_check.py"), merge_events, merge_expect], "merger check"):
        return 1
    failures = check_global(chip, merge_expect)
    if failures:
        print(f"gen_chip4: ERROR: {failures} differences from the global plane", flush=True)
        return 1
    print(f"gen_chip4: PASS {chip.name}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
