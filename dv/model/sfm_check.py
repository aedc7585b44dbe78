#!/usr/bin/env python3
"""sandflat-jf merger frame check"""

import argparse
import sys
import zlib
from fractions import Fraction

PORTS = 4
MAX_REPORTS = 20
BEAT_NAMES = ["header and lane flags", "sums and counts"] + ["list of size %d" % (b // 2 - 1) for b in range(2, 8)] + \
    ["MHTx", "MHTy", "zero", "CRC"]
CLU_BEAT_NAMES = ["header and EM flags", "counts", "e/γ list", "e/γ list", "τ list", "τ list",
                  "hadronic flags", "zero", "zero", "zero", "zero", "CRC"]
ID_VALUE = 0x53464D02
WRITABLE = {0x04, 0x10, 0x14, 0x18, 0x1C}
READABLE = {0x00, 0x04, 0x08, 0x0C} | {base + 4 * p for base in (0x10, 0x20, 0x40, 0x50, 0x60, 0x70, 0x80, 0x90)
                                      for p in range(PORTS)}


def fail(message):
    print(f"sfm_check: FAILED: {message}", flush=True)
    sys.exit(1)


# Input files

def load_events(path):
    clocks = 0
    resets = set()
    pins = {}
    cluster_pins = {}
    writes = []
    reads = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split("#")[0].split()
            if not fields:
                continue
            head = fields[0]
            if head in ("WORD", "CWORD") and len(fields) == 6:
                stream = pins if head == "WORD" else cluster_pins
                stream[(int(fields[1]), int(fields[2]))] = (fields[3] == "1", fields[4] == "1", int(fields[5], 16))
            elif head == "APB" and len(fields) == 6 and fields[2] == "W":
                writes.append((int(fields[1]), int(fields[3], 16), int(fields[4], 16), int(fields[5], 16)))
            elif head == "APB" and len(fields) == 4 and fields[2] == "R":
                reads.append((int(fields[1]), int(fields[3], 16)))
            elif head == "RESET" and len(fields) == 3:
                resets.update(range(int(fields[1]), int(fields[2]) + 1))
            elif head == "CLOCKS" and len(fields) == 2:
                clocks = int(fields[1])
            else:
                fail(f"{path}:{number}: unknown record '{line.strip()}'")
    return clocks, resets, pins, cluster_pins, writes, reads


def load_expected(path):
    beats = {}
    cluster_beats = {}
    starts = []
    responses = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split("#")[0].split()
            if not fields:
                continue
            if fields[0] == "OUT" and len(fields) == 4 and len(fields[3]) == 64:
                clock = int(fields[1])
                if clock in beats:
                    fail(f"{path}:{number}: two OUT records in clock {clock}")
                beats[clock] = (fields[2] == "1", int(fields[3], 16))
                if fields[2] == "1":
                    starts.append(clock)
            elif fields[0] == "CLU" and len(fields) == 4 and len(fields[3]) == 64:
                clock = int(fields[1])
                if clock in cluster_beats:
                    fail(f"{path}:{number}: two CLU records in clock {clock}")
                cluster_beats[clock] = (fields[2] == "1", int(fields[3], 16))
            elif fields[0] == "LAT" and len(fields) == 2:
                pass
            elif fields[0] == "APB" and len(fields) in (4, 5):
                clock = int(fields[1])
                if clock in responses:
                    fail(f"{path}:{number}: two APB records in clock {clock}")
                responses[clock] = fields[2:]
            else:
                fail(f"{path}:{number}: unknown record '{line.strip()}'")
    return beats, cluster_beats, sorted(starts), responses


class Inputs:
    """Delayed port words of both streams rebuilt from the pins, the resets and the DELAY writes."""

    def __init__(self, resets, pins, cluster_pins, writes):
        self.resets = resets
        self.pins = pins
        self.cluster_pins = cluster_pins
        self.changes = [[] for _ in range(PORTS)]
        for setup, addr, data, strb in writes:
            register = addr & ~3
            if 0x10 <= register <= 0x1C and strb & 1 and not any(c in resets for c in (setup, setup + 1, setup + 2)):
                self.changes[(register - 0x10) >> 2].append((setup + 2, data & 7))
        for port in range(PORTS):
            self.changes[port].extend((clock, 0) for clock in resets)
            self.changes[port].sort()

    def delay(self, port, clock):
        value = 0
        for edge, setting in self.changes[port]:
            if edge > clock:
                break
            value = setting
        return value

    def word(self, port, clock, cluster=False):
        source = clock - self.delay(port, clock)
        if source < 0 or any(c in self.resets for c in range(source, clock + 1)):
            return False, False, 0
        return (self.cluster_pins if cluster else self.pins).get((source, port), (False, False, 0))


# Field helpers

def field(value, low, width):
    return (value >> low) & ((1 << width) - 1)


def lane_of(beat, index):
    return field(beat, 64 * index, 64)


def entry_spot(size, index):
    return 2 + 2 * size + index // 8, 64 * ((index % 8) // 2) + 32 * (index % 2)


def as_signed33(raw):
    return raw - (1 << 33) if raw >= 1 << 32 else raw


def rounded(total):
    return round(Fraction(total, 1024))


# One frame

COUNTED = ("frames", "beats", "entries", "sorted_lists", "disordered_lists", "sums", "clu_frames", "clu_beats",
           "clu_entries", "clu_sorted_lists", "clu_disordered_lists")


class Tally:
    def __init__(self):
        self.frames = 0
        self.beats = 0
        self.entries = 0
        self.sorted_lists = 0
        self.disordered_lists = 0
        self.sums = 0
        self.register_reads = 0
        self.counter_reads = 0
        self.held = 0
        self.clu_frames = 0
        self.clu_beats = 0
        self.clu_entries = 0
        self.clu_sorted_lists = 0
        self.clu_disordered_lists = 0
        self.pending = []
        self.differences = []

    def differ(self, where, what):
        self.differences.append(f"{where}: {what}")


def rebuild(inputs, start):
    """The merged frame of the slot that starts in start, as 12 beats, and the out-of-order sizes."""
    words = [[inputs.word(p, start + b) for b in range(12)] for p in range(PORTS)]
    present = [words[p][0][0] and words[p][0][1] for p in range(PORTS)]
    if not any(present):
        return None, None, "no port presents beat 0"

    # Simple vote
    number = [field(words[p][0][2], 0, 12) for p in range(PORTS)]
    support = [sum(1 for q in range(PORTS) if present[q] and number[q] == number[p]) if present[p] else 0
               for p in range(PORTS)]
    winner = number[support.index(max(support))]
    included = [present[p] and number[p] == winner for p in range(PORTS)]

    data = [[w[2] if w[0] else 0 for w in words[p]] if included[p] else [0] * 12 for p in range(PORTS)]
    bad = [False] * PORTS
    halo = [False] * PORTS
    for p in range(PORTS):
        if included[p]:
            payload = b"".join(beat.to_bytes(32, "little") for beat in data[p][:11])
            short = not all(w[0] for w in words[p][1:])
            bad[p] = short or zlib.crc32(payload) != data[p][11] & 0xFFFFFFFF
            flags = lane_of(data[p][0], 1) | lane_of(data[p][0], 2) | lane_of(data[p][0], 3)
            halo_bits = [layer + bit for layer in (0, 32) for bit in list(range(0, 6)) + list(range(22, 28))]
            halo[p] = any(flags >> bit & 1 for bit in halo_bits)

    lanes = [[0] * 4 for _ in range(12)]
    lanes[0][0] = winner
    for p in range(PORTS):
        lanes[0][0] += (present[p] << (16 + p)) + ((present[p] and not included[p]) << (20 + p))
        lanes[0][0] += (bad[p] << (24 + p)) + (halo[p] << (28 + p))
        for index in (1, 2, 3):
            flags = lane_of(data[p][0], index)
            lanes[0][index] += (field(flags, 6, 16) | field(flags, 38, 16)) << (16 * p)

    # Sums and vectors
    for size in range(3):
        etsum = sum(field(lane_of(data[p][1], size), 0, 21) for p in range(PORTS))
        packed = etsum
        for k in range(4):
            packed += sum(field(lane_of(data[p][1], size), 32 + 8 * k, 8) for p in range(PORTS)) << (24 + 10 * k)
        lanes[1][size] = packed
        saturated = any(field(lane_of(data[p][8], size), 63, 1) for p in range(PORTS))
        total_x = sum(as_signed33(field(lane_of(data[p][8], size), 0, 33)) for p in range(PORTS))
        total_y = sum(as_signed33(field(lane_of(data[p][9], size), 0, 33)) for p in range(PORTS))
        lanes[8][size] = rounded(total_x) % (1 << 26) + (saturated << 63)
        lanes[9][size] = rounded(total_y) % (1 << 26)

    beats = [sum(value << (64 * index) for index, value in enumerate(row)) for row in lanes]

    # Lists by a plain sort
    disordered = []
    for size in range(3):
        pool = []
        in_order = True
        for p in range(PORTS):
            previous = None
            for index in range(12):
                beat, shift = entry_spot(size, index)
                raw = field(data[p][beat], shift, 32)
                if raw >> 27 & 1:
                    column = 16 * p + (field(raw, 20, 5) - 6) % 16
                    jet = (field(raw, 0, 14), field(raw, 14, 6), column, field(raw, 25, 1),
                           field(raw, 26, 1) | bad[p])
                    rank = (1, jet[0], -jet[1], -jet[2])
                    pool.append(jet)
                else:
                    rank = (0,)
                if previous is not None and previous < rank:
                    in_order = False
                previous = rank
        if not in_order:
            disordered.append((size, pool))
            continue
        best = sorted(pool, key=lambda jet: (-jet[0], jet[1], jet[2]))[:12]
        for index, (et, eta, column, sat, suspect) in enumerate(best):
            beat, shift = entry_spot(size, index)
            beats[beat] += (et + (eta << 14) + (column << 20) + (sat << 26) + (suspect << 27) + (1 << 28)) << shift

    payload = b"".join(beat.to_bytes(32, "little") for beat in beats[:11])
    beats[11] = zlib.crc32(payload)
    return beats, disordered, None, (winner, included)


def rebuild_clusters(inputs, start, winner, jet_included):
    """The merged cluster frame of a slot, as 12 beats, and its out-of-order lists with their entries."""
    words = [[inputs.word(p, start + b, cluster=True) for b in range(12)] for p in range(PORTS)]
    present = [words[p][0][0] and words[p][0][1] for p in range(PORTS)]
    included = [present[p] and jet_included[p] and field(words[p][0][2], 0, 12) == winner for p in range(PORTS)]
    data = [[w[2] if w[0] else 0 for w in words[p]] if included[p] else [0] * 12 for p in range(PORTS)]
    bad = [False] * PORTS
    for p in range(PORTS):
        if included[p]:
            payload = b"".join(beat.to_bytes(32, "little") for beat in data[p][:11])
            short = not all(w[0] for w in words[p][1:])
            bad[p] = short or zlib.crc32(payload) != data[p][11] & 0xFFFFFFFF

    # Header, EM flags in beat 0 and hadronic flags in beat 6
    lanes = [[0] * 4 for _ in range(12)]
    lanes[0][0] = winner
    for p in range(PORTS):
        lanes[0][0] += (present[p] << (16 + p)) + ((present[p] and not included[p]) << (20 + p)) + (bad[p] << (24 + p))
        for index in (1, 2, 3):
            flags = lane_of(data[p][0], index)
            lanes[0][index] += field(flags, 6, 16) << (16 * p)
            lanes[6][index] += field(flags, 38, 16) << (16 * p)
    for k in range(4):
        lanes[1][0] += sum(field(lane_of(data[p][1], 0), 8 * k, 8) for p in range(PORTS)) << (10 * k)
    beats = [sum(value << (64 * index) for index, value in enumerate(row)) for row in lanes]

    # Lists by a plain sort of all 48 entries
    disordered = []
    for kind in range(2):
        pool = []
        in_order = True
        for p in range(PORTS):
            previous = None
            for index in range(12):
                beat, shift = entry_spot(kind, index)
                raw = field(data[p][beat], shift, 32)
                if raw >> 27 & 1:
                    column = 16 * p + (field(raw, 19, 5) - 6) % 16
                    cluster = (field(raw, 0, 13), field(raw, 13, 6), column, field(raw, 24, 1), field(raw, 25, 1),
                               field(raw, 26, 1) | bad[p])
                    rank = (1, cluster[0], -cluster[1], -cluster[2])
                    pool.append(cluster)
                else:
                    rank = (0,)
                if previous is not None and previous < rank:
                    in_order = False
                previous = rank
        if not in_order:
            disordered.append((kind, pool))
            continue
        best = sorted(pool, key=lambda cluster: (-cluster[0], cluster[1], cluster[2]))[:12]
        for index, (et, eta, column, isolated, sat, suspect) in enumerate(best):
            beat, shift = entry_spot(kind, index)
            word = et + (eta << 13) + (column << 19) + (isolated << 25) + (sat << 26) + (suspect << 27) + (1 << 28)
            beats[beat] += word << shift

    payload = b"".join(beat.to_bytes(32, "little") for beat in beats[:11])
    beats[11] = zlib.crc32(payload)
    return beats, disordered


def check_clusters(tally, inputs, shown, start, winner, jet_included):
    where = f"cluster frame of slot {start} (beat 0 in clock {start + 16})"
    beats, disordered = rebuild_clusters(inputs, start, winner, jet_included)
    tally.clu_frames += 1
    tally.clu_disordered_lists += len(disordered)
    tally.clu_sorted_lists += 2 - len(disordered)

    # Compare whole beats, less the lists that no plain sort decides
    mask_out = {}
    for kind, _ in disordered:
        for index in range(12):
            beat, shift = entry_spot(kind, index)
            mask_out[beat] = mask_out.get(beat, 0) | (0xFFFFFFFF << shift)
    for b, (first, value) in enumerate(shown):
        if first != (b == 0):
            tally.differ(where, f"beat {b} has m_clu_first {int(first)}")
        tally.clu_beats += 1
        if b == 11 and disordered:
            continue
        keep = ~mask_out.get(b, 0)
        for index in range(4):
            got = lane_of(value & keep, index)
            want = lane_of(beats[b] & keep, index)
            if got != want:
                tally.differ(where, f"beat {b} ({CLU_BEAT_NAMES[b]}) lane {index} is {got:016x}, rebuilt {want:016x}")
    tally.clu_entries += sum(1 for b, (_, value) in enumerate(shown) if 2 <= b <= 5
                             for index in range(8) if field(value, 32 * index, 32) >> 28 & 1)

    # Out-of-order lists: every merged cluster is one of the inputs, flagged suspect
    full = [value for _, value in shown]
    for kind, pool in disordered:
        remaining = list(pool)
        for index in range(12):
            beat, shift = entry_spot(kind, index)
            if beat >= len(full):
                continue
            raw = field(full[beat], shift, 32)
            if raw == 0:
                continue
            cluster = (field(raw, 0, 13), field(raw, 13, 6), field(raw, 19, 6), field(raw, 25, 1), field(raw, 26, 1))
            if raw >> 28 != 1 or not raw >> 27 & 1:
                tally.differ(where, f"list {kind} entry {index} {raw:08x} is not a valid suspect cluster")
                continue
            match = next((c for c in remaining if c[:5] == cluster), None)
            if match is None:
                tally.differ(where, f"list {kind} entry {index} {raw:08x} is not among the included entries")
            else:
                remaining.remove(match)
    if disordered and len(full) == 12:
        payload = b"".join(beat.to_bytes(32, "little") for beat in full[:11])
        if zlib.crc32(payload) != full[11]:
            tally.differ(where, "cluster frame CRC differs from zlib's CRC of beats 0 to 10")


def check_frame(tally, inputs, shown, clu_shown, start):
    where = f"frame of slot {start} (beat 0 in clock {start + 16})"
    beats, disordered, problem, vote = rebuild(inputs, start)
    if problem:
        tally.differ(where, problem)
        return
    check_clusters(tally, inputs, clu_shown, start, *vote)
    tally.frames += 1
    tally.sums += 3 * 7
    skip = {}
    for size, pool in disordered:
        tally.disordered_lists += 1
        for index in range(12):
            skip.setdefault(entry_spot(size, index)[0], set()).add(size)
    tally.sorted_lists += 3 - len(disordered)

    # Compare whole beats, less the lists that no plain sort decides
    mask_out = {}
    for size, _ in disordered:
        for index in range(12):
            beat, shift = entry_spot(size, index)
            mask_out[beat] = mask_out.get(beat, 0) | (0xFFFFFFFF << shift)
    crc_known = not disordered
    for b, (first, value) in enumerate(shown):
        if first != (b == 0):
            tally.differ(where, f"beat {b} has m_out_first {int(first)}")
        tally.beats += 1
        if b == 11 and not crc_known:
            continue
        keep = ~mask_out.get(b, 0)
        for index in range(4):
            got = lane_of(value & keep, index)
            want = lane_of(beats[b] & keep, index)
            if got != want:
                tally.differ(where, f"beat {b} ({BEAT_NAMES[b]}) lane {index} is {got:016x}, rebuilt {want:016x}")
    tally.entries += sum(1 for b, (_, value) in enumerate(shown) if 2 <= b <= 7
                         for index in range(8) if field(value, 32 * index, 32) >> 28 & 1)

    # Out-of-order sizes: every merged jet is one of the inputs, flagged suspect
    full = [value for _, value in shown]
    for size, pool in disordered:
        remaining = list(pool)
        for index in range(12):
            beat, shift = entry_spot(size, index)
            if beat >= len(full):
                continue
            raw = field(full[beat], shift, 32)
            if raw == 0:
                continue
            jet = (field(raw, 0, 14), field(raw, 14, 6), field(raw, 20, 6), field(raw, 26, 1))
            if raw >> 28 != 1 or not raw >> 27 & 1:
                tally.differ(where, f"size {size} entry {index} {raw:08x} is not a valid suspect jet")
                continue
            match = next((j for j in remaining if j[:4] == jet), None)
            if match is None:
                tally.differ(where, f"size {size} entry {index} {raw:08x} is not among the included entries")
            else:
                remaining.remove(match)
    if disordered and len(full) == 12:
        payload = b"".join(beat.to_bytes(32, "little") for beat in full[:11])
        if zlib.crc32(payload) != full[11]:
            tally.differ(where, "output CRC differs from zlib's CRC of beats 0 to 10")


def slot_starts(clocks, inputs):
    """Slot starts and their ignored beat 0s, walked over the clocks in which a delayed beat 0 can fall."""
    candidates = set()
    for (clock, _), (valid, first, _) in inputs.pins.items():
        if valid and first:
            candidates.update(range(clock, clock + 8))
    starts = []
    offsets = {}
    current = None
    for clock in sorted(c for c in candidates if c < clocks):
        if clock in inputs.resets:
            current = None
            continue
        if current is not None and any(c in inputs.resets for c in range(current, clock)):
            current = None
        if current is not None and clock - current >= 12:
            current = None
        leading = [p for p in range(PORTS) if inputs.word(p, clock)[0] and inputs.word(p, clock)[1]]
        if current is None and leading:
            current = clock
            starts.append(clock)
            offsets[clock] = {}
        elif current is not None:
            for p in leading:
                offsets[current][p] = clock - current
    return starts, offsets


def check_counters(tally, clocks, resets, reads, writes, beats, cluster_beats, updates, offsets):
    """Counters of both frames and OFFSET against the frame headers, the clears and the resets."""
    edges = [(s + 16, 1, s) for s in updates]
    for setup, addr, data, strb in writes:
        if addr & 0xFFFC == 0x04 and strb & 1 and data & 1 and not any(c in resets for c in range(setup, setup + 3)):
            edges.append((setup + 3, 0, None))
    edges += [(clock, 2, None) for clock in resets]
    edges.sort()

    counts = {}
    latest = {}
    position = 0
    for setup, addr in sorted(reads):
        word = addr & 0xFFFC
        if not (0x20 <= word <= 0x2C or 0x40 <= word <= 0x9C) or setup + 2 >= clocks:
            continue
        if any(c in resets for c in range(setup, setup + 3)):
            continue
        while position < len(edges) and edges[position][0] < setup:
            _, kind, start = edges[position]
            position += 1
            if kind != 1:
                counts, latest = {}, {}
                continue
            # Groups 0 to 2 count jet frames, 3 to 5 cluster frames
            for first_group, frame in ((0, beats), (3, cluster_beats)):
                header = lane_of(frame[start + 16][1], 0)
                for p in range(PORTS):
                    flags = (not field(header, 16 + p, 1), field(header, 20 + p, 1), field(header, 24 + p, 1))
                    for group in range(3):
                        if flags[group]:
                            key = (first_group + group, p)
                            counts[key] = min(counts.get(key, 0) + 1, 65535)
            latest.update(offsets.get(start, {}))
        if word < 0x40:
            want = latest.get((word - 0x20) // 4, 0)
        else:
            want = counts.get(((word - 0x40) // 16, (word % 16) // 4), 0)
        tally.counter_reads += 1
        tally.pending.append((setup, want))


def ending(setup, resets):
    """Clock in which the access set up in clock setup ends, walked clock by clock, and whether rst_n was low."""
    low = setup in resets
    clock = setup + 1
    while True:
        if clock in resets:
            low = True
        elif not low and clock == setup + 2:
            return clock, False
        elif low and clock + 1 not in resets:
            return clock + 1, True
        clock += 1


def check_apb(tally, clocks, resets, inputs, reads, writes, responses, beats, cluster_beats, updates):
    """Every access answered once, PSLVERR, ID, CTRL, DELAY, and both status registers from the last headers."""
    accesses = sorted([(t, "R", addr) for t, addr in reads] + [(t, "W", addr) for t, addr, _, _ in writes])
    answered = set()
    counted = dict(tally.pending)
    busy = -1
    for setup, kind, addr in accesses:
        done, held = ending(setup, resets)
        if setup <= busy:
            tally.differ(f"APB access in clock {setup}", f"set up before the access before it ends in clock {busy}")
        busy = done
        if done >= clocks:
            continue
        record = responses.get(done)
        if record is None or record[0] != kind:
            tally.differ(f"APB access in clock {setup}", f"no response of its kind in clock {done}")
            continue
        answered.add(done)

        # An access that rst_n met ends with PSLVERR, reads zero and changes nothing
        if held:
            tally.held += 1
            if record[-1] != "1" or (kind == "R" and int(record[1], 16)):
                tally.differ(f"APB access in clock {setup}", f"held through a reset, answered {' '.join(record)}")
            continue
        word = addr & 0xFFFC
        refused = word not in WRITABLE if kind == "W" else word not in READABLE
        if record[-1] != str(int(refused)):
            tally.differ(f"APB access in clock {setup}", f"PSLVERR {record[-1]} at address {addr:04x}")
        if kind != "R":
            continue
        value = int(record[1], 16)
        if refused and value:
            tally.differ(f"APB read in clock {setup}", "a refused read returns nonzero data")
        if word in (0x10, 0x14, 0x18, 0x1C) and value != inputs.delay((word - 0x10) // 4, setup - 1):
            tally.differ(f"APB read in clock {setup}", f"DELAY is {value:08x}")
        if word == 0x04 and value:
            tally.differ(f"APB read in clock {setup}", "CTRL reads nonzero")
        if setup in counted and value != counted[setup]:
            tally.differ(f"APB read in clock {setup}", f"counter or OFFSET at {word:04x} is {value}, rebuilt {counted[setup]}")
        if addr & 0xFFFC == 0x0000 and (value, record[2]) != (ID_VALUE, "0"):
            tally.differ(f"APB read in clock {setup}", f"ID is {value:08x}")
        if word in (0x0008, 0x000C):
            since = [s for s in updates if s + 16 <= setup - 1]
            want = 0
            if since and not any(c in resets for c in range(since[-1] + 16, setup)):
                if word == 0x0008:
                    header = lane_of(beats[since[-1] + 16][1], 0)
                    want = 1 << 31 | field(header, 0, 12) << 16 | field(header, 16, 16)
                else:
                    header = lane_of(cluster_beats[since[-1] + 16][1], 0)
                    want = 1 << 31 | field(header, 16, 12)
            if value != want:
                name = "STATUS" if word == 0x0008 else "CLU_STATUS"
                tally.differ(f"APB read in clock {setup}", f"{name} is {value:08x}, rebuilt {want:08x}")
        tally.register_reads += word in (0x00, 0x04, 0x08, 0x0C, 0x10, 0x14, 0x18, 0x1C) or refused
    for clock in sorted(set(responses) - answered):
        tally.differ(f"clock {clock}", "APB response without an access")


def main():
    parser = argparse.ArgumentParser(description="sandflat-jf merger frame check")
    parser.add_argument("events")
    parser.add_argument("expected")
    args = parser.parse_args()

    clocks, resets, pins, cluster_pins, writes, reads = load_events(args.events)
    beats, cluster_beats, starts, responses = load_expected(args.expected)
    inputs = Inputs(resets, pins, cluster_pins, writes)
    tally = Tally()

    # Cluster beats in exactly the clocks of the jet beats
    for clock in sorted(set(beats) ^ set(cluster_beats))[:MAX_REPORTS]:
        tally.differ(f"clock {clock}", "an OUT record without a CLU record, or the reverse")
    for clock in sorted(set(beats) & set(cluster_beats)):
        if beats[clock][0] != cluster_beats[clock][0]:
            tally.differ(f"clock {clock}", "m_clu_first differs from m_out_first")

    # Slot starts against the frames of the expected file
    walked, offsets = slot_starts(clocks, inputs)
    sent = [s + 16 for s in walked if s + 16 < clocks and not any(c in resets for c in range(s, s + 16))]
    if sent != starts:
        missing = sorted(set(sent) - set(starts))[:3]
        extra = sorted(set(starts) - set(sent))[:3]
        tally.differ("slots", f"beat 0 expected in clocks {missing} is not sent, and sent in {extra} is not expected")
    used = set()
    cache = {}

    for clock in starts:
        start = clock - 16
        if any(c in resets for c in range(start, clock)):
            tally.differ(f"frame at clock {clock}", "a reset falls between its slot start and its beat 0")
        length = 1
        while length < 12 and clock + length < clocks and (clock + length - 1) not in resets:
            length += 1
        shown = []
        clu_shown = []
        for b in range(length):
            if clock + b not in beats or clock + b not in cluster_beats:
                tally.differ(f"frame at clock {clock}", f"jet or cluster beat {b} is missing")
                break
            shown.append(beats[clock + b])
            clu_shown.append(cluster_beats[clock + b])
            used.add(clock + b)
        for extra in range(len(shown), 12):
            if clock + extra in beats and not beats[clock + extra][0]:
                tally.differ(f"frame at clock {clock}", f"beat {extra} is sent after a reset cut the frame")
                used.add(clock + extra)

        # Identical slots are checked once, the frame comparison still runs every time
        key = tuple(tuple(inputs.word(p, start + b, cluster) for b in range(12))
                    for cluster in (False, True) for p in range(PORTS))
        seen = (tuple(shown), tuple(clu_shown))
        if key in cache and cache[key][0] == seen:
            for name, step in cache[key][1].items():
                setattr(tally, name, getattr(tally, name) + step)
            continue
        before = {name: getattr(tally, name) for name in COUNTED}
        errors = len(tally.differences)
        check_frame(tally, inputs, shown, clu_shown, start)
        if len(tally.differences) == errors:
            cache[key] = (seen, {name: getattr(tally, name) - before[name] for name in COUNTED})

    for clock in sorted(set(beats) - used):
        tally.differ(f"clock {clock}", "OUT record outside any merged frame")
    updates = [s for s in walked if s + 16 in beats and not any(c in resets for c in range(s, s + 17))]
    check_counters(tally, clocks, resets, reads, writes, beats, cluster_beats, updates, offsets)
    check_apb(tally, clocks, resets, inputs, reads, writes, responses, beats, cluster_beats, updates)

    print(f"sfm_check: {tally.frames} frames checked, {tally.beats} beats, {tally.entries} list entries, "
          f"{tally.sorted_lists} lists by plain sort, {tally.disordered_lists} out-of-order lists by membership, "
          f"{tally.sums} sums and vectors, {len(walked)} slot starts, "
          f"{tally.register_reads} ID, CTRL, STATUS, DELAY and refused reads, {tally.counter_reads} counter and OFFSET reads, "
          f"{tally.held} accesses held through a reset, "
          f"{len(tally.differences)} differences", flush=True)
    print(f"sfm_check: {tally.clu_frames} cluster frames checked, {tally.clu_beats} beats, "
          f"{tally.clu_entries} cluster entries, "
          f"{tally.clu_sorted_lists} cluster lists by plain sort, {tally.clu_disordered_lists} out-of-order cluster "
          f"lists by membership", flush=True)
    if not starts:
        fail("the expected file holds no merged frame")
    if tally.differences:
        for line in tally.differences[:MAX_REPORTS]:
            print(f"sfm_check: {line}")
        fail(f"{len(tally.differences)} differences")
    return 0


if __name__ == "__main__":
    sys.exit(main())
