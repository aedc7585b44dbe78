#!/usr/bin/env python3
"""sandflat-jf merger scenario generator"""

import argparse
import os
import random
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from sfm_frames import (BEATS, CLU_COUNTS, CLU_ET_MAX, CLU_LISTS, CORE_COLS, CORE_FIRST, COUNT_MAX,  # noqa: E402
                        CRC_MASK, ET_MAX, ETSUM_MAX, LIST_LEN, MHT_MAX, MHT_MIN, PORTS, ROWS, SIZES, THRESHOLDS,
                        XNUM_MASK, ClusterFrame, InstanceFrame, Resets, cluster_order, cluster_word, frame_crc,
                        jet_order, jet_word)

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
CLU_STATUS = 0x0C
DELAY = 0x10
OFFSET = 0x20
ABSENT_CNT = 0x40
EXCL_CNT = 0x50
BAD_CNT = 0x60
CLU_ABSENT_CNT = 0x70
CLU_EXCL_CNT = 0x80
CLU_BAD_CNT = 0x90
CNT_CLEAR = 1

# Scenarios that time traffic after a read of every register use the jet registers alone, so that their
# clocks and random draws do not depend on the cluster registers
READ_ONLY = [ID, STATUS] + [OFFSET + 4 * p for p in range(PORTS)] + \
    [base + 4 * p for base in (ABSENT_CNT, EXCL_CNT, BAD_CNT) for p in range(PORTS)]
JET_REGISTERS = [ID, CTRL, STATUS] + [base + 4 * p for base in (DELAY, OFFSET, ABSENT_CNT, EXCL_CNT, BAD_CNT)
                                      for p in range(PORTS)]
CLU_REGISTERS = [CLU_STATUS] + [base + 4 * p for base in (CLU_ABSENT_CNT, CLU_EXCL_CNT, CLU_BAD_CNT)
                                for p in range(PORTS)]
ALL_REGISTERS = JET_REGISTERS + CLU_REGISTERS
UNMAPPED = [0x00A0, 0x0030, 0x003C, 0x00A4, 0x00B0, 0x00C0, 0x0100, 0x0FFC, 0x8000, 0xFFFC]
# Marks a cluster frame to be drawn at random with its jet frame's crossing number
RANDOM = object()


class Scenario:
    def __init__(self, name, seed):
        self.name = name
        self.rng = random.Random(seed)
        # Hadronic lane flags and cluster frames draw from their own generators, so that the jet frames stay
        # as before
        self.flag_rng = random.Random(seed + 1)
        self.cluster_rng = random.Random(f"clusters {seed}")
        self.words = {}
        self.cluster_words = {}
        self.resets = [(0, 4)]
        self.apb = {}
        self.end = 0
        self.xnum = self.rng.randrange(4096)
        self.slots = 0

    # Pins
    def word(self, clock, port, valid, first, data):
        self.words[(clock, port)] = (valid, first, data)
        self.end = max(self.end, clock)

    def cluster_word(self, clock, port, valid, first, data):
        self.cluster_words[(clock, port)] = (valid, first, data)
        self.end = max(self.end, clock)

    def send(self, clock, port, beats, valid=None, firsts=(), cluster=RANDOM):
        """Place a jet frame and its cluster frame on a port from clock on; valid lists the beats with valid high."""
        for b, data in enumerate(beats):
            high = 1 if valid is None else int(b in valid)
            first = int(b == 0 or b in firsts) if high else 0
            if high or data:
                self.word(clock + b, port, high, first, data)
            self.end = max(self.end, clock + b)
        if cluster is RANDOM:
            cluster = self.random_cluster(beats[0] & XNUM_MASK)
        if cluster is not None:
            self.send_cluster(clock, port, cluster)

    def send_cluster(self, clock, port, cluster, valid=None, firsts=()):
        """Place a cluster frame, or its beats, on a port from clock on."""
        beats = cluster.beats() if isinstance(cluster, ClusterFrame) else cluster
        for b, data in enumerate(beats):
            high = 1 if valid is None else int(b in valid)
            first = int(b == 0 or b in firsts) if high else 0
            if high or data:
                self.cluster_word(clock + b, port, high, first, data)
            self.end = max(self.end, clock + b)

    def send_all(self, clock, frames, ports=range(PORTS), clusters=None):
        """Send the frames of a slot. A cluster entry is a cluster frame, its beats, None for none, or RANDOM."""
        clusters = [RANDOM] * PORTS if clusters is None else clusters
        for p in ports:
            if frames[p] is not None:
                self.send(clock, p, frames[p].beats(), cluster=clusters[p])
            elif clusters[p] is not None and clusters[p] is not RANDOM:
                self.send_cluster(clock, p, clusters[p])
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

    def done(self, clock):
        """Completion clock of an access set up in clock, held to after a reset that meets it."""
        return Resets(self.resets).apb_done(clock)[0]

    def check_bus(self):
        """Fail when an access is set up before the one before it completes."""
        busy = -1
        for clock in sorted(self.apb):
            if clock <= busy:
                raise SystemExit(f"gen_merge: {self.name}: the APB access in clock {clock} starts before the one "
                                 f"before it completes in clock {busy}")
            busy = self.done(clock)
            self.end = max(self.end, busy)

    def read_all(self, clock, registers=ALL_REGISTERS):
        for addr in registers:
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

    # Instance cluster frames
    def random_clusters(self, count, ties=False, cells=None):
        rng = self.cluster_rng
        if cells is None:
            cells = [divmod(cell, CORE_COLS) for cell in rng.sample(range(ROWS * CORE_COLS), count)]
        words = []
        for eta, column in cells[:count]:
            if ties:
                et = rng.choice((0, 60, 61, CLU_ET_MAX))
            elif rng.random() < 0.2:
                et = rng.randrange(16)
            else:
                et = rng.randrange(CLU_ET_MAX + 1)
            isolated = int(rng.random() < 0.4)
            sat = int(et == CLU_ET_MAX or rng.random() < 0.05)
            suspect = int(rng.random() < 0.08)
            words.append(cluster_word(et, eta, CORE_FIRST + column, isolated, sat, suspect))
        return sorted(words, key=cluster_order)

    def random_cluster(self, xnum, lengths=None, ties=False, counts=None):
        rng = self.cluster_rng
        frame = ClusterFrame(xnum)
        for kind in range(CLU_LISTS):
            count = rng.randint(0, LIST_LEN) if lengths is None else lengths[kind]
            frame.lists[kind] = self.random_clusters(count, ties)
        if counts is not None:
            frame.counts = list(counts)
        elif rng.random() < 0.1:
            frame.counts = [COUNT_MAX] * CLU_COUNTS
        else:
            frame.counts = [rng.randrange(COUNT_MAX + 1) for _ in range(CLU_COUNTS)]

        # Sparse EM and hadronic lane flags, halo columns included
        if rng.random() < 0.3:
            for name in ("missing", "mismatch", "badcrc"):
                em = rng.getrandbits(28) & rng.getrandbits(28) & rng.getrandbits(28)
                had = rng.getrandbits(28) & rng.getrandbits(28) & rng.getrandbits(28)
                setattr(frame, name, em | had << HAD_BIT)
        return frame

    def cluster_frames(self, frames, **options):
        """A random cluster frame for every jet frame, with its crossing number."""
        return [None if frame is None else self.random_cluster(frame.xnum, **options) for frame in frames]

    # Output
    def write_events(self, path):
        self.check_bus()
        clocks = self.end + LATENCY + BEATS + TAIL
        records = [(clock, 0, f"WORD {clock} {port} {valid} {first} {data:064x}")
                   for (clock, port), (valid, first, data) in self.words.items()]
        records += [(clock, 1, f"CWORD {clock} {port} {valid} {first} {data:064x}")
                    for (clock, port), (valid, first, data) in self.cluster_words.items()]
        records += [(clock, 2, f"APB {clock} {text}") for clock, text in self.apb.items()]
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
        sc.send_all(clock, frames, clusters=random_cluster_faults(sc, frames))
        if rng.random() < 0.06:
            when = clock + rng.randrange(SLOT)
            register = rng.choice(JET_REGISTERS)
            if sc.cluster_rng.random() < 0.3:
                register = sc.cluster_rng.choice(CLU_REGISTERS)
            sc.read(when, register)
        clock += SLOT + (0 if rng.random() < 0.7 else rng.randint(1, 20))
    sc.read_all(clock + LATENCY + 2)


def random_cluster_faults(sc, frames):
    """Cluster frames for a slot, now and then absent, with another crossing number or with a bad CRC."""
    rng = sc.cluster_rng
    clusters = sc.cluster_frames(frames)
    roll = rng.random()
    port = rng.randrange(PORTS)
    if clusters[port] is None:
        return clusters
    if roll < 0.04:
        clusters[port] = None
    elif roll < 0.07:
        clusters[port].xnum ^= 1 << rng.randrange(12)
    elif roll < 0.10:
        clusters[port].crc_flip = 1 << rng.randrange(32)
    return clusters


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
        register = rng.choice((ID, STATUS, DELAY + 4))
        if index % 3 == 0:
            sc.read(start - 2 if length == 1 else start - 1, STATUS, exact=True)
        elif index % 3 == 1:
            sc.write(start - 2, DELAY + 4 * rng.randrange(PORTS), 5, exact=True)
        else:
            sc.read(start - 3, STATUS, exact=True)

        # Set up the next access in the first clock after the reset, or after the held one ends
        sc.read(last + 1 if index % 3 == 2 else last + 3, register, exact=True)
        sc.read(last + 20, STATUS, exact=True)

    # A DELAY write that a later reset undoes
    start, length = events[5]
    sc.write(start - 12, DELAY + 8, 2, exact=True)
    sc.read(start + length + 4, DELAY + 8, exact=True)
    sc.read_all(end + LATENCY + 2)


def merge_reset_apb_held(sc):
    grid = FIRST_FRAME
    spacing = 6 * SLOT
    # Cases of (setup clock minus first reset clock, reset lengths, access); a second length starts
    # another reset in the clock after the first clock with rst_n high
    cases = []
    for addr in (ID, STATUS):
        for lead in (0, 1, 2):
            for length in (1, 2, 3):
                cases.append((-lead, (length,), ("R", addr)))
    for lead, length in ((1, 1), (2, 2), (0, 3)):
        cases.append((-lead, (length,), ("W", DELAY + 4 * (lead + length), 5)))
    cases.append((-1, (2,), ("W", CTRL, CNT_CLEAR)))
    cases.append((-2, (1,), ("W", CTRL, CNT_CLEAR)))

    # Setup phases in a clock with rst_n low
    cases.append((1, (3,), ("R", ID)))
    cases.append((2, (3,), ("R", STATUS)))
    cases.append((1, (2,), ("W", DELAY + 8, 3)))
    cases.append((3, (4,), ("R", ID)))

    # A reset again in the clock that would answer the held access
    cases.append((-1, (1, 1), ("R", ID)))
    cases.append((0, (2, 3), ("W", DELAY + 4, 6)))

    # Accesses that complete in the clock before the reset, and one set up in the first clock after it
    for length in (1, 2, 3):
        cases.append((-3, (length,), ("R", ID)))

    # Traffic on a grid that ignores the resets, port 3 absent in every fourth slot
    end = grid + (len(cases) + 2) * spacing
    slot = grid
    index = 0
    while slot < end:
        frames = sc.aligned()
        if index % 4 == 3:
            frames[3] = None
        sc.send_all(slot, frames)
        slot += SLOT
        index += 1

    follows = (ID, STATUS, DELAY, DELAY + 4, DELAY + 8, DELAY + 12)
    for index, (lead, lengths, access) in enumerate(cases):
        # Move the reset across the slot grid from case to case
        start = grid + (index + 1) * spacing + (5 * index) % SLOT
        first = start
        for length in lengths:
            sc.reset(first, first + length - 1)
            first += length + 1
        last = first - 2
        setup = start + lead
        if access[0] == "R":
            sc.read(setup, access[1], exact=True)
        else:
            sc.write(setup, access[1], access[2], exact=True)

        # Follow with a normal access as soon as the bus is free, then a status read after a slot
        follow = max(last + 1, sc.done(setup) + 1)
        if access[0] == "W" and access[1] != CTRL:
            sc.read(follow, access[1], exact=True)
        else:
            sc.read(follow, follows[index % len(follows)], exact=True)
        sc.read(follow + 2 * SLOT + LATENCY + 1, STATUS, exact=True)
        sc.read(follow + 2 * SLOT + LATENCY + 4, ABSENT_CNT + 12, exact=True)
    sc.read_all(end + LATENCY + 2)


def merge_counters(sc):
    rng = sc.rng
    clock = FIRST_FRAME

    # Port 0's cluster frame is bad (a lone beat 0), port 1's is excluded with its jet frame, 2 and 3 have none
    def compact_slot(start, offset=None):
        sc.word(start, 0, 1, 1, 0)
        sc.word(start, 1, 1, 1, 1)
        sc.cluster_word(start, 0, 1, 1, 0)
        sc.cluster_word(start, 1, 1, 1, 1)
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
    sc.read_all(clock, JET_REGISTERS)
    clock += 3 * len(JET_REGISTERS) + 10

    # CNT_CLEAR completing in S+14, S+15 and S+16 of a counted slot with an offset
    for meet in (14, 15, 16):
        start = clock
        compact_slot(start, offset=3 + meet % 5)
        setup = sc.write(start + meet - 2, CTRL, CNT_CLEAR, exact=True)
        sc.read(setup + 3, ABSENT_CNT + 8, exact=True)
        sc.read(setup + 6, OFFSET + 8, exact=True)
        sc.read(setup + 9, BAD_CNT, exact=True)
        sc.read(setup + 12, CLU_BAD_CNT, exact=True)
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
            sc.read(start + LATENCY + 9, (CLU_BAD_CNT, CLU_EXCL_CNT + 4, CLU_ABSENT_CNT + 12)[index % 3], exact=True)
        elif index % 5000 == 7:
            sc.read(start + LATENCY + 1, ABSENT_CNT + 12, exact=True)
    clock = base + SLOT * total

    # Clear at saturation, meeting a slot update
    compact_slot(clock, offset=5)
    setup = sc.write(clock + LATENCY - 3, CTRL, CNT_CLEAR, exact=True)
    sc.read(setup + 3, ABSENT_CNT + 8, exact=True)
    sc.read(setup + 6, OFFSET + 8, exact=True)
    sc.read(setup + 9, CLU_EXCL_CNT + 4, exact=True)
    clock += SLOT
    for _ in range(3):
        compact_slot(clock)
        clock += SLOT
    sc.read_all(clock + LATENCY + 2)


def merge_registers(sc):
    rng = sc.rng
    clock = sc.read_all(5, JET_REGISTERS)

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
    clock = sc.read_all(clock, JET_REGISTERS) + 10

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

    # Cluster registers: read-only, address bits 1:0, the addresses around them
    for addr in CLU_REGISTERS:
        clock = sc.write(clock, addr, rng.getrandbits(32), rng.randrange(16)) + APB_SPACING
        clock = sc.read(clock, addr) + APB_SPACING
    for addr in (CLU_STATUS | 1, CLU_STATUS | 3, CLU_ABSENT_CNT | 2, CLU_BAD_CNT + 12 | 1, 0x006C, 0x009C, 0x00A0):
        clock = sc.read(clock, addr) + APB_SPACING
    sc.read_all(clock)


# Cluster frame scenarios

def cluster_slot(sc, **options):
    """Jet frames of one crossing and a random cluster frame for each."""
    frames = sc.aligned()
    return frames, sc.cluster_frames(frames, **options)


def tied_clusters(sc, xnum):
    """Full lists on three shared rows and four ET values, so that many entries tie on ET and row across ports."""
    rng = sc.cluster_rng
    rows = rng.sample(range(ROWS), 3)
    cells = [(eta, column) for eta in rows for column in range(CORE_COLS)]
    frame = sc.random_cluster(xnum, lengths=(0, 0))
    for kind in range(CLU_LISTS):
        frame.lists[kind] = sc.random_clusters(LIST_LEN, ties=True, cells=rng.sample(cells, LIST_LEN))
    return frame


def unsorted_clusters(sc, kind, length=LIST_LEN):
    """A cluster list that breaks the order: by a late ET bit, an invalid entry or two rows in the wrong order."""
    rng = sc.cluster_rng
    words = sc.random_clusters(length)
    if kind == "et":
        words = sorted((word & ~(1 << 12) for word in words), key=cluster_order)
        words[rng.randrange(1, length)] |= 1 << 12
    elif kind == "invalid":
        words[rng.randrange(0, length - 1)] &= ~(1 << 27)
    else:
        index = rng.randrange(length - 1)
        et = words[index] & CLU_ET_MAX
        pair = [(word & ~CLU_ET_MAX) | et for word in words[index:index + 2]]
        words[index:index + 2] = sorted(pair, key=cluster_order, reverse=True)
    return words


def send_status_read(sc, clock, frames, clusters):
    sc.send_all(clock, frames, clusters=clusters)
    sc.read(clock + LATENCY + 1, CLU_STATUS, exact=True)
    return clock + SLOT


def merge_clu_random(sc):
    rng = sc.rng
    clock = FIRST_FRAME
    sc.read(5, CLU_STATUS, exact=True)
    for index in range(2000):
        frames = sc.aligned()
        roll = rng.random()
        port = rng.randrange(PORTS)
        if roll < 0.03:
            frames[port] = None
        elif roll < 0.05:
            frames[port].xnum = rng.randrange(4096)
        elif roll < 0.07:
            frames[port].crc_flip = 1 << rng.randrange(32)

        # Sweep every list length on every port, then ties across ports, then random lists and faults
        if index % 3 == 0:
            sweep = index // 3
            clusters = [None if frame is None else
                        sc.random_cluster(frame.xnum, lengths=((sweep + 3 * p) % 13, (sweep + 3 * p + 6) % 13))
                        for p, frame in enumerate(frames)]
        elif index % 9 == 4:
            clusters = [None if frame is None else tied_clusters(sc, frame.xnum) for frame in frames]
        else:
            clusters = random_cluster_faults(sc, frames)
        sc.send_all(clock, frames, clusters=clusters)

        if rng.random() < 0.03:
            sc.read(clock + rng.randrange(SLOT), rng.choice(CLU_REGISTERS))
        clock += SLOT if rng.random() < 0.85 else SLOT + rng.randint(1, 20)
    sc.read_all(clock + LATENCY + 2)


def merge_clu_absent(sc):
    clock = FIRST_FRAME
    for port in range(PORTS):
        # Cluster frame absent beside a good jet frame
        frames, clusters = cluster_slot(sc)
        clusters[port] = None
        clock = send_status_read(sc, clock, frames, clusters)

        # Jet frame absent beside a good cluster frame, which is excluded
        frames, clusters = cluster_slot(sc)
        frames[port] = None
        clock = send_status_read(sc, clock, frames, clusters)

        # An instance in reset sends neither
        frames, clusters = cluster_slot(sc)
        frames[port] = clusters[port] = None
        clock = send_status_read(sc, clock, frames, clusters)
        for offset, base in ((4, CLU_ABSENT_CNT), (7, CLU_EXCL_CNT), (10, ABSENT_CNT)):
            sc.read(clock + LATENCY + offset, base + 4 * port, exact=True)

    # No cluster frame at all, then cluster frames on ports whose jet frames are absent
    frames, clusters = cluster_slot(sc)
    clock = send_status_read(sc, clock, frames, [None] * PORTS)
    for alone in range(PORTS):
        frames, clusters = cluster_slot(sc)
        for p in range(PORTS):
            if p != alone:
                frames[p] = None
        clusters[(alone + 1) % PORTS] = None
        clock = send_status_read(sc, clock, frames, clusters)
    sc.read_all(clock + LATENCY + 2)


def merge_clu_xnum(sc):
    rng = sc.cluster_rng
    clock = FIRST_FRAME
    for port in range(PORTS):
        # Another crossing number in the cluster frame
        frames, clusters = cluster_slot(sc)
        clusters[port].xnum ^= 1 << rng.randrange(12)
        clock = send_status_read(sc, clock, frames, clusters)

        # Jet frame excluded, its cluster frame carrying the same other number
        frames = sc.aligned()
        frames[port].xnum ^= 0x400
        clock = send_status_read(sc, clock, frames, sc.cluster_frames(frames))

        # Jet frame excluded, its cluster frame carrying the merged number
        frames, clusters = cluster_slot(sc)
        frames[port].xnum ^= 0x020
        clock = send_status_read(sc, clock, frames, clusters)
        for offset, base in ((4, CLU_EXCL_CNT), (7, CLU_ABSENT_CNT), (10, EXCL_CNT)):
            sc.read(clock + LATENCY + offset, base + 4 * port, exact=True)

    # A 2-2 vote: the lower pair wins, the upper pair's cluster frames are excluded with either number
    for pattern in ("AABB", "ABAB", "BAAB"):
        for follow in (True, False):
            frames, clusters = cluster_slot(sc)
            other = (frames[0].xnum + 77) % 4096
            for p, mark in enumerate(pattern):
                if mark == "B":
                    frames[p].xnum = other
                    if follow:
                        clusters[p].xnum = other
            clock = send_status_read(sc, clock, frames, clusters)

    # Three cluster frames with other numbers
    frames, clusters = cluster_slot(sc)
    for p in (0, 1, 3):
        clusters[p].xnum = rng.randrange(4096)
        if clusters[p].xnum == frames[p].xnum:
            clusters[p].xnum ^= 1
    clock = send_status_read(sc, clock, frames, clusters)

    # Lane 0 bits above the crossing number set, which the comparison ignores
    frames, clusters = cluster_slot(sc)
    for p in range(PORTS):
        beats = clusters[p].beats()
        beats[0] |= rng.getrandbits(52) << 12
        beats[11] = frame_crc(beats) & CRC_MASK
        clusters[p] = beats
    clock = send_status_read(sc, clock, frames, clusters)
    sc.read_all(clock + LATENCY + 2)


def merge_clu_badcrc(sc):
    rng = sc.cluster_rng
    clock = FIRST_FRAME
    for port in range(PORTS):
        # A flipped CRC bit, then a flipped data bit
        frames, clusters = cluster_slot(sc)
        clusters[port].crc_flip = 1 << rng.randrange(32)
        clock = send_status_read(sc, clock, frames, clusters)
        frames, clusters = cluster_slot(sc, lengths=(LIST_LEN, LIST_LEN))
        beats = clusters[port].beats()
        beats[rng.randrange(1, 11)] ^= 1 << rng.randrange(256)
        clusters[port] = beats
        clock = send_status_read(sc, clock, frames, clusters)

    # Valid falling in each of beats 1 to 11, then in beat 4 on every port
    falls = [(fall, fall % PORTS) for fall in range(1, BEATS)] + [(4, p) for p in range(PORTS)]
    for fall, port in falls:
        frames, clusters = cluster_slot(sc)
        beats = clusters[port].beats()
        if fall % 2:
            beats[fall:] = [beats[fall - 1]] * (BEATS - fall)
        else:
            beats[fall:] = [rng.getrandbits(256) for _ in range(BEATS - fall)]
        clusters[port] = None
        sc.send_cluster(clock, port, beats, valid=set(range(fall)))
        clock = send_status_read(sc, clock, frames, clusters)
    sc.read(clock + LATENCY, CLU_BAD_CNT + 4 * port, exact=True)
    clock += SLOT

    # Valid low in one beat of zero data, so that only the valid rule makes the frame bad
    for gap in (1, 3, 5, 6, 7, 8, 9, 10):
        port = gap % PORTS
        frames, clusters = cluster_slot(sc, lengths=(5, 7), counts=[0] * CLU_COUNTS)
        valid = set(range(BEATS)) - {gap}
        sc.send_cluster(clock, port, clusters[port], valid=valid)
        clusters[port] = None
        clock = send_status_read(sc, clock, frames, clusters)

    # The reverse: jet frame bad with a good cluster frame
    for port in range(PORTS):
        frames, clusters = cluster_slot(sc)
        frames[port].crc_flip = 1 << rng.randrange(32)
        clock = send_status_read(sc, clock, frames, clusters)
        frames, clusters = cluster_slot(sc)
        fall = 4 if port % 2 else rng.randrange(1, BEATS)
        for p in range(PORTS):
            sc.send(clock, p, frames[p].beats(), valid=set(range(fall)) if p == port else None, cluster=clusters[p])
        sc.slots += 1
        sc.read(clock + LATENCY + 1, CLU_STATUS, exact=True)
        clock += SLOT

    # A bad cluster frame whose jet frame is excluded, and two bad cluster frames
    frames, clusters = cluster_slot(sc)
    frames[2].xnum ^= 0x100
    clusters[2].crc_flip = 1
    clock = send_status_read(sc, clock, frames, clusters)
    frames, clusters = cluster_slot(sc)
    clusters[1].crc_flip = clusters[3].crc_flip = 0x8000
    clock = send_status_read(sc, clock, frames, clusters)

    # Short lists on every port with one bad frame, so that the empty merged entries stay zero
    for port in range(PORTS):
        frames, clusters = cluster_slot(sc, lengths=(2, 1 + port))
        clusters[port].crc_flip = 1 << port
        clock = send_status_read(sc, clock, frames, clusters)
    sc.read_all(clock + LATENCY + 2)


def merge_clu_unsorted(sc):
    rng = sc.cluster_rng
    clock = FIRST_FRAME
    for kind in ("et", "invalid", "row"):
        for clu_list in range(CLU_LISTS):
            for port in range(PORTS):
                frames, clusters = cluster_slot(sc)
                clusters[port].lists[clu_list] = unsorted_clusters(sc, kind)
                clock = send_status_read(sc, clock, frames, clusters)

    # Short lists on every port with one unsorted list, alone and with a bad frame
    for kind in ("et", "invalid"):
        for clu_list in range(CLU_LISTS):
            frames, clusters = cluster_slot(sc, lengths=(2, 3))
            port = rng.randrange(PORTS)
            clusters[port].lists[clu_list] = unsorted_clusters(sc, kind, length=3)
            clock = send_status_read(sc, clock, frames, clusters)
            frames, clusters = cluster_slot(sc, lengths=(4, 2))
            clusters[port].lists[clu_list] = unsorted_clusters(sc, kind, length=2)
            clusters[(port + 1) % PORTS].crc_flip = 1 << 7
            clock = send_status_read(sc, clock, frames, clusters)

    # Unsorted on an excluded cluster frame only, by its own number and by its jet frame's
    for clu_list in range(CLU_LISTS):
        frames, clusters = cluster_slot(sc)
        clusters[0].xnum ^= 1
        clusters[0].lists[clu_list] = unsorted_clusters(sc, "et")
        clock = send_status_read(sc, clock, frames, clusters)
        frames, clusters = cluster_slot(sc)
        frames[3].xnum ^= 1
        clusters[3].lists[clu_list] = unsorted_clusters(sc, "invalid")
        clock = send_status_read(sc, clock, frames, clusters)

    # Columns outside the core, which wrap into the port's 16 global columns
    for clu_list in range(CLU_LISTS):
        frames, clusters = cluster_slot(sc)
        port = (clu_list + 1) % PORTS
        columns = list(range(CORE_FIRST)) + list(range(CORE_FIRST + CORE_COLS, 32))
        rows = rng.sample(range(ROWS), LIST_LEN)
        words = [cluster_word(rng.randrange(CLU_ET_MAX + 1), eta, rng.choice(columns), rng.randrange(2))
                 for eta in rows]
        clusters[port].lists[clu_list] = sorted(words, key=cluster_order)
        clock = send_status_read(sc, clock, frames, clusters)

    # Invalid entries at the end only, in order, with their other bits set
    frames, clusters = cluster_slot(sc, lengths=(LIST_LEN, LIST_LEN))
    for cluster in clusters:
        for clu_list in range(CLU_LISTS):
            for index in range(8, LIST_LEN):
                cluster.lists[clu_list][index] &= ~(1 << 27)
    clock = send_status_read(sc, clock, frames, clusters)
    sc.read_all(clock + LATENCY + 2)


def merge_clu_beat0(sc):
    rng = sc.cluster_rng
    clock = FIRST_FRAME
    for inside in range(1, BEATS):
        present = inside % PORTS
        late = (inside + 1) % PORTS

        # An extra cluster beat 0 inside a present cluster frame, and a whole cluster frame starting inside
        frames, clusters = cluster_slot(sc)
        sc.send_cluster(clock, present, clusters[present], firsts=(inside,))
        sc.send_cluster(clock + inside, late, clusters[late])
        clusters[present] = clusters[late] = None
        sc.send_all(clock, frames, clusters=clusters)
        sc.read(clock + LATENCY + 1, CLU_STATUS, exact=True)
        sc.read(clock + LATENCY + 4, OFFSET + 4 * present, exact=True)
        sc.read(clock + LATENCY + 7, OFFSET + 4 * late, exact=True)
        clock += 2 * SLOT

    # A cluster frame from S+11 running into the next slot, which starts in S+12 with or without its own
    for late in range(PORTS):
        for own in (False, True):
            frames, clusters = cluster_slot(sc)
            clusters[late] = None
            sc.send_all(clock, frames, clusters=clusters)
            sc.send_cluster(clock + 11, late, sc.random_cluster(frames[late].xnum))
            clock += SLOT
            frames, clusters = cluster_slot(sc)
            if not own:
                clusters[late] = None
            sc.send_all(clock, frames, clusters=clusters)
            sc.read(clock + LATENCY + 1, CLU_STATUS, exact=True)
            clock += 2 * SLOT

    # Cluster frames one clock early, so that the slot sees their beat 1
    frames, clusters = cluster_slot(sc)
    for p in (1, 2):
        sc.send_cluster(clock - 1, p, clusters[p])
        clusters[p] = None
    sc.send_all(clock, frames, clusters=clusters)
    sc.read(clock + LATENCY + 1, CLU_STATUS, exact=True)
    clock += 2 * SLOT

    # Cluster frames and a lone cluster beat 0 with no jet frame: no slot
    xnum = sc.next_xnum()
    for p in range(PORTS):
        sc.send_cluster(clock, p, sc.random_cluster(xnum))
    sc.cluster_word(clock + 2 * SLOT, 2, 1, 1, rng.getrandbits(256))
    sc.read(clock + LATENCY + 1, STATUS, exact=True)
    clock += 4 * SLOT
    frames, clusters = cluster_slot(sc)
    clock = send_status_read(sc, clock, frames, clusters)
    sc.read_all(clock + LATENCY + 2)


def merge_clu_offset(sc):
    rng = sc.cluster_rng
    clock = FIRST_FRAME
    for offset in range(1, 8):
        port = offset % PORTS
        others = [p for p in range(PORTS) if p != port]

        # The late port on both streams, unaligned
        for _ in range(2):
            frames, clusters = cluster_slot(sc)
            sc.send_all(clock, frames, others, clusters)
            sc.send(clock + offset, port, frames[port].beats(), cluster=clusters[port])
            sc.read(clock + LATENCY + 1, CLU_STATUS, exact=True)
            clock += SLOT
        sc.read(clock + LATENCY + 4, OFFSET + 4 * port, exact=True)
        clock += LATENCY + 8

        # The others delayed to line up, then the late port's cluster frame sent early
        for p in others:
            clock = sc.write(clock, DELAY + 4 * p, offset) + APB_SPACING
        clock += 10
        for early in (False, False, True):
            frames, clusters = cluster_slot(sc)
            sc.send_all(clock, frames, others, clusters)
            sc.send(clock + offset, port, frames[port].beats(), cluster=None)
            sc.send_cluster(clock if early else clock + offset, port, clusters[port])
            sc.read(clock + offset + LATENCY + 1, CLU_STATUS, exact=True)
            clock += SLOT

        # A DELAY change in mid-traffic
        first = clock
        for _ in range(3):
            frames, clusters = cluster_slot(sc)
            sc.send_all(clock, frames, others, clusters)
            sc.send(clock + offset, port, frames[port].beats(), cluster=clusters[port])
            clock += SLOT
        sc.write(first + SLOT + rng.randrange(SLOT), DELAY + 4 * rng.choice(others), rng.randrange(8))
        clock += LATENCY + 8
        sc.read(clock, CLU_STATUS)
        clock += 3 * 12
        for p in range(PORTS):
            clock = sc.write(clock, DELAY + 4 * p, 0) + APB_SPACING
        clock += 10
    sc.read_all(clock)


def merge_clu_counters(sc):
    rng = sc.cluster_rng
    clock = FIRST_FRAME

    # Warm-up with absent, excluded and bad cluster frames
    for index in range(12):
        frames, clusters = cluster_slot(sc)
        port = rng.randrange(PORTS)
        if index % 3 == 0:
            clusters[port] = None
        elif index % 3 == 1:
            clusters[port].xnum ^= 0x200
        else:
            clusters[port].crc_flip = 1
        sc.send_all(clock, frames, clusters=clusters)
        clock += SLOT
    clock = sc.read_all(clock + LATENCY + 2, CLU_REGISTERS) + 10

    # CNT_CLEAR completing in S+14, S+15 and S+16 of a slot that counts every kind of cluster event
    for meet in (14, 15, 16):
        frames, clusters = cluster_slot(sc)
        clusters[0].crc_flip = 0x10
        clusters[1].xnum ^= 0x001
        clusters[2] = None
        sc.send_all(clock, frames, clusters=clusters)
        sc.write(clock + meet - 2, CTRL, CNT_CLEAR, exact=True)
        for step, addr in enumerate((CLU_BAD_CNT, CLU_EXCL_CNT + 4, CLU_ABSENT_CNT + 8, CLU_ABSENT_CNT + 12,
                                     CLU_STATUS, BAD_CNT)):
            sc.read(clock + LATENCY + 1 + 3 * step, addr, exact=True)
        clock += 3 * SLOT

    # A clear and a second slot's count in one clock, with an ignored cluster beat 0 inside
    frames, clusters = cluster_slot(sc)
    clusters[3].crc_flip = 0x2
    sc.send_all(clock, frames, clusters=clusters)
    sc.cluster_word(clock + 5, 0, 1, 1, 0)
    sc.write(clock + 13, CTRL, CNT_CLEAR, exact=True)
    sc.read(clock + LATENCY + 1, CLU_BAD_CNT + 12, exact=True)
    sc.read(clock + LATENCY + 4, OFFSET, exact=True)
    sc.read_all(clock + 2 * SLOT)


def merge_clu_reset(sc):
    rng = sc.cluster_rng
    grid = FIRST_FRAME
    # Reset clock and length, counted from a slot start on the pins
    cuts = [(0, 1), (3, 2), (6, 1), (11, 1), (12, 1), (15, 1), (16, 1), (17, 2), (22, 3), (27, 1), (-1, 2)]
    events = []
    clock = grid + 3 * SLOT
    for offset, length in cuts:
        events.append((clock + offset, length))
        clock += 5 * SLOT

    # Traffic on a grid that ignores the resets, some cluster frames bad or excluded to fill the counters
    end = clock + 2 * SLOT
    slot = grid
    while slot < end:
        frames, clusters = cluster_slot(sc)
        roll = rng.random()
        if roll < 0.2:
            clusters[rng.randrange(PORTS)].crc_flip = 1
        elif roll < 0.4:
            clusters[rng.randrange(PORTS)].xnum ^= 0x80
        sc.send_all(slot, frames, clusters=clusters)
        slot += SLOT

    firsts = (CLU_STATUS, CLU_ABSENT_CNT, CLU_EXCL_CNT + 4, CLU_BAD_CNT + 8, ID)
    for index, (start, length) in enumerate(events):
        last = start + length - 1
        sc.reset(start, last)
        sc.read(last + 1, firsts[index % len(firsts)], exact=True)
        sc.read(start - 3, (CLU_BAD_CNT, CLU_EXCL_CNT, CLU_STATUS)[index % 3] + 4 * (index % 2), exact=True)
        sc.read(last + 20, CLU_STATUS, exact=True)

    # Cluster beat 0s on the pins in the last reset clock, beside jet frames one clock later
    start = end + 3 * SLOT
    sc.reset(start, start + 1)
    frames, clusters = cluster_slot(sc)
    for p in (0, 1):
        sc.send_cluster(start + 1, p, clusters[p])
        clusters[p] = None
    sc.send_all(start + 2, frames, clusters=clusters)
    sc.read(start + 2, CLU_STATUS, exact=True)
    sc.read(start + 2 + LATENCY + 1, CLU_STATUS, exact=True)
    sc.read_all(start + 2 + LATENCY + 5)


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
