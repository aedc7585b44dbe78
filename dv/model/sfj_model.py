#!/usr/bin/env python3
"""sandflat-jf reference model

Usage: sfj_model.py EVENTS EXPECT
"""

import argparse
import bisect
import os
import sys
import time
import zlib

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import sfj_events  # noqa: E402

COLUMNS = 28
LANES = 56
HAD_LANE0 = 28
FLAGS_HAD_BIT = 32
ROWS = 40
SIZES = 3
HALF = (2, 3, 4)
CORE_FIRST = 6
WINDOW_FIRST = 4
WINDOW_COLS = 20
CORE_COLS = 16
LIST_LENGTH = 12
JET_ET_MAX = 0x3FFF
TABLE_MODULUS = 1 << 17

# Frame timing in clocks after phase 0 of the crossing
NOMINAL_TRAILER = 11
LATENCY = 39
FIRST_BEAT = NOMINAL_TRAILER + LATENCY
FRAME_BEATS = 12
LAST_BEAT = FIRST_BEAT + FRAME_BEATS - 1
RESYNC_IGNORE = LAST_BEAT
SWAP_BUSY_FIRST = 2
SWAP_BUSY_LAST = 49

# Clocks from an event to the first read that sees it, where the
# specification gives no exact figure. A read whose value depends on where
# inside the range the event lands gets x nibbles.
LANE_EVENT_DELAY = range(8, 51)
# A counter preset must keep this many clocks on each side clear of resets,
# clears, reads of the counter and the update window of its lane flags.
PRESET_GUARD = 3
MARKER_ERROR_DELAY = range(2, 5)
LATENCY_DELAY = range(0, 4)
WRAP_DELAY = range(0, 3)

RECIPROCAL = np.array([0] + [((1 << 27) // n + 1) // 2 for n in range(1, COLUMNS + 1)], np.int64)

EXPECT_TITLE = "sfj-expect 2"
HELD_NOTE = "access phase held through a reset: PSLVERR, PRDATA zero, no effect"

# Registers
ID_VALUE = 0x53464A04
ORBIT_LEN_RESET = 3564
LATENCY_RESET = 0x0000FF00
SPY_CTRL_MASK = 0x0FFF0073
SPY_PLAY_MASK = 0x0FFF0077
STATUS_LOCKED, STATUS_RESYNCING, STATUS_PENDING, STATUS_BUSY = 0, 1, 2, 3
MHT_COS_FIRST = 0x0300
MHT_SIN_FIRST = 0x0340
MHT_ENTRY_MASK = 0xFFF

# Window half heights, one 4-bit field a size
WIN_HEIGHT = 0x0064
HEIGHT_RESET = 0x00000432
HEIGHT_MAX = 6
HEIGHT_MASK = 0xFFF

# Layer noise cuts and cluster thresholds
NOISE_EM = 0x00A0
NOISE_HAD = 0x00A4
ROI_THR = 0x00A8
EG_THR = 0x00AC
EG_HAD_VETO = 0x00B0
EG_EM_ISO = 0x00B4
EG_HAD_ISO = 0x00B8
TAU_THR = 0x00BC
TAU_EM_ISO = 0x00C0
CLUSTER_REGISTERS = {
    NOISE_EM: (0x3FF, 0), NOISE_HAD: (0x3FF, 0), ROI_THR: (0x1FFF, 10), EG_THR: (0x7FF, 10),
    EG_HAD_VETO: (0xFFF, 0xFFF), EG_EM_ISO: (0x3FFF, 0), EG_HAD_ISO: (0x3FFF, 0), TAU_THR: (0x1FFF, 10),
    TAU_EM_ISO: (0x3FFF, 0),
}

# Cluster anchors: core columns 6 to 21 and their neighbour columns 5 and 22
ANCHOR_FIRST = CORE_FIRST - 1
ANCHOR_COLS = CORE_COLS + 2

# Missing HT in beats 8 (x and the saturated flag) and 9 (y)
MHT_BITS = 33
MHT_FIELD = (1 << MHT_BITS) - 1
MHT_FLAG_BIT = 63
MHT_X_BEAT = 8
MHT_Y_BEAT = 9


def shadow_layout():
    """Every shadow register as address: (field mask, reset value)."""
    layout = {0x40: (0x3FF, 0), 0x44: (0x3FF, 0)}
    for s in range(SIZES):
        layout[0x48 + 4 * s] = (0x3FF, 10)
        layout[0x58 + 4 * s] = (0x3FFF, 0)
        for k in range(4):
            layout[0x70 + 16 * s + 4 * k] = (0x3FFF, 0)
        for e in range(7):
            layout[0x100 + 32 * s + 4 * e] = (0x1FFFF, 0x1FFFF)
    for w in range(35):
        layout[0x200 + 4 * w] = (0xFFFFFFFF, 0)
    for c in range(CORE_COLS):
        layout[MHT_COS_FIRST + 4 * c] = (MHT_ENTRY_MASK, 0)
        layout[MHT_SIN_FIRST + 4 * c] = (MHT_ENTRY_MASK, 0)
    for i in range(240):
        layout[0x400 + 4 * i] = (0xFFF, 0x400)
    layout[WIN_HEIGHT] = (HEIGHT_MASK, HEIGHT_RESET)
    layout.update(CLUSTER_REGISTERS)
    return layout


SHADOW = shadow_layout()
SHADOW_RESET = {addr: reset for addr, (mask, reset) in SHADOW.items()}
COUNTER_BASES = {0x800: 0, 0x900: 1, 0xA00: 2}
READ_ONLY = {0x0000, 0x0008, 0x0010, 0x0014, 0x0018, 0x001C, 0x0C08} | {0x0C10 + 4 * i for i in range(8)}


def counter_place(addr):
    """(kind, lane) of a lane counter address."""
    base = addr & 0xF00
    return COUNTER_BASES[base], (addr - base) // 4


def classify(addr):
    """Register kind of a word address, or None when it is not in the map."""
    if addr in (0x0004, 0x0C04):
        return "command"
    if addr in READ_ONLY:
        return "ro"
    if addr in (0x000C, 0x0C00, 0x0C0C):
        return "rw"
    if addr in SHADOW:
        return "shadow"
    for base in COUNTER_BASES:
        if base <= addr < base + 4 * LANES:
            return "counter"
    if SPY_IN_FIRST <= addr < SPY_IN_FIRST + SPY_IN_STRIDE * SPY_ROWS and (addr % SPY_IN_STRIDE) < 4 * SPY_IN_WORDS:
        return "spy memory"
    if SPY_OUT_FIRST <= addr < SPY_OUT_FIRST + SPY_OUT_STRIDE * SPY_ROWS:
        return "spy memory"
    return None


def strobe_mask(strb):
    return sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1)


def height_fields(value):
    """H[s] of every size from a WIN_HEIGHT value."""
    return [(value >> (4 * s)) & 0xF for s in range(SIZES)]


def height_legal(value):
    return all(HALF[s] <= H <= HEIGHT_MAX for s, H in enumerate(height_fields(value)))


class Ambiguous(Exception):
    """The event file puts something where the specification leaves the outcome open."""


# Spy
SPY_SLOTS = 8
SPY_BEATS = 12
SPY_ROWS = SPY_SLOTS * SPY_BEATS
SPY_IN_WORDS = 84
SPY_OUT_WORDS = 16
SPY_CTRL = 0x0C00
SPY_CMD = 0x0C04
SPY_STATUS = 0x0C08
SPY_PLAY = 0x0C0C
SPY_TAG_FIRST = 0x0C10
SPY_IN_FIRST = 0x2000
SPY_IN_STRIDE = 512
SPY_OUT_FIRST = 0xE000
SPY_OUT_STRIDE = 64
# APB access timing in clocks: the decision clock follows the setup clock
DECISION_DELAY = 1
WAIT_STATES = 1
SPY_WAIT_STATES = 3
SPY_ARM, SPY_STOP, SPY_PLAY_CMD = 1, 2, 4
SPY_PLAY_COMMIT = 5
SPY_IDLE, SPY_ARMED, SPY_TRIGGERED, SPY_FROZEN = 0, 1, 2, 3
SPY_IN_BEAT = 9

# Windows in clocks, where the specification gives no exact clock, in which
# a read may see either side of a spy change. An access whose outcome
# depends on the side is refused as ambiguous.
SPY_CMD_SEEN = (1, 2)
SPY_TAKE = (-1, 11)
SPY_WRITE_SLACK = 3
SPY_TRIGGER_SEEN = (0, 40)
SPY_FREEZE_SEEN = (LAST_BEAT - 3, LAST_BEAT + 7)
SPY_PLAY_END = (8, 24)


def spy_memory_place(addr):
    """('in' or 'out', row, word) of a spy memory address in the map."""
    if addr >= SPY_OUT_FIRST:
        offset = addr - SPY_OUT_FIRST
        return "out", offset // SPY_OUT_STRIDE, (offset % SPY_OUT_STRIDE) // 4
    offset = addr - SPY_IN_FIRST
    return "in", offset // SPY_IN_STRIDE, (offset % SPY_IN_STRIDE) // 4


class SpySnapshot:
    """What SPY_STATUS and SPY_TAG show from some clock on."""

    def __init__(self, state=SPY_IDLE, playing=False, trigger_slot=0, trigger_xnum=0, slots=None):
        self.state = state
        self.playing = playing
        self.trigger_slot = trigger_slot
        self.trigger_xnum = trigger_xnum
        # Per slot a list of possible (tag, input valid, output valid), or None while recording
        self.slots = slots

    def but(self, **changes):
        copy = SpySnapshot(self.state, self.playing, self.trigger_slot, self.trigger_xnum, self.slots)
        for name, value in changes.items():
            setattr(copy, name, value)
        return copy

    @property
    def busy(self):
        return self.state in (SPY_ARMED, SPY_TRIGGERED) or self.playing

    def status_values(self):
        low = (self.state | self.playing << 2 | self.trigger_slot << 4 | self.trigger_xnum << 16)
        if self.slots is None:
            # Valid slots change while recording, so the nibble is not checked
            return [low, low | 8 << 8]
        least = sum(all(i and o for _, i, o in options) for options in self.slots)
        most = sum(any(i and o for _, i, o in options) for options in self.slots)
        return [low | count << 8 for count in range(least, most + 1)]

    def tag_values(self, slot):
        if self.slots is None:
            return None
        return [tag | i << 16 | o << 17 for tag, i, o in self.slots[slot]]


class SpyRecord:
    __slots__ = ("index", "start", "xnum", "slot", "cut")

    def __init__(self, index, start, xnum, slot):
        self.index = index
        self.start = start
        self.xnum = xnum
        self.slot = slot
        self.cut = None


class Spy:
    """Spy ring, its registers and playback, as seen at the APB port and the lanes."""

    def __init__(self, clock):
        self.ctrl = 0
        self.play = 0
        self.timeline = [(clock, clock, SpySnapshot(slots=[[(0, 0, 0)] for _ in range(SPY_SLOTS)]))]
        self.state = SPY_IDLE
        self.playing = False
        self.tags = [0] * SPY_SLOTS
        self.taken_since_arm = [False] * SPY_SLOTS
        self.records = []
        self.slot_records = [[] for _ in range(SPY_SLOTS)]
        self.next_slot = 0
        self.remaining = None
        self.last_counted = None
        self.trigger_slot = 0
        self.trigger_xnum = 0
        self.freeze_clock = None
        self.arm_clock = clock
        self.tags_at_arm = [0] * SPY_SLOTS
        # Memory writes by row: [clock, uncertain, payload]
        self.memory = {}
        self.cancelled = None
        self.play_wait = None
        self.play_queue = []
        self.play_last = None
        self.play_stop_after = None
        self.play_end_pending = None
        self.stop_writes = []
        self.played = []

    # Visible state

    def show(self, lo, hi, snapshot):
        self.timeline.append((lo, hi, snapshot))
        self.timeline.sort(key=lambda entry: entry[0])

    def snapshots(self, first, last=None):
        """Every snapshot that a read with its setup in clocks first to last may see."""
        last = first if last is None else last
        seen = []
        for clock in range(first, last + 1):
            options = []
            for lo, hi, snapshot in self.timeline:
                if hi < clock:
                    options = [snapshot]
                elif lo <= clock:
                    options.append(snapshot)
            seen += [s for s in options if s not in seen]
        return seen

    def current(self):
        return self.timeline[-1][2]

    def busy_at(self, first, last, what):
        answers = {s.busy for s in self.snapshots(first, last)}
        if len(answers) != 1:
            raise Ambiguous(f"{what} in clocks {first} to {last} meets a spy state change whose clock is "
                            "not specified")
        return answers.pop()

    # Recording

    def _slots_frozen(self, clock, cut):
        """Slot options when the ring freezes in clock (cut: by STOP, with frames in flight)."""
        slots = []
        for slot in range(SPY_SLOTS):
            # ARM clears the valid bits; whether it clears the tag field too is not specified
            unwritten = list(dict.fromkeys([(self.tags_at_arm[slot], 0, 0), (0, 0, 0)]))
            records = [r for r in self.slot_records[slot] if r.start >= self.arm_clock]
            if not records:
                slots.append(unwritten)
                continue
            latest = records[-1]
            if not cut:
                slots.append([(latest.xnum, 1, 1)])
                continue
            ins = self._flag(clock, latest.start + SPY_IN_BEAT + SPY_BEATS - 1)
            outs = self._flag(clock, latest.start + LAST_BEAT)
            options = [(latest.xnum, i, o) for i in ins for o in outs]
            if clock <= latest.start + SPY_TAKE[1]:
                # The slot may still hold the crossing before
                options += [(records[-2].xnum, 1, 1)] if len(records) >= 2 else unwritten
            slots.append(list(dict.fromkeys(options)))
        return slots

    @staticmethod
    def _flag(clock, done):
        if clock > done + SPY_WRITE_SLACK:
            return [1]
        if clock < done - SPY_WRITE_SLACK:
            return [0]
        return [0, 1]

    def _write(self, kind, row, clock, payload):
        self.memory.setdefault((kind, row), []).append([clock, False, payload])

    def record(self, index, start, xnum, rows, flagged):
        """Crossing issued in clock start while the ring records."""
        if self.state not in (SPY_ARMED, SPY_TRIGGERED):
            return
        if self.state == SPY_TRIGGERED and self.remaining == 0:
            return
        slot = self.next_slot
        self.next_slot = (slot + 1) % SPY_SLOTS
        record = SpyRecord(index, start, xnum, slot)
        self.records.append(record)
        self.slot_records[slot].append(record)
        self.taken_since_arm[slot] = True
        self.tags[slot] = xnum
        for k in range(SPY_BEATS):
            self._write("in", SPY_BEATS * slot + k, start + SPY_IN_BEAT + k, ("row", record, rows[k]))
            self._write("out", SPY_BEATS * slot + k, start + FIRST_BEAT + k, ("frame", record, k))

        if self.state == SPY_ARMED:
            match_xnum = self.ctrl & 1 and xnum == (self.ctrl >> 16) & 0xFFF
            match_error = self.ctrl >> 1 & 1 and flagged
            if match_xnum or match_error:
                self.state = SPY_TRIGGERED
                self.trigger_slot = slot
                self.trigger_xnum = xnum
                self.remaining = (self.ctrl >> 4) & 7
                self.show(start + SPY_TRIGGER_SEEN[0], start + SPY_TRIGGER_SEEN[1],
                          self.current().but(state=SPY_TRIGGERED, trigger_slot=slot, trigger_xnum=xnum))
        else:
            self.remaining -= 1
        if self.state == SPY_TRIGGERED and self.remaining == 0:
            self.freeze_clock = start + LAST_BEAT
            self.last_counted = record

    def tick(self, clock):
        if self.freeze_clock == clock:
            self.freeze_clock = None
            self.state = SPY_FROZEN
            last = self.last_counted.start
            self.show(last + SPY_FREEZE_SEEN[0], last + SPY_FREEZE_SEEN[1],
                      self.current().but(state=SPY_FROZEN, slots=self._slots_frozen(clock, cut=False)))

    def _stop_recording(self, clock):
        """STOP while recording: freeze in clock, in-flight writes may or may not land."""
        self.freeze_clock = None
        self.state = SPY_FROZEN
        for writes in self.memory.values():
            for write in writes:
                payload = write[2]
                if payload[0] == "word":
                    continue
                record = payload[1]
                if payload[0] == "row":
                    first, last = record.start + SPY_IN_BEAT, record.start + SPY_IN_BEAT + SPY_BEATS - 1
                else:
                    first, last = record.start + FIRST_BEAT, record.start + LAST_BEAT
                # A frame still in flight is not recorded; which of its rows are written is not specified
                if first - SPY_WRITE_SLACK <= clock <= last + SPY_WRITE_SLACK:
                    write[1] = True
        for key in list(self.memory):
            self.memory[key] = [w for w in self.memory[key]
                                if w[1] or w[2][0] == "word" or w[0] < clock]
        return self._slots_frozen(clock, cut=True)

    # Commands

    def command(self, decision, done, bits):
        """SPY_CMD write decided in clock decision; returns PSLVERR."""
        if bits == 0:
            return 0
        if bits & (bits - 1):
            return 1
        # ARM and PLAY are refused while a playback runs, although the state field reads idle or
        # frozen then, because nothing is recorded during playback
        states = {(s.state, s.playing) for s in self.snapshots(decision)}
        accepted = set()
        for state, playing in states:
            if bits in (SPY_ARM, SPY_PLAY_CMD):
                accepted.add(state in (SPY_IDLE, SPY_FROZEN) and not playing)
            else:
                accepted.add(state in (SPY_ARMED, SPY_TRIGGERED) or playing)
        if len(accepted) != 1:
            raise Ambiguous(f"SPY_CMD write decided in clock {decision} meets a spy state change whose clock is "
                            "not specified")
        if not accepted.pop():
            return 1

        act = done + 1
        lo, hi = done + SPY_CMD_SEEN[0], done + SPY_CMD_SEEN[1]
        if bits == SPY_ARM:
            self.arm_clock = act
            self.tags_at_arm = list(self.tags)
            self.taken_since_arm = [False] * SPY_SLOTS
            self.state = SPY_ARMED
            self.remaining = None
            self.next_slot = 0
            self.trigger_slot = self.trigger_xnum = 0
            self.show(lo, hi, self.current().but(state=SPY_ARMED, trigger_slot=0, trigger_xnum=0, slots=None))
        elif bits == SPY_PLAY_CMD:
            self.playing = True
            self.play_wait = (act, (self.play >> 16) & 0xFFF)
            first = self.play & 7
            count = ((self.play >> 4) & 7) + 1
            self.play_queue = [(first + j) % SPY_SLOTS for j in range(count)]
            self.play_stop_after = None
            self.show(lo, hi, self.current().but(playing=True))
        elif self.state in (SPY_ARMED, SPY_TRIGGERED):
            slots = self._stop_recording(act)
            self.show(lo, hi, self.current().but(state=SPY_FROZEN, slots=slots))
        elif self.play_wait is not None:
            self.cancelled = (act, self.play_wait[1])
            self.play_wait = None
            self.play_queue = []
            self.playing = False
            self.show(lo, hi, self.current().but(playing=False))
        else:
            # Playback ends after the crossing committed last
            self.play_stop_after = act
            if self.play_end_pending is not None:
                self._end_play(self.play_end_pending)
                self.play_end_pending = None
        return 0

    # Playback

    def playback(self, start, xnum, words, receivers, reset):
        """Drive the ring in place of the lanes for the crossing issued in clock start.

        reset is the clock in which the next reset starts and playback ends.
        """
        if self.cancelled is not None and self.cancelled[1] == xnum and start <= self.cancelled[0] + 2:
            raise Ambiguous(f"STOP acting in clock {self.cancelled[0]} meets the start crossing issued "
                            f"in clock {start}")
        if self.play_wait is not None:
            act, wanted = self.play_wait
            if xnum != wanted:
                return
            if start <= act + 2:
                raise Ambiguous(f"PLAY acting in clock {act} meets its start crossing issued in clock {start}")
            self.play_wait = None
            if (receivers.busy_until > start).any():
                raise Ambiguous(f"a live lane frame runs into the first played crossing in clock {start}")
            if words[start - SPY_BEATS : min(reset, start + SPY_BEATS * (len(self.play_queue) + 1))].any():
                raise Ambiguous(f"live lanes send around the playback that starts in clock {start}")
        if not self.play_queue:
            return

        # Commit each played crossing in phase 5 of its slot: a STOP that
        # completes by then keeps it from being replayed
        commit = start + SPY_PLAY_COMMIT
        stops = [c for c in self.stop_writes if commit - SPY_BEATS < c <= commit]
        if stops or (self.play_stop_after is not None and self.play_stop_after <= commit + 1):
            self.play_queue = []
            if stops and stops[0] >= start:
                self.play_end_pending = start - SPY_BEATS
            else:
                self._end_play(start - SPY_BEATS)
            return
        slot = self.play_queue.pop(0)
        for k in range(min(SPY_BEATS, reset - start)):
            row = self.row_value("in", SPY_BEATS * slot + k, start)
            words[start + k] = [(row >> (48 * lane)) & 0xFFFFFFFFFFFF for lane in range(LANES)]
        self.played.append((start, slot, self._row_source(slot, start)))
        if not self.play_queue:
            self._end_play(start)

    def _end_play(self, last_start):
        self.playing = False
        self.show(last_start + SPY_PLAY_END[0], last_start + SPY_PLAY_END[1], self.current().but(playing=False))

    def _row_source(self, slot, clock):
        """The recorded crossing whose input the slot holds, when no APB write changed it."""
        source = None
        for k in range(SPY_BEATS):
            for write_clock, uncertain, payload in self.memory.get(("in", SPY_BEATS * slot + k), []):
                if write_clock >= clock:
                    continue
                source = payload[1] if payload[0] == "row" else "changed"
        return source

    # Memory

    def word_values(self, kind, row, word, clock, frame_word=None):
        """Possible values of a memory word for a read in clock, as (value, defined bits)."""
        options = [(0, 0)]
        for write_clock, uncertain, payload in self.memory.get((kind, row), []):
            if write_clock >= clock:
                continue
            if payload[0] == "word":
                _, target, data, mask = payload
                if target != word:
                    continue
                changed = [((value & ~mask) | (data & mask), defined | mask) for value, defined in options]
            elif payload[0] == "row":
                changed = [((payload[2] >> (32 * word)) & 0xFFFFFFFF, 0xFFFFFFFF)] * len(options)
            else:
                changed = [(frame_word(payload[1].index, payload[2], word), 0xFFFFFFFF)] * len(options)
            options = list(dict.fromkeys(options + changed if uncertain else changed))
        return options

    def row_value(self, kind, row, clock):
        value = 0
        for word in range(SPY_IN_WORDS):
            options = self.word_values(kind, row, word, clock)
            if len(options) != 1 or options[0][1] != 0xFFFFFFFF:
                raise Ambiguous(f"playback in clock {clock} reads input row {row}, word {word}, "
                                "whose content is not certain")
            value |= options[0][0] << (32 * word)
        return value

    def write_word(self, done, kind, row, word, data, mask):
        self._write(kind, row, done, ("word", word, data & mask, mask))


class Config:
    """Datapath view of one copy of the shadow registers."""

    def __init__(self, registers):
        r = registers
        self.noise = r[0x40]
        self.pu_cap = r[0x44]
        self.seed = [r[0x48 + 4 * s] for s in range(SIZES)]
        self.sum_thr = [r[0x58 + 4 * s] for s in range(SIZES)]
        self.cnt_thr = [[r[0x70 + 16 * s + 4 * k] for k in range(4)] for s in range(SIZES)]
        self.edges = np.array([[r[0x100 + 32 * s + 4 * e] for e in range(7)] for s in range(SIZES)], np.int64)
        bits = np.array([(r[0x200 + 4 * w] >> b) & 1 for w in range(35) for b in range(32)], bool)
        self.mask = bits.reshape(ROWS, COLUMNS)
        self.coef = np.array([r[0x400 + 4 * i] for i in range(240)], np.int64)
        self.mht_cos_codes = [r[MHT_COS_FIRST + 4 * c] for c in range(CORE_COLS)]
        self.mht_sin_codes = [r[MHT_SIN_FIRST + 4 * c] for c in range(CORE_COLS)]
        self.mht_cos = signed_entries(self.mht_cos_codes)
        self.mht_sin = signed_entries(self.mht_sin_codes)
        self.height = height_fields(r[WIN_HEIGHT])
        self.noise_em = r[NOISE_EM]
        self.noise_had = r[NOISE_HAD]
        self.roi_thr = r[ROI_THR]
        self.eg_thr = r[EG_THR]
        self.eg_had_veto = r[EG_HAD_VETO]
        self.eg_em_iso = r[EG_EM_ISO]
        self.eg_had_iso = r[EG_HAD_ISO]
        self.tau_thr = r[TAU_THR]
        self.tau_em_iso = r[TAU_EM_ISO]


def signed_entries(codes):
    """12-bit two's complement table entries as signed integers."""
    codes = np.array(codes, np.int64) & MHT_ENTRY_MASK
    return np.where(codes >= 1 << 11, codes - (1 << 12), codes)


def merge_values(values):
    """Eight hex digits, x where the candidates differ."""
    texts = [f"{v & 0xFFFFFFFF:08x}" for v in values]
    return "".join(chars[0] if len(set(chars)) == 1 else "x" for chars in zip(*texts))


# CRC-32 on the reflected Ethernet polynomial, one byte a step

def _crc_table():
    table = np.zeros(256, np.uint32)
    for byte in range(256):
        value = byte
        for _ in range(8):
            value = (value >> 1) ^ (0xEDB88320 if value & 1 else 0)
        table[byte] = value
    return table


CRC_TABLE = _crc_table()


def crc32_rows(data):
    """CRC-32 of each row of a 2-D uint8 array."""
    crc = np.full(len(data), 0xFFFFFFFF, np.uint32)
    for column in range(data.shape[1]):
        crc = CRC_TABLE[(crc ^ data[:, column]) & 0xFF] ^ (crc >> np.uint32(8))
    return crc ^ np.uint32(0xFFFFFFFF)


def words_to_bytes(words, width):
    """Bytes of each row of words, width bytes a word, least significant first."""
    rows, count = words.shape
    raw = np.ascontiguousarray(words.astype("<u8")).view(np.uint8).reshape(rows, count, 8)
    return np.ascontiguousarray(raw[:, :, :width]).reshape(rows, count * width)


class Windows:
    """Window results of one size over a chunk of crossings, kept for the independent checks."""

    __slots__ = ("chunk", "sums", "et", "central", "seed", "height", "has_sat", "has_bad", "saturated", "bad",
                 "pileup_rows")

    def __init__(self, *values):
        for name, value in zip(self.__slots__, values):
            setattr(self, name, value)


class ClusterPart:
    """Cluster quantities of every anchor of columns 5 to 22 over a chunk of crossings, kept for clu_check."""

    __slots__ = ("chunk", "em_et", "had_et", "e2", "h2", "ei", "hi", "ec")

    def __init__(self, *values):
        for name, value in zip(self.__slots__, values):
            setattr(self, name, value)


def jet_tower_words(layers):
    """Tower words of the jet path, min(EM + HAD, 1023) with the bad bits ORed, from raw layers."""
    layers = np.asarray(layers, np.int64)
    em, had = layers[:, 0], layers[:, 1]
    return np.minimum((em & 0x3FF) + (had & 0x3FF), 0x3FF) | (((em | had) >> 10) & 1) << 10


def flag_words(flags):
    """Beat 0 flag lanes from 56 lane flags, EM lane i in bit i and hadronic lane i in bit 32+i."""
    weights = np.uint64(1) << np.arange(COLUMNS, dtype=np.uint64)
    em = (flags[:, :COLUMNS].astype(np.uint64) * weights).sum(axis=1)
    had = (flags[:, HAD_LANE0:].astype(np.uint64) * weights).sum(axis=1)
    return em | had << np.uint64(FLAGS_HAD_BIT)


class Crossing:
    __slots__ = ("index", "start", "xnum", "config", "dropped", "beats")

    def __init__(self, index, start, xnum, config):
        self.index = index
        self.start = start
        self.xnum = xnum
        self.config = config
        self.dropped = False
        # Beats sent before a reset cut the frame
        self.beats = FRAME_BEATS


class Receivers:
    """Lane receivers, one crossing at a time."""

    def __init__(self, words, capacity):
        self.words = words
        self.busy_until = np.zeros(LANES, np.int64)
        self.frames = np.zeros((capacity, LANES, 12), np.uint64)
        self.entered = np.zeros((capacity, LANES), bool)
        self.missing = np.zeros((capacity, LANES), bool)
        self.mismatch = np.zeros((capacity, LANES), bool)
        self.lanes = np.arange(LANES)
        self.search = np.arange(7)[:, None]
        self.offsets = np.arange(12)

    def reset(self):
        self.busy_until[:] = 0

    def relock(self, clock):
        np.minimum(self.busy_until, clock, out=self.busy_until)

    def receive(self, index, start, xnum):
        window = self.words[start : start + 7]
        marker = (window >> np.uint64(40)) & np.uint64(0xFF)
        header = (marker == 0xA5) & ((window & np.uint64(0xFFF)) == xnum)
        header &= (start + self.search) >= self.busy_until
        entered = header.any(axis=0)
        first = start + np.argmax(header, axis=0)

        # Zeroed lanes and their flag
        seen = (marker == 0xA5).any(axis=0)
        self.entered[index] = entered
        self.mismatch[index] = ~entered & seen
        self.missing[index] = ~entered & ~seen

        # Frame words of the lanes that entered
        lanes = self.lanes[entered]
        clocks = first[entered, None] + self.offsets
        self.frames[index, lanes] = self.words[clocks, lanes[:, None]]
        self.busy_until[entered] = first[entered] + 12


class Model:
    def __init__(self, events, log=print):
        self.events = events
        self.log = log
        self.streams = sfj_events.build_streams(events)
        capacity = self.streams.clocks // 12 + 2
        self.receivers = Receivers(self.streams.words, capacity)
        self.crossings = []
        self.configs = [Config(SHADOW_RESET)]
        self.responses = []
        self.deferred = []
        self.spy_deferred = []
        self.spies = []
        self.checks = {}
        self.cnt_clears_all = []
        self.beyond_end = self.streams.clocks
        low = self.streams.rst_low
        self.reset_starts = (np.flatnonzero(low[1:] & ~low[:-1]) + 1).tolist()

    # Control: timing frame, swap, registers

    def _reset_state(self, clock):
        self.mode = "unlocked"
        self.phase = 0
        self.xnum = 0
        self.orbit_len_cur = ORBIT_LEN_RESET
        self.orbit_len_reg = ORBIT_LEN_RESET
        self.orbit_len_writes = []
        self.lock_clock = None
        self.wraps = []
        self.held_orbits = 0
        self.resync_clock = None
        self.ignore_until = None
        self.pending = False
        self.swap_clock = None
        self.snapshot_at = None
        self.active = 0
        self.shadow = dict(SHADOW_RESET)
        self.spy = Spy(clock)
        self.spy.stop_writes = sorted(
            setup + DECISION_DELAY + WAIT_STATES for setup, kind, addr, data, strb in self.streams.apb
            if kind == "W" and (addr & 0xFFFC) == SPY_CMD and data & SPY_STOP and strb & 1
            and self._held(setup, setup + DECISION_DELAY + WAIT_STATES) is None)
        self.spies.append(self.spy)
        self.ctrl_due = {}
        self.status_changes = [(clock, None, 0)]
        self.marker_errors = []
        self.lat_clears = []
        self.cnt_clears = []
        self.reset_end = clock
        self.frame_starts = []
        self.receivers.reset()

    def _reset_start(self, clock):
        # Outputs come from registers with a synchronous reset, so the beat of
        # the first reset clock still leaves and the frame stops after it
        for crossing in self.crossings:
            beat0 = crossing.start + FIRST_BEAT
            if crossing.dropped or beat0 > clock:
                crossing.dropped = True
            elif beat0 + 11 >= clock:
                crossing.beats = clock - beat0 + 1
        if getattr(self, "ctrl_due", None):
            raise Ambiguous(f"reset in clock {clock} meets a CTRL write that has not acted")
        if getattr(self, "snapshot_at", None) is not None:
            raise Ambiguous(f"reset in clock {clock} meets a swap in progress")
        self._reset_state(clock)

    def _next_reset(self, clock):
        """First clock at or after clock in which a reset starts."""
        position = bisect.bisect_left(self.reset_starts, clock)
        return self.reset_starts[position] if position < len(self.reset_starts) else len(self.streams.rst_low)

    def _status_change(self, clock, bit, value):
        self.status_changes.append((clock, bit, value))

    def status_at(self, clock):
        value = 0
        for start, bit, level in sorted(self.status_changes, key=lambda c: c[0]):
            if start > clock:
                break
            if bit is None:
                value = 0
            elif level:
                value |= 1 << bit
            else:
                value &= ~(1 << bit)
        return value

    def _issue(self, clock):
        index = len(self.crossings)
        crossing = Crossing(index, clock, self.xnum, self.active)
        self.crossings.append(crossing)
        self.frame_starts.append(clock)
        spy = self.spy
        if spy.playing:
            spy.playback(clock, self.xnum, self.streams.words, self.receivers, self._next_reset(clock))
        self.receivers.receive(index, clock, self.xnum)
        if spy.state in (SPY_ARMED, SPY_TRIGGERED):
            spy.record(index, clock, self.xnum, *self._spy_input(index))

    def _spy_input(self, index):
        """Aligned beats of a crossing as spy rows, and whether any lane is flagged."""
        receivers = self.receivers
        entered = receivers.entered[index]
        frames = receivers.frames[index]
        rows = []
        for k in range(SPY_BEATS):
            row = 0
            for lane in np.flatnonzero(entered):
                row |= int(frames[lane, k]) << (48 * int(lane))
            rows.append(row)
        flagged = bool(receivers.missing[index].any() or receivers.mismatch[index].any())
        if entered.any():
            lane_rows = frames[entered]
            crc = sfj_events.lane_crc_zlib(lane_rows[:, :11])
            trailer = lane_rows[:, 11]
            wrong = ((trailer >> np.uint64(40)) & np.uint64(0xFF)) != 0x5A
            wrong |= (trailer & np.uint64(0xFFFFFFFF)) != crc
            flagged |= bool(wrong.any())
        return rows, flagged

    def _read_orbit_len(self, clock):
        for done in self.orbit_len_writes:
            if clock - 3 <= done <= clock + 1:
                raise Ambiguous(f"ORBIT_LEN write completing in clock {done} meets the wrap or lock in clock {clock}")
        return self.orbit_len_reg

    def _swap(self, clock):
        self.pending = False
        self.swap_clock = clock
        self.snapshot_at = clock + SWAP_BUSY_FIRST
        self.configs.append(None)
        self.active = len(self.configs) - 1
        self._status_change(clock + 2, STATUS_PENDING, 0)
        self._status_change(clock + SWAP_BUSY_FIRST, STATUS_BUSY, 1)
        self._status_change(clock + SWAP_BUSY_LAST + 1, STATUS_BUSY, 0)

    def _lock(self, clock):
        self.held_orbits = len(self.wraps)
        self.mode = "locked"
        self.phase = 0
        self.xnum = 0
        self.orbit_len_cur = self._read_orbit_len(clock)
        self.lock_clock = clock
        self.wraps = []
        self.receivers.relock(clock)
        self._status_change(clock + 2, STATUS_LOCKED, 1)
        self._status_change(clock + 2, STATUS_RESYNCING, 0)
        if self.pending and self.streams.swap_enable[clock]:
            self._swap(clock)
        self._issue(clock)

    def _marker(self, clock):
        if self.mode == "unlocked":
            self._lock(clock)
        elif self.mode == "resync":
            if clock > self.ignore_until:
                self._lock(clock)
        elif self.phase == 0 and self.xnum == 0:
            if self.pending and self.streams.swap_enable[clock]:
                self._swap(clock)
                last = self.crossings[-1]
                if last.start == clock:
                    last.config = self.active
        else:
            self.marker_errors.append(clock)

    def _act(self, clock, bits):
        if bits & 1:
            # A request acting right after a swap is a new one for the next swap
            if self.swap_clock is not None and clock in (self.swap_clock + 1, self.swap_clock + 2):
                self.pending = True
                self._status_change(self.swap_clock + 2, STATUS_PENDING, 1)
            elif not self.pending:
                self.pending = True
                self._status_change(clock + 1, STATUS_PENDING, 1)
        if bits & 2 and self.mode == "locked" and clock > self.lock_clock + 1:
            self.mode = "resync"
            self.resync_clock = clock
            self.ignore_until = clock - self.phase + RESYNC_IGNORE
            self.held_orbits = len(self.wraps)
            self._status_change(clock + 1, STATUS_LOCKED, 0)
            self._status_change(clock + 1, STATUS_RESYNCING, 1)
        if bits & 4:
            self.lat_clears.append(clock + 1)
        if bits & 8:
            self.cnt_clears.append(clock + 1)
            self.cnt_clears_all.append(clock + 1)

    def _advance(self, clock):
        self.phase += 1
        if self.phase == 12:
            self.phase = 0
            self.xnum += 1
            if self.xnum >= self.orbit_len_cur:
                self.xnum = 0
                self.orbit_len_cur = self._read_orbit_len(clock)
                self.wraps.append(clock)
            self._issue(clock)

    def run_control(self):
        streams = self.streams
        transfers = {}
        previous = None
        for transfer in streams.apb:
            setup = transfer[0]
            if previous is not None and setup <= previous:
                raise ValueError(f"APB transfer in clock {setup} starts before the previous one has completed")
            transfers[setup] = transfer
            done = setup + DECISION_DELAY + self._wait_states(transfer)
            held = self._held(setup, done)
            previous = done if held is None else held

        in_reset = True
        self._reset_state(0)
        rst_low = streams.rst_low
        marker = streams.marker
        for clock in range(streams.clocks):
            if rst_low[clock]:
                if not in_reset:
                    self._reset_start(clock)
                in_reset = True
                if clock in transfers:
                    self._transfer(transfers[clock])
                continue
            if in_reset:
                in_reset = False
                self.reset_end = clock
                self.status_changes = [(clock, None, 0)]

            self.spy.tick(clock)
            if self.mode == "locked":
                self._advance(clock)
            bits = self.ctrl_due.pop(clock, 0)
            if bits:
                self._act(clock, bits)
            if marker[clock]:
                self._marker(clock)
            if clock in transfers:
                self._transfer(transfers[clock])
            if self.snapshot_at == clock:
                self.configs[self.active] = Config(self.shadow)
                self.snapshot_at = None

        # Frames that start after the last clock are never seen; one that straddles it cannot be listed
        for crossing in self.crossings:
            if crossing.dropped:
                continue
            if crossing.start + FIRST_BEAT >= streams.clocks:
                crossing.dropped = True
                self.beyond_end = min(self.beyond_end, crossing.start)
            elif crossing.start + LAST_BEAT >= streams.clocks:
                raise Ambiguous(f"the frame of the crossing issued in clock {crossing.start} "
                                "straddles the end of the file")
        if self.snapshot_at is not None:
            raise Ambiguous("the file ends inside a swap")

    # APB

    def _held(self, setup, done):
        """Completion clock of a transfer that a reset holds, or None when none meets it.

        A reset from the setup clock to the completion clock holds the access
        phase, which completes in the clock after the first clock with rst_n
        high again. A reset in that clock holds it once more.
        """
        low = self.streams.rst_low
        if not low[setup : done + 1].any():
            return None
        clock = setup + int(np.argmax(low[setup:]))
        while True:
            ends = np.flatnonzero(~low[clock:])
            if not ends.size or clock + int(ends[0]) + 1 >= len(low):
                raise Ambiguous(f"APB transfer with its setup phase in clock {setup} is held past the end of the file")
            done = clock + int(ends[0]) + 1
            if not low[done]:
                return done
            clock = done

    def _transfer(self, transfer):
        # Decide a held transfer before it can act, since it has no effect
        setup, kind, addr = transfer[:3]
        decision = setup + DECISION_DELAY
        held = self._held(setup, decision + WAIT_STATES)
        if held is None and classify(addr & 0xFFFC) == "spy memory" \
                and not self.spy.busy_at(decision, decision, "spy memory access"):
            held = self._held(setup, decision + SPY_WAIT_STATES)
        if held is None:
            self._apb(transfer)
        else:
            self._respond(held, 0, 1, HELD_NOTE)

    def _respond(self, clock, data, error, note=None):
        self.responses.append([clock, data, error, note])

    @staticmethod
    def _wait_states(transfer):
        if classify(transfer[2] & 0xFFFC) == "spy memory":
            return SPY_WAIT_STATES
        return WAIT_STATES

    def _spy_memory(self, setup, kind, addr, data, strb):
        # Refuse from the spy state of the decision clock, with the wait state of a register access
        decision = setup + DECISION_DELAY
        done = decision + SPY_WAIT_STATES
        if self.spy.busy_at(decision, decision, "spy memory access"):
            self._respond(decision + WAIT_STATES, 0 if kind == "R" else None, 1)
            return
        place = spy_memory_place(addr)
        if kind == "R":
            self._respond(done, None, 0)
            self.spy_deferred.append((len(self.responses) - 1, setup, self.spy, place))
        else:
            self.spy.write_word(done, *place, data, strobe_mask(strb))
            self._respond(done, None, 0)

    def _spy_command(self, setup, data, strb):
        decision = setup + DECISION_DELAY
        done = decision + WAIT_STATES
        bits = data & strobe_mask(strb)
        if bits & ~7:
            raise Ambiguous(f"SPY_CMD write in clock {setup} sets bits above 2, whose effect is not specified")
        if bits and self.mode == "locked":
            # The model acts on a command in its setup clock, so keep crossing issues clear of it
            done_phase = (self.phase + done - setup) % 12
            idle = self.spy.state in (SPY_IDLE, SPY_FROZEN) and not self.spy.playing
            if bits == SPY_ARM and idle and done_phase != 9:
                raise Ambiguous(f"ARM completing in phase {done_phase}: only phase 9 keeps it clear of "
                                "the aligned header and the next crossing")
            if bits == SPY_STOP and self.spy.state in (SPY_ARMED, SPY_TRIGGERED) and not 2 <= done_phase <= 9:
                raise Ambiguous(f"STOP completing in phase {done_phase} meets the next crossing")
        self._respond(done, None, self.spy.command(decision, done, bits))

    def _apb(self, transfer):
        setup, kind, addr, data, strb = transfer
        addr &= 0xFFFC
        decision = setup + DECISION_DELAY
        done = decision + WAIT_STATES
        role = classify(addr)
        if role == "spy memory":
            self._spy_memory(setup, kind, addr, data, strb)
            return
        if kind == "R":
            if role is None:
                self._respond(done, 0, 1)
            elif role == "counter":
                self._respond(done, None, 0)
                self.deferred.append((len(self.responses) - 1, setup, addr))
            else:
                value, note = self._read(setup, addr)
                self._respond(done, value, 0, note)
            return

        # Writes
        if role is None or role in ("ro", "counter"):
            self._respond(done, None, 1)
            return
        if addr == SPY_CMD:
            self._spy_command(setup, data, strb)
            return
        bytes_mask = strobe_mask(strb)
        if addr == 0x0004:
            bits = data & bytes_mask & 0xF
            if bits:
                self.ctrl_due[done + 1] = self.ctrl_due.get(done + 1, 0) | bits
            self._respond(done, None, 0)
        elif addr == 0x000C:
            value = ((self.orbit_len_reg & ~bytes_mask) | (data & bytes_mask)) & 0xFFF
            # A write that would leave the field at zero is the refused write of 0
            if value == 0:
                self._respond(done, None, 1)
            else:
                self.orbit_len_reg = value
                self.orbit_len_writes.append(done)
                self._respond(done, None, 0)
        elif role == "shadow":
            busy = self.swap_clock is not None and \
                self.swap_clock + SWAP_BUSY_FIRST <= decision <= self.swap_clock + SWAP_BUSY_LAST
            if busy:
                self._respond(done, None, 1)
            else:
                mask = SHADOW[addr][0]
                value = ((self.shadow[addr] & ~bytes_mask) | (data & bytes_mask)) & mask
                # Check the heights on the merged value, and keep the old one on a field out of range
                if addr == WIN_HEIGHT and not height_legal(value):
                    self._respond(done, None, 1)
                else:
                    self.shadow[addr] = value
                    self._respond(done, None, 0)
        elif self.spy.busy_at(decision, decision, "SPY_CTRL or SPY_PLAY write"):
            self._respond(done, None, 1)
        elif addr == SPY_CTRL:
            self.spy.ctrl = ((self.spy.ctrl & ~bytes_mask) | (data & bytes_mask)) & SPY_CTRL_MASK
            self._respond(done, None, 0)
        else:
            self.spy.play = ((self.spy.play & ~bytes_mask) | (data & bytes_mask)) & SPY_PLAY_MASK
            self._respond(done, None, 0)

    def _read(self, clock, addr):
        if addr == 0x0000:
            return ID_VALUE, None
        if addr in (0x0004, SPY_CMD):
            return 0, None
        if addr == SPY_STATUS:
            values = [v for s in self.spy.snapshots(clock) for v in s.status_values()]
            return values, "SPY_STATUS: valid slots while recording, or a spy change whose clock is not specified"
        if SPY_TAG_FIRST <= addr < SPY_TAG_FIRST + 4 * SPY_SLOTS:
            values = []
            for snapshot in self.spy.snapshots(clock):
                tags = snapshot.tag_values((addr - SPY_TAG_FIRST) // 4)
                if tags is None:
                    raise Ambiguous(f"SPY_TAG read in clock {clock} while the ring records")
                values += tags
            return values, "SPY_TAG: a slot whose content at a STOP or an ARM is not specified"
        if addr == 0x0008:
            return self.status_at(clock), None
        if addr == 0x000C:
            return self.orbit_len_reg, None
        if addr == 0x0010:
            actual = (self.phase << 16) | self.xnum
            if self.mode == "locked" and clock == self.lock_clock + 1:
                return [actual, 0], "CROSSING one clock after the locking marker: phase 1, or 0 while LOCKED reads 0"
            locked = self.status_at(clock) >> STATUS_LOCKED & 1
            return (actual if locked else 0), None
        if addr == 0x0014:
            return self._orbit_count(clock)
        if addr == 0x0018:
            return self._latency(clock)
        if addr == 0x001C:
            values = [self._count(self.marker_errors, self.cnt_clears, clock, delay) for delay in MARKER_ERROR_DELAY]
            return values, "MARKER_ERRORS: the clock in which a misplaced marker is counted is not specified"
        if addr in SHADOW:
            return self.shadow[addr], None
        if addr == SPY_CTRL:
            return self.spy.ctrl, None
        return self.spy.play, None

    def _orbit_count(self, clock):
        if self.mode == "unlocked":
            return 0, None
        if self.mode == "resync":
            return [self.held_orbits, 0], "ORBIT_COUNT while resyncing: held or cleared is not specified"
        values = [sum(1 for w in self.wraps if w + delay <= clock) for delay in WRAP_DELAY]
        if clock < self.lock_clock + 2:
            values += [self.held_orbits]
        return values, "ORBIT_COUNT near a wrap or a lock: the clock of the update is not specified"

    def _latency(self, clock):
        lower = max([self.reset_end] + [c for c in self.lat_clears if c <= clock])
        measured = FIRST_BEAT - NOMINAL_TRAILER
        values = []
        for delay in LATENCY_DELAY:
            # Frames of this reset epoch whose measurement lands in [lower, clock]
            first = bisect.bisect_left(self.frame_starts, lower - FIRST_BEAT - delay)
            last = bisect.bisect_right(self.frame_starts, clock - FIRST_BEAT - delay)
            if last > first:
                values.append((1 << 31) | (measured << 16) | (measured << 8) | measured)
            else:
                values.append(LATENCY_RESET)
        return values, "LATENCY: the clock in which a measurement is stored is not specified"

    def _count(self, events, clears, clock, delay):
        lower = max([self.reset_end] + [c for c in clears if c <= clock])
        count = sum(1 for e in events if lower <= e + delay <= clock and e >= self.reset_end)
        return min(count, 0xFFFF)

    # Datapath

    def run_datapath(self):
        live = [c for c in self.crossings if not c.dropped]
        count = len(live)
        self.live = live
        index = np.array([c.index for c in live], np.int64)
        receivers = self.receivers
        frames = receivers.frames[index]
        entered = receivers.entered[index]
        self.layers = self.delivered_layers(index)
        self.towers = jet_tower_words(self.layers)

        # Lane CRC and trailer marker
        badcrc = np.zeros((count, LANES), bool)
        lane_rows = frames[entered]
        computed = crc32_rows(words_to_bytes(lane_rows[:, :11], 6)).astype(np.uint64)
        trailer = lane_rows[:, 11]
        wrong = ((trailer >> np.uint64(40)) & np.uint64(0xFF)) != 0x5A
        wrong |= (trailer & np.uint64(0xFFFFFFFF)) != computed
        badcrc[entered] = wrong
        reference = sfj_events.lane_crc_zlib(lane_rows[:, :11])
        if not np.array_equal(reference, computed):
            raise AssertionError("lane CRC: the table CRC and zlib disagree")
        self.checks["lane CRCs against zlib"] = len(lane_rows)

        self.missing = receivers.missing[index]
        self.mismatch = receivers.mismatch[index]
        self.badcrc = badcrc
        self.out = np.zeros((count, 12, 4), np.uint64)
        self.clu_out = np.zeros((count, 12, 4), np.uint64)
        self.results = [None] * count
        self.clusters = [None] * count
        self.cluster_parts = []
        self.colsums = np.zeros((count, SIZES, CORE_COLS), np.int64)
        self.densities = np.zeros((count, ROWS), np.int64)
        self.windows = {}

        configs = np.array([c.config for c in live], np.int64)
        for config_id in np.unique(configs):
            group = np.flatnonzero(configs == config_id)
            for chunk in np.array_split(group, max(1, len(group) // 2000)):
                self._process(chunk, self.configs[config_id])

        # Frame CRCs
        for frames, name in ((self.out, "frame"), (self.clu_out, "cluster frame")):
            payload = words_to_bytes(frames[:, :11, :].reshape(count, 44), 8)
            crc = crc32_rows(payload)
            reference = np.fromiter((zlib.crc32(row.tobytes()) for row in payload), np.uint32, count)
            if not np.array_equal(crc, reference):
                raise AssertionError(f"{name} CRC: the table CRC and zlib disagree")
            self.checks[f"{name} CRCs against zlib"] = count
            frames[:, 11, 0] = crc.astype(np.uint64)

    def delivered_layers(self, index):
        """Raw tower words by crossing, layer (0 EM, 1 hadronic), row and column as the datapath gets them."""
        data = self.receivers.frames[index][:, :, 1:11]
        towers = np.zeros((len(index), LANES, 10, 4), np.int16)
        for m in range(4):
            towers[:, :, :, m] = ((data >> np.uint64(12 * m)) & np.uint64(0xFFF)).astype(np.int16)
        towers = np.where(self.receivers.entered[index][:, :, None], towers.reshape(len(index), LANES, ROWS), 0)
        return towers.reshape(len(index), 2, COLUMNS, ROWS).transpose(0, 1, 3, 2)

    def delivered_towers(self, index):
        """Tower words by crossing, row and column as the jet path reads them (see jet_tower_words)."""
        return jet_tower_words(self.delivered_layers(index))

    def _process(self, chunk, config):
        layers = self.layers[chunk].astype(np.int64)
        n = len(chunk)

        # Condition the jet tower from the sum of both layers
        em_raw, had_raw = layers[:, 0], layers[:, 1]
        em_et, had_et = em_raw & 0x3FF, had_raw & 0x3FF
        total = em_et + had_et
        masked = config.mask[None]
        saturated = ((em_et == 0x3FF) | (had_et == 0x3FF) | (total >= 0x3FF)) & ~masked
        em_bad = ((em_raw >> 10) & 1).astype(bool) & ~masked
        had_bad = ((had_raw >> 10) & 1).astype(bool) & ~masked
        bad = em_bad | had_bad
        et = np.where(masked | (total < config.noise), 0, np.minimum(total, 0x3FF))

        # Condition each layer for the clusters
        em_sat = (em_et == 0x3FF) & ~masked
        had_sat = (had_et == 0x3FF) & ~masked
        em_et = np.where(masked | (em_et < config.noise_em), 0, em_et)
        had_et = np.where(masked | (had_et < config.noise_had), 0, had_et)

        # Summed-area tables, the sums held modulo 2^17
        def table(values):
            area = np.zeros((n, ROWS + 1, COLUMNS + 1), np.int64)
            area[:, 1:, 1:] = values.cumsum(axis=1).cumsum(axis=2)
            return area % TABLE_MODULUS

        area_et = table(et)
        area_sat = table(saturated.astype(np.int64))
        area_bad = table(bad.astype(np.int64))
        rows = np.arange(ROWS)
        central = et[:, :, WINDOW_FIRST : WINDOW_FIRST + WINDOW_COLS]

        # Pileup density prefix per row
        below = et < config.pu_cap
        occupancy = below.sum(axis=2)
        below_sum = np.where(below, et, 0).sum(axis=2)
        density = (below_sum * RECIPROCAL[occupancy]) >> 12
        prefix = np.zeros((n, ROWS + 1), np.int64)
        prefix[:, 1:] = density.cumsum(axis=1)
        self.densities[chunk] = density

        error_lanes = self.missing[chunk] | self.mismatch[chunk] | self.badcrc[chunk]
        error_columns = error_lanes[:, :COLUMNS] | error_lanes[:, HAD_LANE0:]
        error_prefix = np.zeros((n, COLUMNS + 1), np.int64)
        error_prefix[:, 1:] = error_columns.cumsum(axis=1)

        for s in range(SIZES):
            h = HALF[s]
            H = config.height[s]
            top = np.maximum(rows - H, 0)
            bottom = np.minimum(rows + H, ROWS - 1) + 1
            left = slice(WINDOW_FIRST - h, WINDOW_FIRST + WINDOW_COLS - h)
            right = slice(WINDOW_FIRST + h + 1, WINDOW_FIRST + WINDOW_COLS + h + 1)

            def window(area):
                lower = np.take(area, bottom, axis=1)
                upper = np.take(area, top, axis=1)
                total = lower[:, :, right] - upper[:, :, right] - lower[:, :, left] + upper[:, :, left]
                return total % TABLE_MODULUS

            sums = window(area_et)
            has_sat = window(area_sat) > 0
            has_bad = window(area_bad) > 0
            # Pileup of every row of the crossing, P(b) - P(t) with P(-1) = 0 at prefix index 0
            pileup_rows = (2 * h + 1) * (prefix[:, bottom] - prefix[:, top])
            self.windows.setdefault(s, {})[tuple(chunk[[0, -1]])] = Windows(
                chunk, sums, et, central, config.seed[s], H, has_sat, has_bad, saturated, bad, pileup_rows)

            # Local maxima on the key {W, central ET}
            key = (sums << 10) | central
            seed = central >= config.seed[s]
            candidates = local_maxima(key, seed)

            # Candidates
            ci, row, col = np.nonzero(candidates)
            wc = col + (CORE_FIRST - WINDOW_FIRST)
            x = col + CORE_FIRST
            w = sums[ci, row, wc]

            # Pileup subtraction
            pileup = pileup_rows[ci, row]
            et_sub = np.maximum(0, (w << 14) - pileup)

            # Calibration with one round-half-even
            et_bin = (config.edges[s][None, :] <= w[:, None]).sum(axis=1)
            coef = config.coef[80 * s + 8 * (row // 4) + et_bin]
            product = et_sub * coef
            quotient = product >> 23
            remainder = product & ((1 << 23) - 1)
            quotient += (remainder > (1 << 22)) | ((remainder == (1 << 22)) & (quotient & 1 == 1))
            overflow = quotient > JET_ET_MAX
            calibrated = np.minimum(quotient, JET_ET_MAX)
            sat_flag = overflow | has_sat[ci, row, wc]

            # Suspect from bad towers and the column reach
            low = np.maximum(x - h - 2, 0)
            high = np.minimum(x + h + 2, COLUMNS - 1) + 1
            reach_errors = error_prefix[ci, high] - error_prefix[ci, low]
            suspect = has_bad[ci, row, wc] | (reach_errors > 0)

            jet_word = (calibrated | (row << 14) | (x << 20) | (sat_flag.astype(np.int64) << 25)
                        | (suspect.astype(np.int64) << 26) | (1 << 27))

            # Sums and counts over every candidate
            total = np.zeros(n, np.int64)
            keep = calibrated >= config.sum_thr[s]
            np.add.at(total, ci[keep], calibrated[keep])
            lane_word = total.astype(np.uint64)
            for k in range(4):
                counts = np.bincount(ci[calibrated >= config.cnt_thr[s][k]], minlength=n)
                lane_word |= counts.astype(np.uint64) << np.uint64(32 + 8 * k)
            self.out[chunk, 1, s] = lane_word

            # Sum the counted candidates by column for the missing HT
            colsum = np.zeros((n, CORE_COLS), np.int64)
            np.add.at(colsum, (ci[keep], x[keep] - CORE_FIRST), calibrated[keep])
            self.colsums[chunk, s] = colsum
            mht_x = -(colsum @ config.mht_cos)
            mht_y = -(colsum @ config.mht_sin)
            flagged = np.zeros(n, bool)
            flagged[ci[keep & sat_flag]] = True
            self.out[chunk, MHT_X_BEAT, s] = ((mht_x & MHT_FIELD).astype(np.uint64)
                                              | flagged.astype(np.uint64) << np.uint64(MHT_FLAG_BIT))
            self.out[chunk, MHT_Y_BEAT, s] = (mht_y & MHT_FIELD).astype(np.uint64)

            # Lists, best first, ties to the lower row then the lower column
            order = np.lexsort((x, row, -calibrated, ci))
            sorted_ci = ci[order]
            first_of = np.searchsorted(sorted_ci, sorted_ci, side="left")
            rank = np.arange(len(order)) - first_of
            listed = rank < LIST_LENGTH
            entry_ci = sorted_ci[listed]
            entry = rank[listed]
            beat = 2 + 2 * s + entry // 8
            lane = (entry % 8) // 2
            shift = np.where(entry % 2 == 1, 32, 0).astype(np.uint64)
            np.bitwise_or.at(self.out, (chunk[entry_ci], beat, lane),
                             jet_word[order][listed].astype(np.uint64) << shift)

            for local in range(n):
                if self.results[chunk[local]] is None:
                    self.results[chunk[local]] = {}
            if len(ci):
                bounds = np.searchsorted(ci, np.arange(n + 1))
                fields = np.stack([row, x, w, calibrated, sat_flag, suspect, et_sub, coef], axis=1)
                for local in range(n):
                    self.results[chunk[local]][s] = fields[bounds[local] : bounds[local + 1]]
            else:
                for local in range(n):
                    self.results[chunk[local]][s] = np.zeros((0, 8), np.int64)

        # Header beat of both frames
        xnum = np.array([self.live[i].xnum for i in chunk], np.uint64)
        self.out[chunk, 0, 0] = xnum
        self.out[chunk, 0, 1] = flag_words(self.missing[chunk])
        self.out[chunk, 0, 2] = flag_words(self.mismatch[chunk])
        self.out[chunk, 0, 3] = flag_words(self.badcrc[chunk])
        self.clu_out[chunk, 0] = self.out[chunk, 0]

        self._clusters(chunk, config, em_et, had_et, em_sat, had_sat, em_bad | had_bad, error_columns)

    def _clusters(self, chunk, config, em_et, had_et, em_sat, had_sat, bad, error_columns):
        """e/γ and τ candidates, counts, lists and beats 1 to 5 of the cluster frame."""
        n = len(chunk)

        # Pad one row above and two below, so that rows outside 0 to 39 read as zero
        def padded(values):
            area = np.zeros((n, ROWS + 3, COLUMNS), values.dtype)
            area[:, 1 : ROWS + 1] = values
            return area

        def tower(area, dr, dx):
            """The tower at (r + dr, x + dx) of every anchor (r, x), x from 5 to 22."""
            first = ANCHOR_FIRST + dx
            return area[:, 1 + dr : 1 + dr + ROWS, first : first + ANCHOR_COLS]

        def block(area, rows, cols, combine):
            result = None
            for dr in rows:
                for dx in cols:
                    part = tower(area, dr, dx)
                    result = part.copy() if result is None else combine(result, part)
            return result

        core, ring = (0, 1), (-1, 0, 1, 2)
        em, had = padded(em_et), padded(had_et)
        e2 = block(em, core, core, np.add)
        h2 = block(had, core, core, np.add)
        ei = block(em, ring, ring, np.add) - e2
        hi = block(had, ring, ring, np.add) - h2
        ec = np.maximum.reduce([tower(em, 0, 0) + tower(em, 0, 1), tower(em, 1, 0) + tower(em, 1, 1),
                                tower(em, 0, 0) + tower(em, 1, 0), tower(em, 0, 1) + tower(em, 1, 1)])
        tc = ec + h2
        roi_sum = e2 + h2
        self.cluster_parts.append(ClusterPart(chunk, em_et.astype(np.int16), had_et.astype(np.int16),
                                              *(q.astype(np.int16) for q in (e2, h2, ei, hi, ec))))

        # Flags of the core and the window
        em_sat_core = block(padded(em_sat), core, core, np.logical_or)
        any_sat_core = em_sat_core | block(padded(had_sat), core, core, np.logical_or)
        bad_window = block(padded(bad), ring, ring, np.logical_or)

        # RoI: local maximum of R over the 8 neighbouring anchors, earlier ones beaten strictly
        keys = np.full((n, ROWS + 2, ANCHOR_COLS), -1, np.int64)
        keys[:, 1 : ROWS + 1] = roi_sum
        inner = slice(1, ANCHOR_COLS - 1)
        centre = roi_sum[:, :, inner]
        roi = centre >= config.roi_thr
        for dr in (-1, 0, 1):
            for dx in (-1, 0, 1):
                if dr == 0 and dx == 0:
                    continue
                neighbour = keys[:, 1 + dr : 1 + dr + ROWS, 1 + dx : ANCHOR_COLS - 1 + dx]
                earlier = dr < 0 or (dr == 0 and dx < 0)
                roi &= (centre > neighbour) if earlier else (centre >= neighbour)

        # Select and flag both lists on the core anchors
        e2, h2, ei, hi, ec, tc = (q[:, :, inner] for q in (e2, h2, ei, hi, ec, tc))
        error_prefix = np.zeros((n, COLUMNS + 1), np.int64)
        error_prefix[:, 1:] = error_columns.cumsum(axis=1)
        x = np.arange(CORE_FIRST, CORE_FIRST + CORE_COLS)
        reach = (error_prefix[:, x + 3] - error_prefix[:, x - 1]) > 0
        suspect = bad_window[:, :, inner] | reach[:, None, :]
        lists = (
            (roi & (ec >= config.eg_thr) & (h2 <= config.eg_had_veto),
             (ei <= config.eg_em_iso) & (hi <= config.eg_had_iso), ec, em_sat_core[:, :, inner]),
            (roi & (tc >= config.tau_thr), ei <= config.tau_em_iso, tc, any_sat_core[:, :, inner]),
        )

        counts = np.zeros(n, np.uint64)
        found = []
        for kind, (candidate, isolated, et, sat) in enumerate(lists):
            ci, row, col = np.nonzero(candidate)
            column = col + CORE_FIRST
            values = et[ci, row, col]
            iso = isolated[ci, row, col].astype(np.int64)
            word = (values | row << 13 | column << 19 | iso << 24 | sat[ci, row, col].astype(np.int64) << 25
                    | suspect[ci, row, col].astype(np.int64) << 26 | 1 << 27)
            all_count = np.bincount(ci, minlength=n).astype(np.uint64)
            iso_count = np.bincount(ci[iso == 1], minlength=n).astype(np.uint64)
            counts |= (all_count | iso_count << np.uint64(8)) << np.uint64(16 * kind)
            found.append((ci, word))

            # Best first, ties to the lower row then the lower column
            order = np.lexsort((column, row, -values, ci))
            sorted_ci = ci[order]
            rank = np.arange(len(order)) - np.searchsorted(sorted_ci, sorted_ci, side="left")
            listed = rank < LIST_LENGTH
            entry = rank[listed]
            beat = 2 + 2 * kind + entry // 8
            lane = (entry % 8) // 2
            shift = np.where(entry % 2 == 1, 32, 0).astype(np.uint64)
            np.bitwise_or.at(self.clu_out, (chunk[sorted_ci[listed]], beat, lane),
                             word[order][listed].astype(np.uint64) << shift)
        self.clu_out[chunk, 1, 0] = counts

        # Keep every candidate word by crossing for the checks
        bounds = [np.searchsorted(ci, np.arange(n + 1)) for ci, _ in found]
        for local in range(n):
            self.clusters[chunk[local]] = tuple(word[b[local] : b[local + 1]] for b, (_, word) in zip(bounds, found))

    # Deferred counter reads

    def counter_presets(self, flags, starts):
        """Lane counter presets by (kind, lane), as sorted (clock, value) lists.

        The testbench writes a preset straight into the counter, so it is
        refused where the counter may change or be read near its clock.
        """
        presets = {}
        for k, slot in enumerate(self.events.slots):
            for phase, kind, lane, value in slot.presets:
                presets.setdefault((kind, lane), []).append((self.events.slot_clock(k, phase), value))
        if not presets:
            return presets
        reads = {}
        for position, setup, addr in self.deferred:
            reads.setdefault(counter_place(addr), []).append(setup)
        low = self.streams.rst_low
        for (kind, lane), entries in presets.items():
            events = starts[flags[kind][:, lane]]
            for clock, value in entries:
                first, last = clock - PRESET_GUARD, clock + PRESET_GUARD
                place = f"preset of {sfj_events.COUNTER_KINDS[kind]} counter {lane} in clock {clock}"
                if first < 0 or low[first : last + 1].any():
                    raise Ambiguous(f"{place} meets a reset")
                if ((events + LANE_EVENT_DELAY[0] <= last) & (events + LANE_EVENT_DELAY[-1] >= first)).any():
                    raise Ambiguous(f"{place} meets a lane flag that may be counted then")
                if any(first <= c <= last for c in self.cnt_clears_all):
                    raise Ambiguous(f"{place} meets a CNT_CLEAR")
                if any(first <= setup <= last for setup in reads.get((kind, lane), [])):
                    raise Ambiguous(f"{place} meets a read of the counter")
            entries.sort()
        return presets

    def resolve_counters(self):
        flags = (self.missing, self.mismatch, self.badcrc)
        starts = np.array([c.start for c in self.live], np.int64)
        low = self.streams.rst_low
        resets = [0] + (np.flatnonzero(low[:-1] & ~low[1:]) + 1).tolist()
        cnt_clears = self.cnt_clears_all
        presets = self.counter_presets(flags, starts)
        for position, setup, addr in self.deferred:
            if setup >= self.beyond_end + LANE_EVENT_DELAY[0]:
                raise Ambiguous(f"lane counter read in clock {setup} may count a crossing whose frame "
                                "is past the end of the file")
            kind, lane = counter_place(addr)
            events = starts[flags[kind][:, lane]]
            reset_end = max(r for r in resets if r <= setup)
            lower = max([reset_end] + [c for c in cnt_clears if reset_end <= c <= setup])

            # Count on from the last preset after the clear or reset
            start = 0
            for clock, value in presets.get((kind, lane), []):
                if lower <= clock <= setup:
                    lower, start = clock, value
            values = []
            for delay in LANE_EVENT_DELAY:
                arrival = events + delay
                count = int(((arrival >= lower) & (arrival <= setup) & (events >= reset_end)).sum())
                values.append(min(start + count, 0xFFFF))
            self.responses[position][1] = values
            self.responses[position][3] = "lane counter: the clock in which a lane flag is counted is not specified"

    # Deferred spy memory reads and the playback round trip

    def resolve_spy(self):
        position_of = {c.index: n for n, c in enumerate(self.live)}

        def frame_word(index, beat, word):
            if index not in position_of:
                raise Ambiguous("a spy memory read returns the frame of a crossing that is not in the file")
            frames = self.out if word < SPY_OUT_WORDS // 2 else self.clu_out
            value = int(frames[position_of[index], beat, (word % 8) // 2])
            return (value >> (32 * (word % 2))) & 0xFFFFFFFF

        for position, setup, spy, (kind, row, word) in self.spy_deferred:
            values = []
            for value, defined in spy.word_values(kind, row, word, setup, frame_word):
                values += [value & defined, value | (~defined & 0xFFFFFFFF)]
            self.responses[position][1] = values
            self.responses[position][3] = "spy memory: bytes not written since reset, or a row in flight at a STOP"

        # A played slot that holds a recorded crossing must give that crossing's frame again
        by_start = {c.start: c for c in self.live}
        checked = 0
        for spy in self.spies:
            for start, slot, source in spy.played:
                played = by_start.get(start)
                if not isinstance(source, SpyRecord) or played is None or source.index not in position_of:
                    continue
                recorded = self.crossings[source.index]
                if recorded.xnum != played.xnum or recorded.config != played.config:
                    continue
                recorded_at, played_at = position_of[source.index], position_of[played.index]
                if not (np.array_equal(self.out[recorded_at], self.out[played_at])
                        and np.array_equal(self.clu_out[recorded_at], self.clu_out[played_at])):
                    raise AssertionError(f"playback: the crossing issued in clock {start} from slot {slot} does not "
                                         f"repeat the frame recorded in clock {recorded.start}")
                checked += 1
        if checked:
            self.checks["played frames equal to their recorded frames"] = checked

    # Independent checks

    def check_windows(self):
        from scipy import ndimage

        columns = slice(WINDOW_FIRST, WINDOW_FIRST + WINDOW_COLS)
        for s, parts in self.windows.items():
            h = HALF[s]
            for part in parts.values():
                size = (1, 2 * part.height + 1, 2 * h + 1)
                area = size[1] * size[2]

                def filtered(values):
                    mean = ndimage.uniform_filter(values.astype(np.float64), size=size, mode="constant", cval=0.0)
                    return np.rint(mean * area).astype(np.int64)[:, :, columns]

                for name, reference, value in (("window sums", filtered(part.et), part.sums),
                                               ("has-saturated", filtered(part.saturated) > 0, part.has_sat),
                                               ("has-bad", filtered(part.bad) > 0, part.has_bad)):
                    if not np.array_equal(reference, value):
                        bad = np.argwhere(reference != value)[0]
                        raise AssertionError(f"{name}: summed-area table and uniform filter disagree at size {s}, "
                                             f"H {part.height}, crossing {part.chunk[bad[0]]}, row {bad[1]}, "
                                             f"column {bad[2] + WINDOW_FIRST}")
                name = f"W, has-saturated and has-bad against the uniform filter, size {s} at H {part.height} (crossing)"
                self.checks[name] = self.checks.get(name, 0) + len(part.chunk)

    def check_pileup(self):
        """Row densities and the pileup of every row against shifted row sums."""
        checked = 0
        for s, parts in self.windows.items():
            h = HALF[s]
            for part in parts.values():
                # Density with R(n) written as floor((2^27 + n) / 2n)
                config = self.configs[self.live[part.chunk[0]].config]
                below = part.et < config.pu_cap
                occupancy = below.sum(axis=2)
                reciprocal = ((1 << 27) + occupancy) // (2 * np.maximum(occupancy, 1))
                density = np.where(occupancy > 0, (np.where(below, part.et, 0).sum(axis=2) * reciprocal) >> 12, 0)
                if not np.array_equal(density, self.densities[part.chunk]):
                    bad = np.argwhere(density != self.densities[part.chunk])[0]
                    raise AssertionError(f"pileup: row density differs at crossing {part.chunk[bad[0]]}, row {bad[1]}")

                # Sum the rows c-H to c+H, clipped by the zero padding
                H = part.height
                padded = np.zeros((len(part.chunk), ROWS + 2 * H), np.int64)
                padded[:, H : H + ROWS] = density
                expected = sum(padded[:, shift : shift + ROWS] for shift in range(2 * H + 1)) * (2 * h + 1)
                if not np.array_equal(expected, part.pileup_rows):
                    bad = np.argwhere(expected != part.pileup_rows)[0]
                    raise AssertionError(f"pileup: size {s}, H {H}, crossing {part.chunk[bad[0]]}, row {bad[1]}: "
                                         f"{part.pileup_rows[tuple(bad)]} against {expected[tuple(bad)]}")
                checked += len(part.chunk)
        self.checks["row densities and pileup against shifted row sums (crossing and size)"] = checked

    def check_maxima(self, sample_size=256):
        from scipy import ndimage

        count = len(self.live)
        if count <= sample_size:
            sample = set(range(count))
        else:
            sample = set(np.linspace(0, count - 1, sample_size).astype(int).tolist())
        checked = 0
        for s, parts in self.windows.items():
            h = HALF[s]
            for part in parts.values():
                size = (2 * part.height + 1, 2 * h + 1)
                for local, global_index in enumerate(part.chunk):
                    if global_index not in sample:
                        continue
                    mean = ndimage.uniform_filter(part.et[local].astype(np.float64), size=size, mode="constant",
                                                  cval=0.0)
                    window_sums = np.rint(mean * size[0] * size[1]).astype(np.int64).tolist()
                    expected = brute_force_maxima(window_sums, part.et[local].tolist(), part.seed)
                    rows = self.results[global_index][s]
                    found = sorted((int(r), int(x)) for r, x in rows[:, :2])
                    if found != expected:
                        raise AssertionError(f"local maxima: brute force and vectorized disagree at size {s}, "
                                             f"crossing {global_index}: {expected} against {found}")
                    check_list(self.out[global_index], s, rows)
                    checked += 1
        self.checks["local maxima and lists by brute force (crossing and size)"] = checked

    def check_mht(self):
        import mht_check

        configs = [self.configs[c.config] for c in self.live]
        checked = mht_check.check(self.out, [[r[s] for s in range(SIZES)] for r in self.results], configs)
        self.checks["missing HT against per-jet products (crossing)"] = checked

    def check_clusters(self):
        import clu_check

        for name, count in clu_check.check(self, log=self.log).items():
            self.checks[name] = count

    # Output

    def write_expect(self, path, source):
        records = []
        for crossing, frame, cluster_frame in zip(self.live, self.out, self.clu_out):
            beat0 = crossing.start + FIRST_BEAT
            for order, whole, cut, beats_of in ((0, "F", "C", frame), (1, "G", "H", cluster_frame)):
                beats = " ".join("".join(f"{int(beats_of[b, lane]):016x}" for lane in (3, 2, 1, 0))
                                 for b in range(crossing.beats))
                if crossing.beats == FRAME_BEATS:
                    records.append((beat0, order, f"{whole} {beat0} {beats}", None))
                else:
                    records.append((beat0, order, f"{cut} {beat0} {crossing.beats} {beats}",
                                    f"frame cut by the reset in clock {beat0 + crossing.beats - 1}"))
        for clock, data, error, note in self.responses:
            if data is None:
                text = "xxxxxxxx"
            elif isinstance(data, list):
                text = merge_values(data)
            else:
                text = f"{data:08x}"
            shown = note == HELD_NOTE or ("x" in text and data is not None)
            records.append((clock, 2, f"R {clock} {text} {error}", note if shown else None))
        records.sort(key=lambda r: (r[0], r[1]))
        with open(path, "w") as out:
            out.write(EXPECT_TITLE + "\n")
            cut = sum(c.beats != FRAME_BEATS for c in self.live)
            out.write(f"# from {os.path.basename(source)}: {len(self.live)} frames of each kind ({cut} cut by reset), "
                      f"{len(self.responses)} APB responses\n")
            for clock, order, text, note in records:
                if note:
                    out.write(f"# {note}\n")
                out.write(text + "\n")

    def run(self):
        started = time.time()
        self.run_control()
        self.log(f"model: control done, {len(self.crossings)} crossings issued, "
                 f"{sum(c.dropped for c in self.crossings)} without a frame in the file ({time.time() - started:.1f} s)")
        self.run_datapath()
        self.log(f"model: datapath done, {len(self.live)} frames ({time.time() - started:.1f} s)")
        self.resolve_counters()
        self.resolve_spy()
        return self


def local_maxima(key, seed):
    """Candidates of the core columns from keys and seed bits of columns 4 to 23."""
    n = key.shape[0]
    padded_key = np.full((n, ROWS + 4, WINDOW_COLS), -1, np.int64)
    padded_key[:, 2 : ROWS + 2] = key
    padded_seed = np.zeros((n, ROWS + 4, WINDOW_COLS), bool)
    padded_seed[:, 2 : ROWS + 2] = seed
    unseeded = ~padded_seed
    core = slice(CORE_FIRST - WINDOW_FIRST, CORE_FIRST - WINDOW_FIRST + CORE_COLS)
    centre = key[:, :, core]
    result = seed[:, :, core].copy()
    for dc in range(-2, 3):
        for dx in range(-2, 3):
            if dc == 0 and dx == 0:
                continue
            rows = slice(2 + dc, ROWS + 2 + dc)
            cols = slice(core.start + dx, core.stop + dx)
            neighbour = padded_key[:, rows, cols]
            if dc < 0 or (dc == 0 and dx < 0):
                beats = np.greater(centre, neighbour)
            else:
                beats = np.greater_equal(centre, neighbour)
            np.logical_or(beats, unseeded[:, rows, cols], out=beats)
            np.logical_and(result, beats, out=result)
    return result


def brute_force_maxima(window_sums, et, seed_threshold):
    """Candidates by the definition, position by position, on full-width window sums."""
    found = []
    for r in range(ROWS):
        for x in range(CORE_FIRST, CORE_FIRST + CORE_COLS):
            if et[r][x] < seed_threshold:
                continue
            key = (window_sums[r][x], et[r][x])
            winner = True
            for dc in range(-2, 3):
                for dx in range(-2, 3):
                    rr, xx = r + dc, x + dx
                    if (dc == 0 and dx == 0) or not 0 <= rr < ROWS:
                        continue
                    if et[rr][xx] < seed_threshold:
                        continue
                    other = (window_sums[rr][xx], et[rr][xx])
                    earlier = dc < 0 or (dc == 0 and dx < 0)
                    if (earlier and not key > other) or (not earlier and not key >= other):
                        winner = False
            if winner:
                found.append((r, x))
    return found


def check_list(frame, s, rows):
    """Compare a listed size with Python's sort of the candidates."""
    ranked = sorted(rows.tolist(), key=lambda f: (-f[3], f[0], f[1]))[:LIST_LENGTH]
    for entry in range(LIST_LENGTH):
        beat = 2 + 2 * s + entry // 8
        lane = (entry % 8) // 2
        word = (int(frame[beat, lane]) >> (32 * (entry % 2))) & 0xFFFFFFFF
        if entry < len(ranked):
            r, x, w, cal, sat, suspect = ranked[entry][:6]
            expected = cal | r << 14 | x << 20 | sat << 25 | suspect << 26 | 1 << 27
        else:
            expected = 0
        if word != expected:
            raise AssertionError(f"list of size {s}, entry {entry}: {word:08x} against {expected:08x}")
    for i, a in enumerate(rows.tolist()):
        for b in rows.tolist()[i + 1 :]:
            if abs(a[0] - b[0]) <= 2 and abs(a[1] - b[1]) <= 2:
                raise AssertionError(f"candidates {a[:2]} and {b[:2]} of size {s} are within 2 towers")


def main():
    parser = argparse.ArgumentParser(description="sandflat-jf reference model")
    parser.add_argument("events")
    parser.add_argument("expect")
    args = parser.parse_args()

    started = time.time()
    print(f"model: reading {args.events}", flush=True)
    events = sfj_events.read(args.events)
    print(f"model: {len(events.slots)} slots, {events.clocks} clocks ({time.time() - started:.1f} s)", flush=True)
    try:
        model = Model(events, log=lambda text: print(text, flush=True)).run()
    except Ambiguous as error:
        print(f"model: ERROR: {error}", flush=True)
        return 2

    # Skip the datapath checks when no frame leaves, because they would compare nothing
    if model.live:
        print("model: checking W, has-saturated and has-bad against the uniform filter", flush=True)
        model.check_windows()
        print("model: checking row densities and pileup against shifted row sums", flush=True)
        model.check_pileup()
        print("model: checking local maxima and lists by brute force", flush=True)
        model.check_maxima()
        print("model: checking missing HT against per-jet products", flush=True)
        model.check_mht()
        print("model: checking the cluster path against the uniform filter and an anchor-by-anchor search", flush=True)
        model.check_clusters()
        for name, count in model.checks.items():
            print(f"model: check passed: {name}: {count}", flush=True)
    else:
        print("model: no frame leaves in this file, so the datapath checks against the second implementation "
              "were not run", flush=True)

    model.write_expect(args.expect, args.events)
    print(f"model: wrote {args.expect}: {len(model.live)} frames, {len(model.responses)} APB responses "
          f"({time.time() - started:.1f} s)", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
