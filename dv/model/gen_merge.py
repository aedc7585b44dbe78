#!/usr/bin/env python3
"""sandflat-jf merger scenario generator"""

import argparse
import os
import random
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from sfm_frames import (BEATS, CORE_COLS, CORE_FIRST, COUNT_MAX, ET_MAX, ETSUM_MAX, LIST_LEN,  # noqa: E402
                        MHT_MAX, MHT_MIN, PORTS, ROWS, SIZES, THRESHOLDS, InstanceFrame, jet_order,
                        jet_word)

HERE = os.path.dirname(os.path.abspath(__file__))
SLOT = 12
LATENCY = 16
FIRST_FRAME = 12
TAIL = 40
APB_SPACING = 3
HAD_BIT = 32
EM_LANES = (1 << 28) - 1

ID = 0x00
CTRL = 0x04
STATUS = 0x08
DELAY = 0x10
OFFSET = 0x20
ABSENT_CNT = 0x40
EXCL_CNT = 0x50
BAD_CNT = 0x60
CNT_CLEAR = 1
READ_ONLY = [ID, STATUS] + [OFFSET + 4 * p for p in range(PORTS)] + \
    [base + 4 * p for base in (ABSENT_CNT, EXCL_CNT, BAD_CNT) for p in range(PORTS)]
ALL_REGISTERS = [ID, CTRL, STATUS] + [base + 4 * p for base in (DELAY, OFFSET, ABSENT_CNT, EXCL_CNT, BAD_CNT)
                                      for p in range(PORTS)]
UNMAPPED = [0x000C, 0x0030, 0x003C, 0x0070, 0x0074, 0x0080, 0x0100, 0x0FFC, 0x8000, 0xFFFC]


class Scenario:
    def __init__(self, name, seed):
        self.name = name
        self.rng = random.Random(seed)
        # Hadronic lane flags draw from their own generator, so that the rest of a frame stays as before
        self.flag_rng = random.Random(seed + 1)
        self.words = {}
        self.resets = [(0, 4)]
        self.apb = {}
        self.end = 0
        self.xnum = self.rng.randrange(4096)
        self.slots = 0

    # Pins
    def word(self, clock, port, valid, first, data):
        self.words[(clock, port)] = (valid, first, data)
        self.end = max(self.end, clock)

    def send(self, clock, port, beats, valid=None, firsts=()):
        """Place a frame on a port from clock on; valid lists the beats with valid high."""
        for b, data in enumerate(beats):
            high = 1 if valid is None else int(b in valid)
            first = int(b == 0 or b in firsts) if high else 0
            if high or data:
                self.word(clock + b, port, high, first, data)
            self.end = max(self.end, clock + b)

    def send_all(self, clock, frames, ports=range(PORTS)):
        for p in ports:
            if frames[p] is not None:
                self.send(clock, p, frames[p].beats())
        self.slots += 1

    def reset(self, first, last):
        self.resets.append((first, last))
        self.end = max(self.end, last)

    # APB
    def free(self, clock):
        return all(abs(clock - other) >= APB_SPACING for other in self.apb)

    def access(self, clock, record, exact):
        if not exact:
            while not self.free(clock):
                clock += 1
        elif not self.free(clock):
            raise SystemExit(f"gen_merge: {self.name}: APB accesses overlap at clock {clock}")
        self.apb[clock] = record
        self.end = max(self.end, clock + 2)
        return clock

    def read(self, clock, addr, exact=False):
        return self.access(clock, f"R {addr:04x}", exact)

    def write(self, clock, addr, data, strb=0xF, exact=False):
        return self.access(clock, f"W {addr:04x} {data:08x} {strb:x}", exact)

    def read_all(self, clock):
        for addr in ALL_REGISTERS:
            clock = self.read(clock, addr) + APB_SPACING
        return clock

    # Instance frames
    def next_xnum(self):
        self.xnum = (self.xnum + 1) % 4096
        return self.xnum

    def random_list(self, count, ties=False):
        rng = self.rng
        cells = rng.sample(range(ROWS * CORE_COLS), count)
        words = []
        for cell in cells:
            eta, column = divmod(cell, CORE_COLS)
            if ties:
                et = rng.choice((0, 40, 41, 200))
            elif rng.random() < 0.2:
                et = rng.randrange(16)
            else:
                et = rng.randrange(ET_MAX + 1)
            sat = int(et == ET_MAX or rng.random() < 0.05)
            suspect = int(rng.random() < 0.08)
            words.append(jet_word(et, eta, CORE_FIRST + column, sat, suspect))
        return sorted(words, key=jet_order)

    def random_frame(self, xnum, entries=None, ties=False):
        rng = self.rng
        frame = InstanceFrame(xnum)
        for size in range(SIZES):
            count = rng.randint(0, LIST_LEN) if entries is None else entries
            frame.lists[size] = self.random_list(count, ties)
            frame.etsum[size] = rng.randrange(ETSUM_MAX + 1)
            frame.counts[size] = sorted((rng.randrange(COUNT_MAX + 1) for _ in range(THRESHOLDS)), reverse=True)
            frame.mht_x[size] = rng.randint(MHT_MIN, MHT_MAX) >> rng.choice((0, 8, 16, 24))
            frame.mht_y[size] = rng.randint(MHT_MIN, MHT_MAX) >> rng.choice((0, 8, 16, 24))
            frame.mht_sat[size] = int(rng.random() < 0.1)
        if rng.random() < 0.3:
            frame.missing = rng.getrandbits(28) & rng.getrandbits(28) & rng.getrandbits(28)
            frame.mismatch = rng.getrandbits(28) & rng.getrandbits(28) & rng.getrandbits(28)
            frame.badcrc = rng.getrandbits(28) & rng.getrandbits(28) & rng.getrandbits(28)
            self.hadronic_flags(frame)
        elif self.flag_rng.random() < 0.1:
            self.hadronic_flags(frame, only=True)
        return frame

    def hadronic_flags(self, frame, only=False):
        """Move the EM flags to the hadronic lanes, or add hadronic flags beside them."""
        rng = self.flag_rng
        roll = 0.0 if only else rng.random()
        for name in ("missing", "mismatch", "badcrc"):
            em = getattr(frame, name)
            had = rng.getrandbits(28) & rng.getrandbits(28) & rng.getrandbits(28)
            if roll < 1 / 3:
                value = (had if only else em) << HAD_BIT
            elif roll < 2 / 3:
                value = em | had << HAD_BIT
            else:
                value = em
            setattr(frame, name, value)

    def aligned(self, **options):
        xnum = self.next_xnum()
        return [self.random_frame(xnum, **options) for _ in range(PORTS)]

    # Output
    def write_events(self, path):
        clocks = self.end + LATENCY + BEATS + TAIL
        records = [(clock, 0, f"WORD {clock} {port} {valid} {first} {data:064x}")
                   for (clock, port), (valid, first, data) in self.words.items()]
        records += [(clock, 1, f"APB {clock} {text}") for clock, text in self.apb.items()]
        records.sort()
        with open(path, "w") as handle:
            handle.write(f"# sandflat-jf merger events, written by gen_merge.py, scenario {self.name}\n")
            handle.write(f"CLOCKS {clocks}\n")
            for first, last in self.resets:
                handle.write(f"RESET {first} {last}\n")
            for _, _, text in records:
                handle.write(text + "\n")
        return clocks


# Scenarios

def merge_basic(sc):
    sc.read(5, ID, exact=True)
    clock = FIRST_FRAME
    for _ in range(20):
        sc.send_all(clock, sc.aligned())
        clock += SLOT
    sc.read(FIRST_FRAME + LATENCY, STATUS, exact=True)
    sc.read(FIRST_FRAME + SLOT + LATENCY + 1, STATUS, exact=True)
    sc.read(FIRST_FRAME + 5 * SLOT, ABSENT_CNT)
    sc.read_all(clock + LATENCY + 2)


def merge_random(sc):
    rng = sc.rng
    clock = FIRST_FRAME
    for _ in range(300):
        frames = sc.aligned()
        roll = rng.random()
        port = rng.randrange(PORTS)
        if roll < 0.05:
            frames[port] = None
        elif roll < 0.08:
            frames[port].xnum = rng.randrange(4096)
        elif roll < 0.11:
            frames[port].crc_flip = 1 << rng.randrange(32)
        sc.send_all(clock, frames)
        if rng.random() < 0.06:
            sc.read(clock + rng.randrange(SLOT), rng.choice(ALL_REGISTERS))
        clock += SLOT + (0 if rng.random() < 0.7 else rng.randint(1, 20))
    sc.read_all(clock + LATENCY + 2)


def split(rng, total):
    """Four 33-bit addends of total."""
    spread = 1 << 24
    while True:
        parts = [total // 4 + rng.randint(-spread, spread) for _ in range(3)]
        parts.append(total - sum(parts))
        if all(MHT_MIN <= part <= MHT_MAX for part in parts):
            return parts
        spread //= 2


def merge_extremes(sc):
    rng = sc.rng
    slots = []

    # Vectors at their limits
    for x_value, y_value in ((MHT_MAX, MHT_MAX), (MHT_MIN, MHT_MIN), (MHT_MAX, MHT_MIN), (MHT_MIN, MHT_MAX)):
        frames = sc.aligned()
        for frame in frames:
            frame.mht_x = [x_value] * SIZES
            frame.mht_y = [y_value] * SIZES
            frame.mht_sat = [1, 0, 1]
        slots.append(frames)

    # Sums that end in exactly half an LSB, and their neighbours
    for quotients in ((4, 5, -4), (-5, 0, -1), ((1 << 24) - 2, -(1 << 24) + 1, 1), (2, 3, -3)):
        for rest in (512, 511, 513):
            frames = sc.aligned()
            for size, quotient in enumerate(quotients):
                parts_x = split(rng, 1024 * quotient + rest)
                parts_y = split(rng, 1024 * quotient - rest)
                for p in range(PORTS):
                    frames[p].mht_x[size] = parts_x[p]
                    frames[p].mht_y[size] = parts_y[p]
            slots.append(frames)
    frames = sc.aligned()
    for size, quotient in enumerate((6, 7, -7)):
        frames[2].mht_x[size] = 1024 * quotient + 512
        frames[3].mht_y[size] = 1024 * quotient + 512
        for p in (0, 1, 3):
            frames[p].mht_x[size] = 0
        for p in (0, 1, 2):
            frames[p].mht_y[size] = 0
    slots.append(frames)

    # Full, empty and zero-ET lists
    slots.append(sc.aligned(entries=LIST_LEN))
    slots.append(sc.aligned(entries=LIST_LEN, ties=True))
    slots.append(sc.aligned(entries=0))
    frames = sc.aligned(entries=LIST_LEN)
    for frame in frames:
        for size in range(SIZES):
            frame.lists[size] = sorted((word & ~ET_MAX for word in frame.lists[size]), key=jet_order)
    slots.append(frames)

    # Equal ET across ports at equal eta, decided by the global column
    for et in (0, 777, ET_MAX):
        frames = sc.aligned()
        for p, frame in enumerate(frames):
            for size in range(SIZES):
                columns = rng.sample(range(CORE_FIRST, CORE_FIRST + CORE_COLS), 6)
                words = [jet_word(et, eta, column, int(et == ET_MAX)) for eta in (3, 17) for column in columns]
                frame.lists[size] = sorted(words, key=jet_order)
        slots.append(frames)

    # Sums and counts at their field maximum
    frames = sc.aligned(entries=LIST_LEN)
    for frame in frames:
        frame.etsum = [ETSUM_MAX] * SIZES
        frame.counts = [[COUNT_MAX] * THRESHOLDS for _ in range(SIZES)]
        frame.missing = frame.mismatch = frame.badcrc = EM_LANES | EM_LANES << HAD_BIT
    slots.append(frames)

    # A flag in the hadronic lane alone: a core column, an upper and a lower halo column per port
    frames = sc.aligned()
    for p, frame in enumerate(frames):
        frame.missing = 1 << (HAD_BIT + CORE_FIRST + 5 * p)
        frame.mismatch = 1 << (HAD_BIT + 22 + p) if p % 2 else 0
        frame.badcrc = 1 << (HAD_BIT + p) if p != 3 else 0
    slots.append(frames)

    clock = FIRST_FRAME
    for frames in slots:
        sc.send_all(clock, frames)
        clock += SLOT + rng.choice((0, 0, 0, 3))
    sc.read_all(clock + LATENCY + 2)


def merge_absent(sc):
    clock = FIRST_FRAME
    patterns = [[p] for p in range(PORTS)] + [[q for q in range(PORTS) if q != p] for p in range(PORTS)]
    for absent in patterns:
        for _ in range(3):
            frames = sc.aligned()
            for p in absent:
                frames[p] = None
            sc.send_all(clock, frames)
            clock += SLOT
        sc.read(clock - 2 * SLOT + LATENCY + 1, STATUS, exact=True)
        sc.send_all(clock, sc.aligned())
        clock += SLOT
    sc.read_all(clock + LATENCY + 2)


def merge_vote(sc):
    rng = sc.rng
    patterns = []
    for odd in range(PORTS):
        patterns.append(["B" if p == odd else "A" for p in range(PORTS)])
    for pairs in ("AABB", "ABAB", "ABBA"):
        patterns.append(list(pairs))
    for triple in ("ABAC", "BCAA", "BACA", "AABC", "CABA"):
        patterns.append(list(triple))
    patterns.append(list("ABCD"))
    for twin in ("ABCC", "ACBC", "CABC", "ABBC"):
        patterns.append(list(twin))
    for partial in ("AB--", "--AB", "-A-B", "ABC-", "-ABC", "A-BA"):
        patterns.append(list(partial))

    clock = FIRST_FRAME
    for pattern in patterns:
        for ordering in (1, -1):
            numbers = sorted(rng.sample(range(4096), 4))[::ordering]
            xnum = dict(zip("ABCD", numbers))
            frames = [None if mark == "-" else sc.random_frame(xnum[mark]) for mark in pattern]
            if rng.random() < 0.3:
                frames[rng.randrange(PORTS)] = None if rng.random() < 0.2 else frames[0]
            sc.send_all(clock, frames)
            if rng.random() < 0.25:
                sc.read(clock + LATENCY + 1, STATUS)
            clock += SLOT
    sc.read_all(clock + LATENCY + 2)


def merge_badcrc(sc):
    rng = sc.rng
    clock = FIRST_FRAME
    cases = []
    for p in range(PORTS):
        cases += [("crc", p), ("data", p), ("excluded", p)]
    cases += [("two", 0), ("two", 2)]
    for kind, port in cases:
        frames = sc.aligned()
        beats = [frame.beats() for frame in frames]
        if kind == "crc":
            beats[port][11] ^= 1 << rng.randrange(32)
        elif kind == "data":
            beats[port][10] ^= 1 << rng.randrange(256)
        elif kind == "excluded":
            frames[port].xnum ^= 0x800
            beats[port] = frames[port].beats()
            beats[port][11] ^= 1 << rng.randrange(32)
        else:
            for p in (port, port + 1):
                beats[p][11] ^= 1
        for p in range(PORTS):
            sc.send(clock, p, beats[p])
        sc.slots += 1
        sc.read(clock + LATENCY + 1, STATUS)
        clock += SLOT
    sc.read_all(clock + LATENCY + 2)


def merge_valid_fall(sc):
    rng = sc.rng
    clock = FIRST_FRAME
    for port in range(PORTS):
        for fall in range(1, BEATS):
            frames = sc.aligned()
            for p in range(PORTS):
                beats = frames[p].beats()
                if p != port:
                    sc.send(clock, p, beats)
                    continue
                if (fall + port) % 2:
                    beats[fall:] = [beats[fall - 1]] * (BEATS - fall)
                else:
                    beats[fall:] = [rng.getrandbits(256) for _ in range(BEATS - fall)]
                sc.send(clock, p, beats, valid=set(range(fall)))
            sc.slots += 1
            clock += SLOT
        sc.read(clock + LATENCY, BAD_CNT + 4 * port)

    # Valid low in one beat of zero data, so that only the valid rule makes the port bad
    for fall in range(1, BEATS - 1):
        frames = sc.aligned(entries=0)
        port = fall % PORTS
        frame = frames[port]
        frame.etsum = [0] * SIZES
        frame.counts = [[0] * THRESHOLDS for _ in range(SIZES)]
        frame.mht_x = [0] * SIZES
        frame.mht_y = [0] * SIZES
        frame.mht_sat = [0] * SIZES
        for p in range(PORTS):
            valid = set(range(BEATS)) - {fall} if p == port else None
            sc.send(clock, p, frames[p].beats(), valid=valid)
        sc.slots += 1
        clock += SLOT
    sc.read_all(clock + LATENCY + 2)


def unsorted_list(sc, kind):
    """A list of size 12 that breaks the order, by a late ET bit or an invalid entry."""
    rng = sc.rng
    words = sc.random_list(LIST_LEN)
    if kind == "et":
        words = sorted((word & ~(1 << 13) for word in words), key=jet_order)
        late = rng.randrange(6, LIST_LEN)
        words[late] |= 1 << 13
    else:
        late = rng.randrange(0, LIST_LEN - 1)
        words[late] &= ~(1 << 27)
    return words


def merge_unsorted(sc):
    rng = sc.rng
    clock = FIRST_FRAME
    step = 0
    for kind in ("et", "invalid"):
        for size in range(SIZES):
            for port in range(PORTS):
                frames = sc.aligned()
                frames[port].lists[size] = unsorted_list(sc, kind)
                if step % 5 == 4:
                    other = (port + 1) % PORTS
                    frames[other].lists[(size + 1) % SIZES] = unsorted_list(sc, kind)
                step += 1
                sc.send_all(clock, frames)
                clock += SLOT

    # Out of order on an excluded port only
    for size in range(SIZES):
        frames = sc.aligned()
        port = rng.randrange(PORTS)
        frames[port].xnum ^= 1
        frames[port].lists[size] = unsorted_list(sc, "et")
        sc.send_all(clock, frames)
        clock += SLOT

    # Columns outside the core, which wrap into the port's 16 global columns
    for size in range(SIZES):
        frames = sc.aligned()
        port = (size + 2) % PORTS
        columns = list(range(CORE_FIRST)) + list(range(CORE_FIRST + CORE_COLS, 32))
        cells = rng.sample([(eta, column) for eta in range(ROWS) for column in columns], LIST_LEN)
        words = [jet_word(rng.randrange(ET_MAX + 1), eta, column) for eta, column in cells]
        frames[port].lists[size] = sorted(words, key=jet_order)
        sc.send_all(clock, frames)
        clock += SLOT

    # Invalid entries at the end only, in order
    frames = sc.aligned(entries=LIST_LEN)
    for frame in frames:
        frame.lists[0][-1] &= ~(1 << 27)
    sc.send_all(clock, frames)
    clock += SLOT
    sc.read_all(clock + LATENCY + 2)


def merge_offset(sc):
    rng = sc.rng
    clock = FIRST_FRAME
    for offset in range(1, 8):
        port = offset % PORTS
        others = [p for p in range(PORTS) if p != port]

        # The late port, unaligned
        for _ in range(3):
            frames = sc.aligned()
            sc.send_all(clock, frames, others)
            sc.send(clock + offset, port, frames[port].beats())
            clock += SLOT
        sc.read(clock + LATENCY + 1, OFFSET + 4 * port)
        clock += LATENCY + 8

        # The others delayed to line up
        for p in others:
            clock = sc.write(clock, DELAY + 4 * p, offset) + APB_SPACING
        sc.read(clock, DELAY + 4 * others[0])
        clock += 10
        for _ in range(4):
            frames = sc.aligned()
            sc.send_all(clock, frames, others)
            sc.send(clock + offset, port, frames[port].beats())
            clock += SLOT
        sc.read(clock + offset + LATENCY, STATUS)

        # A change in mid-traffic
        first = clock
        for _ in range(4):
            frames = sc.aligned()
            sc.send_all(clock, frames, others)
            sc.send(clock + offset, port, frames[port].beats())
            clock += SLOT
        sc.write(first + SLOT + rng.randrange(SLOT), DELAY + 4 * rng.choice(others), rng.randrange(8))
        clock += LATENCY + 8
        sc.read(clock, STATUS)
        for p in range(PORTS):
            sc.read(clock, OFFSET + 4 * p)
        clock += 3 * 12
        for p in range(PORTS):
            clock = sc.write(clock, DELAY + 4 * p, 0) + APB_SPACING
        clock += 10
    sc.read_all(clock)


def merge_beat0_inside(sc):
    clock = FIRST_FRAME
    for inside in range(1, BEATS):
        present = inside % PORTS
        absent = (inside + 1) % PORTS
        frames = sc.aligned()
        for p in range(PORTS):
            if p == absent:
                sc.send(clock + inside, p, frames[p].beats())
            else:
                sc.send(clock, p, frames[p].beats(), firsts=(inside,) if p == present else ())
        sc.slots += 1
        sc.read(clock + LATENCY + 1, OFFSET + 4 * present, exact=True)
        sc.read(clock + LATENCY + 4, OFFSET + 4 * absent, exact=True)
        clock += 2 * SLOT

    # Two beat 0s inside, the last one kept
    frames = sc.aligned()
    for p in range(PORTS):
        sc.send(clock, p, frames[p].beats(), firsts=(3, 9) if p == 2 else ())
    sc.slots += 1
    sc.read(clock + LATENCY + 1, OFFSET + 8, exact=True)
    clock += 2 * SLOT

    # Beat 0 in S+11 of a frame that runs on, the next slot in S+12
    for late in range(PORTS):
        frames = sc.aligned()
        sc.send_all(clock, frames, [p for p in range(PORTS) if p != late])
        sc.send(clock + 11, late, frames[late].beats())
        clock += SLOT
        frames = sc.aligned()
        sc.send_all(clock, frames, [p for p in range(PORTS) if p != late])
        clock += 2 * SLOT

    # A lone beat 0 in S+11 and a whole frame from S+12 on the same port
    for late in range(PORTS):
        frames = sc.aligned()
        sc.send_all(clock, frames, [p for p in range(PORTS) if p != late])
        sc.word(clock + 11, late, 1, 1, sc.rng.getrandbits(256))
        clock += SLOT
        sc.send_all(clock, sc.aligned())
        sc.read(clock + LATENCY + 1, STATUS, exact=True)
        clock += 2 * SLOT

    # Beat 0 in S+11 and no slot in S+12
    frames = sc.aligned()
    sc.send_all(clock, frames, [0, 1, 2])
    sc.send(clock + 11, 3, frames[3].beats())
    clock += 3 * SLOT
    sc.read_all(clock + LATENCY + 2)


def merge_gaps(sc):
    clock = FIRST_FRAME
    for gap in range(31):
        sc.send_all(clock, sc.aligned())
        clock += SLOT + gap
    for gap in sc.rng.sample(range(31), 31):
        sc.send_all(clock, sc.aligned())
        clock += SLOT + gap
    sc.read_all(clock + LATENCY + 2)


def merge_reset(sc):
    rng = sc.rng
    grid = FIRST_FRAME
    # Reset clock and length, counted from a slot start on the pins
    cuts = [(0, 1), (1, 2), (5, 3), (10, 2), (11, 1), (12, 1), (13, 4), (15, 1), (16, 1), (17, 2),
            (20, 3), (26, 1), (27, 1), (28, 2), (-1, 2)]
    events = []
    clock = grid + 3 * SLOT
    for offset, length in cuts:
        events.append((clock + offset, length))
        clock += 6 * SLOT

    # Traffic on a grid that ignores the resets, as independent instances would send
    end = clock + 2 * SLOT
    slot = grid
    while slot < end:
        sc.send_all(slot, sc.aligned())
        slot += SLOT

    for index, (start, length) in enumerate(events):
        last = start + length - 1
        sc.reset(start, last)
        sc.read(last + 1, rng.choice((ID, STATUS, DELAY + 4)), exact=True)
        if index % 3 == 0:
            sc.read(start - 2 if length == 1 else start - 1, STATUS, exact=True)
        elif index % 3 == 1:
            sc.write(start - 2, DELAY + 4 * rng.randrange(PORTS), 5, exact=True)
        else:
            sc.read(start - 3, STATUS, exact=True)
        sc.read(last + 20, STATUS, exact=True)

    # A DELAY write that a later reset undoes
    start, length = events[5]
    sc.write(start - 12, DELAY + 8, 2, exact=True)
    sc.read(start + length + 4, DELAY + 8, exact=True)
    sc.read_all(end + LATENCY + 2)


def merge_counters(sc):
    rng = sc.rng
    clock = FIRST_FRAME

    def compact_slot(start, offset=None):
        sc.word(start, 0, 1, 1, 0)
        sc.word(start, 1, 1, 1, 1)
        if offset:
            sc.word(start + offset, 2, 1, 1, 0)
        sc.slots += 1

    # Warm-up with whole frames, absent, excluded and bad ports
    for _ in range(12):
        frames = sc.aligned()
        port = rng.randrange(PORTS)
        choice = rng.randrange(3)
        if choice == 0:
            frames[port] = None
        elif choice == 1:
            frames[port].xnum ^= 0x400
        else:
            frames[port].crc_flip = 1
        sc.send_all(clock, frames)
        clock += SLOT
    sc.read_all(clock)
    clock += 3 * len(ALL_REGISTERS) + 10

    # CNT_CLEAR completing in S+14, S+15 and S+16 of a counted slot with an offset
    for meet in (14, 15, 16):
        start = clock
        compact_slot(start, offset=3 + meet % 5)
        setup = sc.write(start + meet - 2, CTRL, CNT_CLEAR, exact=True)
        sc.read(setup + 3, ABSENT_CNT + 8, exact=True)
        sc.read(setup + 6, OFFSET + 8, exact=True)
        sc.read(setup + 9, BAD_CNT, exact=True)
        clock += 3 * SLOT

    # Clear, then one small frame pattern until the counters stop
    clock = sc.write(clock, CTRL, CNT_CLEAR) + 10
    base = clock
    watch = {65533, 65534, 65535, 65540}
    total = 65545
    for index in range(total):
        start = base + SLOT * index
        compact_slot(start)
        if index in watch:
            sc.read(start + LATENCY, ABSENT_CNT + 8, exact=True)
            sc.read(start + LATENCY + 3, BAD_CNT, exact=True)
            sc.read(start + LATENCY + 6, EXCL_CNT + 4, exact=True)
        elif index % 5000 == 7:
            sc.read(start + LATENCY + 1, ABSENT_CNT + 12, exact=True)
    clock = base + SLOT * total

    # Clear at saturation, meeting a slot update
    compact_slot(clock, offset=5)
    setup = sc.write(clock + LATENCY - 3, CTRL, CNT_CLEAR, exact=True)
    sc.read(setup + 3, ABSENT_CNT + 8, exact=True)
    sc.read(setup + 6, OFFSET + 8, exact=True)
    clock += SLOT
    for _ in range(3):
        compact_slot(clock)
        clock += SLOT
    sc.read_all(clock + LATENCY + 2)


def merge_registers(sc):
    rng = sc.rng
    clock = sc.read_all(5)

    # Unmapped and read-only addresses
    for addr in UNMAPPED:
        clock = sc.read(clock, addr) + APB_SPACING
        clock = sc.write(clock, addr, rng.getrandbits(32)) + APB_SPACING
    for addr in READ_ONLY:
        clock = sc.write(clock, addr, rng.getrandbits(32), rng.randrange(16)) + APB_SPACING
        clock = sc.read(clock, addr) + APB_SPACING
    for addr in (ID | 1, ID | 2, STATUS | 3, DELAY | 1, OFFSET + 4 | 2):
        clock = sc.read(clock, addr) + APB_SPACING

    # DELAY with every strobe pattern, read back in the next clock
    for strobe in range(16):
        port = strobe % PORTS
        clock = sc.write(clock, DELAY + 4 * port, rng.getrandbits(32), strobe) + APB_SPACING
        clock = sc.read(clock, DELAY + 4 * port) + APB_SPACING
    for port in range(PORTS):
        clock = sc.write(clock, DELAY + 4 * port, 0) + APB_SPACING
    clock = sc.read_all(clock) + 10

    # Traffic that sets STATUS, counters and offsets
    for index in range(8):
        frames = sc.aligned()
        port = index % PORTS
        if index % 3 == 0:
            frames[port] = None
        elif index % 3 == 1:
            frames[port].xnum ^= 0x10
        else:
            frames[port].crc_flip = 0x80
        inside = 1 + index
        for p in range(PORTS):
            if frames[p] is not None:
                sc.send(clock, p, frames[p].beats(), firsts=(inside,) if p == (port + 1) % PORTS else ())
        sc.slots += 1
        clock += SLOT
    clock = sc.read_all(clock + LATENCY + 2)

    # CTRL writes that do not clear, then one that does
    for data, strobe in ((CNT_CLEAR, 0xE), (0, 0xF), (0xFFFFFFFE, 0xF), (CNT_CLEAR, 0x1)):
        clock = sc.write(clock, CTRL, data, strobe) + APB_SPACING
        clock = sc.read(clock, ABSENT_CNT) + APB_SPACING
        clock = sc.read(clock, OFFSET + 4) + APB_SPACING
    sc.read_all(clock)


SCENARIOS = {name: function for name, function in globals().items() if name.startswith("merge_")}


def main():
    parser = argparse.ArgumentParser(description="sandflat-jf merger scenario generator")
    parser.add_argument("--scenario", required=True, choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out-dir", required=True)
    parser.add_argument("--model", action="store_true", help="also run the model and the check")
    args = parser.parse_args()

    os.makedirs(args.out_dir, exist_ok=True)
    scenario = Scenario(args.scenario, args.seed)
    SCENARIOS[args.scenario](scenario)
    events = os.path.join(args.out_dir, "merge_events.txt")
    clocks = scenario.write_events(events)
    print(f"gen_merge: {args.scenario}, {scenario.slots} slots, {clocks} clocks, {len(scenario.apb)} APB accesses",
          flush=True)
    if not args.model:
        return 0

    expected = os.path.join(args.out_dir, "merge_expected.txt")
    for script in ("sfm_model.py", "sfm_check.py"):
        code = subprocess.call([sys.executable, os.path.join(HERE, script), events, expected])
        if code:
            print(f"gen_merge: {script} failed with exit code {code}", flush=True)
            return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
