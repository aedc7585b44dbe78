#!/usr/bin/env python3
"""sandflat-jf scenario generator

Usage: gen_scenario.py --scenario NAME [--seed N] [--out FILE] [--crossings K] [--compare-unsplit]

The scenarios below set towers and lane faults per sector column. The file
gets two layers whose towers sum to each column's tower (a saturated tower
keeps 0x3FF in one layer, a bad bit goes to either layer or both) and each
lane fault on both lanes of its column, so the jet path sees what the
scenario set. --compare-unsplit runs the model on the file and on one with
every tower whole in the EM layer, and fails unless every jet frame is the
same. Without --out it writes no file and confirms none of the scenario's
cases. The cluster scenarios of gen_cluster.py set both layers themselves,
so they have no unsplit form and are not compared.

Scenarios and their named seeds:

  basic            1  a few crossings with a few jets, reset configuration
  random           2  random physics and configuration, lane skews 0 to 6
                      changing from crossing to crossing (K, default 2000)
  full_occupancy   3  every crossing busy, constant skews (K, default 10000)
  lone_tower       4  lone towers, one candidate at the tower at every size,
                      twelve candidates in one group
  compact_jet      5  3x3 and 2x2 jets, one candidate at the peak, a jet of
                      unsaturated towers whose calibrated ET overflows
  plateau          6  flat blocks of equal towers, one candidate each
  eta_edge         7  jets on rows 0, 1, 38 and 39 over pileup, PU_CAP 5, seeds 20
  core_halo        8  jets on columns 5, 6, 21 and 22, saturated towers in the halo
  pileup_above     9  pileup above the window sum, ET_sub clamped at zero
  lane_errors     10  missing headers, slips, bad CRCs and trailer markers,
                      skew rises and drops, lanes off, the suspect reach
  stuck_tower     11  a data word with 8'hA5 in bits 47:40 on a lane that
                      loses one header
  swap_badcrc     12  swaps at orbit markers while lane 15 sends bad CRCs,
                      shadow writes around the busy window
  swap_enable     13  SWAP_REQ with swap_enable low at one marker, high at the next
  marker_errors   14  late, stray and missing markers, long and short orbits
  marker_saturate 15  MARKER_ERRORS counting up to 65535 and holding
  orbit_wrap      16  short orbits, ORBIT_LEN changes and ORBIT_LEN 1
  resync          17  RESYNC acting in every phase 0 to 11, with and without
                      a pending swap, markers in the drain
  reset_mid       18  resets with crossings in flight, marker and APB access
                      in the first clock after reset
  registers       19  reset values, strobes, read-only and unmapped addresses,
                      ORBIT_LEN 0, CNT_CLEAR and LAT_CLEAR meeting events
  accuracy        20  10,000 crossings for the ET accuracy target (K)
  review_lone_tower   21  a lone tower of 1023 at (20,12)
  review_eta_edge     22  a tower of 200 at row 0 over 1 count of pileup, seed 20
  review_badcrc_reach 23  a bad CRC on lane 14 whose data was lost, jet at 12
  review_resync       24  RESYNC in phase 4 of crossing 100 with a swap pending,
                          a marker 8 clocks later
  spy_roundtrip       25  capture on a crossing number and with triggers off,
                          play back in later orbits with the lanes idle, and
                          a replay under another crossing number
  spy_trigger_xnum    26  trigger on a crossing number with count 8 under
                          lane errors and skews, ring read back over APB
  spy_trigger_err     27  trigger on the first lane flag with count 8, twice,
                          ring read back over APB
  spy_orbit_wrap      28  capture and playback of 8 crossings across the wrap
                          of a 6-crossing orbit
  spy_apb             29  spy memory, SPY_CTRL, SPY_PLAY and SPY_CMD while idle,
                          armed, triggered, frozen, waiting and playing; an
                          edited slot played back
  counters            30  lane counters of every kind on every lane, CNT_CLEAR
                          in a quiet gap and inside an event's window
  counters_saturate   31  every lane counter preset a few counts below 65535,
                          carried to 65535 by lane faults and held there,
                          then CNT_CLEAR acting in every phase of a crossing
                          while saturated counters of each kind count
  spy_play_stop       32  STOP completing in phase 5 of the third crossing of
                          an 8-crossing playback, and in phase 6 in a second
                          playback
  spy_undefined       33  spy memory reads of bytes never written since reset
  shadow_hold         34  masks, NOISE_THR and PU_CAP swapped in at the lock,
                          a second set held in the shadow copy for an orbit
                          under jets on masked towers, then swapped in
  reset_frame         35  resets first sampled in beats 0, 1, 5, 6, 10 and 11
                          of an output frame, one to six clocks long, with a
                          marker and an APB access in the first clock after
                          each; registers written before a reset read back
                          their reset values
  reset_spy           36  resets while the spy is armed, triggered before the
                          ring froze, and playing back, with a spy access in
                          the first clock after each and live lanes after
  reset_apb           37  spy memory reads and writes whose access phase is
                          cut by a reset, unlocked and idle or under
                          traffic, register reads and writes cut in their
                          wait state and in their completion clock, each
                          held to the clock after the reset and followed
                          by an access
  reset_config        38  a configuration swapped in at the lock, then a reset
                          in traffic: frames after the relock use the reset
                          configuration and the shadow copy reads its reset
                          values
  list_ties       39  12 candidates in a row group, more than 12 in a
                      crossing, equal ET in one group and across groups,
                      tied pairs at list places 12 and 13
  maxima_edges    40  plateaus, also across a row-group boundary, jets on
                      rows 0, 2, 3, 36, 37 and 39 and columns 6 and 21
                      beside neighbours without a seed, pileup above and
                      exactly at the window sum
  calib_bins      41  every ET bin in every eta bin, jets in every count
                      band and on the thresholds, a tie in calibrated ET
                      from different window sums, calibrated ET at 16383,
                      at 16383.5 and above
  suspect_reach   42  bad CRCs at the farthest column of each size's reach
                      and one beyond it, saturated towers in the halo alone
  register_read_edges 43  register reads with their setup phase in the clock
                          before, of and after a change of STATUS, CROSSING,
                          SPY_STATUS, SPY_TAG, SPY_CTRL and SPY_PLAY, or at
                          the edges of the spy windows of the model
  mht_random      44  random missing-HT tables with -2.0 and 2047/1024, random
                      configuration, crossings of the other scenarios among
                      random ones, a second table set swapped in; table
                      writes with strobes and bits 31:12 set (K, default 240)
  mht_colsum      45  towers of 1023 and 1022 every third row in three
                      adjacent columns, COEF 2.0: column sums above 2^17
                      under table entries of -2.0 and 2047/1024
  mht_swap        46  a lone tower in every core column in every crossing,
                      a swap held by swap_enable low, then a swap at the
                      marker of a 20-crossing orbit, table writes around
                      the busy window
  mht_threshold   47  jets exactly at SUM_THR and one LSB below, saturated
                      jets above and below SUM_THR, a calibration overflow
  mht_reset       48  tables in at the lock, a resync and a reset under
                      traffic, new tables swapped in at a relock
  mht_table_readback  49  every MHT_COS and MHT_SIN word written with all
                          strobes and a distinct value, most with bits 31:12
                          set, then every word read back
  tall_random     80  random half heights, every legal value of every size,
                      swapped at the markers of 12-crossing orbits, under
                      sparse, physics-like and dense crossings (K, default 192)
  tall_eta_edge   81  jets on rows 0 to 6 and 33 to 39 at every half height
                      of every size, reported beside an empty row beyond the
                      window and lost to the inward neighbour when that row
                      holds energy, review finding 19
  tall_saturated  82  H 6 windows of every size full of saturated and of bad
                      towers, 64 of each in a window, flag towers 6 and 7
                      rows from a jet
  tall_swap       83  half heights swapped at three markers under traffic,
                      dense crossings in the last crossing of each orbit and
                      in crossing 0
  tall_writes     84  WIN_HEIGHT writes with a field out of range, partial
                      strobes and writes in the swap busy window, each read
                      back, then a legal set swapped in
  tall_reset      85  reset in traffic under half heights (6, 5, 4), reads in
                      the first clock after it, square windows after the relock
  plateau_wide    89  seed-passing pairs within 2 towers whose window sums
                      reach 2^11 and above: equal keys, keys that differ in
                      sum bits 11 to 16 alone, keys equal there and apart
                      below, and keys apart in opposite directions above
                      and below bit 11, at square and tall half heights
  full_occupancy_tall 86  as full_occupancy with every size at H 6 (K)
  accuracy_tall   87  as accuracy with every size at H 6 and jets long in
                      eta (K)
  no_crossing     122 register writes and reads, SWAP_REQ, RESYNC, both
                      clears, ARM and STOP and a reset while faulty lane
                      frames arrive and no orbit marker locks the block,
                      so that no crossing is issued and no frame leaves
  resync_relock_62 162 relocking markers in exactly P+62 after RESYNC acting
                      in phases 5, 0 and 9 of a 6-crossing orbit, lanes at
                      skew 0 and at skews 0 to 6 after the relock, a relock
                      in P+66 between them to move the grid
  orbit1_height_swap  131  ORBIT_LEN 1 from the lock, a marker in every
                          slot, pileup in every row under PU_CAP 12,
                          half heights (4, 5, 6) swapped in with
                          swap_enable high and back to (2, 3, 4) after a
                          request held by swap_enable low
  counters_saturate_long  50  crossing mismatches on every lane in 65,600
                              crossings, MISM_CNT stopping at 65535 (K)
  reset_apb_held  130 register and accepted spy memory transfers held
                      through resets that start in each clock of the
                      transfer, in its setup clock, twice in a row and
                      around a setup phase in reset, each followed by an
                      access and reads that show no effect, and accesses
                      set up in the first clock after a reset
"""

import argparse
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import corner_cases  # noqa: E402
import sfj_events  # noqa: E402
import sfj_model  # noqa: E402
from sfj_events import COLUMNS, HAD_LANE0, LANES, ROWS  # noqa: E402
from sfj_model import (FIRST_BEAT, LAST_BEAT, RESYNC_IGNORE, SPY_FREEZE_SEEN, SPY_PLAY_END,  # noqa: E402
                       SPY_TRIGGER_SEEN)

# Registers
CTRL = 0x0004
STATUS = 0x0008
ORBIT_LEN = 0x000C
CROSSING = 0x0010
ORBIT_COUNT = 0x0014
LATENCY = 0x0018
MARKER_ERRORS = 0x001C
NOISE_THR = 0x0040
PU_CAP = 0x0044
WIN_HEIGHT = 0x0064
SWAP_REQ, RESYNC, LAT_CLEAR, CNT_CLEAR = 1, 2, 4, 8


def SEED_THR(s):
    return 0x48 + 4 * s


def SUM_THR(s):
    return 0x58 + 4 * s


def CNT_THR(s, k):
    return 0x70 + 16 * s + 4 * k


def ET_EDGE(s, e):
    return 0x100 + 32 * s + 4 * e


def MASK(w):
    return 0x200 + 4 * w


def COEF(s, eta, et_bin):
    return 0x400 + 4 * (80 * s + 8 * eta + et_bin)


def MHT_COS(c):
    return 0x300 + 4 * c


def MHT_SIN(c):
    return 0x340 + 4 * c


def MISS_CNT(i):
    return 0x800 + 4 * i


def MISM_CNT(i):
    return 0x900 + 4 * i


def CRC_CNT(i):
    return 0xA00 + 4 * i


# Cluster thresholds: offset, field width and reset value
NOISE_EM = 0x00A0
NOISE_HAD = 0x00A4
ROI_THR = 0x00A8
EG_THR = 0x00AC
EG_HAD_VETO = 0x00B0
EG_EM_ISO = 0x00B4
EG_HAD_ISO = 0x00B8
TAU_THR = 0x00BC
TAU_EM_ISO = 0x00C0
CLUSTER_REGISTERS = {NOISE_EM: (10, 0), NOISE_HAD: (10, 0), ROI_THR: (13, 10), EG_THR: (11, 10),
                     EG_HAD_VETO: (12, 0xFFF), EG_EM_ISO: (14, 0), EG_HAD_ISO: (14, 0), TAU_THR: (13, 10),
                     TAU_EM_ISO: (14, 0)}

SPY_CTRL = 0x0C00
SPY_CMD = 0x0C04
SPY_STATUS = 0x0C08
SPY_PLAY = 0x0C0C
ARM, STOP, PLAY = 1, 2, 4
SPY_ROWS = 96
SPY_IN_WORDS = 84
SPY_IN_ROW = 512
SPY_OUT_WORDS = 16
SPY_OUT_ROW = 64


def SPY_TAG(i):
    return 0x0C10 + 4 * i


def SPY_IN(row, word):
    return 0x2000 + SPY_IN_ROW * row + 4 * word


def SPY_OUT(row, word):
    return 0xE000 + SPY_OUT_ROW * row + 4 * word


def spy_ctrl(count, xnum=None, errors=False):
    return (1 if xnum is not None else 0) | (2 if errors else 0) | (count - 1) << 4 | (xnum or 0) << 16


def spy_play(first, count, xnum):
    return first | (count - 1) << 4 | xnum << 16


APB_SPACING = 4
# A spy memory transfer takes three wait states and keeps 7 clocks clear after it
SPY_SPACING = 11
# Clocks from the setup phase of a register write to its completion
WRITE_DONE = 2
# Clocks from the setup phase of an accepted spy memory access to its completion
SPY_DONE = 4


def transfer_length(addr):
    addr &= 0xFFFC
    if SPY_IN(0, 0) <= addr < SPY_OUT(0, 0) and (addr % SPY_IN_ROW) < 4 * SPY_IN_WORDS:
        return SPY_SPACING
    if SPY_OUT(0, 0) <= addr < SPY_OUT(SPY_ROWS, 0):
        return SPY_SPACING
    return APB_SPACING


def occupancy(record):
    """Clocks from the setup phase to the completion of a transfer, both included."""
    if transfer_length(record[1]) == SPY_SPACING:
        return 5
    return 3


# Clocks after the last slot, so that the file ends in the clock after the
# last beat of a frame of a crossing on the slot grid
TAIL = 96 + (LAST_BEAT + 1) % 12


class ColumnEvents(sfj_events.Events):
    """Event records with one lane per sector column and unsplit towers.

    Lane options and towers are set per column; two_layers() turns them into
    the 56 lanes of the event file.
    """

    def _alloc(self, count):
        self.skew = np.zeros((count, COLUMNS), np.int8)
        self.hdrx = np.full((count, COLUMNS), -1, np.int32)
        self.hdrm = np.full((count, COLUMNS), sfj_events.HEADER_MARKER, np.int16)
        self.trlm = np.full((count, COLUMNS), sfj_events.TRAILER_MARKER, np.int16)
        self.crcbad = np.zeros((count, COLUMNS), bool)
        self.off = np.zeros((count, COLUMNS), bool)
        self.towers = np.zeros((count, COLUMNS, ROWS), np.uint16)
        # Towers that go whole to the EM layer, with zero in the hadronic one
        self.whole = np.zeros((count, COLUMNS, ROWS), bool)


def two_layers(plan, rng, chunk=1000):
    """Event file of 56 lanes from a column plan.

    Every lane option goes to both lanes of its column and every tower is
    split into layers that sum to it, so the jet path sees the towers and
    the lane errors of the plan.
    """
    count = len(plan.slots)
    events = sfj_events.Events(0, plan.reset, plan.idle, plan.end)
    events._alloc(count)
    events.slots = plan.slots
    events.comments = plan.comments
    for what in sfj_events.LANE_OPTIONS:
        getattr(events, what)[:, :COLUMNS] = getattr(plan, what)
    sfj_events.mirror_columns(events)

    # Split the towers a chunk of slots at a time to keep the arrays small
    for first in range(0, count, chunk):
        words = plan.towers[first : first + chunk].transpose(0, 2, 1)
        whole = plan.whole[first : first + chunk].transpose(0, 2, 1)
        layers = sfj_events.split_towers(words, rng)
        layers[..., :COLUMNS] = np.where(whole, words, layers[..., :COLUMNS])
        layers[..., COLUMNS:] = np.where(whole, 0, layers[..., COLUMNS:])
        events.towers[first : first + chunk] = layers.transpose(0, 2, 1)
    return events


class Scenario:
    """An event file under construction, with APB spacing kept.

    A scenario of columns (the default) sets lane options and towers per
    sector column, and the file gets both layers of each. A layered
    scenario sets the 56 lanes and both layers itself.
    """

    def __init__(self, name, seed, slots, reset=4, idle=8, end=TAIL, layered=False):
        self.name = name
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        # Split with a generator of its own, so that the physics of a scenario stays that of its seed
        self.split_rng = np.random.default_rng([seed, LANES])
        self.layered = layered
        self.events = (sfj_events.Events if layered else ColumnEvents)(slots, reset, idle, end)
        self.events.comments.append(f"generated by gen_scenario.py --scenario {name} --seed {seed}")
        self.apb_setups = []
        # Let a transfer start in the clock after the previous one completes
        self.back_to_back = False

    @property
    def slots(self):
        return len(self.events.slots)

    def clock(self, slot, phase=0):
        return self.events.slot_clock(slot, phase)

    def note(self, slot, text):
        self.events.slots[slot].comments.append(text)

    # Timing records

    def mark(self, slot, phase=0):
        self.events.slots[slot].marks.append(phase)

    def swen(self, slot, value):
        self.events.slots[slot].swen = value

    def reset_at(self, slot, phase, count):
        self.events.slots[slot].resets.append((phase, count))

    def number(self, first_slot, orbit_len=3564, first=0, last_slot=None):
        """Crossing numbers of slots from a lock on, wrapping at orbit_len."""
        last_slot = self.slots if last_slot is None else last_slot
        for k in range(first_slot, last_slot):
            self.events.slots[k].xnum = (first + k - first_slot) % orbit_len

    def follow(self, lock_clock, last_slot, orbit_len=3564):
        """Number lane frames for a grid locked in any phase, constant skews per lane."""
        offset = lock_clock - self.events.base
        slot, phase = divmod(offset, 12)
        if phase <= 6:
            low, high = phase, 6
        else:
            slot, low, high = slot + 1, 0, phase - 6
        skews = self.rng.integers(low, high + 1, self.events.skew.shape[1])
        for n, k in enumerate(range(slot, last_slot)):
            self.events.slots[k].xnum = n % orbit_len
            self.events.skew[k] = skews
        return slot

    # APB

    def _clashes(self, clock, length):
        return any(clock < s + taken and s < clock + length for s, taken in self.apb_setups)

    def free(self, clock, addr=None):
        """First clock at or after clock where a transfer keeps its spacing."""
        length = APB_SPACING if addr is None else transfer_length(addr)
        while self._clashes(clock, length):
            clock += 1
        return clock

    def _apb(self, clock, record):
        length = occupancy(record) if self.back_to_back else transfer_length(record[1])
        if self._clashes(clock, length):
            raise ValueError(f"{self.name}: APB transfer in clock {clock} is too close to another")
        slot, phase = self.events.locate(clock)
        self.events.slots[slot].apb.append((phase,) + record)
        self.apb_setups.append((clock, length))
        return clock + length

    def write(self, clock, addr, data, strb=0xF):
        return self._apb(clock, ("W", addr, data & 0xFFFFFFFF, strb))

    def read(self, clock, addr):
        return self._apb(clock, ("R", addr, 0, 0))

    def writes(self, clock, pairs):
        for addr, data in pairs:
            clock = self.write(self.free(clock, addr), addr, data)
        return clock

    def reads(self, clock, addrs):
        for addr in addrs:
            clock = self.read(self.free(clock, addr), addr)
        return clock

    def arm(self, slot):
        """ARM completing in phase 9, clear of the aligned header and the next crossing."""
        return self.write(self.clock(slot, 9) - WRITE_DONE, SPY_CMD, ARM)

    def stop(self, slot, phase=2):
        return self.write(self.clock(slot, phase), SPY_CMD, STOP)

    # Physics

    def set_towers(self, slot, towers):
        """towers: rows by columns of 12-bit tower words, EM columns then hadronic in a layered scenario."""
        towers = np.asarray(towers)
        if self.layered and towers.shape[1] == COLUMNS:
            towers = sfj_events.split_towers(towers, self.split_rng)
        self.events.towers[slot] = np.asarray(towers, np.uint16).T

    def file_events(self):
        """The events of the file, both layers of every column."""
        if self.layered:
            return self.events
        return two_layers(self.events, self.split_rng)

    def write_file(self, path):
        started = time.time()
        print(f"gen_scenario: writing {path} ({self.slots} slots)", flush=True)
        sfj_events.write(self.file_events(), path,
                         progress=lambda k: print(f"gen_scenario: slot {k}", flush=True))
        print(f"gen_scenario: done in {time.time() - started:.1f} s", flush=True)


# Physics helpers on rows by columns ET arrays (int, may exceed 1023 until packed)

def empty():
    return np.zeros((ROWS, COLUMNS), np.int64)


def pileup(rng, mean):
    return rng.poisson(mean, (ROWS, COLUMNS)).astype(np.int64)


def gaussian_jet(et, rng, row, col, energy, sigma):
    rows = np.arange(ROWS)[:, None]
    cols = np.arange(COLUMNS)[None, :]
    shape = np.exp(-((rows - row) ** 2 + (cols - col) ** 2) / (2 * sigma * sigma))
    et += np.rint(energy * shape / shape.sum()).astype(np.int64)


def compact_jet(et, row, col, centre, ring, size=3):
    low = -(size // 2) if size % 2 else 0
    for dr in range(low, low + size):
        for dc in range(low, low + size):
            r, c = row + dr, col + dc
            if 0 <= r < ROWS and 0 <= c < COLUMNS:
                et[r, c] += ring
    et[row, col] += centre - ring


def block(et, row, col, rows, cols, value):
    et[row : row + rows, col : col + cols] = value


def pack(et, rng=None, bad_rate=0.0, spare_rate=0.0):
    """Tower words from ET: saturate at 1023, add bad and spare bits."""
    words = np.minimum(np.maximum(et, 0), 1023).astype(np.int64)
    if rng is not None and bad_rate:
        words |= (rng.random(words.shape) < bad_rate).astype(np.int64) << 10
    if rng is not None and spare_rate:
        words |= (rng.random(words.shape) < spare_rate).astype(np.int64) << 11
    return words


def random_physics(rng, busy=False):
    """One crossing of mixed physics."""
    et = pileup(rng, rng.uniform(0.2, 4.0 if busy else 2.0))
    jets = rng.integers(12, 30) if busy else rng.integers(0, 8)
    for _ in range(jets):
        kind = rng.random()
        row = rng.integers(0, ROWS)
        col = rng.integers(0, COLUMNS)
        if kind < 0.55:
            gaussian_jet(et, rng, row + rng.random(), col + rng.random(), rng.uniform(20, 1500), rng.uniform(0.5, 1.8))
        elif kind < 0.7:
            compact_jet(et, row, col, rng.integers(30, 1024), rng.integers(0, 200))
        elif kind < 0.8:
            et[row, col] = 1023
        elif kind < 0.88:
            block(et, row, col, rng.integers(1, 4), rng.integers(1, 4), rng.integers(10, 300))
        elif kind < 0.95:
            et[row, col] += rng.integers(10, 1024)
        else:
            # Jets on the eta edges and the core-halo boundary
            gaussian_jet(et, rng, rng.choice([0, 1, 38, 39]), rng.choice([5, 6, 21, 22]),
                         rng.uniform(50, 800), rng.uniform(0.5, 1.2))
    return pack(et, rng, bad_rate=0.002, spare_rate=0.01)


def random_config(rng):
    """Register writes for a random but sensible configuration."""
    pairs = [(NOISE_THR, int(rng.integers(0, 3))), (PU_CAP, int(rng.integers(0, 40)))]
    for s in range(3):
        pairs.append((SEED_THR(s), int(rng.integers(4, 40))))
        pairs.append((SUM_THR(s), int(rng.integers(0, 400))))
        thresholds = np.sort(rng.integers(0, 3000, 4))
        pairs += [(CNT_THR(s, k), int(thresholds[k])) for k in range(4)]
        edges = np.sort(rng.choice(np.arange(10, 3000), 7, replace=False))
        pairs += [(ET_EDGE(s, e), int(edges[e])) for e in range(7)]
    for w in rng.choice(35, 3, replace=False):
        pairs.append((MASK(int(w)), int(rng.integers(0, 1 << 32)) & int(rng.integers(0, 1 << 32))))
    for s in range(3):
        for eta in range(10):
            for b in range(8):
                pairs.append((COEF(s, eta, b), int(rng.integers(0x200, 0x700))))
    return pairs


def configure_at_lock(sc, pairs, lock_slot, start=0):
    """Write a configuration before the lock and swap it in at the locking marker."""
    clock = sc.writes(sc.clock(start), pairs)
    clock = sc.write(sc.free(clock), CTRL, SWAP_REQ)
    if clock + 2 > sc.clock(lock_slot):
        raise ValueError(f"{sc.name}: configuration does not fit before slot {lock_slot}")
    sc.swen(lock_slot, 1)
    sc.note(lock_slot, "lock, configuration swapped in")


def slots_for(pairs, extra=2):
    return (len(pairs) + extra) * APB_SPACING // 12 + 2


# Scenarios

def scenario_basic(sc, crossings):
    lock = 2
    count = crossings or 8
    sc.__init__(sc.name, SEEDS["basic"], lock + count + 6)
    sc.number(lock)
    sc.mark(lock)
    rng = sc.rng
    for k in range(lock, lock + count):
        et = pileup(rng, 0.5)
        for _ in range(rng.integers(1, 4)):
            gaussian_jet(et, rng, rng.uniform(2, 37), rng.uniform(6, 21), rng.uniform(40, 600), rng.uniform(0.6, 1.2))
        sc.set_towers(k, pack(et))
    sc.read(sc.clock(0, 1), 0x0000)
    sc.read(sc.clock(lock, 5), STATUS)
    sc.read(sc.clock(lock + 6, 2), LATENCY)


def scenario_random(sc, crossings):
    count = crossings or 2000
    pairs = random_config(sc.rng)
    lock = slots_for(pairs)
    sc.__init__(sc.name, SEEDS["random"], lock + count + 2)
    rng = sc.rng
    pairs = random_config(rng)
    configure_at_lock(sc, pairs, lock)
    sc.mark(lock)
    sc.number(lock)
    skews = rng.integers(0, 7, COLUMNS)
    for k in range(lock, lock + count):
        sc.set_towers(k, random_physics(rng))
        change = rng.random(COLUMNS) < 0.03
        skews = np.where(change, rng.integers(0, 7, COLUMNS), skews)
        sc.events.skew[k] = skews
        if k % 400 == 0:
            sc.read(sc.free(sc.clock(k, 3)), LATENCY)
    sc.events.skew[lock + count :] = skews


def scenario_full_occupancy(sc, crossings):
    count = crossings or 10000
    pairs = mht_pairs(*mht_tables(np.random.default_rng(SEEDS["full_occupancy"])))
    lock = slots_for(pairs)
    sc.__init__(sc.name, SEEDS["full_occupancy"], lock + count + 2)
    rng = sc.rng
    pairs = mht_pairs(*mht_tables(rng))
    configure_at_lock(sc, pairs, lock)
    sc.mark(lock)
    sc.number(lock)
    sc.events.skew[:] = rng.integers(0, 7, COLUMNS)
    for k in range(lock, lock + count):
        if k % 2000 == 0:
            print(f"gen_scenario: crossing {k - lock}", flush=True)
        words = with_column_jets(random_physics(rng, busy=True), rng)
        if not lone_in_every_column(words):
            raise ValueError(f"full_occupancy: slot {k} leaves a core column without a lone tower")
        sc.set_towers(k, words)
        if k % 500 == 0 and k > lock + 10:
            sc.read(sc.free(sc.clock(k, 6)), LATENCY)
    sc.read(sc.free(sc.clock(lock + count, 0)), LATENCY)
    sc.read(sc.free(sc.clock(lock + count, 5)), STATUS)


def _directed(sc, seed, crossings_list, pairs=None, pre=2, orbit_len=3564):
    """Lock after an optional configuration and send one crossing per list entry."""
    lock = slots_for(pairs) if pairs else pre
    sc.__init__(sc.name, seed, lock + len(crossings_list) + 2)
    if pairs:
        configure_at_lock(sc, pairs, lock)
    sc.mark(lock)
    sc.number(lock, orbit_len)
    for k, (et, text) in enumerate(crossings_list):
        sc.set_towers(lock + k, et)
        if text:
            sc.note(lock + k, text)
    return lock


def scenario_lone_tower(sc, crossings):
    cases = []
    for row, col, value in [(20, 12, 1023), (20, 12, 500), (0, 6, 1023), (39, 21, 1023), (1, 14, 300),
                            (38, 9, 700), (20, 12, 10), (20, 12, 9), (10, 5, 1023), (10, 22, 1023),
                            (21, 7, 64), (17, 19, 1000)]:
        et = empty()
        et[row, col] = value
        cases.append((pack(et), f"lone tower of {value} at ({row},{col})"))
    et = empty()
    for row, col in [(3, 8), (3, 14), (3, 20), (12, 11), (25, 17), (33, 6)]:
        et[row, col] = 800
    cases.append((pack(et), "six lone towers of 800 far apart"))

    # Twelve candidates in rows 4 and 7, six more in rows 28 and 31
    et = empty()
    for row in (4, 7):
        for col in range(6, 22, 3):
            et[row, col] = 500 + 10 * col + row
    for col in range(6, 22, 3):
        et[28 + 3 * (col % 2), col] = 400
    cases.append((pack(et), "twelve lone towers in one group and six in another"))

    # Equal towers on two rows of one group
    et = empty()
    et[21, 8] = 600
    et[22, 16] = 600
    cases.append((pack(et), "lone towers of 600 at (21,8) and (22,16)"))
    _directed(sc, SEEDS["lone_tower"], cases)


def scenario_compact_jet(sc, crossings):
    cases = []
    for row, col, centre, ring in [(20, 12, 400, 100), (20, 12, 1023, 1023), (0, 10, 300, 80), (39, 18, 300, 80),
                                   (15, 6, 250, 60), (15, 21, 250, 60), (8, 14, 120, 119), (20, 12, 1010, 1000)]:
        et = empty()
        compact_jet(et, row, col, centre, ring)
        cases.append((pack(et), f"3x3 jet centre {centre} ring {ring} at ({row},{col})"))
    for row, col, value in [(20, 12, 200), (5, 9, 90)]:
        et = empty()
        block(et, row, col, 2, 2, value)
        et[row + 1, col + 1] += 1
        cases.append((pack(et), f"2x2 jet of {value} with its peak at ({row + 1},{col + 1})"))
    _directed(sc, SEEDS["compact_jet"], cases)


def scenario_plateau(sc, crossings):
    cases = []
    for row, col, rows, cols, value in [(19, 11, 3, 3, 100), (19, 11, 2, 2, 300), (18, 10, 5, 5, 50),
                                        (0, 8, 3, 3, 100), (37, 16, 3, 3, 100), (20, 12, 1, 2, 500),
                                        (20, 12, 2, 1, 500), (10, 6, 3, 3, 1023), (25, 4, 3, 4, 77)]:
        et = empty()
        block(et, row, col, rows, cols, value)
        cases.append((pack(et), f"plateau {rows}x{cols} of {value} from ({row},{col})"))
    _directed(sc, SEEDS["plateau"], cases)


def scenario_eta_edge(sc, crossings):
    rng = np.random.default_rng(SEEDS["eta_edge"])
    pairs = [(PU_CAP, 5)] + [(SEED_THR(s), 20) for s in range(3)]
    cases = []
    for row in (0, 1, 38, 39):
        for col, energy in ((12, 200), (8, 60), (19, 400)):
            et = np.ones((ROWS, COLUMNS), np.int64)
            et[row, col] = energy
            cases.append((pack(et), f"tower of {energy} at ({row},{col}) over 1 count of pileup"))
    for row in (0, 1, 38, 39):
        et = pileup(rng, 1.5) + 1
        gaussian_jet(et, rng, row, rng.uniform(7, 20), rng.uniform(100, 500), 0.8)
        cases.append((pack(et), f"Gaussian jet on row {row} over Poisson pileup"))
    _directed(sc, SEEDS["eta_edge"], cases, pairs)


def scenario_core_halo(sc, crossings):
    rng = np.random.default_rng(SEEDS["core_halo"])
    cases = []
    for col in (5, 6, 21, 22):
        et = pileup(rng, 0.5)
        compact_jet(et, 20, col, 300, 90)
        cases.append((pack(et), f"compact jet at column {col}"))
        et = pileup(rng, 0.5)
        gaussian_jet(et, rng, 14.3, col + 0.4, 500, 1.0)
        cases.append((pack(et), f"Gaussian jet near column {col}"))
    for col in (2, 25, 0, 27):
        et = empty()
        et[20, col] = 1023
        cases.append((pack(et), f"saturated tower alone at halo column {col}"))
    for halo, core in ((2, 6), (25, 21), (3, 7), (5, 7)):
        et = empty()
        et[20, halo] = 1023
        compact_jet(et, 20, core, 200, 40)
        cases.append((pack(et), f"saturated tower at halo column {halo} inside the window of a jet at {core}"))
    et = empty()
    compact_jet(et, 10, 5, 600, 100)
    compact_jet(et, 10, 22, 600, 100)
    compact_jet(et, 30, 2, 600, 100)
    cases.append((pack(et), "jets centred in the halo only"))
    _directed(sc, SEEDS["core_halo"], cases)


def scenario_pileup_above(sc, crossings):
    pairs = [(PU_CAP, 40), (SEED_THR(0), 10), (SEED_THR(1), 10), (SEED_THR(2), 10)]
    cases = []
    for gap in (3, 5, 9):
        et = np.full((ROWS, COLUMNS), 35, np.int64)
        et[12:30, 14 - gap // 2 : 14 - gap // 2 + gap] = 0
        et[20, 14] = 12
        cases.append((pack(et), f"seed of 12 in a gap {gap} columns wide, rows of 35 below the cap of 40"))
    et = np.full((ROWS, COLUMNS), 39, np.int64)
    et[:, 10:18] = 0
    et[5, 13] = 25
    et[30, 14] = 39
    cases.append((pack(et), "towers of 39 at the cap, empty core band with small seeds"))
    _directed(sc, SEEDS["pileup_above"], cases, pairs)


def scenario_lane_errors(sc, crossings):
    rng = np.random.default_rng(SEEDS["lane_errors"])
    lock = 2
    plans = []

    # Header and trailer faults on a lane inside a jet
    for option in ("hdrm", "hdrx", "crcbad", "trlm", "off"):
        plans.append(([(13, option)], (20, 13), f"{option} on lane 13 under a jet at (20,13)"))

    # Reach of the suspect flag on both sides of a jet at column 13
    for col in (16, 17, 18, 19, 20, 10, 9, 8, 7, 6):
        plans.append(([(col, "crcbad")], (20, 13), f"bad CRC on lane {col}, jet at (20,13)"))
    for col in (11, 15, 6, 20):
        plans.append(([(col, "hdrm")], (20, 13), f"missing header on lane {col}, jet at (20,13)"))

    # Several lanes at once, all faults in one crossing
    plans.append(([(0, "hdrm"), (1, "hdrx"), (2, "crcbad"), (3, "trlm"), (27, "off")], (15, 10), "faults on five lanes"))
    plans.append(([(lane, "crcbad") for lane in range(COLUMNS)], (30, 18), "bad CRC on every lane"))
    plans.append(([(lane, "hdrm") for lane in range(COLUMNS)], (30, 18), "no header on any lane"))

    count = len(plans) + 20
    sc.__init__(sc.name, SEEDS["lane_errors"], lock + count + 90)
    sc.mark(lock)
    sc.number(lock)
    k = lock
    for faults, (row, col), text in plans:
        # No pileup here, so the jet stays at its column and the reach is exact
        et = empty()
        compact_jet(et, row, col, 300, 100)
        sc.set_towers(k, pack(et))
        sc.note(k, text)
        for lane, option in faults:
            if option == "hdrm":
                sc.events.hdrm[k, lane] = 0x00
            elif option == "hdrx":
                sc.events.hdrx[k, lane] = (sc.events.slots[k].xnum + 1) & 0xFFF
            elif option == "crcbad":
                sc.events.crcbad[k, lane] = True
            elif option == "trlm":
                sc.events.trlm[k, lane] = 0x55
            elif option == "off":
                sc.events.off[k, lane] = True
        k += 1

    # Review case: lane 14 lost its data and fails CRC, the deposit is centred on 12
    et = empty()
    gaussian_jet(et, rng, 20, 12, 1500, 1.3)
    et[:, 14] = 0
    sc.set_towers(k, pack(et))
    sc.events.crcbad[k, 14] = True
    sc.note(k, "bad CRC on lane 14 whose data reads zero, jet at (20,12)")
    k += 1

    # Skew rises and drops on lanes 4 to 7
    for slot, values in ((k, (0, 6, 4, 6)), (k + 1, (6, 0, 3, 6)), (k + 2, (6, 0, 3, 6)), (k + 3, (2, 2, 2, 6))):
        sc.note(slot, "skews of lanes 4 to 7: " + " ".join(str(v) for v in values))
        for lane, value in zip((4, 5, 6, 7), values):
            sc.events.skew[slot, lane] = value
        et = pileup(rng, 0.5)
        compact_jet(et, 20, 6, 300, 90)
        sc.set_towers(slot, pack(et))
    sc.events.skew[k + 4 :, 4:8] = 0
    k += 5

    # Counters after the faults have settled
    clock = sc.clock(k + 6)
    for lane in range(LANES):
        clock = sc.reads(clock, (MISS_CNT(lane), MISM_CNT(lane), CRC_CNT(lane)))
    if sc.events.locate(clock)[0] >= sc.slots - 8:
        raise ValueError("lane_errors: counter reads do not fit")


def scenario_stuck_tower(sc, crossings):
    lock = 2
    count = 36
    sc.__init__(sc.name, SEEDS["stuck_tower"], lock + count + 4)
    rng = sc.rng
    sc.mark(lock)
    sc.number(lock)
    for k in range(lock, lock + count):
        et = pileup(rng, 0.3)
        compact_jet(et, 30, 12, 200, 60)
        sc.set_towers(k, pack(et))

    # Skews only rise, so that no crossing is lost to a skew drop
    episodes = [(lock + 5, 9, 3, 0), (lock + 13, 9, 11, 2), (lock + 21, 9, 3, 6), (lock + 29, 20, 23, 0)]
    for lost, lane, row, skew in episodes:
        for k in range(lost - 3, lost + 4):
            # Row 4(w-1)+3 of 0xA53 puts 8'hA5 in bits 47:40 of data word w; row 4(w-1) stays 0x0FF
            sc.events.towers[k, lane, row] = 0xA53
            sc.events.towers[k, lane, row - 3] = 0x0FF
            sc.events.whole[k, lane, [row, row - 3]] = True
        sc.events.skew[lost - 3 :, lane] = skew
        sc.events.hdrm[lost, lane] = 0x00
        phase = skew + row // 4 + 1
        sc.note(lost, f"lane {lane} loses its header, data word {row // 4 + 1} reads 8'hA5 in bits 47:40 in phase {phase}")
    sc.reads(sc.clock(lock + count - 1), (MISS_CNT(9), MISM_CNT(9), MISS_CNT(20), MISM_CNT(20)))


def scenario_swap_badcrc(sc, crossings):
    orbit = 16
    pre = 4
    episodes = 6
    sc.__init__(sc.name, SEEDS["swap_badcrc"], pre + orbit * (episodes + 2) + 4)
    rng = sc.rng
    sc.write(sc.clock(0, 0), ORBIT_LEN, orbit)
    lock = pre
    sc.mark(lock)
    sc.number(lock, orbit)
    for k in range(lock, sc.slots):
        et = pileup(rng, 1.0)
        compact_jet(et, int(rng.integers(3, 37)), 15, int(rng.integers(100, 600)), 60)
        gaussian_jet(et, rng, rng.uniform(3, 37), rng.uniform(6, 21), rng.uniform(100, 600), 1.0)
        sc.set_towers(k, pack(et))
        sc.events.crcbad[k, 15] = True
    sc.note(lock, "lane 15 sends bad CRCs throughout")
    sc.swen(0, 0)

    # Each episode: new configuration, SWAP_REQ, swap_enable high at the next marker
    probes = [
        ("write completing in M+2 joins the swap", 2, SEED_THR(0), 60),
        ("write completing in M+3 gets PSLVERR", 3, SEED_THR(1), 61),
        ("write completing in M+50 gets PSLVERR", 50, COEF(0, 5, 0), 0x7FF),
        ("write completing in M+51 reaches the shadow only", 51, SEED_THR(2), 62),
        ("STATUS at M+1 and M+5", None, None, None),
        ("STATUS at M+46 and M+50", None, None, None),
    ]
    for episode, (text, offset, addr, value) in enumerate(probes):
        marker_slot = lock + orbit * (episode + 1)
        marker = sc.clock(marker_slot)
        sc.mark(marker_slot)
        sc.note(marker_slot, f"swap marker: {text}")
        base = sc.clock(marker_slot - orbit + 6)
        pairs = [(PU_CAP, int(rng.integers(1, 20))), (COEF(0, 5, 0), int(rng.integers(0x300, 0x500))),
                 (COEF(1, 4, 0), int(rng.integers(0x300, 0x500))), (SEED_THR(0), int(rng.integers(5, 40)))]
        clock = sc.writes(base, pairs)
        sc.write(sc.free(clock), CTRL, SWAP_REQ)
        sc.swen(marker_slot - 2, 1)
        sc.swen(marker_slot + 2, 0)
        if offset is not None:
            sc.write(marker + offset - WRITE_DONE, addr, value)
            sc.read(marker + offset + 5, addr)
        elif episode == 4:
            sc.read(marker + 1, STATUS)
            sc.read(marker + 5, STATUS)
        else:
            sc.read(marker + 46, STATUS)
            sc.read(marker + 50, STATUS)


def scenario_swap_enable(sc, crossings):
    orbit = 12
    lock = 4
    sc.__init__(sc.name, SEEDS["swap_enable"], lock + orbit * 4 + 4)
    rng = sc.rng
    sc.write(sc.clock(0), ORBIT_LEN, orbit)
    sc.mark(lock)
    sc.number(lock, orbit)
    for k in range(lock, sc.slots):
        et = pileup(rng, 1.0)
        for _ in range(3):
            gaussian_jet(et, rng, rng.uniform(2, 38), rng.uniform(6, 21), rng.uniform(60, 700), 0.9)
        sc.set_towers(k, pack(et))
    first = lock + orbit
    second = lock + 2 * orbit
    for slot in (first, second, second + orbit):
        sc.mark(slot)
    clock = sc.writes(sc.clock(lock + 2), [(SEED_THR(0), 35), (SEED_THR(1), 45), (SEED_THR(2), 55),
                                            (COEF(0, 4, 0), 0x600), (COEF(1, 5, 0), 0x250), (PU_CAP, 8)])
    sc.write(sc.free(clock), CTRL, SWAP_REQ)
    sc.note(first, "marker with SWAP_REQ pending and swap_enable low: no swap")
    sc.note(second, "marker with swap_enable high: swap")
    sc.swen(first - 1, 0)
    sc.swen(second - 3, 1)
    sc.swen(second + 3, 0)
    sc.read(sc.clock(first, 5), STATUS)
    sc.read(sc.clock(second - 4, 0), STATUS)
    sc.read(sc.clock(second, 5), STATUS)
    sc.read(sc.clock(second + 5, 0), STATUS)
    sc.read(sc.clock(second + 6, 0), SEED_THR(0))


def scenario_marker_errors(sc, crossings):
    orbit = 1010
    lock = 2
    orbits = 4
    short = 8
    tail = 6 * short + 10
    sc.__init__(sc.name, SEEDS["marker_errors"], lock + orbit * orbits + tail)
    rng = sc.rng
    sc.write(sc.clock(0), ORBIT_LEN, orbit)
    sc.mark(lock)
    sc.number(lock, orbit, last_slot=lock + orbit * orbits)
    for k in range(lock, sc.slots, 37):
        et = empty()
        compact_jet(et, int(rng.integers(2, 38)), int(rng.integers(6, 22)), 300, 80)
        sc.set_towers(k, pack(et))

    def probe(slot, phase, text):
        sc.mark(slot, phase)
        sc.note(slot, text)
        clock = sc.free(sc.clock(slot, phase) + 6)
        clock = sc.read(clock, MARKER_ERRORS)
        sc.read(sc.free(clock), CROSSING)

    probe(lock + 500, 7, "stray marker in phase 7 of crossing 500")
    probe(lock + 1000, 0, "stray marker in phase 0 of crossing 1000")
    sc.mark(lock + orbit)
    sc.note(lock + orbit, "expected marker, orbit 1")
    probe(lock + 2 * orbit, 1, "marker one clock late, orbit 2, no marker in phase 0")
    sc.note(lock + 3 * orbit, "missing marker, orbit 3")
    sc.read(sc.clock(lock + 3 * orbit, 8), CROSSING)
    sc.read(sc.clock(lock + 3 * orbit + 1, 0), MARKER_ERRORS)
    probe(lock + 3 * orbit + 200, 11, "stray marker in phase 11")

    # Short orbits
    start = lock + orbit * orbits
    sc.write(sc.clock(start - 40), ORBIT_LEN, short)
    sc.mark(start)
    sc.note(start, f"expected marker; ORBIT_LEN {short} from this wrap")
    sc.number(start, short)
    for j in range(1, 6):
        sc.mark(start + j * short)
    probe(start + short + 5, 0, "stray marker in phase 0 of crossing 5 of a short orbit")
    probe(start + 3 * short - 1, 11, "marker one clock early in a short orbit")
    sc.read(sc.free(sc.clock(start + 5 * short + 2)), STATUS)


def scenario_marker_saturate(sc, crossings):
    lock = 2
    count = 5500
    sc.__init__(sc.name, SEEDS["marker_saturate"], lock + count + 4)
    sc.mark(lock)
    sc.number(lock)
    for k in range(lock + 1, lock + count):
        for phase in range(12):
            sc.mark(k, phase)
    sc.note(lock + 1, "marker high in every clock: 11 or 12 misplaced markers a crossing")
    for k in (lock + 2000, lock + 5460, lock + 5480, lock + count + 1):
        sc.read(sc.clock(k, 3), MARKER_ERRORS)
    sc.write(sc.clock(lock + 5490, 1), CTRL, CNT_CLEAR)
    sc.read(sc.clock(lock + 5492, 1), MARKER_ERRORS)


def scenario_orbit_wrap(sc, crossings):
    lock = 2
    sc.__init__(sc.name, SEEDS["orbit_wrap"], lock + 120)
    rng = sc.rng
    sc.write(sc.clock(0), ORBIT_LEN, 5)
    sc.mark(lock)
    for k in range(lock, sc.slots):
        et = pileup(rng, 0.5)
        compact_jet(et, int(rng.integers(0, 40)), int(rng.integers(6, 22)), 250, 70)
        sc.set_towers(k, pack(et))

    # Orbits of 5 with a marker at most wraps, then 7, then 1, then 4095
    numbers = []
    length = 5
    xnum = 0
    changes = {lock + 22: 7, lock + 47: 1, lock + 60: 4095}
    pending = None
    for k in range(lock, sc.slots):
        numbers.append(xnum)
        sc.events.slots[k].xnum = xnum
        if xnum == 0 and k > lock and k % 3 != 0:
            sc.mark(k)
        if k in changes:
            sc.write(sc.clock(k, 4), ORBIT_LEN, changes[k])
            pending = changes[k]
            sc.note(k, f"ORBIT_LEN {pending} from the next wrap")
        xnum += 1
        if xnum >= length:
            xnum = 0
            if pending is not None:
                length, pending = pending, None
    for k in range(lock + 3, sc.slots - 4, 4):
        sc.read(sc.free(sc.clock(k, 7)), ORBIT_COUNT)
        sc.read(sc.free(sc.clock(k + 1, 5)), CROSSING)
    sc.read(sc.free(sc.clock(sc.slots - 3)), MARKER_ERRORS)


def scenario_resync(sc, crossings):
    rng_seed = SEEDS["resync"]
    episode_slots = 24
    pre = 4
    episodes = 24
    sc.__init__(sc.name, rng_seed, pre + episode_slots * episodes + 8)
    rng = sc.rng
    for k in range(pre, sc.slots):
        et = pileup(rng, 1.0)
        gaussian_jet(et, rng, rng.uniform(0, 39), rng.uniform(6, 21), rng.uniform(60, 800), 1.0)
        sc.set_towers(k, pack(et))
        sc.events.skew[k] = np.arange(COLUMNS) % 3

    lock = pre
    sc.mark(lock)
    sc.note(lock, "first lock")
    relock = lock
    for episode in range(episodes):
        phase = episode % 12
        with_swap = episode >= 12
        base = lock + episode * episode_slots
        last_slot = base + 8
        act = sc.clock(last_slot, phase)
        sc.number(relock, last_slot=base + episode_slots)

        if with_swap:
            sc.write(sc.clock(base + 3, 2), SEED_THR(episode % 3), 10 + episode)
            sc.write(sc.clock(base + 4, 2), CTRL, SWAP_REQ)
        # RESYNC acts in the clock after its completion
        sc.write(act - 1 - WRITE_DONE, CTRL, RESYNC)
        sc.note(last_slot, f"RESYNC acts in phase {phase}{', swap pending' if with_swap else ''}")
        sc.read(act + 2, STATUS)
        sc.read(act + 6, CROSSING)
        drain_end = sc.clock(last_slot) + RESYNC_IGNORE
        if episode % 3 == 0:
            sc.mark(last_slot + 2, 0)
            sc.note(last_slot + 2, "marker inside the drain, ignored")
        if episode % 4 == 1:
            sc.write(sc.clock(last_slot + 2, 5), CTRL, RESYNC)
            sc.note(last_slot + 2, "RESYNC while resyncing, no effect")
        if episode % 2 == 0:
            slot, marker_phase = sc.events.locate(drain_end)
            sc.mark(slot, marker_phase)
            sc.note(slot, "marker in the last clock of the drain, ignored")
        if episode % 6 == 3:
            sc.write(sc.clock(last_slot, 0) + 62, CTRL, LAT_CLEAR)
            sc.read(sc.clock(last_slot, 0) + 70, LATENCY)
            sc.note(last_slot, "LAT_CLEAR while no frame leaves")
        # Relock in the first slot after the drain, or two slots later
        relock = (drain_end - sc.events.base) // 12 + 1 + (episode % 2) * 2
        if relock * 12 <= drain_end - sc.events.base:
            raise ValueError("resync: relock inside the drain")
        sc.mark(relock)
        sc.note(relock, "relocking marker")
        if with_swap:
            if episode == 13:
                sc.note(relock, "swap_enable low: the swap stays pending")
            else:
                sc.swen(relock - 1, 1)
                sc.swen(relock + 1, 0)
        sc.read(sc.clock(relock, 3), STATUS)
        sc.read(sc.clock(relock + 4, 3), STATUS)
        sc.read(sc.clock(relock + 6, 1), CROSSING)
        sc.read(sc.clock(relock + 7, 3), ORBIT_COUNT)
    sc.number(relock)


def scenario_reset_mid(sc, crossings):
    sc.__init__(sc.name, SEEDS["reset_mid"], 70, reset=3, idle=0)
    rng = sc.rng
    for k in range(sc.slots):
        et = pileup(rng, 0.8)
        gaussian_jet(et, rng, rng.uniform(0, 39), rng.uniform(6, 21), rng.uniform(60, 800), 1.0)
        sc.set_towers(k, pack(et))

    # Marker and APB read in the first clock after the initial reset
    sc.mark(0)
    sc.note(0, "marker and APB read in the first clock after reset")
    sc.read(sc.clock(0), 0x0000)
    sc.number(0)

    # Reset with crossings 0 to 3 in flight, before the first frame leaves
    sc.reset_at(3, 3, 5)
    sc.note(3, "reset in clocks 39 to 43 after the lock, crossings 0 to 3 in flight")
    restart = sc.clock(3, 8)
    sc.mark(3, 8)
    sc.note(3, "marker and APB read in the first clock after reset: the grid starts in phase 8")
    sc.read(restart, STATUS)
    sc.write(restart + 4, SEED_THR(0), 33)
    sc.read(restart + 8, SEED_THR(0))
    sc.read(restart + 40, STATUS)
    sc.follow(restart, 27)

    # Resync, then a reset after the drain while the lanes still run
    sc.write(sc.clock(20, 2), CTRL, RESYNC)
    sc.reset_at(27, 0, 2)
    sc.note(27, "reset while waiting for the relocking marker")
    relock = sc.clock(27, 2)
    sc.mark(27, 2)
    sc.write(relock, CTRL, SWAP_REQ)
    sc.swen(26, 1)
    sc.note(27, "relock, SWAP_REQ and swap_enable in the first clock after reset: no swap, the request stays pending")
    sc.read(sc.clock(27, 8), STATUS)
    sc.read(sc.clock(28, 6), STATUS)
    sc.follow(relock, 37)

    # Swap at a relock, then a reset inside the busy window
    sc.swen(27, 0)
    sc.write(sc.clock(30, 2), CTRL, RESYNC)
    sc.swen(36, 1)
    sc.mark(37)
    sc.note(37, "relock with SWAP_REQ pending and swap_enable high: swap")
    sc.follow(sc.clock(37), 42)
    sc.reset_at(39, 0, 3)
    sc.note(39, "reset inside the swap busy window")
    sc.swen(39, 0)
    sc.read(sc.clock(39, 3), STATUS)
    sc.write(sc.clock(39, 7), SEED_THR(1), 44)
    sc.read(sc.clock(39, 11), SEED_THR(1))
    sc.read(sc.clock(40, 3), SEED_THR(0))
    sc.mark(42)
    sc.follow(sc.clock(42), sc.slots)
    sc.read(sc.clock(60, 0), LATENCY)
    sc.read(sc.clock(61, 0), STATUS)


def scenario_registers(sc, crossings):
    from sfj_model import SHADOW

    addresses = [0x0000, 0x0004, 0x0008, 0x000C, 0x0010, 0x0014, 0x0018, 0x001C]
    addresses += sorted(set(SHADOW) | set(CLUSTER_REGISTERS))
    addresses += [MISS_CNT(i) for i in range(LANES)] + [MISM_CNT(i) for i in range(LANES)]
    addresses += [CRC_CNT(i) for i in range(LANES)]
    addresses += [SPY_CTRL, SPY_CMD, SPY_STATUS, SPY_PLAY] + [SPY_TAG(i) for i in range(8)]
    reset_slots = len(addresses) * APB_SPACING // 12 + 2
    cluster_slots = 2 * (8 * len(CLUSTER_REGISTERS) + 2 * len(CLUSTER_REGISTERS)) * APB_SPACING // 12 + 2
    sc.__init__(sc.name, SEEDS["registers"], reset_slots + cluster_slots + 800)
    rng = sc.rng
    # Draw the cluster register data from a generator of its own, so that the rest keeps its values
    cluster_rng = np.random.default_rng([SEEDS["registers"], 4])
    clock = sc.reads(sc.clock(0), addresses)
    sc.note(0, "reset value of every register")

    # Writes with strobes, read back
    samples = [NOISE_THR, PU_CAP, SEED_THR(2), SUM_THR(1), CNT_THR(2, 3), ET_EDGE(0, 0), ET_EDGE(2, 6),
               MASK(0), MASK(17), MASK(34), COEF(0, 0, 0), COEF(2, 9, 7), SPY_CTRL, SPY_PLAY, ORBIT_LEN]
    for addr in samples:
        for strb in (0x1, 0x2, 0x4, 0x8, 0x5, 0xA, 0xF, 0x0):
            data = int(rng.integers(0, 1 << 32))
            if addr == ORBIT_LEN:
                data |= 0x101
            clock = sc.write(sc.free(clock), addr, data, strb)
            clock = sc.read(sc.free(clock), addr)
    clock = sc.write(sc.free(clock), ORBIT_LEN, 3564)

    # Cluster thresholds: strobes, then every bit set and every bit clear
    for addr in sorted(CLUSTER_REGISTERS):
        for strb in (0x1, 0x2, 0x4, 0x8, 0x5, 0xA, 0xF, 0x0):
            clock = sc.write(sc.free(clock), addr, int(cluster_rng.integers(0, 1 << 32)), strb)
            clock = sc.read(sc.free(clock), addr)
        for data in (0xFFFFFFFF, 0x00000000):
            clock = sc.write(sc.free(clock), addr, data)
            clock = sc.read(sc.free(clock), addr)
    sc.note(0, "cluster thresholds written with strobes, all ones and all zeros, each read back")

    # Read-only registers, unmapped addresses, ORBIT_LEN 0, address bits 1:0
    for addr in (0x0000, 0x0008, 0x0010, 0x0014, 0x0018, 0x001C, MISS_CNT(0), MISM_CNT(27), CRC_CNT(13),
                 MISS_CNT(28), MISM_CNT(55), CRC_CNT(41), SPY_STATUS, SPY_TAG(7)):
        clock = sc.write(sc.free(clock), addr, 0xFFFFFFFF)
        clock = sc.read(sc.free(clock), addr)
    unmapped = [0x0020, 0x003C, 0x0054, 0x0068, 0x009C, 0x00C4, 0x00FC, 0x011C, 0x013C, 0x015C, 0x0160,
                0x028C, 0x03FC, 0x07C0, 0x07FC, MISS_CNT(LANES), 0x08FC, MISM_CNT(LANES), 0x09FC,
                CRC_CNT(LANES), 0x0AFC, 0x0B00, 0x0BFC, SPY_TAG(8), 0x0C40, 0x0FFC, 0x1000, 0x1FFC,
                SPY_IN(0, SPY_IN_WORDS), SPY_IN(0, 127), SPY_IN(SPY_ROWS - 1, SPY_IN_WORDS), SPY_OUT(SPY_ROWS, 0),
                0xFFFC]
    for addr in unmapped:
        clock = sc.write(sc.free(clock), addr, 0x12345678)
        clock = sc.read(sc.free(clock), addr)
    clock = sc.write(sc.free(clock), ORBIT_LEN, 0)
    clock = sc.read(sc.free(clock), ORBIT_LEN)
    clock = sc.read(sc.free(clock), 0x0003)
    clock = sc.write(sc.free(clock), PU_CAP | 2, 0x2A)
    clock = sc.read(sc.free(clock), PU_CAP | 1)
    clock = sc.write(sc.free(clock), PU_CAP, 0)

    # Lock, then lane 3 off, lane 5 bad CRC and misplaced markers in every crossing for a while
    lock = sc.events.locate(clock)[0] + 2
    sc.mark(lock)
    sc.number(lock)
    sc.note(lock, "lock; lanes 3 and 5 fail in both layers and phase 5 carries a marker from here")
    for k in range(lock, sc.slots):
        et = pileup(rng, 0.5)
        compact_jet(et, int(rng.integers(0, 40)), int(rng.integers(6, 22)), 200, 50)
        sc.set_towers(k, pack(et))
    fault_end = lock + 170
    sc.events.off[lock:fault_end, 3] = True
    sc.events.crcbad[lock:fault_end, 5] = True
    for k in range(lock + 1, fault_end):
        sc.mark(k, 5)

    # CNT_CLEAR and LAT_CLEAR completing in each phase, read 13 clocks later: the count is always 1
    start = lock + 12
    trials = [(CNT_CLEAR, MISS_CNT(3)), (CNT_CLEAR, CRC_CNT(5)), (CNT_CLEAR, MARKER_ERRORS), (LAT_CLEAR, LATENCY)]
    slot = start
    for bit, target in trials:
        for phase in range(12):
            done = sc.clock(slot, phase)
            sc.write(done - WRITE_DONE, CTRL, bit)
            sc.read(done + 13, target)
            slot += 3
    sc.note(start, "clears meeting events: CTRL completes in phases 0 to 11")

    # Counters exact after a clear in a quiet stretch and a short burst of faults
    quiet = fault_end + 8
    clock = sc.write(sc.clock(quiet), CTRL, CNT_CLEAR)
    burst = quiet + 2
    sc.events.off[burst : burst + 7, 3] = True
    sc.events.crcbad[burst : burst + 5, 5] = True
    for k in range(burst, burst + 9):
        sc.mark(k, 5)
    sc.note(burst, "burst: lane 3 off 7 times, lane 5 bad CRC 5 times in both layers, 9 misplaced markers")
    clock = sc.clock(burst + 16)
    clock = sc.reads(clock, (MISS_CNT(3), CRC_CNT(5), MARKER_ERRORS, MISS_CNT(4), LATENCY, STATUS,
                             MISS_CNT(HAD_LANE0 + 3), CRC_CNT(HAD_LANE0 + 5), MISS_CNT(HAD_LANE0 + 4),
                             MISM_CNT(HAD_LANE0 + 3), CRC_CNT(LANES - 1)))
    clock = sc.write(sc.free(clock), CTRL, CNT_CLEAR | LAT_CLEAR)
    clock = sc.reads(sc.free(clock), (MISS_CNT(3), CRC_CNT(5), MARKER_ERRORS, LATENCY, CTRL,
                                      MISS_CNT(HAD_LANE0 + 3), CRC_CNT(HAD_LANE0 + 5)))
    clock = sc.write(sc.free(clock), CTRL, 0xFFFFFFF0)
    clock = sc.reads(sc.free(clock), (STATUS,))
    clock = sc.reads(sc.free(clock + 100), (LATENCY, MISS_CNT(3)))

    # New cluster thresholds swapped in at a relock, then writes refused in the busy window
    values = {addr: int(cluster_rng.integers(0, 1 << width)) for addr, (width, _) in CLUSTER_REGISTERS.items()}
    clock = sc.writes(sc.free(clock), sorted(values.items()))
    clock = sc.write(sc.free(clock), CTRL, SWAP_REQ)
    clock = sc.write(sc.free(clock), CTRL, RESYNC)
    relock = sc.events.locate(sc.clock(sc.events.locate(clock)[0]) + RESYNC_IGNORE)[0] + 2
    sc.swen(relock - 1, 1)
    sc.swen(relock + 1, 0)
    sc.mark(relock)
    sc.number(relock)
    sc.note(relock, "relock with the cluster thresholds swapped in; their writes in the busy window are refused")
    marker = sc.clock(relock)
    for n, addr in enumerate(sorted(CLUSTER_REGISTERS)):
        sc.write(marker + 1 + 4 * n, addr, 0xFFFFFFFF ^ values[addr])
    sc.write(marker + 50 - WRITE_DONE, NOISE_HAD, 0x155)
    clock = sc.reads(marker + 52, [STATUS] + sorted(CLUSTER_REGISTERS))
    clock = sc.write(sc.free(clock), ROI_THR, 0x0ABC)
    clock = sc.reads(sc.free(clock), [ROI_THR, STATUS])
    if sc.events.locate(clock)[0] >= sc.slots - 2:
        raise ValueError("registers: reads do not fit")


def accuracy_config(rng):
    pairs = [(NOISE_THR, 1), (PU_CAP, 12)]
    for s in range(3):
        pairs.append((SEED_THR(s), 8 + 2 * s))
        pairs.append((SUM_THR(s), 100))
        pairs += [(CNT_THR(s, k), [20, 200, 2000, 16383][k]) for k in range(4)]
        # Edges on integer window sums where ET_sub often straddles an integer
        edges = [40, 85, 120, 200, 400, 900, 2500]
        pairs += [(ET_EDGE(s, e), edges[e]) for e in range(7)]
    for s in range(3):
        for eta in range(10):
            for b in range(8):
                value = int(rng.integers(0x280, 0x800))
                if b == 7 or (eta == 4 and b == 6):
                    value = 0xFFF
                pairs.append((COEF(s, eta, b), value))
    return pairs


def scenario_accuracy(sc, crossings):
    count = crossings or 10000
    probe = np.random.default_rng(0)
    lock = slots_for(accuracy_config(probe))
    sc.__init__(sc.name, SEEDS["accuracy"], lock + count + 2)
    rng = sc.rng
    configure_at_lock(sc, accuracy_config(rng), lock)
    sc.mark(lock)
    sc.number(lock)
    for k in range(lock, lock + count):
        if (k - lock) % 2000 == 0:
            print(f"gen_scenario: crossing {k - lock}", flush=True)
        et = pileup(rng, rng.uniform(0.5, 8.0))
        for _ in range(rng.integers(1, 10)):
            gaussian_jet(et, rng, rng.uniform(0, 39), rng.uniform(4, 23), rng.uniform(20, 900), rng.uniform(0.5, 1.6))
        kind = rng.random()
        if kind < 0.1:
            # A row whose towers are all at or above the cap
            et[rng.integers(0, ROWS)] = np.maximum(et[rng.integers(0, ROWS)], 12) + rng.integers(0, 30, COLUMNS)
        elif kind < 0.15:
            # A large deposit for calibration overflow
            block(et, int(rng.integers(0, 37)), int(rng.integers(6, 19)), 3, 3, int(rng.integers(600, 1024)))
        sc.set_towers(k, pack(et, rng, bad_rate=0.001))


def scenario_review_lone_tower(sc, crossings):
    et = empty()
    et[20, 12] = 1023
    _directed(sc, SEEDS["review_lone_tower"], [(pack(et), "lone tower of 1023 at (20,12)")])


def scenario_review_eta_edge(sc, crossings):
    pairs = [(PU_CAP, 5), (SEED_THR(2), 20), (SEED_THR(0), 20), (SEED_THR(1), 20)]
    et = np.ones((ROWS, COLUMNS), np.int64)
    et[0, 12] = 200
    _directed(sc, SEEDS["review_eta_edge"], [(pack(et), "tower of 200 at (0,12), 1 count of pileup everywhere")], pairs)


def scenario_review_badcrc_reach(sc, crossings):
    et = empty()
    gaussian_jet(et, sc.rng, 20, 12, 1500, 1.3)
    et[:, 14] = 0
    lock = _directed(sc, SEEDS["review_badcrc_reach"],
                     [(pack(et), "deposit centred on (20,12), lane 14 reads zero and fails CRC")])
    sc.events.crcbad[lock, 14] = True


def scenario_review_resync(sc, crossings):
    lock = 2
    sc.__init__(sc.name, SEEDS["review_resync"], lock + 120)
    rng = sc.rng
    sc.mark(lock)
    sc.number(lock, last_slot=lock + 101)
    for k in range(lock, sc.slots, 5):
        et = empty()
        compact_jet(et, int(rng.integers(0, 40)), int(rng.integers(6, 22)), 300, 80)
        sc.set_towers(k, pack(et))
    sc.write(sc.clock(lock + 90), SEED_THR(0), 25)
    sc.write(sc.clock(lock + 91), CTRL, SWAP_REQ)
    act = sc.clock(lock + 100, 4)
    sc.write(act - 1 - WRITE_DONE, CTRL, RESYNC)
    sc.note(lock + 100, "RESYNC acts in phase 4 of crossing 100, a swap pending")
    slot, phase = sc.events.locate(act + 8)
    sc.mark(slot, phase)
    sc.note(slot, "marker 8 clocks later, ignored")
    sc.read(act + 4, STATUS)
    relock = lock + 106
    sc.swen(relock - 1, 1)
    sc.mark(relock)
    sc.note(relock, "relocking marker, the pending swap happens here")
    sc.number(relock)
    sc.read(sc.clock(relock, 4), STATUS)
    sc.read(sc.clock(relock + 4, 2), STATUS)
    sc.read(sc.clock(relock + 6, 2), SEED_THR(0))


def place_grid(sc, origin, skews, first, last, orbit_len):
    """Frames of crossings first to last-1 on a grid whose crossing 0 starts in clock origin.

    skews holds one skew a column. Every header must land in phases 0 to 6
    of one event slot, because a lane frame starts in its slot.
    """
    for n in range(first, last):
        slot, phase = divmod(origin + 12 * n + np.asarray(skews) - sc.events.base, 12)
        if (slot != slot[0]).any() or phase.max() > 6:
            raise ValueError(f"{sc.name}: crossing {n} of the grid at clock {origin} "
                             "has a header outside phases 0 to 6")
        sc.events.slots[slot[0]].xnum = n % orbit_len
        sc.events.skew[slot[0]] = phase
        sc.events.off[slot[0]] = False


def scenario_resync_relock_62(sc, crossings):
    orbit_len = 6
    lock = 2
    before = 8
    after = 12
    # Action phase, relock clock after P and skews on the new grid
    # The relock in P+66 moves the grid to phase 10 of the event slots, so
    # that the last relock in P+62 falls in phase 0 and every skew fits a slot.
    episodes = [(5, 62, "zero"), (0, 62, "zero"), (11, 66, "two"), (9, 62, "mixed")]

    # Size the file from the relock clocks
    origin = 12 * lock
    for _, relock, _ in episodes:
        origin += 12 * before + relock
    sc.__init__(sc.name, SEEDS["resync_relock_62"], (origin + 12 * after) // 12 + 1)
    rng = sc.rng
    top = sc.clock(sc.slots - 1, 11) + 1

    # Jets in every slot, lanes idle until placed on a grid
    sc.events.off[:] = True
    for k in range(lock, sc.slots):
        et = pileup(rng, 0.4)
        for _ in range(rng.integers(2, 5)):
            gaussian_jet(et, rng, rng.uniform(1, 38), rng.uniform(6, 21), rng.uniform(80, 900), rng.uniform(0.6, 1.3))
        sc.set_towers(k, pack(et))

    # Lock on a 6-crossing orbit
    sc.write(sc.clock(0, 1), ORBIT_LEN, orbit_len)
    sc.mark(lock)
    sc.note(lock, "lock, ORBIT_LEN 6, every lane at skew 0")
    origin = sc.clock(lock)
    skews = np.zeros(COLUMNS, np.int64)

    for number, (phase, relock, kind) in enumerate(episodes, 1):
        # Old grid up to the frame that ends before P+60
        start = origin + 12 * before
        place_grid(sc, origin, skews, 0, before + 5, orbit_len)
        for n in range(orbit_len, before + 1, orbit_len):
            sc.mark(*sc.events.locate(origin + 12 * n))

        # RESYNC acting in the given phase of the slot that starts in P
        act = start + phase
        sc.write(act - 1 - WRITE_DONE, CTRL, RESYNC)
        sc.note(sc.events.locate(start)[0], f"RESYNC {number} acts in phase {phase}, P is clock {start}")
        sc.read(sc.free(act + 4), STATUS)

        # Relocking marker, crossing 0 on the new grid in the same clock
        origin = start + relock
        if kind == "zero":
            skews = np.zeros(COLUMNS, np.int64)
        elif kind == "two":
            skews = np.full(COLUMNS, 2, np.int64)
        else:
            skews = rng.permutation(np.arange(COLUMNS) % 7)
        slot, marker_phase = sc.events.locate(origin)
        sc.mark(slot, marker_phase)
        sc.note(slot, f"relocking marker in P+{relock}, skews {', '.join(map(str, sorted(set(skews.tolist()))))}")
        sc.read(sc.free(origin + 10), STATUS)

        # Counters and latency after crossing 0 has left
        sc.reads(sc.free(origin + 12 * 5 + 2), (CRC_CNT(3), CRC_CNT(HAD_LANE0 + 17), LATENCY))

    # Last grid to the end of the slots
    last = (top - 1 - int(skews.max()) - origin) // 12 + 1
    place_grid(sc, origin, skews, 0, last, orbit_len)
    for n in range(orbit_len, last, orbit_len):
        sc.mark(*sc.events.locate(origin + 12 * n))

    # Counters at the end
    lanes = (0, 3, 13, 21, 27, HAD_LANE0, HAD_LANE0 + 9, HAD_LANE0 + 17, LANES - 1)
    sc.reads(sc.free(origin + 12 * (after - 4)), [CRC_CNT(i) for i in lanes] + [MARKER_ERRORS, LATENCY, STATUS])

# Spy scenarios

def spy_lanes_idle(sc, first_slot, last_slot):
    """Live lanes send nothing in slots first_slot to last_slot."""
    sc.events.off[first_slot : last_slot + 1, :] = True


def spy_readback(sc, clock, slot, data_row):
    """Tag, header, trailer and one data row of the input, and four output rows of a slot."""
    addrs = [SPY_TAG(slot)]
    for k in (0, data_row, 11):
        addrs += [SPY_IN(12 * slot + k, word) for word in range(SPY_IN_WORDS)]
    for k in (0, 1, 2 + slot % 6, 11):
        addrs += [SPY_OUT(12 * slot + k, word) for word in range(SPY_OUT_WORDS)]
    return sc.reads(clock, addrs)


# Transfers of one spy_readback
READBACK = 1 + 3 * SPY_IN_WORDS + 4 * SPY_OUT_WORDS


def scenario_spy_roundtrip(sc, crossings):
    orbit = 48
    lock = 2
    sc.__init__(sc.name, SEEDS["spy_roundtrip"], lock + 5 * orbit + 12)
    rng = sc.rng
    sc.write(sc.clock(0), ORBIT_LEN, orbit)
    sc.number(lock, orbit)
    for k in range(lock, sc.slots, orbit):
        sc.mark(k)
    skews = rng.integers(0, 7, COLUMNS)
    for k in range(lock, sc.slots):
        sc.set_towers(k, random_physics(rng))
        sc.events.skew[k] = skews

    def orbit_slot(number, xnum):
        return lock + number * orbit + xnum

    # Trigger on crossing 20 with count 5, ARM in crossing 10
    sc.write(sc.clock(lock + 2), SPY_CTRL, spy_ctrl(5, xnum=20))
    sc.arm(orbit_slot(0, 10))
    sc.note(orbit_slot(0, 10), "ARM: crossings 11 to 18 fill slots 0 to 7, 19 slot 0, trigger on 20 in slot 1")
    sc.read(sc.clock(orbit_slot(0, 15), 2), SPY_STATUS)
    clock = sc.reads(sc.clock(orbit_slot(0, 32)), [SPY_STATUS] + [SPY_TAG(i) for i in range(8)])

    # Play slots 1 to 5 at crossings 20 to 24 of orbit 1, the lanes idle
    clock = sc.write(sc.free(clock), SPY_PLAY, spy_play(1, 5, 20))
    clock = sc.reads(sc.free(clock), [SPY_PLAY, SPY_CTRL])
    sc.write(sc.clock(orbit_slot(0, 36), 4), SPY_CMD, PLAY)
    sc.read(sc.clock(orbit_slot(0, 40), 2), SPY_STATUS)
    spy_lanes_idle(sc, orbit_slot(1, 18), orbit_slot(1, 27))
    sc.note(orbit_slot(1, 20), "playback of crossings 20 to 24 from slots 1 to 5")
    sc.read(sc.clock(orbit_slot(1, 22), 2), SPY_STATUS)
    sc.read(sc.clock(orbit_slot(1, 28), 2), SPY_STATUS)

    # Triggers off: record from crossing 34 of orbit 1, STOP in crossing 6 of orbit 2
    sc.write(sc.clock(orbit_slot(1, 30)), SPY_CTRL, spy_ctrl(1))
    sc.arm(orbit_slot(1, 33))
    sc.stop(orbit_slot(2, 6))
    sc.note(orbit_slot(2, 6), "STOP: slots 5, 6 and 7 hold crossings 47, 0 and 1 in full")
    clock = sc.reads(sc.clock(orbit_slot(2, 10)), [SPY_STATUS] + [SPY_TAG(i) for i in range(8)])
    clock = sc.write(sc.free(clock), SPY_PLAY, spy_play(5, 3, 47))
    sc.write(sc.clock(orbit_slot(2, 30), 4), SPY_CMD, PLAY)
    spy_lanes_idle(sc, orbit_slot(2, 45), orbit_slot(3, 5))
    sc.note(orbit_slot(2, 47), "playback of crossings 47, 0 and 1 across the wrap from slots 5 to 7")

    # Slot 1 holds crossing 20; played at crossing 30 every header is a crossing mismatch
    sc.write(sc.clock(orbit_slot(3, 10)), SPY_PLAY, spy_play(1, 1, 30))
    sc.write(sc.clock(orbit_slot(3, 12), 4), SPY_CMD, PLAY)
    spy_lanes_idle(sc, orbit_slot(3, 28), orbit_slot(3, 33))
    sc.note(orbit_slot(3, 30), "slot 1 (crossing 20) played at crossing 30: every lane a crossing mismatch")
    clock = sc.reads(sc.clock(orbit_slot(3, 40)), [SPY_STATUS, MISM_CNT(0), MISM_CNT(27), MISS_CNT(0)])
    if sc.events.locate(clock)[0] >= sc.slots - 8:
        raise ValueError("spy_roundtrip: reads do not fit")


def _lane_faults(sc, rng, slots):
    """One lane fault in some of the slots: bad CRC, lane off, slip or trailer marker."""
    for k in slots:
        kind = rng.integers(0, 5)
        lane = int(rng.integers(0, COLUMNS))
        if kind == 0:
            sc.events.crcbad[k, lane] = True
        elif kind == 1:
            sc.events.off[k, lane] = True
        elif kind == 2:
            sc.events.hdrx[k, lane] = (sc.events.slots[k].xnum + 1) & 0xFFF
        elif kind == 3:
            sc.events.trlm[k, lane] = 0x55


def scenario_spy_trigger_xnum(sc, crossings):
    lock = 2
    sc.__init__(sc.name, SEEDS["spy_trigger_xnum"], lock + 40 + 8 * READBACK * SPY_SPACING // 12 + 8)
    rng = sc.rng
    sc.mark(lock)
    sc.number(lock)
    skews = rng.integers(0, 7, COLUMNS)
    for k in range(lock, lock + 40):
        sc.set_towers(k, random_physics(rng))
        # Skews only rise, except one drop in a recorded crossing
        skews = np.maximum(skews, np.where(rng.random(COLUMNS) < 0.05, rng.integers(0, 7, COLUMNS), 0))
        sc.events.skew[k] = skews
    sc.events.skew[lock + 40 :] = skews
    sc.events.skew[lock + 14 :, 8] = 0
    sc.note(lock + 14, "skew of lane 8 drops to 0: the header falls inside the old frame")
    _lane_faults(sc, rng, range(lock + 7, lock + 20, 2))

    sc.write(sc.clock(lock + 1), SPY_CTRL, spy_ctrl(8, xnum=11))
    sc.arm(lock + 5)
    sc.note(lock + 6, "recording from crossing 6; trigger on 11 in slot 5, crossings 11 to 18 fill every slot")
    sc.read(sc.clock(lock + 8, 2), SPY_STATUS)
    clock = sc.reads(sc.clock(lock + 32), [SPY_STATUS, SPY_CTRL])
    for slot in range(8):
        clock = spy_readback(sc, clock, slot, 1 + (slot * 3) % 10)
    if sc.events.locate(clock)[0] >= sc.slots - 4:
        raise ValueError("spy_trigger_xnum: reads do not fit")


def scenario_spy_trigger_err(sc, crossings):
    lock = 2
    sc.__init__(sc.name, SEEDS["spy_trigger_err"], lock + 100 + 9 * READBACK * SPY_SPACING // 12)
    rng = sc.rng
    sc.mark(lock)
    sc.number(lock)
    sc.events.skew[lock:] = rng.integers(0, 7, COLUMNS)
    for k in list(range(lock, lock + 40)) + list(range(sc.slots - 60, sc.slots)):
        et = pileup(rng, 0.5)
        gaussian_jet(et, rng, rng.uniform(2, 37), rng.uniform(6, 21), rng.uniform(60, 800), 1.0)
        sc.set_towers(k, pack(et))

    # First episode: bad CRC on lane 9 in crossing 13 triggers, later errors are recorded
    sc.write(sc.clock(lock + 1), SPY_CTRL, spy_ctrl(8, errors=True))
    sc.arm(lock + 3)
    sc.events.crcbad[lock + 13, 9] = True
    sc.events.off[lock + 15, 0] = True
    sc.events.hdrx[lock + 17, 27] = 5
    sc.events.trlm[lock + 19, 14] = 0x00
    sc.events.crcbad[lock + 22, 3] = True
    sc.note(lock + 13, "first lane flag since ARM: bad CRC on lane 9, slot 1")
    clock = sc.reads(sc.clock(lock + 36), [SPY_STATUS, SPY_CTRL])
    for slot in range(8):
        clock = spy_readback(sc, clock, slot, 1 + (slot * 7) % 10)

    # Second episode: both triggers on, the missing header in crossing 1xx comes first
    start = sc.events.locate(clock)[0] + 2
    clock = sc.write(sc.free(sc.clock(start)), SPY_CTRL, spy_ctrl(8, xnum=start + 9 - lock, errors=True))
    sc.arm(start + 1)
    sc.events.off[start + 6, 5] = True
    sc.events.hdrm[start + 8, 20] = 0x00
    sc.note(start + 6, "lane 5 off: missing header triggers before the trigger crossing number")
    clock = sc.reads(sc.clock(start + 20), [SPY_STATUS] + [SPY_TAG(i) for i in range(8)])
    addrs = []
    for slot in range(8):
        addrs += [SPY_IN(12 * slot, 2 * 5), SPY_IN(12 * slot, 2 * 5 + 1), SPY_IN(12 * slot + 11, 2 * 5)]
        addrs += [SPY_IN(12 * slot, 2 * (HAD_LANE0 + 5)), SPY_IN(12 * slot + 11, 2 * (HAD_LANE0 + 5))]
        addrs += [SPY_OUT(12 * slot, word) for word in range(SPY_OUT_WORDS)]
    clock = sc.reads(clock, addrs)
    if sc.events.locate(clock)[0] >= sc.slots - 4:
        raise ValueError("spy_trigger_err: reads do not fit")


def scenario_spy_orbit_wrap(sc, crossings):
    orbit = 6
    lock = 2
    sc.__init__(sc.name, SEEDS["spy_orbit_wrap"], lock + 80)
    rng = sc.rng
    sc.write(sc.clock(0), ORBIT_LEN, orbit)
    sc.number(lock, orbit)
    for k in range(lock, sc.slots, orbit):
        sc.mark(k)
    sc.events.skew[lock:] = rng.integers(0, 7, COLUMNS)
    for k in range(lock, sc.slots):
        sc.set_towers(k, random_physics(rng))

    # Recording from crossing 3 of orbit 1; trigger on crossing 4 counts 4, 5, 0, 1, 2, 3, 4, 5
    sc.write(sc.clock(lock + 1), SPY_CTRL, spy_ctrl(8, xnum=4))
    sc.arm(lock + 8)
    sc.note(lock + 9, "recording from crossing 3; trigger on 4 in slot 1, eight crossings across two wraps")
    clock = sc.reads(sc.clock(lock + 30), [SPY_STATUS] + [SPY_TAG(i) for i in range(8)])
    clock = sc.reads(clock, [SPY_IN(12 * 3, 0), SPY_IN(12 * 3, 1), SPY_OUT(12 * 3, 0), SPY_OUT(12 * 3 + 11, 0)])

    # Play them back from slot 1 at the next crossing 4, the lanes idle
    clock = sc.write(sc.free(clock), SPY_PLAY, spy_play(1, 8, 4))
    slot = sc.events.locate(clock)[0] + 1
    while (slot - lock) % orbit != 1:
        slot += 1
    sc.write(sc.clock(slot, 4), SPY_CMD, PLAY)
    first = slot + 3
    spy_lanes_idle(sc, first - 2, first + 9)
    sc.note(first, "playback of crossings 4, 5, 0, 1, 2, 3, 4, 5 from slots 1 to 0")
    sc.read(sc.clock(first + 4, 2), SPY_STATUS)
    sc.read(sc.clock(first + 12, 2), SPY_STATUS)


def scenario_spy_apb(sc, crossings):
    lock = 112
    sc.__init__(sc.name, SEEDS["spy_apb"], lock + 130)
    rng = sc.rng

    # Idle and unlocked: memories, strobes and commands; the hadronic words draw from a generator of their own
    clock = sc.clock(0)
    layer_rng = np.random.default_rng([SEEDS["spy_apb"], 5])
    for addr, source in ((SPY_IN(0, 0), rng), (SPY_IN(95, 41), rng), (SPY_OUT(0, 0), rng), (SPY_OUT(95, 7), rng),
                         (SPY_IN(40, 17), rng), (SPY_OUT(50, 3), rng), (SPY_IN(95, 83), layer_rng),
                         (SPY_OUT(95, 15), layer_rng)):
        clock = sc.write(sc.free(clock, addr), addr, int(source.integers(0, 1 << 32)))
        clock = sc.read(sc.free(clock, addr), addr)
        for strb in (0x5, 0xA, 0x1, 0x0, 0x8):
            clock = sc.write(sc.free(clock, addr), addr, int(source.integers(0, 1 << 32)), strb)
            clock = sc.read(sc.free(clock, addr), addr)
    clock = sc.reads(sc.free(clock), [SPY_IN(12, SPY_IN_WORDS), SPY_IN(12, 127)])
    for bits in (STOP, PLAY | ARM, ARM | STOP, 0):
        clock = sc.write(sc.free(clock), SPY_CMD, bits)
    clock = sc.write(sc.free(clock), SPY_CMD, STOP, 0x0)
    clock = sc.reads(sc.free(clock), [SPY_STATUS, SPY_CMD])
    if sc.events.locate(clock)[0] >= lock - 2:
        raise ValueError("spy_apb: idle accesses do not fit before the lock")

    sc.mark(lock)
    sc.number(lock)
    sc.events.skew[lock:] = rng.integers(0, 7, COLUMNS)
    for k in range(lock, sc.slots):
        sc.set_towers(k, random_physics(rng))

    # Armed: trigger on crossing 30 with count 8
    sc.write(sc.clock(lock + 2), SPY_CTRL, spy_ctrl(8, xnum=30))
    sc.write(sc.clock(lock + 3), SPY_PLAY, spy_play(0, 1, 0))
    sc.arm(lock + 5)
    clock = sc.clock(lock + 7)
    armed = [("R", SPY_IN(0, 0)), ("W", SPY_IN(0, 0)), ("R", SPY_OUT(95, 7)), ("W", SPY_OUT(95, 7)),
             ("W", SPY_CTRL), ("W", SPY_PLAY), ("C", ARM), ("C", PLAY), ("R", SPY_STATUS), ("R", SPY_CTRL),
             ("R", SPY_PLAY), ("C", ARM | PLAY), ("C", 0)]

    def probe(clock, accesses):
        for kind, what in accesses:
            if kind == "R":
                clock = sc.read(sc.free(clock, what), what)
            elif kind == "W":
                clock = sc.write(sc.free(clock, what), what, 0x0F0F0F0F)
            else:
                clock = sc.write(sc.free(clock), SPY_CMD, what)
        return clock

    clock = probe(clock, armed)
    if sc.events.locate(clock)[0] >= lock + 29:
        raise ValueError("spy_apb: armed accesses do not fit")
    sc.note(lock + 7, "armed: memory, SPY_CTRL, SPY_PLAY, ARM and PLAY refused")

    # Triggered: crossing 30 in slot 0 (recording from crossing 6), frozen after crossing 37
    probe(sc.clock(lock + 34), [("R", SPY_STATUS), ("R", SPY_IN(1, 1)), ("W", SPY_OUT(1, 1)), ("W", SPY_CTRL),
                                ("C", ARM)])
    sc.note(lock + 34, "triggered: memory, SPY_CTRL and ARM refused")

    # Frozen: STOP refused, memory read back, a tower edited in slot 2 (crossing 32)
    clock = probe(sc.clock(lock + 46), [("C", STOP), ("R", SPY_STATUS), ("R", SPY_IN(0, 0)), ("R", SPY_OUT(95, 7))])
    edit = SPY_IN(12 * 2 + 3, 15)
    clock = sc.read(sc.free(clock, edit), edit)
    clock = sc.write(sc.free(clock, edit), edit, 0x0000007F, 0x1)
    clock = sc.read(sc.free(clock, edit), edit)
    sc.note(lock + 46, "slot 2 lane 10 row 8 edited: the replay fails that lane's CRC and uses the tower")

    # Play slot 2 at crossing 100, cancel while waiting, then play slots 2 to 4
    clock = sc.write(sc.free(clock), SPY_PLAY, spy_play(2, 1, 100))
    sc.write(sc.clock(lock + 56, 4), SPY_CMD, PLAY)
    probe(sc.clock(lock + 58), [("R", SPY_STATUS), ("R", SPY_IN(2, 2)), ("W", SPY_PLAY), ("W", SPY_CTRL),
                                ("C", ARM), ("C", PLAY)])
    sc.write(sc.clock(lock + 62, 4), SPY_CMD, STOP)
    sc.note(lock + 62, "STOP while playback waits: cancelled")
    clock = probe(sc.clock(lock + 64), [("R", SPY_STATUS), ("R", SPY_IN(2, 2))])
    clock = sc.write(sc.free(clock), SPY_PLAY, spy_play(2, 3, 100))
    sc.write(sc.clock(lock + 70, 4), SPY_CMD, PLAY)
    spy_lanes_idle(sc, lock + 98, lock + 104)
    sc.note(lock + 100, "playback of slots 2, 3 and 4 at crossings 100 to 102")
    probe(sc.clock(lock + 101), [("R", SPY_STATUS), ("R", SPY_OUT(0, 0)), ("W", SPY_IN(0, 0))])
    clock = probe(sc.clock(lock + 106), [("R", SPY_STATUS), ("R", SPY_OUT(0, 0)), ("R", SPY_IN(0, 0)), ("C", STOP)])
    clock = sc.reads(sc.free(clock), [MISS_CNT(0), MISM_CNT(0), CRC_CNT(10)] + [SPY_TAG(i) for i in range(8)])
    if sc.events.locate(clock)[0] >= sc.slots - 4:
        raise ValueError("spy_apb: reads do not fit")


def scenario_spy_play_stop(sc, crossings):
    orbit = 40
    lock = 2
    sc.__init__(sc.name, SEEDS["spy_play_stop"], lock + 2 * orbit + 40)
    rng = sc.rng
    sc.write(sc.clock(0), ORBIT_LEN, orbit)
    sc.number(lock, orbit)
    sc.mark(lock)
    sc.events.skew[lock:] = rng.integers(0, 7, COLUMNS)
    for k in range(lock, sc.slots):
        sc.set_towers(k, random_physics(rng))

    # Recording from crossing 2, so crossings 10 to 17 fill slots 0 to 7
    sc.write(sc.clock(lock + 1), SPY_CTRL, spy_ctrl(8, xnum=10))
    sc.arm(lock + 1)
    clock = sc.reads(sc.clock(lock + 30), [SPY_STATUS, SPY_TAG(0)])
    sc.write(sc.free(clock), SPY_PLAY, spy_play(0, 8, 10))
    sc.write(sc.clock(lock + orbit, 4), SPY_CMD, PLAY)
    first = lock + orbit + 10
    spy_lanes_idle(sc, first - 2, first + 9)
    sc.write(sc.clock(first + 2, 5) - WRITE_DONE, SPY_CMD, STOP)
    sc.note(first + 2, "STOP completing in phase 5 of the third played crossing: crossings 10 and 11 are "
                       "played, 12 to 19 come from the idle lanes")
    sc.reads(sc.clock(first + 12), [SPY_STATUS, MISS_CNT(0), MISM_CNT(0), SPY_IN(0, 0)])

    # Play the ring again in the next orbit and STOP one clock later
    sc.write(sc.clock(lock + 2 * orbit, 4), SPY_CMD, PLAY)
    second = lock + 2 * orbit + 10
    spy_lanes_idle(sc, second - 2, second + 9)
    sc.write(sc.clock(second + 2, 6) - WRITE_DONE, SPY_CMD, STOP)
    sc.note(second + 2, "STOP completing in phase 6 of the third played crossing: crossings 10 to 12 are "
                        "played, 13 to 19 come from the idle lanes")
    clock = sc.reads(sc.clock(second + 12), [SPY_STATUS, MISS_CNT(0), MISM_CNT(0), SPY_IN(0, 0)])
    if sc.events.locate(clock)[0] >= sc.slots - 8:
        raise ValueError("spy_play_stop: reads do not fit")


def scenario_spy_undefined(sc, crossings):
    sc.__init__(sc.name, SEEDS["spy_undefined"], 40)
    sc.mark(2)
    sc.number(2)
    clock = sc.reads(sc.clock(0), [SPY_IN(0, 0), SPY_IN(95, 41), SPY_IN(95, 83), SPY_OUT(0, 0), SPY_OUT(95, 7),
                                   SPY_OUT(95, 15)])
    clock = sc.write(sc.free(clock, SPY_IN(7, 3)), SPY_IN(7, 3), 0x0000BEEF, 0x3)
    clock = sc.read(sc.free(clock, SPY_IN(7, 3)), SPY_IN(7, 3))
    clock = sc.write(sc.free(clock, SPY_OUT(9, 2)), SPY_OUT(9, 2), 0x12000000, 0x8)
    clock = sc.read(sc.free(clock, SPY_OUT(9, 2)), SPY_OUT(9, 2))
    sc.reads(sc.free(clock), [SPY_STATUS, SPY_TAG(0)])


def scenario_counters(sc, crossings):
    lock = 2
    count = crossings or 1200
    sc.__init__(sc.name, SEEDS["counters"], lock + count + 100)
    sc.mark(lock)
    sc.number(lock)
    lanes = np.arange(COLUMNS)
    for k in range(lock, lock + count):
        # Each lane a fault every crossing, its kind rotating
        kind = (lanes + k) % 3
        sc.events.off[k, kind == 0] = True
        sc.events.hdrx[k, kind == 1] = (sc.events.slots[k].xnum + 7) & 0xFFF
        sc.events.crcbad[k, kind == 2] = True
    sc.note(lock, "every lane faults in every crossing: missing header, mismatch, bad CRC in turn")
    sc.read(sc.clock(lock + 200, 3), MISS_CNT(4))
    sc.read(sc.clock(lock + 201, 3), MISS_CNT(HAD_LANE0 + 4))

    # Quiet gap: lanes clean, CNT_CLEAR, then a short burst counted exactly
    quiet = lock + count
    every = [MISS_CNT(i) for i in range(LANES)] + [MISM_CNT(i) for i in range(LANES)] + [CRC_CNT(i) for i in range(LANES)]
    clock = sc.reads(sc.clock(quiet + 5), every)
    slot = sc.events.locate(clock)[0] + 2
    sc.write(sc.clock(slot), CTRL, CNT_CLEAR)
    sc.note(slot, "CNT_CLEAR with no event in flight")
    clock = sc.reads(sc.clock(slot + 1), [MISS_CNT(0), MISM_CNT(13), CRC_CNT(27), MISS_CNT(55)])
    burst = sc.events.locate(clock)[0] + 2
    for k in range(burst, burst + 4):
        sc.events.off[k, 0] = True
        sc.events.crcbad[k, 27] = True
    sc.events.hdrx[burst + 1, 13] = 99
    clock = sc.reads(sc.clock(burst + 9), [MISS_CNT(0), MISM_CNT(13), CRC_CNT(27), MISS_CNT(HAD_LANE0),
                                           MISM_CNT(HAD_LANE0 + 13), CRC_CNT(LANES - 1)])

    # CNT_CLEAR inside the counting window of a lane 0 missing header: the count is 0 or 1
    meet = sc.events.locate(clock)[0] + 2
    sc.events.off[meet, 0] = True
    sc.write(sc.clock(meet + 1, 8), CTRL, CNT_CLEAR)
    sc.note(meet, "lane 0 missing header, CNT_CLEAR inside its counting window")
    clock = sc.reads(sc.clock(meet + 8), [MISS_CNT(0), CRC_CNT(27), MISS_CNT(HAD_LANE0)])
    if sc.events.locate(clock)[0] >= sc.slots - 2:
        raise ValueError("counters: reads do not fit")


def preset_counters(sc, slot, values, phase=0):
    """Counter presets in a slot, values by (kind, lane)."""
    for (kind, lane), value in sorted(values.items()):
        sc.events.slots[slot].presets.append((phase, kind, lane, value))


def lane_faults(sc, slot, kinds):
    """A fault of the given kind (0 missing, 1 mismatch, 2 bad CRC) on every lane."""
    sc.events.off[slot, kinds == 0] = True
    sc.events.hdrx[slot, kinds == 1] = (sc.events.slots[slot].xnum + 7) & 0xFFF
    sc.events.crcbad[slot, kinds == 2] = True


def scenario_counters_saturate(sc, crossings):
    lock = 2
    burst = 24
    trial_slots = 12
    second_burst = lock + 92
    first_trial = lock + 180
    sc.__init__(sc.name, SEEDS["counters_saturate"], first_trial + 36 * trial_slots + 4)
    sc.mark(lock)
    sc.number(lock)
    columns = np.arange(COLUMNS)
    counter_read = (MISS_CNT, MISM_CNT, CRC_CNT)
    every = [counter_read[kind](lane) for kind in range(3) for lane in range(LANES)]

    # Preset every counter of the 56 lanes 1 to 12 counts short of 65535, so that they saturate at different crossings
    preset = lock + 2
    preset_counters(sc, preset, {(kind, lane): 0xFFFF - 1 - (3 * lane + kind + 5 * (lane >= HAD_LANE0)) % 12
                                 for kind in range(3) for lane in range(LANES)})
    sc.note(preset, "every lane counter preset 1 to 12 counts below 65535")
    sc.reads(sc.clock(preset, 6), [MISS_CNT(0), MISM_CNT(13), CRC_CNT(27), MISS_CNT(HAD_LANE0), CRC_CNT(LANES - 1)])

    # Two bursts of faults on both lanes of each column, the kind rotating, so each counter counts 8 in each burst
    for first, end in ((lock + 4, second_burst), (second_burst, first_trial)):
        for k in range(first, first + burst):
            lane_faults(sc, k, (columns + k) % 3)
        sc.note(first, f"every lane faults in each of {burst} crossings, its kind rotating")
        clock = sc.reads(sc.clock(first + burst + 5), every)
        if sc.events.locate(clock)[0] >= end - 1:
            raise ValueError("counters_saturate: reads after a burst do not fit")

    # Clear saturated counters of each kind with CNT_CLEAR completing in every phase
    # Faults come in every crossing, so the read 13 clocks after the write
    # spans exactly one of them whichever clock the block counts in, and one
    # of the twelve clears meets an increment.
    for trial in range(36):
        kind, phase = divmod(trial, 12)
        slot = first_trial + trial * trial_slots
        lane = (7 * phase + 3 * kind + 19 * (trial % 2)) % LANES
        preset_counters(sc, slot, {(kind, each): 0xFFFE for each in range(LANES)})
        for k in range(slot + 1, slot + 8):
            lane_faults(sc, k, np.full(COLUMNS, kind))
        sc.note(slot, f"kind {kind} counters preset to 65534 and counting, CNT_CLEAR completing in phase {phase}")
        sc.read(sc.clock(slot + 5, 2), counter_read[kind](lane))
        done = sc.clock(slot + 6, phase)
        sc.write(done - WRITE_DONE, CTRL, CNT_CLEAR)
        clock = sc.read(done + 13, counter_read[kind](lane))
        sc.read(sc.free(clock), counter_read[(kind + 1) % 3](lane))


def scenario_counters_saturate_long(sc, crossings):
    lock = 2
    count = crossings or 65600
    sc.__init__(sc.name, SEEDS["counters_saturate_long"], lock + count + 20)
    sc.mark(lock)
    sc.number(lock)
    # Every header carries the next crossing's number, so every lane is a crossing mismatch
    for k in range(lock, lock + count):
        sc.events.slots[k].xnum = (sc.events.slots[k].xnum + 1) % 3564
    sc.note(lock, "every lane a crossing mismatch in every crossing")
    for k in (lock + 30000, lock + count - 100):
        sc.reads(sc.clock(k), [MISM_CNT(0), MISM_CNT(27), MISS_CNT(0), MISM_CNT(LANES - 1)])
    end = lock + count
    sc.reads(sc.clock(end + 6), [MISM_CNT(0), MISM_CNT(13), MISM_CNT(27), CRC_CNT(13)])
    sc.write(sc.clock(end + 10), CTRL, CNT_CLEAR)
    sc.reads(sc.clock(end + 11), [MISM_CNT(0), MISM_CNT(27), MISM_CNT(LANES - 1)])


def mask_words(cells):
    """MASK register values that mask the listed (row, column) towers."""
    words = [0] * 35
    for row, col in cells:
        bit = COLUMNS * row + col
        words[bit // 32] |= 1 << (bit % 32)
    return words


def scenario_shadow_hold(sc, crossings):
    orbit = 16
    # Rows 1 and 2 lie in group 0, which the swapping crossing conditions in the loading clock
    first_cells = [(1, 10), (2, 10), (2, 11), (20, 14), (30, 8)]
    second_cells = [(10, 12), (20, 15), (33, 19)]
    first_words = mask_words(first_cells)
    second_words = mask_words(second_cells)
    used = [w for w in range(35) if first_words[w] or second_words[w]]
    first = [(ORBIT_LEN, orbit), (NOISE_THR, 3), (PU_CAP, 8)] + [(MASK(w), first_words[w]) for w in used]
    second = [(NOISE_THR, 1), (PU_CAP, 20)] + [(MASK(w), second_words[w]) for w in used]
    lock = slots_for(first)
    sc.__init__(sc.name, SEEDS["shadow_hold"], lock + 3 * orbit + 4)
    rng = sc.rng

    # Swap the first set in at the lock
    configure_at_lock(sc, first, lock)
    sc.mark(lock)
    sc.number(lock, orbit)
    sc.swen(lock + 2, 0)
    for k in range(lock, sc.slots):
        et = pileup(rng, 2.0)
        for row, col in first_cells + second_cells:
            compact_jet(et, row, col, int(rng.integers(150, 700)), int(rng.integers(20, 90)))
        sc.set_towers(k, pack(et))

    # Hold a second set in the shadow copy for an orbit, written after the busy window
    clock = sc.writes(sc.clock(lock + 5), second)
    clock = sc.reads(sc.free(clock), [NOISE_THR, PU_CAP, MASK(used[0]), STATUS])
    sc.note(lock + 5, "second set written to the shadow copy; the first stays active")
    sc.mark(lock + orbit)
    sc.note(lock + orbit, "expected marker, no swap pending")

    # Swap the second set in at the next marker
    sc.write(sc.clock(lock + orbit + 4), CTRL, SWAP_REQ)
    sc.swen(lock + 2 * orbit - 2, 1)
    sc.mark(lock + 2 * orbit)
    sc.note(lock + 2 * orbit, "swap marker: the second set becomes active")
    sc.swen(lock + 2 * orbit + 2, 0)
    sc.read(sc.clock(lock + 2 * orbit + 6), STATUS)


# Reset scenarios

def reset_physics(sc, first_slot=0):
    """A few jets over pileup in every slot, rows and columns spread."""
    rng = sc.rng
    for k in range(first_slot, sc.slots):
        et = pileup(rng, 0.8)
        for _ in range(rng.integers(1, 4)):
            gaussian_jet(et, rng, rng.uniform(0, 39), rng.uniform(4, 23), rng.uniform(60, 900), rng.uniform(0.6, 1.2))
        sc.set_towers(k, pack(et))


def grid_mark(sc, clock, text):
    """Orbit marker in an absolute clock; returns the first slot of crossing 0."""
    slot, phase = sc.events.locate(clock)
    sc.mark(slot, phase)
    sc.note(slot, text)
    return sc.follow(clock, sc.slots)


def align_end(sc, grid):
    """Lengthen the end of the file so that no frame of the grid straddles it."""
    events = sc.events
    events.end += (grid + LAST_BEAT + 1 - events.clocks) % 12


def grid_reset(sc, clock, count, text):
    """Reset for count clocks from an absolute clock; returns the first clock after it.

    A transfer that the reset meets before it completes, or whose setup
    phase falls in it, keeps the bus until the clock after the reset, so the
    next one can start 2 clocks later.
    """
    restart = clock + count
    held_done = sc.__dict__.setdefault("held_done", {})
    for index, (setup, taken) in enumerate(sc.apb_setups):
        done = setup + (SPY_DONE if taken in (SPY_SPACING, SPY_DONE + 1) else WRITE_DONE)
        if setup <= clock <= held_done.get(setup, done) or clock <= setup < restart:
            held_done[setup] = restart + 1
            sc.apb_setups[index] = (setup, restart + (2 if sc.back_to_back else 3) - setup)
    slot, phase = sc.events.locate(clock)
    sc.reset_at(slot, phase, count)
    sc.note(slot, text)
    return restart


def scenario_reset_frame(sc, crossings):
    # Beat of the frame on the pins when reset is first sampled, reset length,
    # a register written before the reset and the first-clock access after it
    cases = [
        (0, 1, (ORBIT_LEN, 3000), ("R", ORBIT_LEN)),
        (1, 4, (SEED_THR(1), 25), ("R", SEED_THR(1))),
        (5, 1, (SPY_CTRL, spy_ctrl(3, xnum=7)), ("R", SPY_CTRL)),
        (11, 4, None, ("R", MARKER_ERRORS)),
        (0, 6, None, ("R", LATENCY)),
        (1, 1, None, ("W", SEED_THR(0))),
        (5, 5, None, ("R", STATUS)),
        (11, 1, None, ("R", CROSSING)),
        (10, 2, None, ("R", 0x0000)),
        (6, 3, (SUM_THR(2), 77), ("R", SUM_THR(2))),
    ]
    episode_slots = 12
    lock = 2
    sc.__init__(sc.name, SEEDS["reset_frame"], lock + episode_slots * len(cases) + 10)
    reset_physics(sc)
    grid = sc.clock(lock)
    grid_mark(sc, grid, "first lock")

    for beat, length, before, access in cases:
        # Traffic of this epoch: a register write, a LATENCY read once frames leave
        if before:
            sc.write(grid + 12 + 3, *before)
        sc.read(grid + FIRST_BEAT + 12 * 2 + 6, LATENCY)
        if access[1] == MARKER_ERRORS:
            slot, phase = sc.events.locate(grid + 12 * 2 + 5)
            sc.mark(slot, phase)
            sc.note(slot, "misplaced marker, counted before the reset")
            sc.read(grid + 12 * 4 + 3, MARKER_ERRORS)

        # Reset in the given beat of the frame of crossing 6
        reset = grid + 12 * 6 + FIRST_BEAT + beat
        restart = grid_reset(sc, reset, length,
                             f"reset for {length} clocks from beat {beat} of the frame of crossing 6")

        # Marker and APB access in the first clock after reset
        grid_mark(sc, restart, "relock in the first clock after reset")
        kind, addr = access
        if kind == "R":
            sc.read(restart, addr)
        else:
            sc.write(restart, addr, 20)
            sc.read(restart + 4, addr)
        if addr == STATUS:
            sc.read(restart + 8, STATUS)
        grid = restart
    sc.read(grid + FIRST_BEAT + 12 * 3 + 5, LATENCY)
    sc.read(grid + FIRST_BEAT + 12 * 3 + 9, STATUS)
    align_end(sc, grid)


def scenario_reset_spy(sc, crossings):
    episode_slots = 50
    lock = 2
    sc.__init__(sc.name, SEEDS["reset_spy"], lock + 3 * episode_slots + 10)
    reset_physics(sc)
    grid = sc.clock(lock)
    first = grid_mark(sc, grid, "first lock")

    def issue(n):
        return grid + 12 * n

    # Armed, no trigger yet: STATUS in the first clock after reset
    sc.write(issue(1) + 2, SPY_CTRL, spy_ctrl(8, xnum=3000))
    sc.write(issue(2) + 9 - WRITE_DONE, SPY_CMD, ARM)
    sc.read(issue(5) + 2, SPY_STATUS)
    restart = grid_reset(sc, issue(8) + 4, 2, "reset while the spy is armed")
    sc.read(restart, SPY_STATUS)
    first = grid_mark(sc, restart, "relock in the first clock after reset")
    grid = restart
    sc.read(issue(0) + 4, SPY_TAG(0))
    sc.read(issue(0) + 8, SPY_CTRL)
    sc.read(issue(1) + 3, SPY_STATUS)

    # Triggered on crossing 6 with count 8, reset before the ring froze: an
    # accepted spy memory read in the first clock after reset, where the
    # triggered spy would refuse it
    sc.write(issue(2) + 2, SPY_CTRL, spy_ctrl(8, xnum=6))
    sc.write(issue(2) + 9 - WRITE_DONE, SPY_CMD, ARM)
    sc.read(issue(6) + 45, SPY_STATUS)
    restart = grid_reset(sc, issue(10) + 7, 3, "reset while triggered, before the ring froze")
    sc.read(restart, SPY_IN(36, 5))
    first = grid_mark(sc, restart, "relock in the first clock after reset")
    grid = restart
    sc.read(issue(1), SPY_STATUS)
    sc.read(issue(1) + 4, SPY_TAG(3))
    sc.read(issue(1) + 8, SPY_TAG(7))

    # Ring of crossings 5 to 12 in slots 1 to 7 and 0, played at crossings 30
    # to 37; reset in the fifth played crossing, while the frame of the first leaves
    sc.write(issue(3) + 2, SPY_CTRL, spy_ctrl(8, xnum=5))
    sc.write(issue(3) + 9 - WRITE_DONE, SPY_CMD, ARM)
    sc.read(issue(19) + 2, SPY_STATUS)
    sc.write(issue(19) + 6, SPY_PLAY, spy_play(1, 8, 30))
    sc.write(issue(20) + 4, SPY_CMD, PLAY)
    sc.read(issue(31) + 2, SPY_STATUS)
    restart = grid_reset(sc, issue(34) + 7, 4, "reset in playback, in beat 7 of the frame of the first played crossing")
    sc.write(restart, SPY_CMD, STOP)
    sc.note(sc.events.locate(restart)[0], "STOP in the first clock after reset: refused, nothing plays")
    live = grid_mark(sc, restart, "relock in the first clock after reset; the live lanes send again")
    spy_lanes_idle(sc, first + 28, live - 1)
    grid = restart
    sc.read(issue(0) + 5, SPY_STATUS)
    sc.read(issue(0) + 9, SPY_PLAY)
    sc.read(issue(5) + 3, SPY_STATUS)
    align_end(sc, grid)


def scenario_reset_apb(sc, crossings):
    lock = 20
    sc.__init__(sc.name, SEEDS["reset_apb"], lock + 40)
    reset_physics(sc, lock)
    spy_lanes_idle(sc, 0, lock - 2)

    # Unlocked and idle: a memory read cut in its first access clock, a
    # memory write cut in its second. Each cut transfer is held until the
    # clock after the reset, so the next access starts 2 clocks later.
    setup = sc.clock(1, 2)
    sc.read(setup, SPY_IN(3, 7))
    restart = grid_reset(sc, setup + 1, 1, "one-clock reset in the access phase of a spy memory read")
    sc.read(restart + 3, SPY_OUT(2, 1))
    setup = sc.clock(3, 5)
    sc.write(setup, SPY_IN(40, 0), 0x12345678)
    restart = grid_reset(sc, setup + 2, 3, "reset in the second access clock of a spy memory write")
    sc.read(restart + 3, STATUS)
    setup = sc.clock(5, 1)
    sc.write(setup, SPY_OUT(90, 6), 0xCAFEF00D, 0x6)
    restart = grid_reset(sc, setup + 1, 5, "reset in the first access clock of a spy memory write")
    sc.write(restart + 3, SPY_OUT(90, 6), 0x89ABCDEF, 0x9)
    sc.read(restart + 20, SPY_OUT(90, 6))

    # Unlocked and idle: register reads cut in their wait state and in their completion clock
    setup = sc.clock(9, 4)
    sc.read(setup, ORBIT_LEN)
    restart = grid_reset(sc, setup + 1, 1, "one-clock reset in the wait state of a register read")
    sc.read(restart + 3, CROSSING)
    setup = sc.clock(12, 3)
    sc.read(setup, 0x0000)
    restart = grid_reset(sc, setup + 2, 2, "reset in the clock in which a register read would complete")
    sc.read(restart + 3, STATUS)

    # Unlocked and idle: register writes cut in their wait state and in their completion clock
    setup = sc.clock(14, 2)
    sc.write(setup, ORBIT_LEN, 0x123)
    restart = grid_reset(sc, setup + 1, 1, "one-clock reset in the wait state of a register write")
    sc.read(restart + 3, ORBIT_LEN)
    setup = sc.clock(16, 5)
    sc.write(setup, SEED_THR(1), 0x2A)
    restart = grid_reset(sc, setup + 2, 2, "reset in the clock in which a register write would complete")
    sc.write(restart + 3, SEED_THR(2), 0x33)
    sc.read(restart + 7, SEED_THR(1))
    sc.read(restart + 11, SEED_THR(2))

    # Locked with traffic
    grid = sc.clock(lock)
    grid_mark(sc, grid, "lock")
    setup = grid + 12 * 6 + 3
    sc.read(setup, SPY_OUT(5, 4))
    restart = grid_reset(sc, setup + 2, 2, "reset in the access phase of a spy memory read under traffic")
    sc.write(restart + 3, SPY_IN(7, 41), 0x0BADBEEF)
    grid_mark(sc, restart + 1, "relock one clock after the end of reset")
    sc.read(restart + 20, SPY_IN(7, 41))
    grid = restart + 1
    setup = grid + 12 * 7 + 9
    sc.write(setup, SPY_IN(7, 41), 0x55AA55AA, 0x3)
    restart = grid_reset(sc, setup + 1, 1, "one-clock reset in the access phase of a spy memory write under traffic")
    sc.read(restart + 3, SPY_IN(7, 41))
    grid_mark(sc, restart, "relock in the first clock after reset")
    sc.read(restart + 12 * 5 + 4, LATENCY)
    align_end(sc, restart)


def held_transfer(sc, setup, record, resets, after):
    """A transfer held through resets given as (first clock, length), then the accesses of after back to back.

    Returns the clock after the last access.
    """
    sc._apb(setup, record)
    for clock, count in resets:
        kind = "read" if record[0] == "R" else "write"
        grid_reset(sc, clock, count, f"{count}-clock reset from clock {clock}, {kind} of {record[1]:04x} set up in clock {setup}")
    done = sc.held_done[setup]
    HELD_INTENT.append((setup, done))
    clock = done + 1
    for record in after:
        clock = sc._apb(clock, record)
    return clock


def scenario_reset_apb_held(sc, crossings):
    ident = 0x0000
    sc.__init__(sc.name, SEEDS["reset_apb_held"], 90)
    sc.back_to_back = True
    HELD_INTENT.clear()
    clock = sc.clock(1)

    # ID read with rst_n low in the first access clock only
    clock = held_transfer(sc, clock, ("R", ident, 0, 0), [(clock + 1, 1)], [("R", ident, 0, 0)])

    # Resets first low in the setup clock, the decision clock and the completion clock, 1 to 3 clocks long
    value = 0x11
    for offset in range(3):
        for count in range(1, 4):
            clock = sc.clock(sc.events.locate(clock)[0] + 2)
            clock = held_transfer(sc, clock, ("R", ident, 0, 0), [(clock + offset, count)],
                                  [("R", ident, 0, 0)])
            clock = sc.clock(sc.events.locate(clock)[0] + 2)
            clock = held_transfer(sc, clock, ("W", SEED_THR(0), value, 0xF), [(clock + offset, count)],
                                  [("W", SEED_THR(1), value + 1, 0xF), ("R", SEED_THR(0), 0, 0),
                                   ("R", SEED_THR(1), 0, 0)])
            value += 2

    # NOISE_THR and ORBIT_LEN writes held, read back at their reset values
    clock = sc.clock(sc.events.locate(clock)[0] + 2)
    clock = held_transfer(sc, clock, ("W", NOISE_THR, 2, 0xF), [(clock + 2, 2)], [("R", NOISE_THR, 0, 0)])
    clock = sc.clock(sc.events.locate(clock)[0] + 2)
    clock = held_transfer(sc, clock, ("W", ORBIT_LEN, 0x155, 0xF), [(clock + 1, 1)], [("R", ORBIT_LEN, 0, 0)])

    # Accepted spy memory reads and writes cut in each wait state and in the completion clock
    for offset in range(1, 5):
        count = 1 + offset % 3
        word = SPY_IN(5 * offset, 3 + offset)
        clock = sc.clock(sc.events.locate(clock)[0] + 2)
        clock = held_transfer(sc, clock, ("R", word, 0, 0), [(clock + offset, count)],
                              [("W", word, 0xA5000000 | offset, 0xF), ("R", word, 0, 0)])
        word = SPY_OUT(7 * offset, 2 * offset)
        clock = sc.clock(sc.events.locate(clock)[0] + 2)
        clock = held_transfer(sc, clock, ("W", word, 0x5A5A0000 | offset, 0xF), [(clock + offset, count)],
                              [("R", word, 0, 0), ("R", SPY_CTRL, 0, 0)])

    # Held twice: a second reset in the clock in which the held read would complete
    clock = sc.clock(sc.events.locate(clock)[0] + 2)
    clock = held_transfer(sc, clock, ("R", ident, 0, 0), [(clock + 1, 2), (clock + 4, 1)], [("R", ident, 0, 0)])

    # Setup phases inside a reset: in its middle and in its last clock
    clock = sc.clock(sc.events.locate(clock)[0] + 2)
    clock = held_transfer(sc, clock + 1, ("R", ident, 0, 0), [(clock, 4)], [("R", ident, 0, 0)])
    clock = sc.clock(sc.events.locate(clock)[0] + 2)
    clock = held_transfer(sc, clock + 2, ("W", ORBIT_LEN, 0x2AA, 0xF), [(clock, 3)], [("R", ORBIT_LEN, 0, 0)])

    # Setup phases in the first clock after a reset that holds no transfer complete normally
    clock = sc.clock(sc.events.locate(clock)[0] + 2)
    restart = grid_reset(sc, clock, 2, "2-clock reset, then a write in the first clock after it")
    clock = sc.write(restart, SEED_THR(2), 0x66)
    clock = sc.read(clock, SEED_THR(2))
    clock = sc.clock(sc.events.locate(clock)[0] + 2)
    restart = grid_reset(sc, clock, 1, "1-clock reset, then an ID read in the first clock after it")
    clock = sc.read(restart, ident)
    if sc.events.locate(clock)[0] >= sc.slots - 1:
        raise ValueError("reset_apb_held: the transfers do not fit")


def scenario_reset_config(sc, crossings):
    mask_cells = [(12, 9), (20, 14), (27, 17)]
    words = mask_words(mask_cells)
    pairs = [(NOISE_THR, 3), (PU_CAP, 12), (SEED_THR(0), 40), (SEED_THR(1), 30), (SEED_THR(2), 20),
             (SUM_THR(0), 100), (SUM_THR(1), 200), (CNT_THR(0, 0), 50), (CNT_THR(1, 2), 400),
             (CNT_THR(2, 3), 900), (ET_EDGE(0, 0), 150), (ET_EDGE(1, 0), 300), (ET_EDGE(2, 3), 800)]
    pairs += [(MASK(w), words[w]) for w in range(35) if words[w]]
    rng_seed = SEEDS["reset_config"]
    pairs += [(COEF(s, eta, b), 0x300 + 0x40 * s + 0x10 * b) for s in range(3) for eta in (3, 5, 6) for b in range(2)]
    lock = slots_for(pairs)
    sc.__init__(sc.name, rng_seed, lock + 30)
    rng = sc.rng
    for k in range(lock, sc.slots):
        et = pileup(rng, 1.5)
        for row, col in mask_cells:
            compact_jet(et, row, col, int(rng.integers(40, 300)), int(rng.integers(5, 25)))
        gaussian_jet(et, rng, rng.uniform(2, 37), rng.uniform(6, 21), rng.uniform(40, 600), 0.8)
        sc.set_towers(k, pack(et))

    # Configuration swapped in at the lock
    configure_at_lock(sc, pairs, lock)
    grid = sc.clock(lock)
    grid_mark(sc, grid, "lock, configuration swapped in")
    sc.swen(lock + 2, 0)

    # Reset after the busy window, relock with swap_enable high and no request
    restart = grid_reset(sc, grid + 12 * 9 + 4, 2, "reset in traffic, the swapped configuration active")
    sc.read(restart, SEED_THR(0))
    grid_mark(sc, restart, "relock with swap_enable high and no swap pending")
    slot = sc.events.locate(restart)[0]
    sc.swen(slot - 1, 1)
    sc.swen(slot + 1, 0)
    sc.reads(restart + 4, [NOISE_THR, PU_CAP, MASK(min(w for w in range(35) if words[w])), COEF(1, 5, 1),
                           ET_EDGE(2, 3), STATUS])
    align_end(sc, restart)


# Datapath corner scenarios

def towers_at(cells, et=None):
    """ET array with the listed (row, column): value towers."""
    et = empty() if et is None else et
    for (row, col), value in cells.items():
        et[row, col] = value
    return et


LATTICE_ROWS = range(0, ROWS, 3)
LATTICE_COLS = range(6, 22, 3)
# Isolated places: no two within 4 rows and 4 columns, so every window holds one tower
LIST_HIGH = [(0, 6), (0, 11), (0, 16), (0, 21), (5, 6), (5, 11), (5, 16), (5, 21), (10, 6), (10, 11), (10, 16)]


def scenario_list_ties(sc, crossings):
    cases = []
    et = towers_at({(row, col): 100 for row in LATTICE_ROWS for col in LATTICE_COLS})
    cases.append((pack(et), "84 towers of 100 three apart: 12 candidates in groups 0, 3, 6 and 9, equal keys"))
    et = towers_at({(row, col): 60 + 25 * n for n, row in enumerate(LATTICE_ROWS) for col in LATTICE_COLS})
    cases.append((pack(et), "the lattice rising with the row, so every group pushes listed jets out"))

    # Eleven jets, tied in pairs across groups 0 to 2, above a tied pair that takes places 12 and 13
    for pair, lower, text in [
        ([(28, 11), (28, 16)], [(35, 6), (35, 21), (39, 11)], "tie in row 28 at places 12 and 13, lower phi wins"),
        ([(28, 16), (31, 6)], [(20, 21), (37, 11), (37, 21)],
         "tie in group 7 at places 12 and 13, lower eta wins over lower phi"),
        ([(13, 21), (33, 6)], [(20, 11), (38, 16)],
         "tie between group 3 in the list and group 8 at places 12 and 13, lower eta wins over lower phi"),
    ]:
        cells = {place: 500 + 3 * (k % 6) for k, place in enumerate(LIST_HIGH)}
        cells.update({place: 300 for place in pair})
        cells.update({place: 200 for place in lower})
        cases.append((pack(towers_at(cells)), text))
    _directed(sc, SEEDS["list_ties"], cases)


def scenario_maxima_edges(sc, crossings):
    pairs = [(PU_CAP, 40)] + [(SEED_THR(s), 20) for s in range(3)]
    cases = []

    # Plateaus of equal keys
    et = empty()
    block(et, 19, 11, 3, 3, 100)
    block(et, 5, 16, 2, 2, 300)
    block(et, 33, 7, 1, 3, 200)
    cases.append((pack(et), "plateaus 3x3 of 100, 2x2 of 300 and 1x3 of 200, one candidate each"))

    # Jets on the eta edges and the core columns over one count of pileup
    et = np.ones((ROWS, COLUMNS), np.int64)
    towers_at({(0, 12): 200, (39, 19): 200, (0, 21): 150, (39, 6): 150, (20, 6): 150, (10, 21): 150}, et)
    cases.append((pack(et), "towers on rows 0 and 39 and columns 6 and 21 over 1 count, seed 20"))

    # Pileup above the window sum
    et = np.full((ROWS, COLUMNS), 35, np.int64)
    et[12:30, 10:19] = 0
    towers_at({(20, 14): 20, (16, 12): 25, (25, 16): 22}, et)
    cases.append((pack(et), "seeds of 20 to 25 in a gap 9 columns wide, towers of 35 below the cap of 40 around"))

    # Seed-gated neighbours one row group inward from the clipped edge rows
    et = np.ones((ROWS, COLUMNS), np.int64)
    towers_at({(2, 12): 200, (37, 19): 200, (3, 7): 150, (36, 16): 150}, et)
    cases.append((pack(et), "towers on rows 2, 3, 36 and 37 over 1 count, seed 20"))

    # Pileup exactly equal to the window sum
    # Sixteen towers of 10 below the cap of 40 in every row make each row
    # density exactly 10, and the peak of 20 beside a tower of 0 keeps the
    # row total, so every window around the peak sums to its pileup.
    et = np.full((ROWS, COLUMNS), 40, np.int64)
    et[:, 6:22] = 10
    towers_at({(20, 13): 20, (20, 14): 0}, et)
    cases.append((pack(et), "a seed of 20 beside a tower of 0 in a band of 10, pileup equal to the window sum"))
    _directed(sc, SEEDS["maxima_edges"], cases, pairs)


CALIB_VALUES = [12, 16, 40, 64, 200, 256, 700, 768]
CALIB_EDGES = [16, 32, 64, 128, 256, 512, 768]
# 4064 * 0x810 / 512 is exactly 16383, and 7936 * 0x421 / 512 is 16383.5.
# Windows of 180 in eta bin 3 and 240 in eta bin 6 both calibrate to 360.
CALIB_FIXED_COEF = {(9, 7): 0x810, (8, 7): 0x421, (3, 4): 0x400, (6, 4): 0x300}


def calib_coef(s, eta, et_bin):
    if (eta, et_bin) in CALIB_FIXED_COEF:
        return CALIB_FIXED_COEF[eta, et_bin]
    return 0x280 + 0x40 * s + 0x13 * eta + 0x29 * et_bin


def calib_et(value, s, eta):
    """Calibrated ET of a lone tower with no pileup, rounded half to even."""
    et_bin = sum(edge <= value for edge in CALIB_EDGES)
    quotient, remainder = divmod(value * calib_coef(s, eta, et_bin), 512)
    if remainder > 256 or (remainder == 256 and quotient & 1):
        quotient += 1
    return quotient


def calib_place(eta, slot):
    return 4 * eta + 1, ((6, 16) if eta % 2 == 0 else (11, 21))[slot]


def scenario_calib_bins(sc, crossings):
    pairs = []
    for s in range(3):
        thresholds = [calib_et(40, s, 0), calib_et(256, s, 2), calib_et(768, s, 4), 0x3FFF]
        pairs += [(SUM_THR(s), calib_et(200, s, 1))] + [(CNT_THR(s, k), thresholds[k]) for k in range(4)]
        pairs += [(ET_EDGE(s, e), CALIB_EDGES[e]) for e in range(7)]
        pairs += [(COEF(s, eta, b), calib_coef(s, eta, b)) for eta in range(10) for b in range(8)]
    cases = []

    # Every ET bin in every eta bin over four crossings, lone towers
    for k in range(4):
        cells = {}
        for eta in range(10):
            for slot in range(2):
                cells[calib_place(eta, slot)] = CALIB_VALUES[(eta + 2 * k + slot) % 8]
        cases.append((pack(towers_at(cells)), f"ET bins {2 * k} and {2 * k + 1} from eta bin 0 up, rotating"))

    # Jets in every count band and at the thresholds, a window of 4064 calibrated to exactly 16383
    spread = {(1, 6): 12, (1, 16): 40, (5, 11): 200, (5, 21): 16, (9, 6): 256, (9, 16): 64, (13, 11): 500,
              (17, 6): 768, (17, 16): 900, (21, 11): 300, (25, 6): 150, (29, 21): 600, (33, 6): 700}
    et = towers_at(spread)
    compact_jet(et, 38, 16, 456, 451)
    cases.append((pack(et), "jets in every count band, on SUM_THR and CNT_THR, and a window of 4064 at 16383"))

    # Equal calibrated ET from different window sums at places 12 and 13, the smaller sum first
    cells = {calib_place(eta, slot): 700 for eta in (0, 1, 2, 4, 5) for slot in range(2)}
    cells.update({calib_place(3, 1): 700, calib_place(3, 0): 180, calib_place(6, 0): 240, calib_place(8, 0): 40})
    cases.append((pack(towers_at(cells)), "windows of 180 in group 3 and 240 in group 6 tied at 360, places 12 and 13"))

    # Calibration overflow, without and with saturated towers
    et = towers_at({(1, 6): 40, (17, 16): 900})
    compact_jet(et, 38, 16, 457, 451)
    cases.append((pack(et), "window of 4065 in eta bin 9, one above 16383"))
    et = empty()
    compact_jet(et, 33, 16, 888, 881)
    cases.append((pack(et), "window of 7936 in eta bin 8 at 16383.5, which rounds to even above 16383"))
    et = empty()
    block(et, 37, 15, 3, 3, 1023)
    cases.append((pack(et), "3x3 of saturated towers in eta bin 9"))
    et = empty()
    block(et, 20, 10, 3, 3, 1000)
    cases.append((pack(et), "3x3 of 1000 in eta bin 5"))
    _directed(sc, SEEDS["calib_bins"], cases, pairs)


def scenario_suspect_reach(sc, crossings):
    cases = []
    distances = (4, 5, 6, 7)
    for d in distances:
        et = empty()
        compact_jet(et, 10, 13 - d, 300, 60)
        compact_jet(et, 30, 13 + d, 300, 60)
        cases.append((pack(et), f"bad CRC on lane 13, jets at (10,{13 - d}) and (30,{13 + d})"))

    # A saturated halo tower beside a jet with a tail away from it, so the jet keeps the larger window sum
    et = empty()
    block(et, 19, 6, 3, 3, 50)
    towers_at({(20, 5): 1023, (20, 7): 300, (20, 9): 60, (20, 10): 30, (20, 11): 15}, et)
    block(et, 9, 19, 3, 3, 50)
    towers_at({(10, 22): 1023, (10, 20): 300, (10, 18): 60, (10, 17): 30, (10, 16): 15}, et)
    cases.append((pack(et), "saturated towers at halo columns 5 and 22 in the windows of jets at 7 and 20"))
    lock = _directed(sc, SEEDS["suspect_reach"], cases)
    for k in range(len(distances)):
        sc.events.crcbad[lock + k, 13] = True


def scenario_register_read_edges(sc, crossings):
    orbit = 8
    lock = 2
    offsets = (-1, 0, 1)
    resync_first = lock + 7 * orbit
    spy_first = resync_first + 6 * orbit + 2
    trigger_first = spy_first + 2 + 3 * 6
    play_first = trigger_first + 3 * 10
    sc.__init__(sc.name, SEEDS["register_read_edges"], play_first + 3 * orbit + 16)
    sc.back_to_back = True
    rng = sc.rng
    for k in range(lock, sc.slots):
        et = empty()
        compact_jet(et, int(rng.integers(0, 40)), int(rng.integers(6, 22)), 200, 40)
        sc.set_towers(k, pack(et))

    # Lock with a swap pending, orbits of 8 crossings
    sc.write(sc.clock(0), ORBIT_LEN, orbit)
    sc.write(sc.clock(0, 6), CTRL, SWAP_REQ)
    sc.swen(lock, 1)
    sc.number(lock, orbit)
    for j in range(7):
        sc.mark(lock + orbit * j)
    lock_clock = sc.clock(lock)
    sc.read(lock_clock + 1, STATUS)
    sc.read(lock_clock + 4, STATUS)
    sc.read(lock_clock + 7, CROSSING)
    sc.read(lock_clock + FIRST_BEAT - 1, LATENCY)
    sc.read(lock_clock + FIRST_BEAT + 4, LATENCY)
    sc.write(lock_clock + 61 - WRITE_DONE, CTRL, SWAP_REQ)
    sc.read(lock_clock + 62, CTRL)
    sc.read(lock_clock + 65, STATUS)
    sc.note(lock, "lock and swap; LOCKED and SWAP_BUSY from M+2, the first frame's LATENCY")

    # Swap at the marker of orbits 1 to 3: pending clears and busy sets at M+2, busy clears at M+50,
    # a new request is pending from t+2
    for j, offset in enumerate(offsets, 1):
        marker = sc.clock(lock + orbit * j)
        sc.read(marker + 2 + offset, STATUS)
        sc.read(marker + 12 + offset, CROSSING)
        sc.read(marker + 50 + offset, STATUS)
        sc.write(marker + 61 - WRITE_DONE, CTRL, SWAP_REQ)
        sc.read(marker + 63 + offset, STATUS)
        sc.note(lock + orbit * j, f"swap; STATUS read {offset:+d} clocks from M+2, M+50 and t+2, "
                                  f"CROSSING {offset:+d} from crossing 1")

    # Orbit wrap in orbits 4 to 6, a misplaced marker in orbit 4
    for j, offset in enumerate(offsets, 4):
        marker = sc.clock(lock + orbit * j)
        sc.read(marker - 4, ORBIT_COUNT)
        sc.read(marker + offset, CROSSING)
        sc.read(marker + 4, ORBIT_COUNT)
        sc.note(lock + orbit * j, f"orbit wrap; CROSSING read {offset:+d} clocks from the wrap")
    stray = sc.clock(lock + 4 * orbit + 3, 5)
    sc.mark(lock + 4 * orbit + 3, 5)
    sc.read(stray + 1, MARKER_ERRORS)
    sc.read(stray + 5, MARKER_ERRORS)

    # RESYNC acting in phase 5, relock 6 slots later: LOCKED, RESYNCING and CROSSING change at t+2 and M+2
    for e in range(6):
        offset = offsets[e % 3]
        target = STATUS if e < 3 else CROSSING
        k = resync_first + orbit * e
        done = sc.clock(k, 4)
        sc.write(done - WRITE_DONE, CTRL, RESYNC)
        sc.read(done + 2 + offset, target)
        relock = k + 6
        sc.mark(relock)
        sc.number(relock, orbit)
        sc.read(sc.clock(relock) + 2 + offset, target)
        sc.note(k, f"RESYNC; {'STATUS' if e < 3 else 'CROSSING'} read {offset:+d} clocks from t+2 "
                   f"and from M+2 of the relock in slot {relock}")

    # SPY_CTRL and SPY_PLAY read just before and just after a write
    clock = sc.clock(spy_first)
    sc.read(clock, SPY_CTRL)
    sc.write(clock + 3, SPY_CTRL, spy_ctrl(6) | 0xABC << 16)
    sc.read(clock + 6, SPY_CTRL)
    sc.read(clock + 9, SPY_PLAY)
    sc.write(clock + 12, SPY_PLAY, spy_play(5, 3, 0xABC))
    sc.read(clock + 15, SPY_PLAY)
    sc.note(spy_first, "SPY_CTRL and SPY_PLAY read right before the write and in the clock after it completes")

    # ARM and STOP with triggers off; reads around the end of each command's window
    for e, offset in enumerate(offsets):
        k = spy_first + 2 + 6 * e
        sc.read(sc.clock(k, 1), SPY_TAG(2))
        sc.read(sc.clock(k, 4), SPY_STATUS)
        done = sc.arm(k) - 1
        sc.read(done + 2 + offset, SPY_STATUS)
        sc.read(sc.clock(k + 3, 0) - 1, SPY_STATUS)
        done = sc.stop(k + 3) - 1
        sc.read(done + 2 + offset, SPY_STATUS)
        sc.read(done + 5 + offset, SPY_TAG(0))
        sc.read(done + 8 + offset, SPY_TAG(2))
        sc.note(k, f"ARM, STOP 3 crossings later; SPY_STATUS read {offset:+d} clocks from t+2 of each")

    # Trigger on the second recorded crossing with count 1; reads at both edges of the trigger and
    # freeze windows, then the tags
    for e, offset in enumerate(offsets):
        k = trigger_first + 10 * e
        trigger = sc.clock(k + 2)
        sc.write(sc.clock(k) - 3, SPY_CTRL, spy_ctrl(1, xnum=sc.events.slots[k + 2].xnum))
        sc.read(sc.clock(k, 1), SPY_TAG(1))
        sc.read(sc.clock(k, 4), SPY_STATUS)
        sc.arm(k)
        for edge in (SPY_TRIGGER_SEEN[0], SPY_TRIGGER_SEEN[1], SPY_FREEZE_SEEN[0], SPY_FREEZE_SEEN[1]):
            sc.read(trigger + edge + offset, SPY_STATUS)
        clock = trigger + SPY_FREEZE_SEEN[1] + 4
        for addr in (SPY_TAG(0), SPY_TAG(1), SPY_TAG(2), SPY_STATUS):
            clock = sc.read(clock, addr)
        sc.note(k + 2, f"trigger crossing; SPY_STATUS read {offset:+d} clocks from each edge of the trigger "
                       "and freeze windows")

    # Play the two slots of the last recording under their own crossing numbers, the lanes idle
    recorded = trigger_first + 20 + 1
    for e, offset in enumerate(offsets):
        k = play_first + (recorded - 1 - play_first) % orbit + orbit * e
        sc.write(sc.clock(k - 1), SPY_PLAY, spy_play(0, 2, sc.events.slots[recorded].xnum))
        sc.read(sc.clock(k - 1, 3), SPY_PLAY)
        sc.read(sc.clock(k, 1), SPY_STATUS)
        done = sc.write(sc.clock(k, 4), SPY_CMD, PLAY) - 1
        sc.read(done + 2 + offset, SPY_STATUS)
        spy_lanes_idle(sc, k, k + 3)
        last = sc.clock(k + 2)
        sc.read(last + SPY_PLAY_END[0] + offset, SPY_STATUS)
        sc.read(last + SPY_PLAY_END[1] + offset, SPY_STATUS)
        sc.read(last + SPY_PLAY_END[1] + 4, SPY_TAG(1))
        sc.note(k + 1, f"playback of slots 0 and 1; SPY_STATUS read {offset:+d} clocks from t+2 of PLAY "
                       "and from each edge of the end window")


# Missing HT

MHT_NEGATIVE_MOST = 0x800
MHT_POSITIVE_MOST = 0x7FF
# Rows kept for one lone tower in every core column, three rows apart
# between neighbouring columns; the physics above them ends at row 30
COLUMN_JET_ROWS = (33, 36, 39)
COLUMN_JET_CLEAR = 31


def mht_tables(rng, extremes=2):
    """MHT_COS and MHT_SIN codes, each table holding -2.0 and 2047/1024 in random columns."""
    tables = rng.integers(0, 0x1000, (2, 16))
    for table in tables:
        columns = rng.choice(16, 2 * extremes, replace=False)
        table[columns[:extremes]] = MHT_NEGATIVE_MOST
        table[columns[extremes:]] = MHT_POSITIVE_MOST
    return tables[0], tables[1]


def mht_pairs(cos, sin):
    return [(MHT_COS(c), int(cos[c])) for c in range(16)] + [(MHT_SIN(c), int(sin[c])) for c in range(16)]


def column_jet_cells(rng, first_row, rows_apart=3, low=20, high=1024):
    """Lone towers in every core column, no two within 2 rows and 2 columns."""
    cells = {}
    for x in range(6, 22):
        cells[first_row + rows_apart * (x % 3), x] = int(rng.integers(low, high))
    return cells


def with_column_jets(words, rng):
    """Clear the bottom rows and put a lone tower in every core column there."""
    words = words.copy()
    words[COLUMN_JET_CLEAR:] = 0
    for (row, col), value in column_jet_cells(rng, COLUMN_JET_ROWS[0]).items():
        words[row, col] = value
    return words


def lone_in_every_column(words, seed=10):
    """True when every core column holds a tower at or above the seed with no other within 2 towers.

    Such a tower is a candidate at every size, because neighbours below the
    seed impose nothing.
    """
    seeded = (words & 0x3FF) >= seed
    padded = np.zeros((ROWS + 4, COLUMNS + 4), np.int64)
    padded[2 : ROWS + 2, 2 : COLUMNS + 2] = seeded
    around = sum(padded[2 + dr : ROWS + 2 + dr, 2 + dx : COLUMNS + 2 + dx]
                 for dr in range(-2, 3) for dx in range(-2, 3))
    lone = seeded & (around == 1)
    return bool(lone[:, 6:22].any(axis=0).all())


def scenario_towers(name):
    """Tower words of every crossing with towers in another scenario."""
    other = Scenario(name, SEEDS[name], 0)
    SCENARIOS[name](other, None)
    return [other.events.towers[k].T.astype(np.int64) for k in range(other.slots) if other.events.towers[k].any()]


MHT_MIX = ("lone_tower", "compact_jet", "plateau", "eta_edge", "core_halo", "pileup_above", "list_ties",
           "maxima_edges", "calib_bins", "suspect_reach")


def scenario_mht_random(sc, crossings):
    count = crossings or 240
    orbit = count // 2
    probe = np.random.default_rng(0)
    lock = slots_for([(ORBIT_LEN, orbit)] + random_config(probe) + mht_pairs(*mht_tables(probe)))
    sc.__init__(sc.name, SEEDS["mht_random"], lock + count + 2)
    rng = sc.rng
    first = [(ORBIT_LEN, orbit)] + random_config(rng) + mht_pairs(*mht_tables(rng))
    configure_at_lock(sc, first, lock)
    sc.mark(lock)
    sc.number(lock, orbit)
    sc.mark(lock + orbit)

    # Mix crossings of the other scenarios among random ones
    mixed = [words for name in MHT_MIX for words in scenario_towers(name)]
    order = rng.permutation(len(mixed))
    for n, k in enumerate(range(lock, lock + count)):
        if n % 3 == 0:
            sc.set_towers(k, mixed[order[(n // 3) % len(mixed)]])
        else:
            sc.set_towers(k, random_physics(rng, busy=n % 3 == 2))
    skews = rng.integers(0, 7, COLUMNS)
    sc.events.skew[lock:] = skews

    # Probe the field width and strobes, then swap a second set in at the next marker
    clock = sc.clock(lock + 6)
    for n in range(8):
        addr = (MHT_COS if n % 2 else MHT_SIN)(int(rng.integers(0, 16)))
        data = int(rng.integers(0, 1 << 32))
        clock = sc.write(sc.free(clock), addr, data, [0xF, 0x1, 0x2, 0x3, 0xC, 0x8, 0x6, 0x0][n])
        clock = sc.read(sc.free(clock), addr)
    cos, sin = mht_tables(rng, extremes=3)
    second = mht_pairs(cos, sin) + [(SUM_THR(s), int(rng.integers(0, 600))) for s in range(3)]
    clock = sc.writes(clock, second)
    clock = sc.reads(sc.free(clock), [MHT_COS(0), MHT_SIN(15)])
    sc.write(sc.free(clock), CTRL, SWAP_REQ)
    if sc.events.locate(clock)[0] >= lock + orbit - 2:
        raise ValueError("mht_random: the second table set does not fit in the first orbit")
    sc.note(lock + orbit, "second table set and SUM_THR swapped in")


# First columns of the three-column groups, where the plateau leaves its candidates
MHT_COLSUM_COLUMNS = (6, 12, 19)


def scenario_mht_colsum(sc, crossings):
    # ET_EDGE stays at its reset value, so every window is in ET bin 0
    pairs = [(COEF(s, eta, 0), 0x800) for s in range(3) for eta in range(10)]
    cos = np.full(16, 0x155)
    sin = np.full(16, 0xEAB)
    for column in MHT_COLSUM_COLUMNS:
        cos[column - 6] = MHT_NEGATIVE_MOST
        sin[column - 6] = MHT_POSITIVE_MOST
    pairs += mht_pairs(cos, sin)
    cases = []
    for value in (1023, 1022):
        for first in (12, 6, 19):
            et = empty()
            et[::3, first : first + 3] = value
            cases.append((pack(et), f"towers of {value} every third row in columns {first} to {first + 2}"))
    et = empty()
    for first in (6, 19):
        et[::3, first : first + 3] = 1023
    cases.append((pack(et), "towers of 1023 every third row in columns 6 to 8 and 19 to 21"))
    _directed(sc, SEEDS["mht_colsum"], cases, pairs)


def scenario_mht_swap(sc, crossings):
    orbit = 20
    rng_seed = SEEDS["mht_swap"]
    rng = np.random.default_rng(rng_seed)
    sets = []
    for n in range(2):
        cos, sin = mht_tables(rng)
        sets.append(mht_pairs(cos, sin) + [(SUM_THR(s), int(rng.integers(0, 300))) for s in range(3)])
    first = [(ORBIT_LEN, orbit)] + sets[0] + [(COEF(s, eta, 0), int(rng.integers(0x300, 0x500)))
                                               for s in range(3) for eta in range(10)]
    lock = slots_for(first)
    sc.__init__(sc.name, rng_seed, lock + 3 * orbit + 3)
    sc.rng = rng
    configure_at_lock(sc, first, lock)
    sc.mark(lock)
    sc.number(lock, orbit)
    for k in range(lock, sc.slots):
        et = pileup(rng, 0.3)
        et[COLUMN_JET_CLEAR - 2 :] = 0
        words = with_column_jets(pack(et), rng)
        for (row, col), value in column_jet_cells(rng, 3 + 3 * int(rng.integers(0, 5))).items():
            words[row, col] = value
        if not lone_in_every_column(words):
            raise ValueError(f"mht_swap: slot {k} leaves a core column without a lone tower")
        sc.set_towers(k, words)

    # Request a second set in the first orbit and hold it with swap_enable low at the next marker
    held = lock + orbit
    swapped = lock + 2 * orbit
    clock = sc.writes(sc.clock(lock + 5), sets[1])
    clock = sc.write(sc.free(clock), CTRL, SWAP_REQ)
    if sc.events.locate(clock)[0] >= held:
        raise ValueError("mht_swap: the second set does not fit before the held marker")
    sc.swen(lock + 2, 0)
    sc.swen(swapped - 1, 1)
    sc.swen(swapped + 1, 0)
    sc.mark(held)
    sc.note(held, "marker with SWAP_REQ pending and swap_enable low: no swap")
    sc.mark(swapped)
    sc.note(swapped, "swap of the second set: crossing 0 and every later one use it")
    sc.read(sc.clock(held, 5), STATUS)

    # Write table entries around the busy window of the swap
    marker = sc.clock(swapped)
    probes = ((1, MHT_COS(5)), (10, MHT_SIN(9)), (49, MHT_SIN(10)), (60, MHT_COS(11)))
    for offset, addr in probes:
        sc.write(marker + offset, addr, int(rng.integers(0, 1 << 32)))
    sc.reads(marker + 66, [addr for _, addr in probes])
    sc.mark(swapped + orbit)
    sc.note(swapped + orbit, "marker with no swap pending: the write after the busy window stays in the shadow copy")


MHT_THRESHOLD = (200, 300, 400)


def scenario_mht_threshold(sc, crossings):
    # Eta bin 0 calibrates a lone tower to 2W, bin 1 to W and bin 9 to W/32
    pairs = [(SUM_THR(s), MHT_THRESHOLD[s]) for s in range(3)]
    pairs += [(COEF(s, 1, b), 0x200) for s in range(3) for b in range(8)]
    pairs += [(COEF(s, 9, b), 0x010) for s in range(3) for b in range(8)]
    rng = np.random.default_rng(SEEDS["mht_threshold"])
    pairs += mht_pairs(*mht_tables(rng))
    cases = []
    # Place towers 5 rows or columns apart, so that no 9x9 window holds two
    for s, threshold in enumerate(MHT_THRESHOLD):
        cells = {(1, 6): threshold // 2, (6, 11): threshold - 1, (1, 16): threshold // 2 - 1, (6, 21): threshold}
        cases.append((pack(towers_at(cells)), f"lone towers at ET {threshold} and {threshold - 1} in eta bins "
                                              f"0 and 1, one LSB either side of SUM_THR[{s}]"))
    et = towers_at({(1, 9): 100, (5, 15): 399, (20, 12): 300})
    et[20, 18] = 1023
    cases.append((pack(et), "a saturated lone tower above every SUM_THR"))
    et = towers_at({(1, 9): 100, (5, 15): 399, (37, 12): 1023})
    cases.append((pack(et), "a saturated lone tower in eta bin 9, calibrated to 32, below every SUM_THR"))
    et = towers_at({(1, 9): 100})
    block(et, 20, 14, 3, 3, 1000)
    cases.append((pack(et), "a 3x3 block of 1000 whose calibrated ET overflows without a saturated tower"))
    _directed(sc, SEEDS["mht_threshold"], cases, pairs)


def scenario_mht_reset(sc, crossings):
    orbit = 10
    rng_seed = SEEDS["mht_reset"]
    rng = np.random.default_rng(rng_seed)
    first = [(ORBIT_LEN, orbit), (PU_CAP, 6)] + mht_pairs(*mht_tables(rng))
    first += [(SUM_THR(s), 40 * s) for s in range(3)]
    second = mht_pairs(*mht_tables(rng)) + [(SUM_THR(1), 150)]
    lock = slots_for(first)
    sc.__init__(sc.name, rng_seed, lock + 64)
    sc.rng = rng
    for k in range(lock, sc.slots):
        words = with_column_jets(random_physics(rng), rng)
        if k % 4 == 0:
            words[10, 13] = 1023
        sc.set_towers(k, words)

    # Swap the tables in at the lock, then resync under traffic
    configure_at_lock(sc, first, lock)
    grid = sc.clock(lock)
    grid_mark(sc, grid, "lock, tables swapped in")
    sc.swen(lock + 2, 0)
    resync_slot = lock + 14
    sc.write(sc.clock(resync_slot, 3), CTRL, RESYNC)
    sc.note(resync_slot, "RESYNC under traffic, the tables stay active")
    relock = sc.clock(resync_slot) + RESYNC_IGNORE + 8
    grid_mark(sc, relock, "relock after the resync")

    # Reset in beat 9 of a frame and relock with the reset tables
    reset = relock + 12 * 3 + FIRST_BEAT + 9
    restart = grid_reset(sc, reset, 3, "reset in beat 9 of a frame, crossings in flight")
    grid_mark(sc, restart, "relock in the first clock after reset, tables at their reset value")
    clock = sc.reads(restart + 2, [MHT_COS(0), MHT_SIN(7), SUM_THR(1)])

    # Request new tables, then resync so that the relocking marker swaps them in
    clock = sc.writes(clock, second)
    clock = sc.write(sc.free(clock), CTRL, SWAP_REQ)
    clock = sc.write(sc.free(clock), CTRL, RESYNC)
    resync_slot = sc.events.locate(clock)[0]
    relock = sc.clock(resync_slot) + RESYNC_IGNORE + 17
    slot = sc.events.locate(relock)[0]
    sc.swen(slot - 1, 1)
    grid_mark(sc, relock, "relock with the new tables swapped in")
    if slot + 8 >= sc.slots:
        raise ValueError("mht_reset: too few slots after the second relock")
    align_end(sc, relock)


def scenario_mht_table_readback(sc, crossings):
    addresses = [MHT_COS(c) for c in range(16)] + [MHT_SIN(c) for c in range(16)]
    lock = 2
    sc.__init__(sc.name, SEEDS["mht_table_readback"], 2 * len(addresses) * APB_SPACING // 12 + 6)
    rng = sc.rng

    # Lock and send light traffic, the tables staying in the shadow copy
    sc.mark(lock)
    sc.number(lock)
    for k in range(lock, sc.slots - 2):
        et = pileup(rng, 0.5)
        compact_jet(et, int(rng.integers(0, 40)), int(rng.integers(6, 22)), 200, 50)
        sc.set_towers(k, pack(et))

    # Pick distinct nonzero codes, the two extremes among them
    codes = [MHT_NEGATIVE_MOST, MHT_POSITIVE_MOST, 0xFFF, 0x001]
    for code in rng.permutation(np.arange(2, 0x7FF)):
        if len(codes) == len(addresses):
            break
        codes.append(int(code) | (0x800 if len(codes) % 2 else 0))
    order = rng.permutation(len(addresses))

    # Write every word with all strobes, bits 31:12 set in all but every fourth
    clock = sc.clock(0)
    for n, addr in enumerate(addresses):
        code = codes[int(order[n])]
        high = 0 if n % 4 == 3 else (0xFFFFF if n % 4 == 0 else int(rng.integers(1, 1 << 20)))
        clock = sc.write(sc.free(clock), addr, high << 12 | code, 0xF)
    sc.note(0, "every table word written with a distinct code")

    # Read every word back
    clock = sc.reads(sc.free(clock), addresses)
    if sc.events.locate(clock)[0] >= sc.slots - 1:
        raise ValueError("mht_table_readback: reads do not fit")


# Elongated windows

SIZES = sfj_model.SIZES
HALF = sfj_model.HALF
SQUARE_HEIGHTS = (2, 3, 4)
TALLEST_HEIGHTS = (6, 6, 6)
LEGAL_HEIGHTS = [range(h, 7) for h in SQUARE_HEIGHTS]
# Five sets hold every legal value of every size, the sizes out of step
EDGE_HEIGHT_SETS = [(6, 4, 5), (3, 6, 6), (5, 5, 4), (4, 3, 6), (2, 3, 4)]
EDGE_COLUMNS = (7, 18)
EDGE_SEED = 20
EDGE_JET = 60
EDGE_NEIGHBOUR = 30
EDGE_ROW_ET = 3
# Cases placed by the last tall scenario, confirmed in the model's candidates
TALL_INTENT = []


def win_height(heights):
    """WIN_HEIGHT value of three half heights, size 0 first."""
    return heights[0] | heights[1] << 4 | heights[2] << 8


def height_pairs(heights):
    return [(WIN_HEIGHT, win_height(heights))]


def swap_in(sc, pairs, first_slot, marker_slot):
    """Write pairs from first_slot on, request a swap and enable it at the marker of marker_slot."""
    clock = sc.writes(sc.clock(first_slot), pairs)
    clock = sc.write(sc.free(clock), CTRL, SWAP_REQ)
    clock = sc.read(sc.free(clock), WIN_HEIGHT)
    if clock + 2 > sc.clock(marker_slot):
        raise ValueError(f"{sc.name}: the swap does not fit before slot {marker_slot}")
    sc.swen(marker_slot - 1, 1)
    sc.swen(marker_slot + 1, 0)


def height_plan(rng, orbits):
    """A height set per orbit, every legal value of every size among them."""
    columns = []
    for values in LEGAL_HEIGHTS:
        plan = (list(values) * orbits)[:orbits]
        rng.shuffle(plan)
        columns.append(plan)
    return [tuple(int(column[n]) for column in columns) for n in range(orbits)]


def elongated_jet(et, rng, row, col, energy, sigma_row, sigma_col):
    rows = np.arange(ROWS)[:, None]
    cols = np.arange(COLUMNS)[None, :]
    shape = np.exp(-((rows - row) ** 2) / (2 * sigma_row ** 2) - ((cols - col) ** 2) / (2 * sigma_col ** 2))
    et += np.rint(energy * shape / shape.sum()).astype(np.int64)


def tall_physics(rng, kind):
    """Tower words of one crossing: sparse, physics-like or dense, with jets long in eta."""
    if kind == "sparse":
        et = pileup(rng, 0.1)
        for _ in range(rng.integers(1, 5)):
            compact_jet(et, int(rng.integers(0, ROWS)), int(rng.integers(4, 24)), int(rng.integers(30, 1024)),
                        int(rng.integers(0, 60)))
        return pack(et, rng, bad_rate=0.001)
    words = random_physics(rng, busy=kind == "dense")
    et = np.zeros((ROWS, COLUMNS), np.int64)
    for _ in range(rng.integers(1, 4 if kind == "physics" else 9)):
        elongated_jet(et, rng, rng.uniform(0, 39), rng.uniform(5, 22), rng.uniform(50, 1200), rng.uniform(1.5, 3.5),
                      rng.uniform(0.5, 1.2))
    return np.minimum((words & 0x3FF) + et, 1023) | (words & 0xC00)


def tall_sums(values, h, height):
    """Sums over every window of half width h and half height height, clipped at the edges."""
    padded = np.zeros((ROWS + 2 * height, COLUMNS + 2 * h), np.int64)
    padded[height : height + ROWS, h : h + COLUMNS] = values
    area = np.zeros((ROWS + 2 * height + 1, COLUMNS + 2 * h + 1), np.int64)
    area[1:, 1:] = padded.cumsum(axis=0).cumsum(axis=1)
    rows, cols = 2 * height + 1, 2 * h + 1
    return area[rows:, cols:] - area[:-rows, cols:] - area[rows:, :-cols] + area[:-rows, :-cols]


def scenario_tall_random(sc, crossings):
    orbit = 12
    orbits = max(6, (crossings or 192) // orbit)
    probe = np.random.default_rng(0)
    lock = slots_for([(ORBIT_LEN, orbit)] + random_config(probe) + height_pairs(SQUARE_HEIGHTS))
    sc.__init__(sc.name, SEEDS["tall_random"], lock + orbits * orbit + 2)
    rng = sc.rng
    plan = height_plan(rng, orbits)
    configure_at_lock(sc, [(ORBIT_LEN, orbit)] + random_config(rng) + height_pairs(plan[0]), lock)
    sc.swen(lock + 1, 0)
    sc.mark(lock)
    sc.number(lock, orbit)
    kinds = ("sparse", "physics", "dense")
    for k in range(lock, sc.slots):
        sc.set_towers(k, tall_physics(rng, kinds[(k - lock) % 3]))

    # Swap a new height set, pileup cap, noise and seeds in at every marker
    for n in range(1, orbits):
        marker = lock + n * orbit
        sc.mark(marker)
        pairs = height_pairs(plan[n]) + [(PU_CAP, int(rng.integers(0, 30))), (NOISE_THR, int(rng.integers(0, 3)))]
        pairs += [(SEED_THR(s), int(rng.integers(5, 40))) for s in range(3)]
        swap_in(sc, pairs, marker - orbit + 5, marker)
        sc.note(marker, f"half heights {plan[n]} swapped in")
    sc.mark(lock + orbits * orbit)
    sc.read(sc.free(sc.clock(lock + orbits * orbit, 2)), LATENCY)


def edge_cases(heights):
    """Crossings of edge-band jets for one height set, with the cases each one holds.

    Each case is (kind, size, half height, row, column, inward row), kind
    "reported" or "lost".
    """
    crossings = []

    # A jet beside a seed-passing inward neighbour and nothing else: reported at every size
    tops = list(range(0, 7))
    bottoms = list(range(ROWS - 1, ROWS - 8, -1))
    for first in range(0, 7, 2):
        et = empty()
        cases = []
        places = [(row, +1) for row in tops[first : first + 2]] + [(row, -1) for row in bottoms[first : first + 2]]
        for n, (row, inward) in enumerate(places):
            col = EDGE_COLUMNS[n % 2]
            et[row, col] = EDGE_JET
            et[row + inward, col] = EDGE_NEIGHBOUR
            for s in range(SIZES):
                cases.append(("reported", s, heights[s], row, col, row + inward))
        text = ", ".join(f"({row},{EDGE_COLUMNS[n % 2]})" for n, (row, _) in enumerate(places))
        crossings.append((et, f"jets of {EDGE_JET} at {text} beside an inward neighbour of {EDGE_NEIGHBOUR}, "
                              "the row beyond every window empty", cases))

    # The same pair with one row of energy just beyond the window of one size: lost at that size
    tops, bottoms = [], []
    for s in range(SIZES):
        height = heights[s]
        tops += [(s, row) for row in range(height)]
        bottoms += [(s, row) for row in range(ROWS - height, ROWS)]
    for first in range(0, len(tops), 2):
        et = empty()
        cases = []
        places = [(s, row, +1) for s, row in tops[first : first + 2]]
        places += [(s, row, -1) for s, row in bottoms[first : first + 2]]
        texts = []
        for n, (s, row, inward) in enumerate(places):
            col = EDGE_COLUMNS[n % 2]
            h = HALF[s]
            beyond = row + inward * (heights[s] + 1)
            et[row, col] = EDGE_JET
            et[row + inward, col] = EDGE_NEIGHBOUR
            et[beyond, col - h : col + h + 1] = EDGE_ROW_ET
            cases.append(("lost", s, heights[s], row, col, row + inward))
            texts.append(f"({row},{col}) size {s} row {beyond}")
        crossings.append((et, "jets lost to their inward neighbour, energy on the row beyond: " + ", ".join(texts),
                          cases))

    # Design review finding 19: neighbours of ET 2 fail the seed of 20 and impose nothing
    if heights[0] == 6:
        et = np.full((ROWS, COLUMNS), 2, np.int64)
        et[2, 10] = 100
        crossings.append((et, "finding 19: tower of 100 at (2,10) over towers of 2, size 0 at H 6",
                          [("reported", 0, 6, 2, 10, 3)]))
    return crossings


def scenario_tall_eta_edge(sc, crossings):
    orbit = 16
    sets = EDGE_HEIGHT_SETS
    pairs = [(ORBIT_LEN, orbit), (NOISE_THR, 1)] + [(SEED_THR(s), EDGE_SEED) for s in range(SIZES)]
    pairs += height_pairs(sets[0])
    lock = slots_for(pairs)
    sc.__init__(sc.name, SEEDS["tall_eta_edge"], lock + len(sets) * orbit + 2)
    configure_at_lock(sc, pairs, lock)
    sc.swen(lock + 1, 0)
    sc.mark(lock)
    sc.number(lock, orbit)
    TALL_INTENT.clear()
    for n, heights in enumerate(sets):
        first = lock + n * orbit
        if n:
            sc.mark(first)
            swap_in(sc, height_pairs(heights), first - orbit + 5, first)
        sc.note(first, f"half heights {heights}")
        placed = edge_cases(heights)
        if len(placed) > orbit:
            raise ValueError(f"tall_eta_edge: {len(placed)} crossings do not fit in an orbit")
        for k, (et, text, cases) in enumerate(placed):
            sc.set_towers(first + k, pack(et))
            sc.note(first + k, text)
            TALL_INTENT.extend((sc.clock(first + k),) + case for case in cases)
    sc.mark(lock + len(sets) * orbit)


SATURATED_EDGE_COEF = (100, 70, 50)


def window_towers(s):
    return (2 * HALF[s] + 1) * (2 * TALLEST_HEIGHTS[s] + 1)


def saturated_config():
    """Edges on both sides of the full-window sums of 1023 and 1000, a coefficient of its own per bin."""
    pairs = height_pairs(TALLEST_HEIGHTS) + [(SEED_THR(s), 100) for s in range(SIZES)]
    for s in range(SIZES):
        full, bad = 1023 * window_towers(s), 1000 * window_towers(s)
        edges = [bad - 1, bad, bad + 1, full - 1, full, full + 1, 0x1FFFF]
        pairs += [(ET_EDGE(s, e), edges[e]) for e in range(7)]
        pairs += [(COEF(s, eta, b), SATURATED_EDGE_COEF[s] + 2 * b) for eta in range(10) for b in range(8)]
    return pairs


def window_block(et, s, row, col, value, count=None):
    """Fill the H 6 window of size s at (row, col) row by row, count towers or all of them."""
    h, height = HALF[s], TALLEST_HEIGHTS[s]
    cells = [(r, c) for r in range(row - height, row + height + 1) for c in range(col - h, col + h + 1)]
    for r, c in cells[: len(cells) if count is None else count]:
        et[r, c] = value


def scenario_tall_saturated(sc, crossings):
    cases = []
    for s in range(SIZES):
        et = empty()
        window_block(et, s, 20, 13, 1023)
        cases.append((et, f"the H 6 window of size {s} at (20,13) full of saturated towers"))
    for s in range(SIZES):
        et = empty()
        window_block(et, s, 20, 13, 0x400 | 1000)
        cases.append((et, f"the H 6 window of size {s} at (20,13) full of bad towers of 1000"))
    et = empty()
    window_block(et, 2, 20, 13, 0x7FF)
    cases.append((et, "the H 6 window of size 2 at (20,13) full of saturated bad towers"))
    for s in range(SIZES):
        et = empty()
        window_block(et, s, 20, 13, 1023, 64)
        cases.append((et, f"64 saturated towers in the H 6 window of size {s} at (20,13)"))
        et = empty()
        window_block(et, s, 20, 13, 0x400 | 1000, 64)
        cases.append((et, f"64 bad towers in the H 6 window of size {s} at (20,13)"))

    # Flag towers six and seven rows from a jet whose ring fails the seed
    et = empty()
    compact_jet(et, 20, 8, 300, 60)
    compact_jet(et, 20, 19, 300, 60)
    towers_at({(26, 8): 1023, (14, 8): 0x400 | 5, (27, 19): 1023, (13, 19): 0x400 | 5}, et)
    cases.append((et, "saturated and bad towers 6 rows from a jet at (20,8) and 7 rows from one at (20,19)"))
    _directed(sc, SEEDS["tall_saturated"], cases, saturated_config())


def scenario_tall_swap(sc, crossings):
    orbit = 16
    sets = [(6, 4, 5), (2, 6, 4), (5, 3, 6), (2, 3, 4)]
    pairs = [(ORBIT_LEN, orbit), (PU_CAP, 12), (NOISE_THR, 1)] + height_pairs(sets[0])
    lock = slots_for(pairs)
    sc.__init__(sc.name, SEEDS["tall_swap"], lock + len(sets) * orbit + 2)
    rng = sc.rng
    configure_at_lock(sc, pairs, lock)
    sc.swen(lock + 1, 0)
    sc.mark(lock)
    sc.number(lock, orbit)
    for k in range(lock, sc.slots):
        sc.set_towers(k, tall_physics(rng, "physics" if k % 2 else "dense"))
    TALL_INTENT.clear()
    for n in range(1, len(sets)):
        marker = lock + n * orbit
        sc.mark(marker)
        swap_in(sc, height_pairs(sets[n]), marker - orbit + 5, marker)
        sc.note(marker - 1, f"last crossing of the orbit, half heights {sets[n - 1]}")
        sc.note(marker, f"crossing 0, half heights {sets[n]} swapped in")
        for k in (marker - 1, marker):
            sc.set_towers(k, tall_physics(rng, "dense"))
        TALL_INTENT.append((sc.clock(marker - 1), sc.clock(marker), sets[n - 1], sets[n]))
    sc.mark(lock + len(sets) * orbit)
    sc.read(sc.free(sc.clock(lock + len(sets) * orbit, 3)), STATUS)


def scenario_tall_writes(sc, crossings):
    orbit = 16
    start = 0x432
    probes = []

    # One field at a time out of its range, every value below it and above 6
    for s, h in enumerate(SQUARE_HEIGHTS):
        for value in list(range(0, h)) + list(range(7, 16)):
            probes.append((start & ~(0xF << 4 * s) | value << 4 * s, 0xF))

    # Strobes: the strobed bytes merged into the current value decide
    probes += [(0x17, 0x1), (0x65, 0x1), (0x0300, 0x2), (0x0700, 0x2), (0x72, 0x1), (0xF600, 0x2),
               (0x0135, 0x3), (0x0F0, 0xF), (0xFFFFFFFF, 0x4), (0xFFFFFFFF, 0x8), (0x000, 0x0),
               (0xFFFFF543, 0xF), (0x0000F000, 0xF)]
    transfers = 2 + 2 * len(probes)
    lock = transfers * APB_SPACING // 12 + 4
    sc.__init__(sc.name, SEEDS["tall_writes"], lock + 3 * orbit + 2)
    rng = sc.rng
    clock = sc.reads(sc.clock(0), [0x0000, WIN_HEIGHT])
    for data, strb in probes:
        clock = sc.write(sc.free(clock), WIN_HEIGHT, data, strb)
        clock = sc.read(sc.free(clock), WIN_HEIGHT)
    sc.note(0, "WIN_HEIGHT writes with fields out of range and partial strobes, each read back")

    # Lock with a swap of the last value written, then a write inside the busy window
    clock = sc.write(sc.free(clock), ORBIT_LEN, orbit)
    clock = sc.write(sc.free(clock), CTRL, SWAP_REQ)
    if clock + 2 > sc.clock(lock):
        raise ValueError("tall_writes: the probes do not fit before the lock")
    sc.swen(lock, 1)
    sc.swen(lock + 1, 0)
    sc.mark(lock)
    sc.number(lock, orbit)
    sc.note(lock, "lock, the last WIN_HEIGHT written swapped in")
    for k in range(lock, sc.slots):
        et = empty()
        for _ in range(3):
            row = int(rng.choice([0, 1, 2, 3, 4, 5, 34, 35, 36, 37, 38, 39]))
            elongated_jet(et, rng, row, rng.uniform(6, 21), rng.uniform(100, 600), 2.5, 0.8)
        et += pileup(rng, 0.3)
        sc.set_towers(k, pack(et))
    marker = sc.clock(lock)
    for offset, value in ((8, 0x666), (30, 0x543), (47, 0x666), (51, 0x654)):
        sc.write(marker + offset - sfj_model.DECISION_DELAY, WIN_HEIGHT, value)
    sc.note(lock, "WIN_HEIGHT writes decided in M+8, M+30 and M+47 of the busy window, and in M+51 after it")
    sc.reads(marker + 60, [WIN_HEIGHT, STATUS])

    # A legal value swapped in at the next marker
    swap_in(sc, height_pairs((5, 6, 4)), lock + 6, lock + orbit)
    sc.mark(lock + orbit)
    sc.note(lock + orbit, "half heights (5, 6, 4) swapped in")
    sc.mark(lock + 2 * orbit)
    sc.reads(sc.clock(lock + 2 * orbit, 4), [WIN_HEIGHT])
    sc.mark(lock + 3 * orbit)


def scenario_tall_reset(sc, crossings):
    heights = (6, 5, 4)
    pairs = [(NOISE_THR, 1), (PU_CAP, 10), (SEED_THR(0), 15), (SEED_THR(1), 20), (SEED_THR(2), 25)]
    pairs += height_pairs(heights)
    lock = slots_for(pairs)
    sc.__init__(sc.name, SEEDS["tall_reset"], lock + 30)
    rng = sc.rng
    for k in range(lock, sc.slots):
        sc.set_towers(k, tall_physics(rng, ("physics", "dense")[k % 2]))

    # Non-square heights swapped in at the lock, then a reset in traffic
    configure_at_lock(sc, pairs, lock)
    grid = sc.clock(lock)
    grid_mark(sc, grid, f"lock, half heights {heights} swapped in")
    sc.swen(lock + 2, 0)
    restart = grid_reset(sc, grid + 12 * 9 + 5, 3, "reset in traffic under half heights " + str(heights))
    sc.read(restart, WIN_HEIGHT)
    grid_mark(sc, restart, "relock in the first clock after reset, square windows")
    slot = sc.events.locate(restart)[0]
    sc.swen(slot - 1, 1)
    sc.swen(slot + 1, 0)
    sc.reads(restart + 4, [0x0000, NOISE_THR, PU_CAP, SEED_THR(2), WIN_HEIGHT, STATUS])
    align_end(sc, restart)
    TALL_INTENT.clear()
    TALL_INTENT.append((restart, heights))


def scenario_full_occupancy_tall(sc, crossings):
    count = crossings or 10000
    seed = SEEDS["full_occupancy_tall"]
    pairs = mht_pairs(*mht_tables(np.random.default_rng(seed))) + height_pairs(TALLEST_HEIGHTS)
    lock = slots_for(pairs)
    sc.__init__(sc.name, seed, lock + count + 2)
    rng = sc.rng
    pairs = mht_pairs(*mht_tables(rng)) + height_pairs(TALLEST_HEIGHTS)
    configure_at_lock(sc, pairs, lock)
    sc.mark(lock)
    sc.number(lock)
    sc.events.skew[:] = rng.integers(0, 7, COLUMNS)
    for k in range(lock, lock + count):
        if k % 2000 == 0:
            print(f"gen_scenario: crossing {k - lock}", flush=True)
        words = with_column_jets(random_physics(rng, busy=True), rng)
        if not lone_in_every_column(words):
            raise ValueError(f"full_occupancy_tall: slot {k} leaves a core column without a lone tower")
        sc.set_towers(k, words)
        if k % 500 == 0 and k > lock + 10:
            sc.read(sc.free(sc.clock(k, 6)), LATENCY)
    sc.read(sc.free(sc.clock(lock + count, 0)), LATENCY)
    sc.read(sc.free(sc.clock(lock + count, 5)), STATUS)


def scenario_accuracy_tall(sc, crossings):
    count = crossings or 10000
    probe = np.random.default_rng(0)
    lock = slots_for(accuracy_config(probe) + height_pairs(TALLEST_HEIGHTS))
    sc.__init__(sc.name, SEEDS["accuracy_tall"], lock + count + 2)
    rng = sc.rng
    configure_at_lock(sc, accuracy_config(rng) + height_pairs(TALLEST_HEIGHTS), lock)
    sc.mark(lock)
    sc.number(lock)
    for k in range(lock, lock + count):
        if (k - lock) % 2000 == 0:
            print(f"gen_scenario: crossing {k - lock}", flush=True)
        et = pileup(rng, rng.uniform(0.5, 8.0))
        for _ in range(rng.integers(1, 10)):
            if rng.random() < 0.5:
                gaussian_jet(et, rng, rng.uniform(0, 39), rng.uniform(4, 23), rng.uniform(20, 900),
                             rng.uniform(0.5, 1.6))
            else:
                elongated_jet(et, rng, rng.uniform(0, 39), rng.uniform(4, 23), rng.uniform(20, 900),
                              rng.uniform(1.5, 4.0), rng.uniform(0.5, 1.2))
        kind = rng.random()
        if kind < 0.1:
            # A row whose towers are all at or above the cap
            et[rng.integers(0, ROWS)] = np.maximum(et[rng.integers(0, ROWS)], 12) + rng.integers(0, 30, COLUMNS)
        elif kind < 0.15:
            # A large deposit for calibration overflow
            block(et, int(rng.integers(0, 29)), int(rng.integers(6, 19)), 11, 3, int(rng.integers(300, 1024)))
        sc.set_towers(k, pack(et, rng, bad_rate=0.001))


# Elongated-window cases confirmed in the model's candidates

def live_by_start(model):
    return {crossing.start: index for index, crossing in enumerate(model.live)}


def positions(model, index, s):
    return {(int(row), int(x)) for row, x in model.results[index][s][:, :2]}


def crossing_heights(model, index):
    return tuple(int(h) for h in model.configs[model.live[index].config].height)


def confirm_tall_random(model):
    problems = []
    used = {crossing_heights(model, index) for index in range(len(model.live))}
    for s, values in enumerate(LEGAL_HEIGHTS):
        missing = set(values) - {heights[s] for heights in used}
        if missing:
            problems.append(f"size {s}: half heights {sorted(missing)} never used by a crossing")
    if len(used) < 5:
        problems.append(f"only {len(used)} height sets used")
    print(f"gen_scenario: {len(used)} height sets used over {len(model.live)} crossings", flush=True)
    return problems


def confirm_tall_eta_edge(model):
    problems = []
    starts = live_by_start(model)
    found = set()
    for start, kind, s, height, row, col, inward in TALL_INTENT:
        where = f"crossing issued in clock {start}, size {s}, ({row},{col})"
        if start not in starts:
            problems.append(f"{where}: the crossing is not live")
            continue
        index = starts[start]
        if crossing_heights(model, index)[s] != height:
            problems.append(f"{where}: the crossing uses half height {crossing_heights(model, index)[s]}, "
                            f"intended {height}")
            continue
        seen = positions(model, index, s)
        band = row < height or row >= ROWS - height
        if kind == "reported" and (row, col) not in seen:
            problems.append(f"{where}, H {height}: the jet is not a candidate")
        elif kind == "lost" and ((row, col) in seen or (inward, col) not in seen):
            problems.append(f"{where}, H {height}: the jet is not lost to its inward neighbour ({inward},{col})")
        elif band:
            found.add((kind, s, height, row))
    for s, values in enumerate(LEGAL_HEIGHTS):
        for height in values:
            for row in list(range(height)) + list(range(ROWS - height, ROWS)):
                for kind in ("reported", "lost"):
                    if (kind, s, height, row) not in found:
                        problems.append(f"size {s}, H {height}, row {row}: no jet {kind} in the edge band")
    if ("reported", 0, 6, 2) not in found:
        problems.append("finding 19 is not confirmed")
    print(f"gen_scenario: {len(found)} edge-band cases confirmed", flush=True)
    return problems


def confirm_tall_saturated(model):
    found = {(name, s): 0 for name in ("full of saturated towers", "full of bad towers", "64 saturated towers",
                                       "64 bad towers") for s in range(SIZES)}
    for index in range(len(model.live)):
        config = model.configs[model.live[index].config]
        et, saturated, bad = corner_cases.conditioned(model.towers[index], config)
        for s in range(SIZES):
            h, height = HALF[s], config.height[s]
            if height != TALLEST_HEIGHTS[s]:
                continue
            saturated_count = tall_sums(saturated.astype(np.int64), h, height)
            bad_count = tall_sums(bad.astype(np.int64), h, height)
            for row, x, w, _, sat, suspect, _, _ in model.results[index][s]:
                if w == 1023 * window_towers(s) and saturated_count[row, x] == window_towers(s) and sat:
                    found["full of saturated towers", s] += 1
                if w == 1000 * window_towers(s) and bad_count[row, x] == window_towers(s) and suspect and not sat:
                    found["full of bad towers", s] += 1
                if saturated_count[row, x] == 64 and sat:
                    found["64 saturated towers", s] += 1
                if bad_count[row, x] == 64 and suspect:
                    found["64 bad towers", s] += 1
    problems = [f"size {s}: no jet whose H 6 window holds {name}" for (name, s), count in found.items() if not count]

    # Flag towers 6 rows from the jet at column 8 and 7 rows from the one at column 19
    reach = [False, False]
    for index in range(len(model.live)):
        for s in range(SIZES):
            flags = {(int(row), int(x)): (bool(sat), bool(suspect))
                     for row, x, _, _, sat, suspect, _, _ in model.results[index][s]}
            reach[0] |= flags.get((20, 8)) == (True, True) and s == SIZES - 1
            reach[1] |= flags.get((20, 19)) == (False, False) and s == SIZES - 1
    if not all(reach):
        problems.append("the jets at (20,8) and (20,19) do not show the flag reach of 6 rows")
    return problems


def confirm_tall_swap(model):
    problems = []
    starts = live_by_start(model)
    for before, after, old, new in TALL_INTENT:
        for start, used, other in ((before, old, new), (after, new, old)):
            index = starts.get(start)
            if index is None:
                problems.append(f"the crossing issued in clock {start} is not live")
                continue
            if crossing_heights(model, index) != used:
                problems.append(f"the crossing issued in clock {start} uses {crossing_heights(model, index)}, "
                                f"intended {used}")
            config = model.configs[model.live[index].config]
            et = corner_cases.conditioned(model.towers[index], config)[0]
            for s in range(SIZES):
                if used[s] == other[s]:
                    continue
                jets = model.results[index][s]
                sums = tall_sums(et, HALF[s], other[s])
                if not any(sums[row, x] != w for row, x, w in jets[:, :3]):
                    problems.append(f"the crossing issued in clock {start}, size {s}: no jet whose window sum "
                                    f"changes with the other height set")
    return problems


def confirm_tall_reset(model):
    problems = []
    restart, heights = TALL_INTENT[0]
    before = [i for i, c in enumerate(model.live) if c.start < restart]
    after = [i for i, c in enumerate(model.live) if c.start >= restart]
    if not before or not after:
        return ["no live crossing on one side of the reset"]
    if any(crossing_heights(model, i) != heights for i in before):
        problems.append(f"a crossing before the reset does not use half heights {heights}")
    if any(crossing_heights(model, i) != SQUARE_HEIGHTS for i in after):
        problems.append("a crossing after the reset does not use square windows")
    changed = 0
    for index in after:
        config = model.configs[model.live[index].config]
        et = corner_cases.conditioned(model.towers[index], config)[0]
        for s in range(SIZES):
            sums = tall_sums(et, HALF[s], heights[s])
            changed += sum(int(sums[row, x] != w) for row, x, w in model.results[index][s][:, :3])
    if not changed:
        problems.append("no jet after the reset whose window sum differs under the heights before it")
    return problems


# Key pairs with wide window sums

# Towers below the seed of 1000 fill the windows and never compete.
KEY_SEED = 1000
KEY_FILL = KEY_SEED - 1
KEY_CENTRE_MAX = 1022
KEY_TOP = 11
# Sum bits 0 to 3 share a part of the key with the top of the centre ET
KEY_FINE = 4
# Lowest key bit of each part of the comparison, the centre ET in key bits 0 to 9
KEY_PARTS = (0, 7, 14, 21)
KEY_HEIGHT_SETS = [SQUARE_HEIGHTS, TALLEST_HEIGHTS, (4, 5, 5)]
KEY_ORBIT = 16
# Place of the later position B from the earlier position A, rows and columns
KEY_OFFSETS = [(0, 1), (0, 2)] + [(rows, cols) for rows in (1, 2) for cols in range(-2, 3)]
# Kind, winner and whether the greater sum takes one of the three highest values of bits 11
# to 16 that its window can hold
KEY_KINDS = [("a", "equal", False), ("a", "equal", True),
             ("b", "earlier", False), ("b", "later", False), ("b", "earlier", True), ("b", "later", True),
             ("c", "sum earlier", False), ("c", "sum later", True), ("c", "low sum earlier", True),
             ("c", "low sum later", False), ("c", "centre earlier", True), ("c", "centre later", False),
             ("d", "earlier", True), ("d", "later", False), ("d", "centre earlier", False), ("d", "centre later", True)]
# Pairs placed by the last plateau_wide run, confirmed in the model's candidates
KEY_INTENT = []


def window_cells(row, col, h, height):
    rows = range(max(row - height, 0), min(row + height, ROWS - 1) + 1)
    return {(r, c) for r in rows for c in range(col - h, col + h + 1)}


def key_split(total_one, total_other, only_one, only_other, common):
    """Filler sums of the cells of one window only, of the other only and of both, or None."""
    low = max(0, total_one - KEY_FILL * only_one, total_other - KEY_FILL * only_other)
    high = min(KEY_FILL * common, total_one, total_other)
    if low > high:
        return None
    shared = (low + high) // 2
    return total_one - shared, total_other - shared, shared


def key_draw(rng, kind, variant, high, winner_only, common):
    """Window sums and centre ETs of the winner and the loser of one pair."""
    centre = int(rng.integers(KEY_SEED, KEY_CENTRE_MAX + 1))
    high_centre = int(rng.integers(KEY_SEED + 1, KEY_CENTRE_MAX + 1))
    low_centre = int(rng.integers(KEY_SEED, high_centre))
    top_cap = (KEY_FILL * (winner_only + common) + 2 * KEY_CENTRE_MAX) >> KEY_TOP
    step_cap = max(1, KEY_FILL * winner_only >> KEY_TOP)
    if top_cap < 1:
        return None
    least_top = max(1, top_cap - 2) if high else 1
    low_bits = int(rng.integers(0, 1 << KEY_TOP))
    if kind == "a" or (kind == "c" and variant.startswith("centre")):
        sum_ = int(rng.integers(least_top << KEY_TOP, (top_cap + 1) << KEY_TOP))
        if kind == "a":
            return sum_, centre, sum_, centre
        return sum_, high_centre, sum_, low_centre
    if kind == "c":
        top = int(rng.integers(least_top, top_cap + 1)) << KEY_TOP
        if variant.startswith("low"):
            shared = int(rng.integers(0, 1 << KEY_TOP)) >> KEY_FINE << KEY_FINE
            high_bits = shared + int(rng.integers(1, 1 << KEY_FINE))
            low_bits = shared + int(rng.integers(0, high_bits - shared))
        else:
            high_bits = int(rng.integers(1 << KEY_FINE, 1 << KEY_TOP))
            low_bits = int(rng.integers(0, high_bits >> KEY_FINE << KEY_FINE))
        return top + high_bits, centre, top + low_bits, centre
    step = int(rng.integers(1, min(step_cap, top_cap) + 1))
    top = int(rng.integers(max(step, least_top), top_cap + 1))
    if kind == "b":
        return top << KEY_TOP | low_bits, centre, (top - step) << KEY_TOP | low_bits, centre
    high_bits = int(rng.integers(1, 1 << KEY_TOP))
    low_bits = int(rng.integers(0, high_bits))
    if variant.startswith("centre"):
        return top << KEY_TOP | low_bits, low_centre, (top - step) << KEY_TOP | high_bits, high_centre
    return top << KEY_TOP | low_bits, centre, (top - step) << KEY_TOP | high_bits, centre


def key_fill(et, cells, total):
    cells = sorted(cells)
    base, extra = divmod(total, len(cells)) if cells else (0, 0)
    for n, (row, col) in enumerate(cells):
        et[row, col] = base + (n < extra)


def key_place(rng, et, used, case, offset, h, height):
    """Place one pair where its windows meet no other pair's; returns (A, B, winner) or None."""
    kind, variant, high = case
    rows, cols = offset
    core = range(sfj_model.CORE_FIRST, sfj_model.CORE_FIRST + sfj_model.CORE_COLS)
    places = [(row, col) for row in range(ROWS - rows) for col in core if col + cols in core]
    start = int(rng.integers(len(places)))
    for first in places[start:] + places[:start]:
        second = (first[0] + rows, first[1] + cols)
        cells_a, cells_b = window_cells(*first, h, height), window_cells(*second, h, height)
        if any(used[cell] for cell in cells_a | cells_b):
            continue
        seeds = {first, second}
        only_a, only_b = cells_a - cells_b - seeds, cells_b - cells_a - seeds
        common = (cells_a & cells_b) - seeds
        earlier = kind == "a" or variant.endswith("earlier")
        winner_only, loser_only = (only_a, only_b) if earlier else (only_b, only_a)
        for _ in range(50):
            drawn = key_draw(rng, kind, variant, high, len(winner_only), len(common))
            if drawn is None:
                break
            sum_w, centre_w, sum_l, centre_l = drawn
            split = key_split(sum_w - centre_w - centre_l, sum_l - centre_w - centre_l, len(winner_only),
                              len(loser_only), len(common))
            if split is None:
                continue
            for cells, total in zip((winner_only, loser_only, common), split):
                key_fill(et, cells, total)
            winner, loser = (first, second) if earlier else (second, first)
            et[winner], et[loser] = centre_w, centre_l
            for cell in cells_a | cells_b:
                used[cell] = True
            return first, second, winner
    return None


def key_crossings(rng, s, heights):
    """Crossings of key pairs of size s under a height set, with the pairs each one holds."""
    h, height = HALF[s], heights[s]
    offsets = list(KEY_OFFSETS)
    rng.shuffle(offsets)
    pending = [(case, offsets[n % len(offsets)]) for n, case in enumerate(KEY_KINDS)]
    crossings = []
    while pending:
        et = empty()
        used = np.zeros((ROWS, COLUMNS), bool)
        pairs = []
        for case, offset in list(pending):
            if len(pairs) == sfj_model.LIST_LENGTH:
                break
            placed = key_place(rng, et, used, case, offset, h, height)
            if placed:
                pending.remove((case, offset))
                pairs.append(case[:2] + placed)
        if not pairs:
            raise ValueError(f"plateau_wide: no pair of size {s} fits at half height {height}")
        crossings.append((et, pairs))
    return crossings


def scenario_plateau_wide(sc, crossings):
    rng = np.random.default_rng(SEEDS["plateau_wide"])
    sets = KEY_HEIGHT_SETS

    # Lock with the seed thresholds and the first height set
    pairs = [(ORBIT_LEN, KEY_ORBIT)] + [(SEED_THR(s), KEY_SEED) for s in range(SIZES)] + height_pairs(sets[0])
    lock = slots_for(pairs)
    sc.__init__(sc.name, SEEDS["plateau_wide"], lock + len(sets) * KEY_ORBIT + 2)
    configure_at_lock(sc, pairs, lock)
    sc.swen(lock + 1, 0)
    sc.mark(lock)
    sc.number(lock, KEY_ORBIT)

    # Swap in each height set at a marker and fill its orbit with pairs
    KEY_INTENT.clear()
    for n, heights in enumerate(sets):
        first = lock + n * KEY_ORBIT
        if n:
            sc.mark(first)
            swap_in(sc, height_pairs(heights), first - KEY_ORBIT + 5, first)
        sc.note(first, f"half heights {heights}")
        placed = [(s, et, pairs) for s in range(SIZES) for et, pairs in key_crossings(rng, s, heights)]
        if len(placed) > KEY_ORBIT:
            raise ValueError(f"plateau_wide: {len(placed)} crossings do not fit in an orbit")
        for k, (s, et, pairs) in enumerate(placed):
            sc.set_towers(first + k, pack(et))
            sc.note(first + k, f"size {s} at half height {heights[s]}: " + ", ".join(
                f"{kind} {variant} {first_place}-{second}" for kind, variant, first_place, second, _ in pairs))
            KEY_INTENT.extend((sc.clock(first + k), s, heights[s]) + pair for pair in pairs)
    sc.mark(lock + len(sets) * KEY_ORBIT)


def key_holds(kind, variant, winner, loser):
    """True when the keys (W, centre ET) of winner and loser are of the intended kind."""
    (sum_w, centre_w), (sum_l, centre_l) = winner, loser
    top_w, top_l = sum_w >> KEY_TOP, sum_l >> KEY_TOP
    low_w, low_l = sum_w & (1 << KEY_TOP) - 1, sum_l & (1 << KEY_TOP) - 1
    if kind == "a":
        return sum_w == sum_l and top_w > 0 and centre_w == centre_l
    if kind == "b":
        return top_w > top_l and low_w == low_l and centre_w == centre_l
    if kind == "c" and variant.startswith("centre"):
        return sum_w == sum_l and top_w > 0 and centre_w > centre_l
    if kind == "c" and variant.startswith("low"):
        return top_w == top_l > 0 and low_w >> KEY_FINE == low_l >> KEY_FINE and low_w > low_l and centre_w == centre_l
    if kind == "c":
        return top_w == top_l > 0 and low_w >> KEY_FINE > low_l >> KEY_FINE and centre_w == centre_l
    if variant.startswith("centre"):
        return top_w > top_l and low_w < low_l and centre_w < centre_l
    return top_w > top_l and low_w < low_l and centre_w == centre_l


def confirm_plateau_wide(model):
    problems = []
    starts = live_by_start(model)
    found = {(s, kind): 0 for s in range(SIZES) for kind in "abcd"}
    deciding = {(s, part): 0 for s in range(SIZES) for part in range(len(KEY_PARTS))}
    across = 0
    for start, s, height, kind, variant, first, second, winner in KEY_INTENT:
        loser = second if winner == first else first
        where = f"crossing issued in clock {start}, size {s}, {kind} {variant} {first}-{second}"
        index = starts.get(start)
        if index is None:
            problems.append(f"{where}: the crossing is not live")
            continue
        if crossing_heights(model, index)[s] != height:
            problems.append(f"{where}: half height {crossing_heights(model, index)[s]}, intended {height}")
            continue
        config = model.configs[model.live[index].config]
        et = corner_cases.conditioned(model.towers[index], config)[0]
        sums = tall_sums(et, HALF[s], height)
        seed = et >= config.seed[s]
        keys = {place: (int(sums[place]), int(et[place])) for place in (first, second)}

        # Check that the pair competes alone
        rivals = [(r, c) for place in (first, second)
                  for r in range(max(place[0] - 2, 0), min(place[0] + 2, ROWS - 1) + 1)
                  for c in range(place[1] - 2, place[1] + 3)
                  if seed[r, c] and (r, c) not in (first, second)]
        if not (seed[first] and seed[second]) or rivals:
            problems.append(f"{where}: seed-passing positions {sorted(set(rivals))} beside the pair, "
                            f"seeds {bool(seed[first])} and {bool(seed[second])}")
            continue

        # Check the kind and the winner from the keys
        if not key_holds(kind, variant, keys[winner], keys[loser]):
            problems.append(f"{where}: keys {keys[first]} and {keys[second]} are not of the intended kind")
            continue
        if (first if keys[first] >= keys[second] else second) != winner:
            problems.append(f"{where}: the keys {keys[first]} and {keys[second]} do not make {winner} the winner")
            continue

        # Check the model's candidates
        seen = positions(model, index, s)
        if winner not in seen or loser in seen:
            problems.append(f"{where}: candidates hold {winner} {winner in seen} and {loser} {loser in seen}")
            continue
        for size in range(SIZES):
            if len(model.results[index][size]) > sfj_model.LIST_LENGTH:
                problems.append(f"{where}: {len(model.results[index][size])} candidates of size {size}")
        found[s, kind] += 1
        across += first[0] // 4 != second[0] // 4

        # Count the part of the key that decides
        apart = (keys[first][0] << 10 | keys[first][1]) ^ (keys[second][0] << 10 | keys[second][1])
        if apart:
            deciding[s, sum(apart >> low > 0 for low in KEY_PARTS[1:])] += 1
    for s in range(SIZES):
        counts = ", ".join(f"{kind} {found[s, kind]}" for kind in "abcd")
        parts = ", ".join(f"{deciding[s, part]}" for part in range(len(KEY_PARTS)))
        print(f"gen_scenario: size {s}: key decisions {counts}; decided in parts 0 to 3: {parts}", flush=True)
        problems += [f"size {s}: no decision in part {part} of the key" for part in range(len(KEY_PARTS))
                     if not deciding[s, part]]
    print(f"gen_scenario: {across} pairs across a row-group boundary", flush=True)
    for s in range(SIZES):
        intended = sum(1 for case in KEY_INTENT if case[1] == s)
        if sum(found[s, kind] for kind in "abcd") != intended:
            problems.append(f"size {s}: {sum(found[s, kind] for kind in 'abcd')} of {intended} pairs confirmed")
    return problems


# Registers without a crossing

def scenario_no_crossing(sc, crossings):
    sc.__init__(sc.name, SEEDS["no_crossing"], 210)
    rng = sc.rng
    events = sc.events

    # Send lane frames with jets and faults, and never an orbit marker
    sc.number(0)
    for k in range(sc.slots):
        et = pileup(rng, 0.5)
        compact_jet(et, int(rng.integers(0, 40)), int(rng.integers(6, 22)), 300, 60)
        sc.set_towers(k, pack(et))
    events.skew[:] = rng.integers(0, 7, events.skew.shape)
    events.off[:, 3] = True
    events.crcbad[:, 5] = True
    events.hdrm[:, 9] = 0x00
    events.hdrx[:, 11] = 7
    events.trlm[:, 13] = 0x00
    sc.swen(0, 1)
    sc.note(0, "lane frames with jets, lanes 3, 5, 9, 11 and 13 faulty, swap_enable high, no orbit marker")

    # Read the status, counters and spy registers while unlocked
    status = [0x0000, CTRL, STATUS, ORBIT_LEN, CROSSING, ORBIT_COUNT, LATENCY, MARKER_ERRORS]
    counters = [MISS_CNT(i) for i in range(LANES)] + [MISM_CNT(i) for i in range(LANES)]
    counters += [CRC_CNT(i) for i in range(LANES)]
    spy = [SPY_CTRL, SPY_CMD, SPY_STATUS, SPY_PLAY] + [SPY_TAG(i) for i in range(8)]
    clock = sc.reads(sc.clock(0), status + counters + spy)

    # Write part of the configuration and read it back
    pairs = [(NOISE_THR, 3), (PU_CAP, 40), (SEED_THR(1), 25), (SUM_THR(2), 300), (CNT_THR(0, 3), 900),
             (ET_EDGE(1, 4), 0x155AA), (MASK(4), int(rng.integers(0, 1 << 32))), (COEF(2, 9, 7), 0x810),
             (MHT_COS(5), 0x801), (MHT_SIN(10), 0x7FF), (WIN_HEIGHT, win_height((5, 4, 6))),
             (EG_THR, 0x123), (TAU_EM_ISO, 0x2AAA), (ORBIT_LEN, 20), (SPY_CTRL, spy_ctrl(4, 9)),
             (SPY_PLAY, spy_play(2, 3, 5))]
    clock = sc.writes(sc.free(clock), pairs)
    clock = sc.reads(sc.free(clock), [addr for addr, _ in pairs])
    sc.note(sc.events.locate(clock)[0], "configuration written and read back")

    # Request a swap, a resync and both clears, none of which issues a crossing
    for bits in (SWAP_REQ, RESYNC, LAT_CLEAR, CNT_CLEAR):
        clock = sc.write(sc.free(clock), CTRL, bits)
        clock = sc.reads(sc.free(clock + 4), [STATUS, CROSSING, ORBIT_COUNT, LATENCY, MARKER_ERRORS,
                                              MISS_CNT(3), CRC_CNT(5), MISM_CNT(HAD_LANE0 + 11)])

    # Arm the spy, which finds no crossing to record, then stop it
    clock = sc.write(sc.free(clock), SPY_CMD, ARM)
    clock = sc.reads(sc.free(clock + 4), [SPY_STATUS])
    clock = sc.reads(sc.free(clock + 60), [SPY_STATUS, STATUS])
    clock = sc.write(sc.free(clock), SPY_CMD, STOP)
    clock = sc.reads(sc.free(clock + 4), [SPY_STATUS] + [SPY_TAG(i) for i in range(8)])
    clock = sc.reads(sc.free(clock), counters)

    # Reset with the swap pending, then read the reset values in the first clock after it
    slot = sc.events.locate(clock)[0] + 2
    sc.reset_at(slot, 4, 6)
    sc.note(slot, "reset with a swap pending and the spy frozen")
    clock = sc.reads(sc.clock(slot, 10), [STATUS, SPY_STATUS] + [addr for addr, _ in pairs] + status)
    clock = sc.reads(sc.free(clock), counters[::7])
    if sc.events.locate(clock)[0] >= sc.slots - 2:
        raise ValueError("no_crossing: reads do not fit")


def confirm_no_crossing(model):
    problems = []
    if model.crossings:
        problems.append(f"the model issues {len(model.crossings)} crossings")
    if not model.responses:
        problems.append("the model gives no APB response to compare")
    return problems


def confirm_resync_relock_62(model):
    """Relocks in P+62, P+62, P+66 and P+62, each crossing 0 clean and with jets."""
    problems = []
    starts = [crossing.start for crossing in model.live]
    gaps = [(index, starts[index] - starts[index - 1]) for index in range(1, len(starts))
            if starts[index] - starts[index - 1] != 12]
    if [gap for _, gap in gaps] != [62, 62, 66, 62]:
        problems.append(f"relocks {[gap for _, gap in gaps]} clocks after P, expected [62, 62, 66, 62]")

    # Crossing 0 after each relock
    words = model.streams.words
    for number, (index, gap) in enumerate(gaps, 1):
        crossing = model.live[index]
        if crossing.xnum != 0:
            problems.append(f"relock {number} issues crossing {crossing.xnum}")
        if not model.streams.marker[crossing.start]:
            problems.append(f"relock {number} in clock {crossing.start} has no marker")
        for s in range(3):
            if not len(model.results[index][s]):
                problems.append(f"relock {number}: crossing 0 holds no jet of size {s}")
        window = (words[crossing.start : crossing.start + 7] >> np.uint64(40)) & np.uint64(0xFF)
        skews = set(np.argmax(window == 0xA5, axis=0).tolist())
        wanted = {2} if gap == 66 else set(range(7)) if number == len(gaps) else {0}
        if skews != wanted:
            problems.append(f"relock {number}: skews {sorted(skews)}, expected {sorted(wanted)}")

    # No lane flag in a crossing whose lanes were sent
    end = model.events.slot_clock(len(model.events.slots))
    for index, crossing in enumerate(model.live):
        if crossing.start + 11 < end and any(int(model.out[index, 0, lane]) for lane in (1, 2, 3)):
            problems.append(f"crossing {crossing.xnum} issued in clock {crossing.start} has a lane flag")
    return problems


# Height swaps at ORBIT_LEN 1

ORBIT1_TALL = (4, 5, 6)
ORBIT1_PU_CAP = 12
# Issue clocks of the two swapping markers and the end of the slot grid
ORBIT1_INTENT = []


def orbit1_physics(rng, dense):
    """Pileup of at least 1 in every tower, jets long in eta and round ones."""
    et = pileup(rng, 2.5) + 1
    for _ in range(rng.integers(6, 10) if dense else rng.integers(2, 5)):
        elongated_jet(et, rng, rng.uniform(0, 39), rng.uniform(5, 22), rng.uniform(80, 1200), rng.uniform(1.5, 3.5),
                      rng.uniform(0.5, 1.2))
    for _ in range(rng.integers(1, 4)):
        gaussian_jet(et, rng, rng.uniform(2, 37), rng.uniform(6, 21), rng.uniform(60, 700), rng.uniform(0.6, 1.2))
    return pack(et)


def scenario_orbit1_height_swap(sc, crossings):
    pairs = [(ORBIT_LEN, 1), (PU_CAP, ORBIT1_PU_CAP), (NOISE_THR, 1)]
    lock = slots_for(pairs)
    first = lock + 6
    second = first + 36
    sc.__init__(sc.name, SEEDS["orbit1_height_swap"], second + 30)
    rng = sc.rng

    # Lock with ORBIT_LEN 1 and the pileup cap swapped in
    # ORBIT_LEN is written before the lock, so the counter takes 1 at the
    # locking marker and every orbit, the first one included, is a single
    # crossing: every crossing is crossing 0 and every phase 0 expects a
    # marker. Written after the lock, it would take effect only at the wrap
    # that ends a first orbit of 3,564 crossings.
    configure_at_lock(sc, pairs, lock)
    sc.number(lock, 1)
    dense = {first - 1, first, second - 1, second}
    for k in range(lock, sc.slots):
        sc.mark(k)
        sc.set_towers(k, orbit1_physics(rng, k in dense))
    sc.note(lock, "ORBIT_LEN 1, a marker in phase 0 of every slot, swap_enable stays high")

    # Request the tall set with swap_enable already high
    # The lock's busy window ends in phase 1 of slot lock + 4, so the
    # write lands in the shadow copy and joins the next marker's swap.
    clock = sc.write(sc.clock(first - 1), WIN_HEIGHT, win_height(ORBIT1_TALL))
    clock = sc.write(sc.free(clock), CTRL, SWAP_REQ)
    sc.read(sc.free(clock), STATUS)
    marker = sc.clock(first)
    sc.note(first, f"half heights {ORBIT1_TALL} swapped in")
    for offset in (1, 5, 46, 50):
        sc.read(marker + offset, STATUS)
    sc.read(marker + 9, WIN_HEIGHT)

    # Hold the square set over two markers with swap_enable low
    sc.swen(first + 5, 0)
    clock = sc.write(sc.clock(second - 3, 2), WIN_HEIGHT, win_height(SQUARE_HEIGHTS))
    clock = sc.write(sc.free(clock), CTRL, SWAP_REQ)
    clock = sc.read(sc.free(clock), STATUS)
    sc.read(sc.free(clock), WIN_HEIGHT)
    sc.read(sc.clock(second - 1, 4), STATUS)

    # Raise swap_enable in the clock of a marker
    # The event file changes swap_enable only in phase 0, which holds a
    # marker in every slot at ORBIT_LEN 1, so the swap happens in the clock
    # in which swap_enable rises.
    sc.swen(second, 1)
    marker = sc.clock(second)
    sc.note(second, f"half heights {SQUARE_HEIGHTS} swapped back in")
    for offset in (1, 5, 46, 50):
        sc.read(marker + offset, STATUS)
    sc.read(marker + 9, WIN_HEIGHT)

    # Read the timing registers at the end
    clock = sc.reads(sc.clock(sc.slots - 4, 3), (MARKER_ERRORS, CROSSING, ORBIT_COUNT))
    if clock > sc.clock(sc.slots - 1):
        raise ValueError("orbit1_height_swap: reads do not fit")
    ORBIT1_INTENT[:] = [sc.clock(first), sc.clock(second), sc.clock(sc.slots)]


def confirm_orbit1_height_swap(model):
    problems = []
    first, second, end = ORBIT1_INTENT
    inside = [(index, c) for index, c in enumerate(model.live) if c.start < end]
    if sum(c.start >= first for _, c in inside) < 60:
        problems.append("fewer than 60 crossings after the first swap")
    boundary = {first - 12, first, second - 12, second}
    for index, crossing in inside:
        where = f"the crossing issued in clock {crossing.start}"
        intended = ORBIT1_TALL if first <= crossing.start < second else SQUARE_HEIGHTS
        used = crossing_heights(model, index)
        if crossing.xnum != 0:
            problems.append(f"{where} is crossing {crossing.xnum}")
        if used != intended:
            problems.append(f"{where} uses half heights {used}, intended {intended}")
        config = model.configs[crossing.config]
        et = corner_cases.conditioned(model.towers[index], config)[0]

        # Check the pileup in every row and its share in the jets
        if config.pu_cap != ORBIT1_PU_CAP:
            problems.append(f"{where} has PU_CAP {config.pu_cap}")
        below = np.where(et < config.pu_cap, et, 0)
        if not below.sum(axis=1).all():
            problems.append(f"{where} has a row without pileup below the cap")
        jets = [model.results[index][s] for s in range(SIZES)]
        if not any((fields[:, 6] < fields[:, 2] << 14).any() for fields in jets):
            problems.append(f"{where} has no jet whose ET the pileup lowers")

        # Check that the crossings beside a swap tell the two sets apart
        if crossing.start in boundary:
            other = ORBIT1_TALL if used == SQUARE_HEIGHTS else SQUARE_HEIGHTS
            for s in range(SIZES):
                sums = tall_sums(et, HALF[s], other[s])
                if not any(sums[row, x] != w for row, x, w in jets[s][:, :3]):
                    problems.append(f"{where}, size {s}: no jet whose window sum changes with the other set")
    print(f"gen_scenario: {len(inside)} crossings checked for crossing 0, heights and pileup", flush=True)
    return problems


SCENARIOS = {
    "basic": scenario_basic,
    "random": scenario_random,
    "full_occupancy": scenario_full_occupancy,
    "lone_tower": scenario_lone_tower,
    "compact_jet": scenario_compact_jet,
    "plateau": scenario_plateau,
    "eta_edge": scenario_eta_edge,
    "core_halo": scenario_core_halo,
    "pileup_above": scenario_pileup_above,
    "lane_errors": scenario_lane_errors,
    "stuck_tower": scenario_stuck_tower,
    "swap_badcrc": scenario_swap_badcrc,
    "swap_enable": scenario_swap_enable,
    "marker_errors": scenario_marker_errors,
    "marker_saturate": scenario_marker_saturate,
    "orbit_wrap": scenario_orbit_wrap,
    "resync": scenario_resync,
    "reset_mid": scenario_reset_mid,
    "registers": scenario_registers,
    "accuracy": scenario_accuracy,
    "review_lone_tower": scenario_review_lone_tower,
    "review_eta_edge": scenario_review_eta_edge,
    "review_badcrc_reach": scenario_review_badcrc_reach,
    "review_resync": scenario_review_resync,
    "spy_roundtrip": scenario_spy_roundtrip,
    "spy_trigger_xnum": scenario_spy_trigger_xnum,
    "spy_trigger_err": scenario_spy_trigger_err,
    "spy_orbit_wrap": scenario_spy_orbit_wrap,
    "spy_apb": scenario_spy_apb,
    "counters": scenario_counters,
    "counters_saturate": scenario_counters_saturate,
    "spy_play_stop": scenario_spy_play_stop,
    "spy_undefined": scenario_spy_undefined,
    "shadow_hold": scenario_shadow_hold,
    "reset_frame": scenario_reset_frame,
    "reset_spy": scenario_reset_spy,
    "reset_apb": scenario_reset_apb,
    "reset_config": scenario_reset_config,
    "list_ties": scenario_list_ties,
    "maxima_edges": scenario_maxima_edges,
    "calib_bins": scenario_calib_bins,
    "suspect_reach": scenario_suspect_reach,
    "register_read_edges": scenario_register_read_edges,
    "mht_random": scenario_mht_random,
    "mht_colsum": scenario_mht_colsum,
    "mht_swap": scenario_mht_swap,
    "mht_threshold": scenario_mht_threshold,
    "mht_reset": scenario_mht_reset,
    "mht_table_readback": scenario_mht_table_readback,
    "counters_saturate_long": scenario_counters_saturate_long,
}
SEEDS = {name: number for number, name in enumerate(SCENARIOS, 1)}

# Key pairs, with a seed of their own
SCENARIOS["plateau_wide"] = scenario_plateau_wide
SEEDS["plateau_wide"] = 89

# Elongated windows, with seeds of their own
TALL_SCENARIOS = {
    "tall_random": (scenario_tall_random, 80),
    "tall_eta_edge": (scenario_tall_eta_edge, 81),
    "tall_saturated": (scenario_tall_saturated, 82),
    "tall_swap": (scenario_tall_swap, 83),
    "tall_writes": (scenario_tall_writes, 84),
    "tall_reset": (scenario_tall_reset, 85),
    "full_occupancy_tall": (scenario_full_occupancy_tall, 86),
    "accuracy_tall": (scenario_accuracy_tall, 87),
}
SCENARIOS.update({name: function for name, (function, _) in TALL_SCENARIOS.items()})
SEEDS.update({name: seed for name, (_, seed) in TALL_SCENARIOS.items()})
SCENARIOS["no_crossing"] = scenario_no_crossing
SEEDS["no_crossing"] = 122
SCENARIOS["resync_relock_62"] = scenario_resync_relock_62
SEEDS["resync_relock_62"] = 162
SCENARIOS["orbit1_height_swap"] = scenario_orbit1_height_swap
SEEDS["orbit1_height_swap"] = 131
SCENARIOS["reset_apb_held"] = scenario_reset_apb_held
SEEDS["reset_apb_held"] = 130

# Corner cases that the model must find in a scenario, at every window size
CORNER_CASES = {
    "list_ties": ["group of 12", "list drops jets", "later group pushes a listed jet out",
                  "tie across groups, both listed", "tie across groups at places 12 and 13",
                  "tie in a group by eta", "tie in a group by phi", "tie in a group at places 12 and 13"],
    "maxima_edges": ["plateau with one candidate", "plateau across row groups", "seed-gated neighbour at an eta edge",
                     "row 0", "row 39", "column 6", "column 21", "pileup above the window sum",
                     "pileup equal to the window sum"],
    "calib_bins": [f"ET bin {b}" for b in range(8)] + [f"eta bin {g}" for g in range(10)] + [
        "every ET bin in every eta bin", "tie of different window sums at places 12 and 13",
        "calibrated ET overflow with its flag",
        "calibrated ET of 16383 without overflow", "overflow by rounding half to even",
        "counts in every threshold band", "count exactly at a threshold",
        "sum threshold with jets on both sides", "sum threshold met exactly"],
    "suspect_reach": ["bad CRC at x-h-2 flags", "bad CRC at x+h+2 flags", "bad CRC at x-h-3 does not flag",
                      "bad CRC at x+h+3 does not flag", "saturated halo tower flags a core jet"],
    "swap_badcrc": ["swap on a crossing with a bad CRC"],
    "swap_enable": ["swap request held by swap_enable low"],
}


# Missing-HT cases confirmed in the model's output

def counted_jets(model, index, s):
    """Candidates of a live crossing and size, with whether SUM_THR counts them."""
    jets = model.results[index][s]
    config = model.configs[model.live[index].config]
    return jets, jets[:, 3] >= config.sum_thr[s]


def mht_flag(model, index, s):
    return bool(int(model.out[index, 8, s]) >> 63)


def confirm_mht_colsum(model):
    problems = []
    for s in range(3):
        found = 0
        for index, crossing in enumerate(model.live):
            config = model.configs[crossing.config]
            for c in np.flatnonzero(model.colsums[index, s] > 1 << 17):
                if config.mht_cos_codes[c] == MHT_NEGATIVE_MOST and config.mht_sin_codes[c] == MHT_POSITIVE_MOST:
                    found += 1
        if found < len(MHT_COLSUM_COLUMNS):
            problems.append(f"size {s}: {found} column sums above 2^17 under -2.0 and 2047/1024, "
                            f"expected at least {len(MHT_COLSUM_COLUMNS)}")
    return problems


def confirm_mht_threshold(model):
    problems = []
    for s in range(3):
        at = below = flag_counted = flag_clear = False
        for index in range(len(model.live)):
            jets, counted = counted_jets(model, index, s)
            threshold = model.configs[model.live[index].config].sum_thr[s]
            at |= bool((counted & (jets[:, 3] == threshold)).any())
            below |= bool((jets[:, 3] == threshold - 1).any())
            saturated = jets[:, 4] != 0
            flag_counted |= bool((saturated & counted).any()) and mht_flag(model, index, s)
            flag_clear |= bool((saturated & ~counted).any() and not (saturated & counted).any()
                               and not mht_flag(model, index, s))
        for name, seen in (("a jet exactly at SUM_THR", at), ("a jet one LSB below SUM_THR", below),
                           ("the flag from a counted saturated jet", flag_counted),
                           ("a saturated jet below SUM_THR with the flag clear", flag_clear)):
            if not seen:
                problems.append(f"size {s}: no crossing with {name}")
    return problems


def confirm_mht_swap(model):
    columns = set(range(6, 22))
    problems = []
    pairs = [(index - 1, index) for index, crossing in enumerate(model.live)
             if index and crossing.config != model.live[index - 1].config]
    if not pairs:
        return ["no crossing after the lock changes the configuration"]
    for before, after in pairs:
        old, new = (model.configs[model.live[i].config] for i in (before, after))
        if model.live[after].xnum != 0 or model.live[before].xnum == 0:
            problems.append(f"the configuration changes at crossing {model.live[after].xnum}, not at an orbit marker")
        if old.mht_cos_codes == new.mht_cos_codes or old.mht_sin_codes == new.mht_sin_codes:
            problems.append(f"the swap at crossing index {after} leaves a table unchanged")
        for index in (before, after):
            for s in range(3):
                if set(model.results[index][s][:, 1].tolist()) != columns:
                    problems.append(f"crossing index {index}, size {s}: a core column holds no jet")
    return problems


MHT_CASES = {
    "mht_colsum": confirm_mht_colsum,
    "mht_threshold": confirm_mht_threshold,
    "mht_swap": confirm_mht_swap,
}

TALL_CASES = {
    "tall_random": confirm_tall_random,
    "tall_eta_edge": confirm_tall_eta_edge,
    "tall_saturated": confirm_tall_saturated,
    "tall_swap": confirm_tall_swap,
    "tall_reset": confirm_tall_reset,
}
TALL_CASES["orbit1_height_swap"] = confirm_orbit1_height_swap

KEY_CASES = {
    "plateau_wide": confirm_plateau_wide,
}


QUIET_CASES = {
    "no_crossing": confirm_no_crossing,
}

RELOCK_CASES = {
    "resync_relock_62": confirm_resync_relock_62,
}


# Transfers held through a reset, as (setup clock, completion clock)
HELD_INTENT = []


def confirm_reset_apb_held(model):
    responses = {response[0]: response for response in model.responses}
    problems = []
    for setup, done in HELD_INTENT:
        response = responses.get(done)
        if response is None or response[1] != 0 or response[2] != 1:
            problems.append(f"the transfer set up in clock {setup} has no PSLVERR response with PRDATA zero "
                            f"in clock {done}")
    print(f"gen_scenario: {len(HELD_INTENT) - len(problems)} of {len(HELD_INTENT)} held transfers answered "
          "in the clock after their reset", flush=True)
    return problems


HELD_CASES = {
    "reset_apb_held": confirm_reset_apb_held,
}


def _purposes():
    """One line per scenario, taken from the table in the module docstring."""
    purposes = {}
    name = None
    for line in __doc__.splitlines():
        fields = line.split()
        if len(fields) >= 3 and fields[0] in SCENARIOS and fields[1].isdigit():
            name = fields[0]
            purposes[name] = " ".join(fields[2:])
        elif name and line.startswith("    ") and fields:
            purposes[name] += " " + " ".join(fields)
        else:
            name = None
    return purposes


PURPOSE = _purposes()

# Cluster scenarios, which add themselves to the tables above
# gen_cluster imports this module, so name it first in case it runs as the main script.
sys.modules.setdefault("gen_scenario", sys.modules[__name__])
import gen_cluster  # noqa: E402


def frame_words(words):
    return " ".join(f"{int(word):016x}" for word in words)


def compare_unsplit(scenario, log=print):
    """Run the model on the split file and on one with every tower whole in the EM layer; compare the frames.

    The lane options are the same in both, so every frame of the jet path
    must be the same, beat 0 and the CRC included. Returns the problems.
    """
    if scenario.layered:
        return [f"{scenario.name} sets both layers itself, so it has no unsplit form"]
    plan = scenario.events

    # Build both files
    whole = plan.whole.copy()
    files = {}
    for name in ("split", "unsplit"):
        plan.whole[:] = whole if name == "split" else True
        files[name] = two_layers(plan, np.random.default_rng([scenario.seed, LANES]))
    plan.whole[:] = whole

    # Skip the model where the split leaves every tower as it was
    # That happens where no tower carries ET or a flag, as in the counter
    # scenarios. The model is deterministic, so equal files give equal frames.
    if np.array_equal(files["split"].towers, files["unsplit"].towers):
        log(f"gen_scenario: the split and unsplit files are the same in all {len(plan.slots)} slots "
            f"(no tower holds ET or a flag), so their jet frames are equal without a model run")
        return []

    # Run one model at a time and keep only its jet frames
    frames = []
    crossings_issued = []
    for name in ("split", "unsplit"):
        log(f"gen_scenario: running the model on the {name} towers")
        model = sfj_model.Model(files.pop(name), log=lambda text: None).run()
        frames.append(model.out.copy())
        crossings_issued.append([(crossing.start, crossing.xnum) for crossing in model.live])
        del model

    # Compare crossing by crossing and beat by beat
    if crossings_issued[0] != crossings_issued[1]:
        return [f"the split file issues {len(crossings_issued[0])} crossings, "
                f"the unsplit one {len(crossings_issued[1])}"]
    if not crossings_issued[0]:
        log("gen_scenario: neither file issues a crossing, so there is no jet frame to compare")
        return []
    split, unsplit = frames
    differ = np.flatnonzero((split != unsplit).any(axis=(1, 2)))
    problems = []
    for index in differ[:10]:
        start, xnum = crossings_issued[0][index]
        slot = (start - plan.base) // 12
        beats = [beat for beat in range(12) if (split[index, beat] != unsplit[index, beat]).any()]
        first = beats[0]
        problems.append(f"crossing {xnum} (slot {slot}, issued in clock {start}): beats {beats} differ, "
                        f"beat {first} is {frame_words(split[index, first])} on split towers and "
                        f"{frame_words(unsplit[index, first])} on unsplit ones")
    if len(differ) > 10:
        problems.append(f"{len(differ) - 10} more crossings differ")
    total = len(crossings_issued[0])
    log(f"gen_scenario: {total - len(differ)} of {total} jet frames equal on split and unsplit towers")
    return problems


def main():
    parser = argparse.ArgumentParser(description="sandflat-jf scenario generator")
    parser.add_argument("--scenario", required=True, choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, help="random seed (default: the scenario's own)")
    parser.add_argument("--out", help="event file (required unless --compare-unsplit)")
    parser.add_argument("--crossings", type=int, help="crossing count where the scenario takes one")
    parser.add_argument("--compare-unsplit", action="store_true",
                        help="also check in the model that the split towers give the frames of unsplit ones")
    args = parser.parse_args()
    if not args.out and not args.compare_unsplit:
        parser.error("--out is required unless --compare-unsplit is given")

    # Leave a cluster scenario before building it when no file is asked for
    if args.compare_unsplit and not args.out and args.scenario in gen_cluster.SCENARIOS:
        print(f"gen_scenario: {args.scenario} sets both layers itself, so it has no unsplit form", flush=True)
        return 0

    if args.seed is not None:
        SEEDS[args.scenario] = args.seed
    seed = SEEDS[args.scenario]
    print(f"gen_scenario: {args.scenario}, seed {seed}", flush=True)
    scenario = Scenario(args.scenario, seed, 0)
    SCENARIOS[args.scenario](scenario, args.crossings)
    scenario.events.comments.append("checks: " + PURPOSE[args.scenario])
    if args.out:
        scenario.write_file(args.out)

    # Compare the jet frames of split and unsplit towers
    if args.compare_unsplit:
        if scenario.layered:
            print(f"gen_scenario: {args.scenario} sets both layers itself, so it has no unsplit form", flush=True)
        else:
            problems = compare_unsplit(scenario, log=lambda text: print(text, flush=True))
            for text in problems:
                print(f"gen_scenario: ERROR: {args.scenario}: {text}", flush=True)
            if problems:
                return 1
    if not args.out:
        print("gen_scenario: no event file written, so the scenario's own cases are not confirmed", flush=True)
        return 0

    # Confirm the cluster cases in the model's cluster frames and in the reference
    if args.scenario in gen_cluster.SCENARIOS and not gen_cluster.confirm(args.scenario, scenario, args.out):
        print(f"gen_scenario: ERROR: {args.scenario} misses a cluster case", flush=True)
        return 1

    # Confirm the scenario's corner cases in the model
    if args.scenario in CORNER_CASES and not corner_cases.confirm(args.out, CORNER_CASES[args.scenario]):
        print(f"gen_scenario: ERROR: {args.scenario} misses a corner case", flush=True)
        return 1

    # Confirm the missing-HT, elongated-window, key-decision, no-crossing and relock cases in the model
    for kind, cases in (("missing-HT", MHT_CASES), ("elongated-window", TALL_CASES), ("key-decision", KEY_CASES),
                        ("no-crossing", QUIET_CASES), ("relock", RELOCK_CASES),
                        ("held-transfer", HELD_CASES)):
        if args.scenario not in cases:
            continue
        print(f"gen_scenario: running the model on {args.out} for the {kind} cases", flush=True)
        model = sfj_model.Model(sfj_events.read(args.out), log=lambda text: None).run()
        problems = cases[args.scenario](model)
        for text in problems:
            print(f"gen_scenario: ERROR: {args.scenario}: {text}", flush=True)
        if problems:
            return 1
        print(f"gen_scenario: {kind} cases of {args.scenario} found in the model", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
