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

LANES = 28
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
FIRST_BEAT = 48
LAST_BEAT = 59
RESYNC_IGNORE = 59
SWAP_BUSY_FIRST = 2
SWAP_BUSY_LAST = 49

# Clocks from an event to the first read that sees it, where the
# specification gives no exact figure. A read whose value depends on where
# inside the range the event lands gets x nibbles.
LANE_EVENT_DELAY = range(8, 51)
MARKER_ERROR_DELAY = range(2, 5)
LATENCY_DELAY = range(0, 4)
WRAP_DELAY = range(0, 3)

RECIPROCAL = np.array([0] + [((1 << 27) // n + 1) // 2 for n in range(1, LANES + 1)], np.int64)

# Registers
ID_VALUE = 0x53464A01
ORBIT_LEN_RESET = 3564
LATENCY_RESET = 0x0000FF00
SPY_CTRL_MASK = 0x0FFF0073
SPY_PLAY_MASK = 0x0FFF0077
STATUS_LOCKED, STATUS_RESYNCING, STATUS_PENDING, STATUS_BUSY = 0, 1, 2, 3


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
    for i in range(240):
        layout[0x400 + 4 * i] = (0xFFF, 0x400)
    return layout


SHADOW = shadow_layout()
SHADOW_RESET = {addr: reset for addr, (mask, reset) in SHADOW.items()}
COUNTER_BASES = {0x800: 0, 0x880: 1, 0x900: 2}
READ_ONLY = {0x0000, 0x0008, 0x0010, 0x0014, 0x0018, 0x001C, 0x0A08} | {0x0A10 + 4 * i for i in range(8)}


def classify(addr):
    """Register kind of a word address, or None when it is not in the map."""
    if addr in (0x0004, 0x0A04):
        return "command"
    if addr in READ_ONLY:
        return "ro"
    if addr in (0x000C, 0x0A00, 0x0A0C):
        return "rw"
    if addr in SHADOW:
        return "shadow"
    for base in COUNTER_BASES:
        if base <= addr < base + 4 * LANES:
            return "counter"
    if 0x8000 <= addr < 0x8000 + 256 * 96 and (addr & 0xFF) < 4 * 42:
        return "spy memory"
    if 0xE000 <= addr < 0xE000 + 32 * 96:
        return "spy memory"
    return None


def strobe_mask(strb):
    return sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1)


class Ambiguous(Exception):
    """The event file puts something where the specification leaves the outcome open."""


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
        self.mask = bits.reshape(ROWS, LANES)
        self.coef = np.array([r[0x400 + 4 * i] for i in range(240)], np.int64)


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
    raw = np.ascontiguousarray(words.astype("<u8")).view(np.uint8).reshape(words.shape[0], -1, 8)
    return np.ascontiguousarray(raw[:, :, :width]).reshape(words.shape[0], -1)


class Crossing:
    __slots__ = ("index", "start", "xnum", "config", "dropped")

    def __init__(self, index, start, xnum, config):
        self.index = index
        self.start = start
        self.xnum = xnum
        self.config = config
        self.dropped = False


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
        self.checks = {}
        self.cnt_clears_all = []
        self.beyond_end = self.streams.clocks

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
        self.spy = {0x0A00: 0, 0x0A0C: 0}
        self.ctrl_due = {}
        self.status_changes = [(clock, None, 0)]
        self.marker_errors = []
        self.lat_clears = []
        self.cnt_clears = []
        self.reset_end = clock
        self.frame_starts = []
        self.receivers.reset()

    def _reset_start(self, clock):
        for crossing in self.crossings:
            beat0 = crossing.start + FIRST_BEAT
            if crossing.dropped or beat0 > clock:
                crossing.dropped = True
            elif beat0 + 11 >= clock:
                raise Ambiguous(f"reset in clock {clock} cuts the frame that starts in clock {beat0}; "
                                "the expected-frame format cannot list a cut frame")
        if getattr(self, "ctrl_due", None):
            raise Ambiguous(f"reset in clock {clock} meets a CTRL write that has not acted")
        if getattr(self, "snapshot_at", None) is not None:
            raise Ambiguous(f"reset in clock {clock} meets a swap in progress")
        self._reset_state(clock)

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
        self.receivers.receive(index, clock, self.xnum)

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
            if previous is not None and setup < previous + 2:
                raise ValueError(f"APB transfer in clock {setup} starts before the previous one has completed")
            transfers[setup] = transfer
            previous = setup
        completions = {setup + 1 for setup in transfers}

        in_reset = True
        self._reset_state(0)
        rst_low = streams.rst_low
        marker = streams.marker
        for clock in range(streams.clocks):
            if rst_low[clock]:
                if not in_reset:
                    self._reset_start(clock)
                in_reset = True
                if clock in transfers or clock in completions:
                    raise Ambiguous(f"APB transfer meets reset in clock {clock}")
                continue
            if in_reset:
                in_reset = False
                self.reset_end = clock
                self.status_changes = [(clock, None, 0)]

            if self.mode == "locked":
                self._advance(clock)
            bits = self.ctrl_due.pop(clock, 0)
            if bits:
                self._act(clock, bits)
            if marker[clock]:
                self._marker(clock)
            if clock in transfers:
                self._apb(transfers[clock])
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

    def _respond(self, clock, data, error, note=None):
        self.responses.append([clock, data, error, note])

    def _apb(self, transfer):
        setup, kind, addr, data, strb = transfer
        addr &= 0xFFFC
        done = setup + 1
        role = classify(addr)
        if kind == "R":
            if role is None:
                self._respond(done, 0, 1)
            elif role == "spy memory":
                raise Ambiguous(f"spy memory read in clock {setup} is not modelled")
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
        if role == "spy memory":
            raise Ambiguous(f"spy memory write in clock {setup} is not modelled")
        if addr == 0x0A04:
            raise Ambiguous(f"SPY_CMD write in clock {setup} is not modelled")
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
                self.swap_clock + SWAP_BUSY_FIRST <= setup <= self.swap_clock + SWAP_BUSY_LAST
            if busy:
                self._respond(done, None, 1)
            else:
                mask = SHADOW[addr][0]
                self.shadow[addr] = ((self.shadow[addr] & ~bytes_mask) | (data & bytes_mask)) & mask
                self._respond(done, None, 0)
        else:
            mask = SPY_CTRL_MASK if addr == 0x0A00 else SPY_PLAY_MASK
            self.spy[addr] = ((self.spy[addr] & ~bytes_mask) | (data & bytes_mask)) & mask
            self._respond(done, None, 0)

    def _read(self, clock, addr):
        if addr == 0x0000:
            return ID_VALUE, None
        if addr in (0x0004, 0x0A04, 0x0A08) or 0x0A10 <= addr <= 0x0A2C:
            return 0, None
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
        return self.spy[addr], None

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
        self.towers = self.delivered_towers(index)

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
        self.results = [None] * count
        self.windows = {}

        configs = np.array([c.config for c in live], np.int64)
        for config_id in np.unique(configs):
            group = np.flatnonzero(configs == config_id)
            for chunk in np.array_split(group, max(1, len(group) // 2000)):
                self._process(chunk, self.configs[config_id])

        # Frame CRC
        payload = words_to_bytes(self.out[:, :11, :].reshape(count, 44), 8)
        crc = crc32_rows(payload)
        reference = np.fromiter((zlib.crc32(row.tobytes()) for row in payload), np.uint32, count)
        if not np.array_equal(crc, reference):
            raise AssertionError("frame CRC: the table CRC and zlib disagree")
        self.checks["frame CRCs against zlib"] = count
        self.out[:, 11, 0] = crc.astype(np.uint64)

    def delivered_towers(self, index):
        """Raw tower words by crossing, row and column as the datapath gets them."""
        data = self.receivers.frames[index][:, :, 1:11]
        towers = np.zeros((len(index), LANES, 10, 4), np.int64)
        for m in range(4):
            towers[:, :, :, m] = ((data >> np.uint64(12 * m)) & np.uint64(0xFFF)).astype(np.int64)
        towers = towers.reshape(len(index), LANES, ROWS).transpose(0, 2, 1)
        return np.where(self.receivers.entered[index][:, None, :], towers, 0)

    def _process(self, chunk, config):
        raw = self.towers[chunk]
        n = len(chunk)

        # Conditioning
        et = raw & 0x3FF
        masked = config.mask[None]
        saturated = (et == 0x3FF) & ~masked
        bad = ((raw >> 10) & 1).astype(bool) & ~masked
        et = np.where(masked | (et < config.noise), 0, et)

        # Summed-area tables, the sums held modulo 2^17
        def table(values):
            area = np.zeros((n, ROWS + 1, LANES + 1), np.int64)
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

        error_columns = self.missing[chunk] | self.mismatch[chunk] | self.badcrc[chunk]
        error_prefix = np.zeros((n, LANES + 1), np.int64)
        error_prefix[:, 1:] = error_columns.cumsum(axis=1)

        for s in range(SIZES):
            h = HALF[s]
            top = np.maximum(rows - h, 0)
            bottom = np.minimum(rows + h, ROWS - 1) + 1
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
            self.windows.setdefault(s, {})[tuple(chunk[[0, -1]])] = (chunk, sums, et, central, config.seed[s])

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
            pileup = (2 * h + 1) * (prefix[ci, np.minimum(row + h, ROWS - 1) + 1] - prefix[ci, np.maximum(row - h, 0)])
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
            high = np.minimum(x + h + 2, LANES - 1) + 1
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

        # Header beat
        xnum = np.array([self.live[i].xnum for i in chunk], np.uint64)
        self.out[chunk, 0, 0] = xnum
        weights = (np.uint64(1) << np.arange(LANES, dtype=np.uint64))
        self.out[chunk, 0, 1] = (self.missing[chunk].astype(np.uint64) * weights).sum(axis=1)
        self.out[chunk, 0, 2] = (self.mismatch[chunk].astype(np.uint64) * weights).sum(axis=1)
        self.out[chunk, 0, 3] = (self.badcrc[chunk].astype(np.uint64) * weights).sum(axis=1)

    # Deferred counter reads

    def resolve_counters(self):
        flags = (self.missing, self.mismatch, self.badcrc)
        starts = np.array([c.start for c in self.live], np.int64)
        low = self.streams.rst_low
        resets = [0] + (np.flatnonzero(low[:-1] & ~low[1:]) + 1).tolist()
        cnt_clears = self.cnt_clears_all
        for position, setup, addr in self.deferred:
            if setup >= self.beyond_end + LANE_EVENT_DELAY[0]:
                raise Ambiguous(f"lane counter read in clock {setup} may count a crossing whose frame "
                                "is past the end of the file")
            base = addr & 0xF80
            kind = COUNTER_BASES[base]
            lane = (addr - base) // 4
            events = starts[flags[kind][:, lane]]
            reset_end = max(r for r in resets if r <= setup)
            lower = max([reset_end] + [c for c in cnt_clears if reset_end <= c <= setup])
            values = []
            for delay in LANE_EVENT_DELAY:
                arrival = events + delay
                count = int(((arrival >= lower) & (arrival <= setup) & (events >= reset_end)).sum())
                values.append(min(count, 0xFFFF))
            self.responses[position][1] = values
            self.responses[position][3] = "lane counter: the clock in which a lane flag is counted is not specified"

    # Independent checks

    def check_windows(self):
        from scipy import ndimage

        checked = 0
        for s, parts in self.windows.items():
            h = HALF[s]
            for chunk, sums, et, central, seed in parts.values():
                size = 2 * h + 1
                mean = ndimage.uniform_filter(et.astype(np.float64), size=(1, size, size), mode="constant", cval=0.0)
                reference = np.rint(mean * size * size).astype(np.int64)[:, :, WINDOW_FIRST : WINDOW_FIRST + WINDOW_COLS]
                if not np.array_equal(reference, sums):
                    bad = np.argwhere(reference != sums)[0]
                    raise AssertionError(f"window sums: summed-area table and uniform filter disagree at size {s}, "
                                         f"crossing {chunk[bad[0]]}, row {bad[1]}, column {bad[2] + WINDOW_FIRST}")
                checked += len(chunk)
        self.checks["window sums against the uniform filter (crossing and size)"] = checked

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
            size = 2 * h + 1
            for chunk, sums, et, central, seed in parts.values():
                for local, global_index in enumerate(chunk):
                    if global_index not in sample:
                        continue
                    mean = ndimage.uniform_filter(et[local].astype(np.float64), size=size, mode="constant", cval=0.0)
                    window_sums = np.rint(mean * size * size).astype(np.int64).tolist()
                    expected = brute_force_maxima(window_sums, et[local].tolist(), seed)
                    rows = self.results[global_index][s]
                    found = sorted((int(r), int(x)) for r, x in rows[:, :2])
                    if found != expected:
                        raise AssertionError(f"local maxima: brute force and vectorized disagree at size {s}, "
                                             f"crossing {global_index}: {expected} against {found}")
                    check_list(self.out[global_index], s, rows)
                    checked += 1
        self.checks["local maxima and lists by brute force (crossing and size)"] = checked

    # Output

    def write_expect(self, path, source):
        records = []
        for crossing, frame in zip(self.live, self.out):
            beats = " ".join("".join(f"{int(frame[b, lane]):016x}" for lane in (3, 2, 1, 0)) for b in range(12))
            records.append((crossing.start + FIRST_BEAT, 0, f"F {crossing.start + FIRST_BEAT} {beats}", None))
        for clock, data, error, note in self.responses:
            if data is None:
                text = "xxxxxxxx"
            elif isinstance(data, list):
                text = merge_values(data)
            else:
                text = f"{data:08x}"
            records.append((clock, 1, f"R {clock} {text} {error}", note if "x" in text and data is not None else None))
        records.sort(key=lambda r: (r[0], r[1]))
        with open(path, "w") as out:
            out.write("sfj-expect 1\n")
            out.write(f"# from {os.path.basename(source)}: {len(self.live)} frames, {len(self.responses)} APB responses\n")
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

    print("model: checking window sums against the uniform filter", flush=True)
    model.check_windows()
    print("model: checking local maxima and lists by brute force", flush=True)
    model.check_maxima()
    for name, count in model.checks.items():
        print(f"model: check passed: {name}: {count}", flush=True)

    model.write_expect(args.expect, args.events)
    print(f"model: wrote {args.expect}: {len(model.live)} frames, {len(model.responses)} APB responses "
          f"({time.time() - started:.1f} s)", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
