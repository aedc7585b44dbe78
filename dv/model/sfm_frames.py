"""sandflat-jf merger frames and event files"""

import zlib
from bisect import bisect_right

LANES = 4
BEATS = 12
SIZES = 3
LIST_LEN = 12
THRESHOLDS = 4
CORE_FIRST = 6
CORE_COLS = 16
PORTS = 4
LANE_MASK = (1 << 64) - 1
HAD_BIT = 32
LAYER_HALO_MASK = 0xFC0003F
LAYER_CORE_MASK = 0x3FFFC0
HALO_MASK = LAYER_HALO_MASK | LAYER_HALO_MASK << HAD_BIT
XNUM_MASK = 0xFFF
CRC_MASK = 0xFFFFFFFF
ETSUM_MAX = (1 << 21) - 1
COUNT_MAX = 255
ET_MAX = (1 << 14) - 1
MHT_MIN = -(1 << 32)
MHT_MAX = (1 << 32) - 1
MHT_MASK = (1 << 33) - 1
ROWS = 40
CLU_LISTS = 2
CLU_COUNTS = 4
CLU_ET_MAX = (1 << 13) - 1


# Beats and lanes

def lane(beat, index):
    return (beat >> (64 * index)) & LANE_MASK


def beats_from_lanes(lanes):
    """Beats from a list of 12 lists of four 64-bit lanes."""
    return [sum((value & LANE_MASK) << (64 * index) for index, value in enumerate(row)) for row in lanes]


def frame_bytes(beats):
    return b"".join(beat.to_bytes(32, "little") for beat in beats)


def frame_crc(beats):
    return zlib.crc32(frame_bytes(beats[:11]))


def entry_place(size, index):
    """Beat and bit offset of list entry index of size."""
    beat = 2 + 2 * size + index // 8
    shift = 64 * ((index % 8) // 2) + 32 * (index % 2)
    return beat, shift


def column_flags(flags):
    """Flags of core columns 6 to 21 in bits 0 to 15, each the OR of its EM and hadronic lane."""
    both = flags | flags >> HAD_BIT
    return (both & LAYER_CORE_MASK) >> CORE_FIRST


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


# Instance jet words

def jet_word(et, eta, phi, sat=0, suspect=0, valid=1):
    return (et & ET_MAX) | (eta & 63) << 14 | (phi & 31) << 20 | sat << 25 | suspect << 26 | valid << 27


def jet_order(word):
    """Sort key of an instance jet word, best first."""
    return (-(word & ET_MAX), (word >> 14) & 63, (word >> 20) & 31)


class InstanceFrame:
    """Fields of one instance output frame."""

    def __init__(self, xnum=0):
        self.xnum = xnum
        self.missing = 0
        self.mismatch = 0
        self.badcrc = 0
        self.lists = [[] for _ in range(SIZES)]
        self.etsum = [0] * SIZES
        self.counts = [[0] * THRESHOLDS for _ in range(SIZES)]
        self.mht_x = [0] * SIZES
        self.mht_y = [0] * SIZES
        self.mht_sat = [0] * SIZES
        self.crc_flip = 0

    def beats(self):
        lanes = [[0] * LANES for _ in range(BEATS)]
        lanes[0] = [self.xnum & XNUM_MASK, self.missing, self.mismatch, self.badcrc]
        for size in range(SIZES):
            word = self.etsum[size] & ETSUM_MAX
            for k in range(THRESHOLDS):
                word |= (self.counts[size][k] & COUNT_MAX) << (32 + 8 * k)
            lanes[1][size] = word
            lanes[8][size] = (self.mht_x[size] & MHT_MASK) | self.mht_sat[size] << 63
            lanes[9][size] = self.mht_y[size] & MHT_MASK
        beats = beats_from_lanes(lanes)
        for size in range(SIZES):
            for index, word in enumerate(self.lists[size][:LIST_LEN]):
                beat, shift = entry_place(size, index)
                beats[beat] |= word << shift

        # Add the CRC, flipped on request to make a bad frame
        beats[11] = (frame_crc(beats) ^ self.crc_flip) & CRC_MASK
        return beats


# Instance cluster words

def cluster_word(et, eta, phi, isolated=0, sat=0, suspect=0, valid=1):
    return (et & CLU_ET_MAX) | (eta & 63) << 13 | (phi & 31) << 19 | isolated << 24 | sat << 25 | \
        suspect << 26 | valid << 27


def cluster_order(word):
    """Sort key of an instance cluster word, best first."""
    return (-(word & CLU_ET_MAX), (word >> 13) & 63, (word >> 19) & 31)


class ClusterFrame:
    """Fields of one instance cluster frame: e/γ list 0, τ list 1."""

    def __init__(self, xnum=0):
        self.xnum = xnum
        self.missing = 0
        self.mismatch = 0
        self.badcrc = 0
        self.counts = [0] * CLU_COUNTS
        self.lists = [[] for _ in range(CLU_LISTS)]
        self.crc_flip = 0

    def beats(self):
        lanes = [[0] * LANES for _ in range(BEATS)]
        lanes[0] = [self.xnum & XNUM_MASK, self.missing, self.mismatch, self.badcrc]
        lanes[1][0] = sum((count & COUNT_MAX) << (8 * k) for k, count in enumerate(self.counts))
        beats = beats_from_lanes(lanes)
        for kind in range(CLU_LISTS):
            for index, word in enumerate(self.lists[kind][:LIST_LEN]):
                beat, shift = entry_place(kind, index)
                beats[beat] |= word << shift

        # Add the CRC, flipped on request to make a bad frame
        beats[11] = (frame_crc(beats) ^ self.crc_flip) & CRC_MASK
        return beats


# Event files

class Events:
    def __init__(self):
        self.clocks = 0
        self.resets = []
        self.pins = [dict() for _ in range(PORTS)]
        self.cluster_pins = [dict() for _ in range(PORTS)]
        self.apb = []


def read_events(path):
    events = Events()
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            try:
                kind = words[0]
                if kind in ("WORD", "CWORD") and len(words) == 6 and len(words[5]) == 64:
                    clock, port, valid, first = (int(w) for w in words[1:5])
                    if not 0 <= port < PORTS or valid not in (0, 1) or first not in (0, 1):
                        raise ValueError
                    pins = events.pins if kind == "WORD" else events.cluster_pins
                    pins[port][clock] = (valid, first, int(words[5], 16))
                elif kind == "APB" and len(words) == 4 and words[2] == "R":
                    events.apb.append((int(words[1]), "R", int(words[3], 16), 0, 0))
                elif kind == "APB" and len(words) == 6 and words[2] == "W":
                    events.apb.append((int(words[1]), "W", int(words[3], 16), int(words[4], 16),
                                       int(words[5], 16)))
                elif kind == "RESET" and len(words) == 3:
                    events.resets.append((int(words[1]), int(words[2])))
                elif kind == "CLOCKS" and len(words) == 2:
                    events.clocks = int(words[1])
                else:
                    raise ValueError
            except ValueError:
                raise SystemExit(f"{path}:{number}: cannot read '{line.strip()}'")
    if not events.resets or min(events.resets)[0] != 0:
        raise SystemExit(f"{path}: the first record must be RESET 0 k")
    events.apb.sort()
    return events


class Resets:
    """Reset intervals, merged, with interval queries."""

    def __init__(self, intervals):
        merged = []
        for first, last in sorted(intervals):
            if merged and first <= merged[-1][1] + 1:
                merged[-1][1] = max(merged[-1][1], last)
            else:
                merged.append([first, last])
        self.intervals = [tuple(interval) for interval in merged]
        self.firsts = [interval[0] for interval in self.intervals]

    def any_in(self, first, last):
        """A reset clock in first..last inclusive."""
        index = bisect_right(self.firsts, last) - 1
        return index >= 0 and self.intervals[index][1] >= first

    def last_before(self, clock):
        """The last reset clock at or before clock, or -1."""
        index = bisect_right(self.firsts, clock) - 1
        if index < 0:
            return -1
        return min(self.intervals[index][1], clock)

    def apb_done(self, setup):
        """Completion clock of an APB access set up in clock setup, and whether a reset held it."""
        done = setup + 2
        first = setup
        held = False
        # A held access phase ends in the clock after the first clock with rst_n high, or later
        # when rst_n is low again in that clock
        while self.any_in(first, done):
            index = bisect_right(self.firsts, done) - 1
            done = self.intervals[index][1] + 2
            first = done
            held = True
        return done, held
