#!/usr/bin/env python3
"""sandflat-jf two-instance scenario generator

Usage: gen_chip.py --scenario NAME [--seed N] [--crossings K] --out-dir DIR [--model]

Instance A takes global columns 0 to 27 and instance B global columns 16 to
43 as their sector columns 0 to 27. The generator writes events_a.txt,
events_b.txt and global.npz into DIR, and with --model also runs the
reference model on each event file into expected_a.txt and expected_b.txt.

Scenarios and their named seeds:

  chip_clean         31  jets everywhere, across the A/B core boundary and in
                         the shared halos, saturated and bad towers (K, default 40)
  chip_halo_missing  32  one instance misses the header of its copy of a
                         shared column, the other sees it intact
  chip_halo_badcrc   33  one instance sees a bad CRC on its copy of a shared
                         column, up to three columns beyond a jet's window
  chip_swap          34  a configuration requested in both instances, held by
                         swap_enable at one marker and swapped at the next
  chip_mht           35  missing-HT tables of the 32 global core columns, each
                         instance loaded with its own 16, and SUM_THR swapped in
                         at the lock, the crossings of chip_clean (K, default 24)
  chip_tall          88  half heights (6, 4, 5) swapped in at the lock and
                         (3, 6, 6) at the next marker of a 32-crossing orbit,
                         the crossings of chip_clean in both, random planes
                         with jets long in eta between them
  chip_pileup        123 PU_CAP 12 with half heights (6, 4, 5) swapped in at
                         the lock, PU_CAP 40, NOISE_THR 3 and square windows
                         at the next marker of a 24-crossing orbit, row
                         densities that differ between A and B, towers at
                         the cap and jets over pileup
  chip_clusters     120  two-layer planes with electrons, taus and split jets
                         on the A/B boundary, cluster thresholds swapped in at
                         the lock, hadronic lanes on skews of their own
                         (K, default 30)

Every scenario but chip_clusters gives each column's tower to the two
layers in random shares that sum to it, and each lane fault to both lanes
of its column, unless a fault names a layer.
"""

import argparse
import copy
import os
import subprocess
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import check_chip  # noqa: E402
import gen_scenario  # noqa: E402
import sfj_events  # noqa: E402
from gen_scenario import (COEF, CTRL, ET_EDGE, LATENCY, MHT_COS, MHT_SIN, NOISE_THR, ORBIT_LEN, PU_CAP,  # noqa: E402
                          SEED_THR, STATUS, SUM_THR, SWAP_REQ, WIN_HEIGHT)
from sfj_events import COLUMNS, HAD_LANE0, ROWS  # noqa: E402

LANES = COLUMNS

GLOBAL_COLS = check_chip.GLOBAL_COLS
INSTANCE_FIRST = check_chip.INSTANCE_FIRST
SHARED_LANES = (range(22, 28), range(0, 6))
ID = 0x0000
SEEDS = {"chip_clean": 31, "chip_halo_missing": 32, "chip_halo_badcrc": 33, "chip_swap": 34, "chip_mht": 35,
         "chip_tall": 88, "chip_pileup": 123, "chip_clusters": 120}
CORE_COLS = 16
CLEAN_LIMIT = 12
ERROR_LIMIT = 9
DRAW_TRIES = 200


def reset_config():
    return {"noise": 0, "pu_cap": 0, "seed": np.full(3, 10, np.int64),
            "edges": np.full((3, 7), 0x1FFFF, np.int64), "coef": np.full(240, 0x400, np.int64),
            "mask": np.zeros((ROWS, GLOBAL_COLS), bool), "sum_thr": np.zeros(3, np.int64),
            "mht_cos": np.zeros(2 * CORE_COLS, np.int64), "mht_sin": np.zeros(2 * CORE_COLS, np.int64),
            "height": np.array(gen_scenario.SQUARE_HEIGHTS, np.int64),
            "cluster": dict(zip(check_chip.CLUSTER_THRESHOLDS, check_chip.CLUSTER_RESET))}


class Chip:
    """One global event over 44 columns, split into the event files of A and B."""

    def __init__(self, name, seed, slots):
        self.name = name
        self.seed = seed
        self.timing = gen_scenario.Scenario(name, seed, slots)
        self.rng = self.timing.rng
        self.plane = np.zeros((slots, ROWS, GLOBAL_COLS), np.int64)
        # EM and hadronic towers; a slot whose layers are not given gets its plane split
        self.layers = np.zeros((slots, 2, ROWS, GLOBAL_COLS), np.int64)
        self.layers_given = np.zeros(slots, bool)
        self.layers_done = False
        self.split_rng = np.random.default_rng([seed, 2 * LANES])
        self.skew = self.rng.integers(0, 7, (2, LANES))
        # Hadronic lanes take the skews of their EM lanes unless a scenario draws their own
        self.had_skew = self.skew
        self.faults = [[] for _ in range(slots)]
        self.shadow = reset_config()
        self.active = [reset_config() for _ in range(slots)]
        self.issued = np.zeros(slots, bool)
        # Write data of instance B where it differs from that of A, by slot, phase and address
        self.data_b = {}

    @property
    def slots(self):
        return self.timing.slots

    def clock(self, slot, phase=0):
        return self.timing.clock(slot, phase)

    def note(self, slot, text):
        self.timing.note(slot, text)

    def lock(self, slot, orbit_len=3564):
        self.timing.mark(slot)
        self.timing.number(slot, orbit_len)
        self.issued[slot:] = True

    # Register writes, kept in a shadow copy for the check
    def write(self, clock, addr, data):
        if addr == NOISE_THR:
            self.shadow["noise"] = data
        elif addr == PU_CAP:
            self.shadow["pu_cap"] = data
        elif 0x48 <= addr < 0x54:
            self.shadow["seed"][(addr - 0x48) // 4] = data
        elif 0x100 <= addr < 0x160 and (addr - 0x100) % 32 < 28:
            self.shadow["edges"][(addr - 0x100) // 32, (addr - 0x100) % 32 // 4] = data
        elif 0x400 <= addr < 0x7C0:
            self.shadow["coef"][(addr - 0x400) // 4] = data
        elif 0x58 <= addr < 0x64:
            self.shadow["sum_thr"][(addr - 0x58) // 4] = data
        elif addr == WIN_HEIGHT:
            self.shadow["height"] = np.array([(data >> 4 * s) & 0xF for s in range(3)], np.int64)
        elif addr in check_chip.CLUSTER_THRESHOLDS:
            self.shadow["cluster"][addr] = data
        elif addr not in (CTRL, ORBIT_LEN):
            raise ValueError(f"{self.name}: the check does not follow register {addr:04x}")
        return self.timing.write(clock, addr, data)

    def write_table(self, clock, table, c, code_a, code_b):
        """Missing-HT entry c of instance A (global column 6 + c) and of B (global column 22 + c)."""
        addr = (MHT_COS if table == "mht_cos" else MHT_SIN)(c)
        self.shadow[table][c] = code_a
        self.shadow[table][CORE_COLS + c] = code_b
        self.data_b[self.timing.events.locate(clock) + (addr,)] = code_b
        return self.timing.write(clock, addr, code_a)

    def writes(self, clock, pairs):
        for addr, data in pairs:
            clock = self.write(self.timing.free(clock), addr, data)
        return clock

    def swap(self, slot):
        """The shadow copy is active from this slot's crossing on."""
        for k in range(slot, self.slots):
            self.active[k] = copy.deepcopy(self.shadow)

    # Physics
    def occupancy(self, slot, words):
        jets = check_chip.reference(words, self.active[slot])
        return check_chip.per_instance_counts(jets).max(), len(jets)

    def place(self, slot, draw, limit, text=None):
        """Draw crossings until every instance has at most limit candidates of a size."""
        for _ in range(DRAW_TRIES):
            words = draw()
            most, total = self.occupancy(slot, words)
            if most <= limit and total > 0:
                self.plane[slot] = words
                if text:
                    self.note(slot, text)
                return
        raise ValueError(f"{self.name}: slot {slot}: no draw kept the occupancy at {limit} or below")

    def fault(self, slot, instance, lane, kind, layer=None):
        """A lane fault of one instance, on both lanes of the column unless a layer (0 EM, 1 hadronic) is given."""
        self.faults[slot].append((instance, lane, kind, layer))
        which = "both layers" if layer is None else ("EM", "hadronic")[layer]
        self.note(slot, f"instance {self.label(instance)} lane {lane} (global column "
                        f"{self.first_column(instance) + lane}), {which}: {kind}")

    def label(self, instance):
        return "AB"[instance]

    def first_column(self, instance):
        """Global column of the instance's sector column 0."""
        return INSTANCE_FIRST[instance]

    def set_layers(self, slot, em, had):
        """EM and hadronic tower words of a slot over the global columns; the jet plane is their sum."""
        self.layers[slot] = em, had
        self.layers_given[slot] = True
        self.plane[slot] = jet_words(em, had)

    def split_layers(self):
        """Split every plane whose layers were not given, once, over the global columns."""
        if self.layers_done:
            return
        for slot in range(self.slots):
            if not self.layers_given[slot]:
                self.layers[slot] = split_plane(self.plane[slot], self.split_rng)
        self.layers_done = True

    # Output
    def layer_events(self, instance, first, skew, had_skew):
        """The 56-lane events of an instance whose sector column 0 is global column first."""
        self.split_layers()
        timing = self.timing.events
        events = sfj_events.Events(0, timing.reset, timing.idle, timing.end)
        events._alloc(self.slots)
        events.slots = copy.deepcopy(timing.slots)
        for what in sfj_events.LANE_OPTIONS:
            getattr(events, what)[:, :LANES] = getattr(timing, what)
        sfj_events.mirror_columns(events)
        for layer in range(2):
            towers = self.layers[:, layer, :, first : first + LANES]
            events.towers[:, layer * HAD_LANE0 : layer * HAD_LANE0 + LANES] = np.transpose(towers, (0, 2, 1))
        events.skew[:, :LANES] = skew
        events.skew[:, HAD_LANE0:] = had_skew
        for slot, faults in enumerate(self.faults):
            for owner, lane, kind, layer in faults:
                if owner != instance:
                    continue
                lanes = [lane, lane + HAD_LANE0] if layer is None else [lane + HAD_LANE0 * layer]
                if kind == "hdrm":
                    events.hdrm[slot, lanes] = 0x00
                elif kind == "hdrx":
                    events.hdrx[slot, lanes] = (events.slots[slot].xnum + 1) & 0xFFF
                elif kind == "off":
                    events.off[slot, lanes] = True
                elif kind == "crcbad":
                    events.crcbad[slot, lanes] = True
                elif kind == "trlm":
                    events.trlm[slot, lanes] = 0x55
        return events

    def instance_events(self, instance):
        first = INSTANCE_FIRST[instance]
        events = self.layer_events(instance, first, self.skew[instance], self.had_skew[instance])
        if instance == 1:
            for k, slot in enumerate(events.slots):
                slot.apb = [(phase, kind, addr, self.data_b.get((k, phase, addr), data), strobe)
                            for phase, kind, addr, data, strobe in slot.apb]
        events.comments = [f"generated by gen_chip.py --scenario {self.name} --seed {self.seed}",
                           f"instance {'AB'[instance]}: global columns {first} to {first + LANES - 1}"]
        return events

    def lane_flags(self, instances):
        """Missing-header, mismatch and bad-CRC flags by instance, slot and lane (hadronic lane i at 28+i)."""
        flags = {kind: np.zeros((instances, self.slots, 2 * LANES), bool) for kind in ("missing", "mismatch", "badcrc")}
        for slot, faults in enumerate(self.faults):
            for instance, lane, kind, layer in faults:
                name = {"hdrm": "missing", "off": "missing", "hdrx": "mismatch", "crcbad": "badcrc",
                        "trlm": "badcrc"}[kind]
                lanes = [lane, lane + HAD_LANE0] if layer is None else [lane + HAD_LANE0 * layer]
                flags[name][instance, slot, lanes] = True
        return flags

    def global_arrays(self):
        self.split_layers()
        lane_flags = self.lane_flags(2)
        return dict(
            scenario=np.array(self.name), base=np.array(self.timing.events.base),
            towers=self.plane.astype(np.uint16),
            em=self.layers[:, 0].astype(np.uint16), had=self.layers[:, 1].astype(np.uint16),
            cluster=np.array([[c["cluster"][addr] for addr in check_chip.CLUSTER_THRESHOLDS] for c in self.active]),
            xnum=np.array([s.xnum for s in self.timing.events.slots], np.int64),
            issued=self.issued,
            noise=np.array([c["noise"] for c in self.active]), pu_cap=np.array([c["pu_cap"] for c in self.active]),
            seed=np.array([c["seed"] for c in self.active]), edges=np.array([c["edges"] for c in self.active]),
            coef=np.array([c["coef"] for c in self.active]), mask=np.array([c["mask"] for c in self.active]),
            sum_thr=np.array([c["sum_thr"] for c in self.active]),
            mht_cos=np.array([c["mht_cos"] for c in self.active]),
            mht_sin=np.array([c["mht_sin"] for c in self.active]),
            height=np.array([c["height"] for c in self.active]),
            **lane_flags)


# Physics helpers on rows by global columns

def jet_words(em, had):
    """Tower words of the jet path from two layers: the sum limited to 1023, the bad bits ORed."""
    em, had = np.asarray(em, np.int64), np.asarray(had, np.int64)
    return np.minimum((em & 0x3FF) + (had & 0x3FF), 0x3FF) | (((em | had) >> 10) & 1) << 10


def split_plane(words, rng):
    """EM and hadronic layers of a plane of any width that sum to it, by the event file helper.

    The helper splits 28 columns at a time, so the plane is padded to a
    multiple of 28 and split in blocks.
    """
    rows, cols = words.shape
    blocks = -(-cols // LANES)
    padded = np.zeros((rows, blocks * LANES), np.int64)
    padded[:, :cols] = words
    layers = sfj_events.split_towers(padded.reshape(rows, blocks, LANES), rng).astype(np.int64)
    em = layers[:, :, :LANES].reshape(rows, -1)[:, :cols]
    had = layers[:, :, LANES:].reshape(rows, -1)[:, :cols]
    return em, had


def empty():
    return np.zeros((ROWS, GLOBAL_COLS), np.int64)


def gaussian(et, row, col, energy, sigma):
    rows = np.arange(ROWS)[:, None]
    cols = np.arange(GLOBAL_COLS)[None, :]
    shape = np.exp(-((rows - row) ** 2 + (cols - col) ** 2) / (2 * sigma * sigma))
    et += np.rint(energy * shape / shape.sum()).astype(np.int64)


def compact(et, row, col, centre, ring):
    for dr in (-1, 0, 1):
        for dc in (-1, 0, 1):
            r, c = row + dr, col + dc
            if 0 <= r < ROWS and 0 <= c < GLOBAL_COLS:
                et[r, c] += ring
    et[row, col] += centre - ring


def random_plane(rng, near=None, jets=(3, 8)):
    """Pileup and a few deposits, half of them around the shared columns or a given column."""
    et = rng.poisson(0.3, (ROWS, GLOBAL_COLS)).astype(np.int64)
    for _ in range(rng.integers(*jets)):
        if rng.random() < 0.6:
            centre = 21.5 if near is None else near
            col = float(np.clip(centre + rng.uniform(-6, 6), 0, GLOBAL_COLS - 1))
        else:
            col = rng.uniform(0, GLOBAL_COLS - 1)
        row = rng.uniform(0, ROWS - 1)
        kind = rng.random()
        if kind < 0.55:
            gaussian(et, row, col, rng.uniform(30, 1500), rng.uniform(0.5, 1.6))
        elif kind < 0.75:
            compact(et, int(round(row)), int(round(col)), int(rng.integers(30, 1024)), int(rng.integers(0, 200)))
        elif kind < 0.85:
            et[int(round(row)), int(round(col))] = 1023
        else:
            r, c = int(round(row)), int(round(col))
            et[r : r + int(rng.integers(1, 3)), c : c + int(rng.integers(1, 3))] = int(rng.integers(20, 400))
    return gen_scenario.pack(et, rng, bad_rate=0.001)


def directed_clean():
    """Hand-placed crossings on the A/B boundary and in the halos."""
    cases = []
    for col in (21, 22):
        et = empty()
        compact(et, 20, col, 300, 90)
        cases.append((et, f"compact jet at (20,{col}) beside the A/B boundary"))
    et = empty()
    et[20, 21:23] = 500
    cases.append((et, "plateau of two towers on columns 21 and 22, one candidate at 21 in A"))
    et = empty()
    et[10:12, 21:23] = 300
    et[30:32, 15:17] = 300
    cases.append((et, "2x2 plateaus across the boundary and on A's column 15/16"))
    et = empty()
    for row, col in ((20, 18), (5, 25), (33, 16), (12, 27)):
        et[row, col] = 1023
    cases.append((et, "saturated lone towers on shared columns 16, 18, 25 and 27"))
    et = empty()
    compact(et, 20, 20, 400, 100)
    compact(et, 20, 23, 400, 100)
    cases.append((et, "jets on columns 20 and 23, three apart across the boundary"))
    et = empty()
    compact(et, 0, 21, 300, 80)
    compact(et, 39, 22, 300, 80)
    cases.append((et, "jets at the eta edges on the boundary"))
    et = empty()
    compact(et, 1, 22, 300, 80)
    compact(et, 38, 21, 300, 80)
    cases.append((et, "jets one row inside the eta edges on the boundary"))
    et = empty()
    for row, col in ((10, 4), (25, 5), (10, 39), (25, 38)):
        compact(et, row, col, 500, 100)
    compact(et, 17, 7, 200, 40)
    compact(et, 17, 36, 200, 40)
    cases.append((et, "jets in the unshared halos beside jets on core columns 7 and 36"))
    et = empty()
    compact(et, 20, 21, 300, 90)
    compact(et, 30, 24, 300, 90)
    cases.append((et, "jets at 21 and 24 with a bad tower at (22,23) in both windows"))
    bad = (22, 23)
    cases_words = [gen_scenario.pack(et) for et, _ in cases]
    cases_words[-1][bad] |= 1 << 10
    gaussian_cases = []
    rng = np.random.default_rng(SEEDS["chip_clean"])
    for row, col in ((14.3, 21.5), (26.0, 22.4), (8.6, 16.2), (31.2, 27.3)):
        et = rng.poisson(0.3, (ROWS, GLOBAL_COLS)).astype(np.int64)
        gaussian(et, row, col, 700, 1.1)
        gaussian_cases.append((gen_scenario.pack(et), f"Gaussian jet at ({row},{col})"))
    return [(words, text) for words, (_, text) in zip(cases_words, cases)] + gaussian_cases


# Scenarios

def common_reads(chip, lock):
    chip.timing.read(chip.clock(0, 1), ID)
    chip.timing.read(chip.clock(lock, 5), STATUS)
    chip.timing.read(chip.timing.free(chip.clock(chip.slots - 2, 3)), LATENCY)


def scenario_chip_clean(name, seed, crossings):
    cases = directed_clean()
    count = crossings or 40
    lock = 2
    chip = Chip(name, seed, lock + len(cases) + count + 2)
    chip.lock(lock)
    common_reads(chip, lock)
    for k, (words, text) in enumerate(cases):
        most, _ = chip.occupancy(lock + k, words)
        if most > CLEAN_LIMIT:
            raise ValueError(f"{name}: directed case '{text}' has {most} candidates in one instance")
        chip.plane[lock + k] = words
        chip.note(lock + k, text)
    for k in range(lock + len(cases), lock + len(cases) + count):
        chip.place(k, lambda: random_plane(chip.rng), CLEAN_LIMIT)
    return chip


def scenario_chip_halo_missing(name, seed, crossings):
    count = crossings or 36
    lock = 2
    directed = [
        (1, 4, "hdrm", (20, 20.6, 900, 1.2), "B misses its copy of column 20 under a jet at 20.6"),
        (0, 23, "hdrm", (20, 22.4, 900, 1.2), "A misses its copy of column 23 under a jet at 22.4"),
        (1, 5, "off", (15, 21.0, 600, 0.8), "B gets no frame on its copy of column 21, jet at 21"),
        (0, 22, "hdrx", (25, 22.0, 600, 0.8), "A gets a wrong crossing on its copy of column 22, jet at 22"),
        (1, 0, "hdrm", (10, 18.0, 800, 1.0), "B misses its copy of column 16, jet at 18"),
        (0, 27, "hdrm", (30, 25.0, 800, 1.0), "A misses its copy of column 27, jet at 25"),
    ]
    chip = Chip(name, seed, lock + len(directed) + count + 2)
    chip.lock(lock)
    common_reads(chip, lock)
    rng = chip.rng
    slot = lock
    for instance, lane, kind, (row, col, energy, sigma), text in directed:
        et = rng.poisson(0.3, (ROWS, GLOBAL_COLS)).astype(np.int64)
        gaussian(et, row, col, energy, sigma)
        chip.plane[slot] = gen_scenario.pack(et)
        chip.note(slot, text)
        chip.fault(slot, instance, lane, kind)
        slot += 1
    for k in range(slot, slot + count):
        if (k - slot) % 6 == 5:
            chip.place(k, lambda: random_plane(rng), ERROR_LIMIT, "no fault, for comparison")
            continue
        instance = (k - slot) % 2
        lane = int(rng.choice(list(SHARED_LANES[instance])))
        kind = str(rng.choice(["hdrm", "hdrm", "off", "hdrx"]))
        near = INSTANCE_FIRST[instance] + lane
        chip.place(k, lambda: random_plane(rng, near=near), ERROR_LIMIT)
        chip.fault(k, instance, lane, kind)
    return chip


def scenario_chip_halo_badcrc(name, seed, crossings):
    count = crossings or 30
    lock = 2
    directed = []
    # A jet at 19 in A and at 24 in B, the bad column 4 to 7 columns away
    for distance in (4, 5, 6, 7):
        directed.append((0, 19 + distance, (20, 19), f"A sees a bad CRC on column {19 + distance}, jet at 19"))
        directed.append((1, 24 - distance - 16, (20, 24), f"B sees a bad CRC on column {24 - distance}, jet at 24"))
    chip = Chip(name, seed, lock + len(directed) + count + 2)
    chip.lock(lock)
    common_reads(chip, lock)
    rng = chip.rng
    slot = lock
    for instance, lane, (row, col), text in directed:
        et = empty()
        compact(et, row, col, 300, 90)
        chip.plane[slot] = gen_scenario.pack(et)
        chip.note(slot, text)
        chip.fault(slot, instance, lane, "crcbad")
        slot += 1
    for k in range(slot, slot + count):
        instance = (k - slot) % 2
        lane = int(rng.choice(list(SHARED_LANES[instance])))
        near = INSTANCE_FIRST[instance] + lane
        chip.place(k, lambda: random_plane(rng, near=near), ERROR_LIMIT)
        chip.fault(k, instance, lane, "crcbad")
    return chip


def scenario_chip_swap(name, seed, crossings):
    orbit = 20
    lock = 2
    chip = Chip(name, seed, lock + 3 * orbit + 3)
    rng = chip.rng
    chip.write(chip.clock(0, 0), ORBIT_LEN, orbit)
    chip.lock(lock, orbit)
    chip.timing.read(chip.clock(lock, 5), STATUS)
    held = lock + orbit
    swapped = lock + 2 * orbit
    chip.timing.mark(held)
    chip.timing.mark(swapped)
    chip.timing.mark(swapped + orbit)

    # New configuration in both shadows, requested before the held marker
    pairs = [(NOISE_THR, 2), (PU_CAP, 0)]
    pairs += [(SEED_THR(s), int(v)) for s, v in enumerate((14, 18, 24))]
    for s in range(3):
        pairs += [(ET_EDGE(s, 0), 150 + 50 * s), (ET_EDGE(s, 1), 700 + 100 * s)]
    for s in range(3):
        for eta in (range(0, 10, 2) if s == 0 else (1, 5, 8)):
            for et_bin in range(3 if s == 0 else 2):
                pairs.append((COEF(s, eta, et_bin), int(rng.integers(0x300, 0x500))))
    clock = chip.writes(chip.clock(0, 4), pairs)
    request = chip.write(chip.timing.free(clock), CTRL, SWAP_REQ)
    if request + 2 > chip.clock(held):
        raise ValueError(f"{name}: the configuration does not fit before slot {held}")
    chip.swap(swapped)
    chip.timing.swen(0, 0)
    chip.timing.swen(swapped - 3, 1)
    chip.timing.swen(swapped + 3, 0)
    chip.note(held, "marker with SWAP_REQ pending and swap_enable low: no swap")
    chip.note(swapped, "marker with swap_enable high: both instances swap")
    chip.timing.read(chip.clock(held, 5), STATUS)
    chip.timing.read(chip.clock(swapped, 5), STATUS)
    chip.timing.read(chip.clock(swapped + 1, 0), SEED_THR(0))
    chip.timing.read(chip.timing.free(chip.clock(chip.slots - 2, 3)), LATENCY)
    for k in range(lock, chip.slots):
        chip.place(k, lambda: random_plane(rng), CLEAN_LIMIT)
    return chip


def scenario_chip_mht(name, seed, crossings):
    cases = directed_clean()
    count = crossings or 24
    rng = np.random.default_rng(seed)
    codes = {table: rng.integers(0, 0x1000, 2 * CORE_COLS) for table in ("mht_cos", "mht_sin")}
    codes["mht_cos"][[3, 20]] = gen_scenario.MHT_NEGATIVE_MOST
    codes["mht_sin"][[9, 30]] = gen_scenario.MHT_POSITIVE_MOST
    for table in codes.values():
        if not ((table % 1024 != 0) | (table == gen_scenario.MHT_NEGATIVE_MOST)).all():
            raise ValueError(f"{name}: a table entry other than -2.0 without fraction bits")
    thresholds = [(SUM_THR(s), int(rng.integers(0, 300))) for s in range(3)]
    lock = (2 * 2 * CORE_COLS + len(thresholds) + 3) * gen_scenario.APB_SPACING // 12 + 2
    chip = Chip(name, seed, lock + len(cases) + count + 2)
    chip.rng = rng

    # Load each instance's tables and SUM_THR and swap them in at the lock
    clock = chip.clock(0, 4)
    for table in ("mht_cos", "mht_sin"):
        for c in range(CORE_COLS):
            clock = chip.write_table(chip.timing.free(clock), table, c, int(codes[table][c]),
                                     int(codes[table][CORE_COLS + c]))
    clock = chip.writes(clock, thresholds)
    request = chip.write(chip.timing.free(clock), CTRL, SWAP_REQ)
    if request + 2 > chip.clock(lock):
        raise ValueError(f"{name}: the tables do not fit before slot {lock}")
    chip.timing.swen(lock, 1)
    chip.lock(lock)
    chip.swap(lock)
    chip.note(lock, "lock, tables and SUM_THR swapped in")
    chip.timing.read(chip.clock(lock, 5), STATUS)
    chip.timing.read(chip.clock(lock + 1, 5), MHT_COS(3))
    chip.timing.read(chip.clock(lock + 2, 5), MHT_SIN(14))
    for k, (words, text) in enumerate(cases):
        most, _ = chip.occupancy(lock + k, words)
        if most > CLEAN_LIMIT:
            raise ValueError(f"{name}: directed case '{text}' has {most} candidates in one instance")
        chip.plane[lock + k] = words
        chip.note(lock + k, text)
    for k in range(lock + len(cases), lock + len(cases) + count):
        chip.place(k, lambda: random_plane(chip.rng), CLEAN_LIMIT)
    return chip


def tall_plane(rng):
    """A random plane with one or two jets long in eta near the shared columns."""
    words = random_plane(rng)
    et = np.zeros((ROWS, GLOBAL_COLS), np.int64)
    for _ in range(rng.integers(1, 3)):
        col = float(np.clip(21.5 + rng.uniform(-6, 6), 0, GLOBAL_COLS - 1))
        rows = np.arange(ROWS)[:, None]
        cols = np.arange(GLOBAL_COLS)[None, :]
        row = rng.uniform(0, ROWS - 1)
        shape = np.exp(-((rows - row) ** 2) / (2 * rng.uniform(1.5, 3.5) ** 2) - ((cols - col) ** 2) / 1.2)
        et += np.rint(rng.uniform(100, 1000) * shape / shape.sum()).astype(np.int64)
    return np.minimum((words & 0x3FF) + et, 1023) | (words & 0xC00)


def scenario_chip_tall(name, seed, crossings):
    cases = directed_clean()
    orbit = 32
    first, second = (6, 4, 5), (3, 6, 6)
    lock = 4
    chip = Chip(name, seed, lock + 2 * orbit + 2)
    rng = chip.rng

    # First height set swapped in at the lock
    clock = chip.write(chip.clock(0, 4), ORBIT_LEN, orbit)
    clock = chip.write(chip.timing.free(clock), WIN_HEIGHT, gen_scenario.win_height(first))
    request = chip.write(chip.timing.free(clock), CTRL, SWAP_REQ)
    if request + 2 > chip.clock(lock):
        raise ValueError(f"{name}: the heights do not fit before slot {lock}")
    chip.timing.swen(lock, 1)
    chip.timing.swen(lock + 1, 0)
    chip.lock(lock, orbit)
    chip.swap(lock)
    chip.note(lock, f"lock, half heights {first} swapped in")
    chip.timing.read(chip.clock(lock, 5), STATUS)

    # Second height set swapped in at the next marker
    marker = lock + orbit
    chip.timing.mark(marker)
    chip.timing.mark(marker + orbit)
    clock = chip.write(chip.clock(lock + 6), WIN_HEIGHT, gen_scenario.win_height(second))
    chip.write(chip.timing.free(clock), CTRL, SWAP_REQ)
    chip.timing.swen(marker - 1, 1)
    chip.timing.swen(marker + 1, 0)
    chip.swap(marker)
    chip.note(marker, f"half heights {second} swapped in")
    chip.timing.read(chip.clock(marker + 1, 0), WIN_HEIGHT)

    # Directed crossings in both height sets, random planes with tall jets between
    slots = list(range(lock, chip.slots))
    directed = slots[: len(cases) // 2] + slots[orbit : orbit + len(cases) - len(cases) // 2]
    for k, (words, text) in zip(directed, cases):
        most, _ = chip.occupancy(k, words)
        if most > CLEAN_LIMIT:
            raise ValueError(f"{name}: directed case '{text}' has {most} candidates in one instance")
        chip.plane[k] = words
        chip.note(k, text)
    for k in slots:
        if k not in directed:
            chip.place(k, lambda: tall_plane(rng), CLEAN_LIMIT)
    chip.timing.read(chip.timing.free(chip.clock(chip.slots - 2, 3)), LATENCY)
    return chip


def pileup_plane(rng, cap):
    """Row densities that differ between A's and B's outer columns, towers at the cap, jets short and long in eta."""
    et = np.zeros((ROWS, GLOBAL_COLS), np.int64)
    for row in range(ROWS):
        means = rng.uniform(0.2, 0.5 * cap, 3)
        for (first, last), mean in zip(((0, 16), (16, 28), (28, GLOBAL_COLS)), means):
            et[row, first:last] = rng.poisson(mean, last - first)
    near = rng.random(et.shape) < 0.08
    et[near] = cap + rng.integers(-1, 2, int(near.sum()))
    for _ in range(rng.integers(2, 7)):
        col = float(np.clip(21.5 + rng.uniform(-7, 7), 0, GLOBAL_COLS - 1))
        row = rng.uniform(0, ROWS - 1)
        kind = rng.random()
        if kind < 0.5:
            gaussian(et, row, col, rng.uniform(30, 1500), rng.uniform(0.5, 1.6))
        elif kind < 0.8:
            rows = np.arange(ROWS)[:, None]
            cols = np.arange(GLOBAL_COLS)[None, :]
            shape = np.exp(-((rows - row) ** 2) / (2 * rng.uniform(1.5, 3.5) ** 2) - ((cols - col) ** 2) / 1.2)
            et += np.rint(rng.uniform(60, 1000) * shape / shape.sum()).astype(np.int64)
        else:
            compact(et, int(round(row)), int(round(col)), int(rng.integers(2 * cap, 400)), int(rng.integers(0, 60)))
    return gen_scenario.pack(et, rng, bad_rate=0.001)


def directed_pileup(rng, cap, seed):
    """Hand-placed crossings for a PU_CAP of cap and seed thresholds of at least seed."""
    cases = []
    et = empty()
    et[:20] = cap - 1
    et[20:] = cap
    compact(et, 17, 21, 3 * seed, 40)
    compact(et, 22, 22, 3 * seed, 40)
    cases.append((et, f"rows 0-19 at {cap - 1} and rows 20-39 at the cap, jets at (17,21) and (22,22) whose "
                      f"windows cross row 20"))
    et = empty()
    et[:, 0:16] = cap // 4
    et[:, 16:28] = cap // 2
    et[:, 28:] = cap - 1
    for row, col in ((5, 21), (15, 22), (25, 20), (35, 23)):
        compact(et, row, col, 2 * seed, 30)
    cases.append((et, "A's outer columns, the shared columns and B's outer columns at three densities, jets on "
                      "both sides of the boundary"))
    et = rng.poisson(cap / 3, (ROWS, GLOBAL_COLS)).astype(np.int64)
    et[14:27, 15:29] = 0
    et[20, 21] = seed
    et[20, 22] = seed - 1
    compact(et, 0, 21, 3 * seed, 2 * cap)
    compact(et, 39, 22, 3 * seed, 2 * cap)
    cases.append((et, "a lone seed tower in an empty hole of a busy plane, pileup above its window sum, and jets "
                      "on both eta edges"))
    et = rng.poisson(cap / 2, (ROWS, GLOBAL_COLS)).astype(np.int64)
    for row in range(0, ROWS, 4):
        et[row, :] = cap - 1 + (np.arange(GLOBAL_COLS) % 3)
    for row, col in ((8, 21), (20, 22), (31, 21)):
        gaussian(et, row + 0.3, col + 0.4, 900, 1.0)
    cases.append((et, "every fourth row at cap-1, cap and cap+1 in turn, Gaussian jets on the boundary"))
    return [(gen_scenario.pack(et), text) for et, text in cases]


def scenario_chip_pileup(name, seed, crossings):
    orbit = 24
    settings = [dict(pu_cap=12, noise=0, seeds=(20, 24, 28), heights=(6, 4, 5)),
                dict(pu_cap=40, noise=3, seeds=(48, 52, 56), heights=gen_scenario.SQUARE_HEIGHTS)]
    probe = np.random.default_rng(seed)
    coefs = [(COEF(s, eta, et_bin), int(probe.integers(0x300, 0x500)))
             for s in range(3) for eta in (2, 5, 7) for et_bin in range(2)]
    edges = [(ET_EDGE(s, 0), 100 + 40 * s) for s in range(3)]

    def pairs(setting):
        return ([(PU_CAP, setting["pu_cap"]), (NOISE_THR, setting["noise"]),
                 (WIN_HEIGHT, gen_scenario.win_height(setting["heights"]))]
                + [(SEED_THR(s), value) for s, value in enumerate(setting["seeds"])])

    first = [(ORBIT_LEN, orbit)] + pairs(settings[0]) + edges + coefs
    lock = (len(first) + 3) * gen_scenario.APB_SPACING // 12 + 2
    chip = Chip(name, seed, lock + 2 * orbit + 2)
    chip.rng = probe

    # Tall windows and the first cap swapped in at the lock
    clock = chip.writes(chip.clock(0, 4), first)
    request = chip.write(chip.timing.free(clock), CTRL, SWAP_REQ)
    if request + 2 > chip.clock(lock):
        raise ValueError(f"{name}: the first configuration does not fit before slot {lock}")
    chip.timing.swen(lock, 1)
    chip.timing.swen(lock + 1, 0)
    chip.lock(lock, orbit)
    chip.swap(lock)
    chip.note(lock, f"lock, PU_CAP {settings[0]['pu_cap']} and half heights {settings[0]['heights']} swapped in")
    chip.timing.read(chip.clock(lock, 5), STATUS)

    # Square windows and the second cap swapped in at the next marker, writes after the busy window
    marker = lock + orbit
    chip.timing.mark(marker)
    chip.timing.mark(marker + orbit)
    clock = chip.writes(chip.clock(lock + 6), pairs(settings[1]))
    request = chip.write(chip.timing.free(clock), CTRL, SWAP_REQ)
    if request + 2 > chip.clock(marker - 1):
        raise ValueError(f"{name}: the second configuration does not fit before slot {marker}")
    chip.timing.swen(marker - 1, 1)
    chip.timing.swen(marker + 1, 0)
    chip.swap(marker)
    chip.note(marker, f"PU_CAP {settings[1]['pu_cap']}, NOISE_THR {settings[1]['noise']} and square windows "
                      f"swapped in")
    chip.timing.read(chip.clock(marker + 1, 0), PU_CAP)

    # Directed crossings after each swap, random pileup planes between
    for start, setting in ((lock, settings[0]), (marker, settings[1])):
        cap = setting["pu_cap"]
        cases = directed_pileup(probe, cap, max(setting["seeds"]))
        for k, (words, text) in enumerate(cases, start):
            most, _ = chip.occupancy(k, words)
            if most > CLEAN_LIMIT:
                raise ValueError(f"{name}: directed case '{text}' has {most} candidates in one instance")
            chip.plane[k] = words
            chip.note(k, text)
        for k in range(start + len(cases), start + orbit):
            chip.place(k, lambda: pileup_plane(probe, cap), CLEAN_LIMIT)
    chip.timing.read(chip.timing.free(chip.clock(chip.slots - 2, 3)), LATENCY)
    return chip


def cluster_plane(rng, deposits=(6, 16)):
    """EM and hadronic towers with electrons, taus, split jets and saturated towers, most near the A/B boundary."""
    em = rng.poisson(0.4, (ROWS, GLOBAL_COLS)).astype(np.int64)
    had = rng.poisson(0.4, (ROWS, GLOBAL_COLS)).astype(np.int64)
    for _ in range(rng.integers(*deposits)):
        centre = 21.5 if rng.random() < 0.7 else rng.uniform(6, 38)
        row = int(rng.integers(0, ROWS - 1))
        col = int(np.clip(round(centre + rng.uniform(-6, 6)), 0, GLOBAL_COLS - 2))
        kind = rng.random()
        if kind < 0.35:
            em[row : row + 2, col : col + 2] += rng.integers(0, 300, (2, 2))
        elif kind < 0.6:
            had[row : row + 2, col : col + 2] += rng.integers(0, 400, (2, 2))
            em[row : row + 2, col : col + 2] += rng.integers(0, 60, (2, 2))
        elif kind < 0.9:
            jet = np.zeros((ROWS, GLOBAL_COLS), np.int64)
            gaussian(jet, row + rng.random(), col + rng.random(), rng.uniform(50, 1200), rng.uniform(0.6, 1.4))
            share = np.rint(jet * rng.uniform(0.1, 0.9)).astype(np.int64)
            em += share
            had += jet - share
        else:
            (em if rng.random() < 0.5 else had)[row, col] = 0x3FF
    em, had = np.minimum(em, 0x3FF), np.minimum(had, 0x3FF)
    for plane in (em, had):
        plane |= (rng.random(plane.shape) < 0.002).astype(np.int64) << 10
    return em, had


def directed_clusters():
    """Two-layer crossings on the A/B boundary: (em, had, text)."""
    cases = []
    em, had = empty(), empty()
    for row, col in ((3, 20), (11, 21), (19, 22), (27, 23)):
        em[row : row + 2, col : col + 2] = ((300, 200), (100, 50))
    cases.append((em, had, "electrons on global anchors 20 and 21 of A and 22 and 23 of B"))
    em, had = empty(), empty()
    for row, col, value in ((4, 22, 200), (12, 23, 220), (20, 21, 240), (28, 16, 260), (34, 27, 280)):
        had[row, col] = value
    cases.append((em, had, "lone hadronic towers on global columns 16, 21, 22, 23 and 27: RoIs on anchors 15, 20, "
                           "21, 22 and 26"))
    em, had = empty(), empty()
    em[10:12, 21:23] = 150
    had[10:12, 21:23] = 90
    em[24:26, 20:24] = 120
    cases.append((em, had, "a plateau across the boundary in both layers and a 2x4 block across it"))
    em, had = empty(), empty()
    em[6:8, 21:23] = ((400, 300), (200, 100))
    em[5, 20] = 60
    had[8, 23] = 70
    em[30:32, 22:24] = ((380, 280), (180, 80))
    em[29, 21] = 1 << 10
    had[32, 24] = 0x3FF
    cases.append((em, had, "rings across the boundary, a bad ring tower in A's columns and a saturated one in B's"))
    return cases


def scenario_chip_clusters(name, seed, crossings):
    count = crossings or 30
    thresholds = {check_chip.NOISE_EM: 1, check_chip.NOISE_HAD: 1, check_chip.ROI_THR: 25, check_chip.EG_THR: 20,
                  check_chip.EG_HAD_VETO: 60, check_chip.EG_EM_ISO: 40, check_chip.EG_HAD_ISO: 40,
                  check_chip.TAU_THR: 30, check_chip.TAU_EM_ISO: 40}
    cases = directed_clusters()
    lock = 6
    chip = Chip(name, seed, lock + len(cases) + count + 2)
    rng = chip.rng
    chip.had_skew = np.random.default_rng([seed, 7]).integers(0, 7, (2, LANES))
    common_reads(chip, lock)

    # Cluster thresholds swapped in at the lock
    clock = chip.writes(chip.clock(0, 4), sorted(thresholds.items()))
    request = chip.write(chip.timing.free(clock), CTRL, SWAP_REQ)
    if request + 2 > chip.clock(lock):
        raise ValueError(f"{name}: the thresholds do not fit before slot {lock}")
    chip.timing.swen(lock, 1)
    chip.timing.swen(lock + 1, 0)
    chip.lock(lock)
    chip.swap(lock)
    chip.note(lock, "lock, cluster thresholds swapped in; hadronic lanes on skews of their own")
    for k, (em, had, text) in enumerate(cases):
        chip.set_layers(lock + k, em, had)
        most, _ = chip.occupancy(lock + k, chip.plane[lock + k])
        if most > CLEAN_LIMIT:
            raise ValueError(f"{name}: directed case '{text}' has {most} jets in one instance")
        chip.note(lock + k, text)
    for k in range(lock + len(cases), lock + len(cases) + count):
        for _ in range(DRAW_TRIES):
            em, had = cluster_plane(rng)
            most, total = chip.occupancy(k, jet_words(em, had))
            if most <= CLEAN_LIMIT and total:
                chip.set_layers(k, em, had)
                break
        else:
            raise ValueError(f"{name}: slot {k}: no draw kept the jet occupancy at {CLEAN_LIMIT} or below")
    return chip


SCENARIOS = {
    "chip_clean": scenario_chip_clean,
    "chip_halo_missing": scenario_chip_halo_missing,
    "chip_halo_badcrc": scenario_chip_halo_badcrc,
    "chip_swap": scenario_chip_swap,
    "chip_mht": scenario_chip_mht,
    "chip_tall": scenario_chip_tall,
    "chip_clusters": scenario_chip_clusters,
    "chip_pileup": scenario_chip_pileup,
}


def main():
    parser = argparse.ArgumentParser(description="sandflat-jf two-instance scenario generator")
    parser.add_argument("--scenario", required=True, choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, help="random seed (default: the scenario's own)")
    parser.add_argument("--crossings", type=int, help="random crossings where the scenario takes a count")
    parser.add_argument("--out-dir", required=True)
    parser.add_argument("--model", action="store_true", help="also write the expected files")
    args = parser.parse_args()

    seed = SEEDS[args.scenario] if args.seed is None else args.seed
    print(f"gen_chip: {args.scenario}, seed {seed}", flush=True)
    chip = SCENARIOS[args.scenario](args.scenario, seed, args.crossings)
    os.makedirs(args.out_dir, exist_ok=True)

    # Write both event files and the global plane
    for instance, label in enumerate("ab"):
        path = os.path.join(args.out_dir, f"events_{label}.txt")
        sfj_events.write(chip.instance_events(instance), path)
        print(f"gen_chip: wrote {path}", flush=True)
    path = os.path.join(args.out_dir, "global.npz")
    np.savez_compressed(path, **chip.global_arrays())
    faults = sum(len(f) for f in chip.faults)
    print(f"gen_chip: wrote {path}: {chip.slots} slots, {int(chip.issued.sum())} issued crossings, "
          f"{faults} lane faults", flush=True)

    # Expected frames of each instance from the reference model
    if args.model:
        model = os.path.join(os.path.dirname(os.path.abspath(__file__)), "sfj_model.py")
        for label in "ab":
            events = os.path.join(args.out_dir, f"events_{label}.txt")
            expect = os.path.join(args.out_dir, f"expected_{label}.txt")
            print(f"gen_chip: running the model on {events}", flush=True)
            code = subprocess.call([sys.executable, model, events, expect])
            if code != 0:
                print(f"gen_chip: ERROR: the model failed on {events} with status {code}", flush=True)
                return code
    return 0


if __name__ == "__main__":
    sys.exit(main())
