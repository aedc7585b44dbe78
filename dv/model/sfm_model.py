#!/usr/bin/env python3
"""sandflat-jf merger reference model"""

import argparse
import os
import sys
import time
import zlib
from bisect import bisect_left, bisect_right

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from sfm_frames import (BEATS, CLU_COUNTS, CLU_ET_MAX, CLU_LISTS, CRC_MASK, HALO_MASK, LIST_LEN,  # noqa: E402
                        PORTS, SIZES, THRESHOLDS, XNUM_MASK, Resets, column_flags, entry_place, frame_bytes, lane,
                        read_events, signed)

LATENCY = 16
SLOT = 12
ID_VALUE = 0x53464D02
COUNT_LIMIT = 0xFFFF
ETSUM_FIELD = (1 << 21) - 1
MHT_WIDTH = 33
MHT_OUT_MASK = (1 << 26) - 1
EMPTY = (0, 0)
CORE_FLAGS = 0xFFFF
EM_CORE_SHIFT = 6
HAD_CORE_SHIFT = 38
CLU_HAD_BEAT = 6

ADDR_ID = 0x00
ADDR_CTRL = 0x04
ADDR_STATUS = 0x08
ADDR_CLU_STATUS = 0x0C
ADDR_DELAY = 0x10
ADDR_OFFSET = 0x20
ADDR_ABSENT = 0x40
ADDR_EXCL = 0x50
ADDR_BAD = 0x60
ADDR_CLU_ABSENT = 0x70
ADDR_CLU_EXCL = 0x80
ADDR_CLU_BAD = 0x90

# Order of register updates that share one clock edge
EDGE_CLEAR, EDGE_SLOT, EDGE_RESET = 0, 1, 2


# Merge network

def merge(first, second):
    """Steps 1 to 4 of the merge of two lists of (key, word), 12 entries each."""
    a = first + [EMPTY] * 4
    b = second + [EMPTY] * 4
    c = [a[k] if a[k][0] >= b[15 - k][0] else b[15 - k] for k in range(16)]
    for distance in (8, 4, 2, 1):
        for base in range(0, 16, 2 * distance):
            for i in range(base, base + distance):
                if c[i + distance][0] > c[i][0]:
                    c[i], c[i + distance] = c[i + distance], c[i]
    return c[:LIST_LEN]


def convert(word, port, bad):
    if not (word >> 27) & 1:
        return EMPTY
    et = word & 0x3FFF
    eta = (word >> 14) & 63
    phi = (word >> 20) & 31
    sat = (word >> 25) & 1
    suspect = ((word >> 26) & 1) | bad
    phig = 16 * port + ((phi - 6) % 16)
    key = 1 << 26 | et << 12 | (63 - eta) << 6 | (63 - phig)
    merged = et | eta << 14 | phig << 20 | sat << 26 | suspect << 27 | 1 << 28
    return key, merged


def convert_cluster(word, port, bad):
    if not (word >> 27) & 1:
        return EMPTY
    et = word & CLU_ET_MAX
    eta = (word >> 13) & 63
    phi = (word >> 19) & 31
    isolated = (word >> 24) & 1
    sat = (word >> 25) & 1
    suspect = ((word >> 26) & 1) | bad
    phig = 16 * port + ((phi - 6) % 16)
    key = 1 << 25 | et << 12 | (63 - eta) << 6 | (63 - phig)
    merged = et | eta << 13 | phig << 19 | isolated << 25 | sat << 26 | suspect << 27 | 1 << 28
    return key, merged


def round_even(value):
    quotient = value >> 10
    rest = value - (quotient << 10)
    if rest > 512 or (rest == 512 and quotient & 1):
        quotient += 1
    return quotient


# Slot content to merged frame

class SlotResult:
    __slots__ = ("beats", "present", "excluded", "bad", "halo", "xnum", "clu_beats", "clu_present",
                 "clu_excluded", "clu_bad")


def merge_slot(ports, clusters):
    """Both merged frames and the status of a slot; ports[p] and clusters[p] are None or 12 (valid, data) beats."""
    present = [words is not None for words in ports]

    # Vote on the crossing number
    xnums = [lane(words[0][1], 0) & XNUM_MASK if words else None for words in ports]
    votes = {}
    for p in range(PORTS):
        if present[p]:
            votes[xnums[p]] = votes.get(xnums[p], 0) + 1
    best = max(votes.values())
    xnum = next(xnums[p] for p in range(PORTS) if present[p] and votes[xnums[p]] == best)
    included = [present[p] and xnums[p] == xnum for p in range(PORTS)]

    # Zero valid-low words, check frames
    data = []
    bad = [0] * PORTS
    halo = [0] * PORTS
    for p in range(PORTS):
        if not included[p]:
            data.append([0] * BEATS)
            continue
        beats = [value if valid else 0 for valid, value in ports[p]]
        data.append(beats)
        crc = zlib.crc32(frame_bytes(beats[:11]))
        if crc != lane(beats[11], 0) & CRC_MASK or not all(valid for valid, _ in ports[p][1:]):
            bad[p] = 1
        if (lane(beats[0], 1) | lane(beats[0], 2) | lane(beats[0], 3)) & HALO_MASK:
            halo[p] = 1

    result = SlotResult()
    result.present = present
    result.excluded = [present[p] and not included[p] for p in range(PORTS)]
    result.bad = bad
    result.halo = halo
    result.xnum = xnum
    out = [0] * BEATS

    # Header and lane flags
    header = xnum
    for p in range(PORTS):
        header |= present[p] << (16 + p) | result.excluded[p] << (20 + p)
        header |= bad[p] << (24 + p) | halo[p] << (28 + p)
    out[0] = header
    for index in (1, 2, 3):
        flags = 0
        for p in range(PORTS):
            flags |= column_flags(lane(data[p][0], index)) << (16 * p)
        out[0] |= flags << (64 * index)

    # Lists
    for size in range(SIZES):
        lists = []
        disorder = False
        for p in range(PORTS):
            entries = []
            for index in range(LIST_LEN):
                beat, shift = entry_place(size, index)
                entries.append(convert((data[p][beat] >> shift) & 0xFFFFFFFF, p, bad[p]))
            if any(entries[k][0] < entries[k + 1][0] for k in range(LIST_LEN - 1)):
                disorder = True
            lists.append(entries)
        merged = merge(merge(lists[0], lists[1]), merge(lists[2], lists[3]))
        for index, (key, word) in enumerate(merged):
            if disorder and key:
                word |= 1 << 27
            beat, shift = entry_place(size, index)
            out[beat] |= word << shift

    # Sums, counts and vectors
    for size in range(SIZES):
        etsum = 0
        counts = [0] * THRESHOLDS
        sat = 0
        vector_x = vector_y = 0
        for p in range(PORTS):
            sums = lane(data[p][1], size)
            etsum += sums & ETSUM_FIELD
            for k in range(THRESHOLDS):
                counts[k] += (sums >> (32 + 8 * k)) & 0xFF
            sat |= lane(data[p][8], size) >> 63
            vector_x += signed(lane(data[p][8], size), MHT_WIDTH)
            vector_y += signed(lane(data[p][9], size), MHT_WIDTH)
        word = etsum
        for k in range(THRESHOLDS):
            word |= counts[k] << (24 + 10 * k)
        out[1] |= word << (64 * size)
        out[8] |= ((round_even(vector_x) & MHT_OUT_MASK) | sat << 63) << (64 * size)
        out[9] |= (round_even(vector_y) & MHT_OUT_MASK) << (64 * size)

    out[11] = zlib.crc32(frame_bytes(out[:11]))
    result.beats = out
    merge_clusters(result, included, clusters)
    return result


def merge_clusters(result, jet_included, clusters):
    """Merged cluster frame and its status, on the crossing number of the jet vote."""
    present = [words is not None for words in clusters]
    included = [present[p] and jet_included[p] and lane(clusters[p][0][1], 0) & XNUM_MASK == result.xnum
                for p in range(PORTS)]

    # Zero valid-low words, check frames
    data = []
    bad = [0] * PORTS
    for p in range(PORTS):
        if not included[p]:
            data.append([0] * BEATS)
            continue
        beats = [value if valid else 0 for valid, value in clusters[p]]
        data.append(beats)
        crc = zlib.crc32(frame_bytes(beats[:11]))
        if crc != lane(beats[11], 0) & CRC_MASK or not all(valid for valid, _ in clusters[p][1:]):
            bad[p] = 1

    result.clu_present = present
    result.clu_excluded = [present[p] and not included[p] for p in range(PORTS)]
    result.clu_bad = bad
    out = [0] * BEATS

    # Header and the EM and hadronic core flags
    header = result.xnum
    for p in range(PORTS):
        header |= present[p] << (16 + p) | result.clu_excluded[p] << (20 + p) | bad[p] << (24 + p)
    out[0] = header
    for index in (1, 2, 3):
        em = had = 0
        for p in range(PORTS):
            flags = lane(data[p][0], index)
            em |= ((flags >> EM_CORE_SHIFT) & CORE_FLAGS) << (16 * p)
            had |= ((flags >> HAD_CORE_SHIFT) & CORE_FLAGS) << (16 * p)
        out[0] |= em << (64 * index)
        out[CLU_HAD_BEAT] |= had << (64 * index)

    # Counts
    counts = [sum((lane(data[p][1], 0) >> (8 * k)) & 0xFF for p in range(PORTS)) for k in range(CLU_COUNTS)]
    out[1] = sum(count << (10 * k) for k, count in enumerate(counts))

    # Lists
    for kind in range(CLU_LISTS):
        lists = []
        disorder = False
        for p in range(PORTS):
            entries = []
            for index in range(LIST_LEN):
                beat, shift = entry_place(kind, index)
                entries.append(convert_cluster((data[p][beat] >> shift) & 0xFFFFFFFF, p, bad[p]))
            if any(entries[k][0] < entries[k + 1][0] for k in range(LIST_LEN - 1)):
                disorder = True
            lists.append(entries)
        merged = merge(merge(lists[0], lists[1]), merge(lists[2], lists[3]))
        for index, (key, word) in enumerate(merged):
            if disorder and key:
                word |= 1 << 27
            beat, shift = entry_place(kind, index)
            out[beat] |= word << shift

    out[11] = zlib.crc32(frame_bytes(out[:11]))
    result.clu_beats = out


# Clock-level model

class Merger:
    def __init__(self, events):
        self.events = events
        self.clocks = events.clocks
        self.resets = Resets(events.resets)
        self.cache = {}
        self.cache_hits = 0
        self.records = []

    # APB decode
    def decode(self, kind, addr, data, strb):
        """Error bit and write action of an access."""
        addr &= 0xFFFC
        if kind == "R":
            mapped = addr in (ADDR_ID, ADDR_CTRL, ADDR_STATUS, ADDR_CLU_STATUS) or any(
                base <= addr < base + 16 for base in (ADDR_DELAY, ADDR_OFFSET, ADDR_ABSENT, ADDR_EXCL, ADDR_BAD,
                                                      ADDR_CLU_ABSENT, ADDR_CLU_EXCL, ADDR_CLU_BAD))
            return (0 if mapped else 1), None
        if addr == ADDR_CTRL:
            return 0, ("clear",) if strb & 1 and data & 1 else None
        if ADDR_DELAY <= addr < ADDR_DELAY + 16:
            return 0, ("delay", (addr - ADDR_DELAY) // 4, data & 7) if strb & 1 else None
        return 1, None

    def plan_apb(self):
        """Keep the accesses that complete, and time the DELAY writes and clears."""
        self.accesses = []
        self.delay_changes = [[] for _ in range(PORTS)]
        self.clears = []
        self.held = 0
        previous = -1
        for setup, kind, addr, data, strb in self.events.apb:
            if setup <= previous:
                raise SystemExit(f"sfm_model: the APB access set up in clock {setup} starts before the one "
                                 f"before it completes in clock {previous}")
            done, held = self.resets.apb_done(setup)
            previous = done
            if done >= self.clocks:
                continue

            # Answer a held access with PSLVERR and no effect
            if held:
                self.held += 1
                self.accesses.append((setup, done, kind, addr, 1))
                continue
            error, action = self.decode(kind, addr, data, strb)
            self.accesses.append((setup, done, kind, addr, error))
            if action and action[0] == "delay":
                self.delay_changes[action[1]].append((done, action[2]))
            elif action:
                self.clears.append(done + 1)

        # Resets return DELAY to 0
        for p in range(PORTS):
            changes = self.delay_changes[p] + [(first, 0) for first, _ in self.resets.intervals]
            changes.sort()
            self.delay_changes[p] = changes
        self.delay_edges = [[edge for edge, _ in changes] for changes in self.delay_changes]

    def delay(self, port, edge):
        """DELAY of port after the edge that ends clock edge."""
        index = bisect_right(self.delay_edges[port], edge) - 1
        return self.delay_changes[port][index][1] if index >= 0 else 0

    def delayed(self, port, clock, pins=None):
        """Delayed word (valid, first, data) of port in clock, of the jet stream unless pins are given."""
        source = clock - self.delay(port, clock)
        if source < 0 or source <= self.resets.last_before(clock):
            return 0, 0, 0
        pins = self.events.pins if pins is None else pins
        return pins[port].get(source, (0, 0, 0))

    def beat0_clocks(self):
        """Clocks in which each port presents beat 0."""
        breaks = {0, self.clocks}
        for first, last in self.resets.intervals:
            breaks.update((first, last + 1))
        for p in range(PORTS):
            breaks.update(self.delay_edges[p])
        breaks = sorted(b for b in breaks if 0 <= b <= self.clocks)

        starts = {}
        for p in range(PORTS):
            firsts = sorted(t for t, (valid, first, _) in self.events.pins[p].items() if valid and first)
            for begin, end in zip(breaks, breaks[1:]):
                if self.resets.any_in(begin, begin):
                    continue
                shift = self.delay(p, begin)
                floor = max(begin - shift, self.resets.last_before(begin) + 1, 0)
                low = bisect_left(firsts, floor)
                high = bisect_left(firsts, end - shift)
                for source in firsts[low:high]:
                    starts.setdefault(source + shift, []).append(p)
        return starts

    def find_slots(self):
        starts = self.beat0_clocks()
        self.slots = []
        current = None
        for clock in sorted(starts):
            ports = starts[clock]
            if current and self.resets.any_in(current["start"], clock):
                current = None
            if current and clock < current["start"] + SLOT:
                for p in ports:
                    current["offsets"][p] = clock - current["start"]
                continue
            current = {"start": clock, "present": set(ports), "offsets": {}}
            self.slots.append(current)

    def run_slot(self, slot):
        start = slot["start"]
        ports = []
        for p in range(PORTS):
            if p in slot["present"]:
                words = []
                for b in range(BEATS):
                    valid, _, value = self.delayed(p, start + b)
                    words.append((valid, value))
                ports.append(tuple(words))
            else:
                ports.append(None)

        # Cluster frames present in the slot's first clock only
        clusters = []
        for p in range(PORTS):
            valid, first, _ = self.delayed(p, start, self.events.cluster_pins)
            if valid and first:
                words = []
                for b in range(BEATS):
                    valid, _, value = self.delayed(p, start + b, self.events.cluster_pins)
                    words.append((valid, value))
                clusters.append(tuple(words))
            else:
                clusters.append(None)
        key = (tuple(ports), tuple(clusters))
        result = self.cache.get(key)
        if result is None:
            result = merge_slot(ports, clusters)
            self.cache[key] = result
        else:
            self.cache_hits += 1
        return result

    def run(self):
        self.plan_apb()
        self.find_slots()
        updates = []
        frames = 0
        cut = 0
        for slot in self.slots:
            start = slot["start"]
            if self.resets.any_in(start, start + LATENCY - 1) or start + LATENCY >= self.clocks:
                continue
            result = self.run_slot(slot)
            self.records.append((start, 0, f"LAT {start}"))
            frames += 1
            for b in range(BEATS):
                clock = start + LATENCY + b
                if clock >= self.clocks:
                    break
                if b and self.resets.any_in(clock - 1, clock - 1):
                    cut += 1
                    break
                self.records.append((clock, 1, f"OUT {clock} {int(b == 0)} {result.beats[b]:064x}"))
                self.records.append((clock, 2, f"CLU {clock} {int(b == 0)} {result.clu_beats[b]:064x}"))
            if not self.resets.any_in(start, start + LATENCY):
                updates.append((start + LATENCY, EDGE_SLOT, (result, slot["offsets"])))
        self.frames = frames
        self.cut = cut
        self.answer_apb(updates)
        self.records.sort(key=lambda record: (record[0], record[1]))

    def answer_apb(self, updates):
        edges = list(updates)
        edges += [(edge, EDGE_CLEAR, None) for edge in self.clears]
        edges += [(last, EDGE_RESET, None) for _, last in self.resets.intervals]
        edges.sort(key=lambda item: (item[0], item[1]))

        status = clu_status = 0
        counters = [[0] * PORTS for _ in range(3)]
        clu_counters = [[0] * PORTS for _ in range(3)]
        offsets = [0] * PORTS
        position = 0
        self.reads = self.writes = 0
        for setup, done, kind, addr, error in self.accesses:
            # Advance the registers to the value of the setup clock
            while position < len(edges) and edges[position][0] <= setup - 1:
                _, what, payload = edges[position]
                position += 1
                if what == EDGE_RESET:
                    status = clu_status = 0
                    counters = [[0] * PORTS for _ in range(3)]
                    clu_counters = [[0] * PORTS for _ in range(3)]
                    offsets = [0] * PORTS
                elif what == EDGE_CLEAR:
                    counters = [[0] * PORTS for _ in range(3)]
                    clu_counters = [[0] * PORTS for _ in range(3)]
                    offsets = [0] * PORTS
                else:
                    result, slot_offsets = payload
                    status = 1 << 31 | result.xnum << 16
                    for p in range(PORTS):
                        status |= result.present[p] << p | result.excluded[p] << (4 + p)
                        status |= result.bad[p] << (8 + p) | result.halo[p] << (12 + p)
                        events = (not result.present[p], result.excluded[p], result.bad[p])
                        for group in range(3):
                            if events[group]:
                                counters[group][p] = min(counters[group][p] + 1, COUNT_LIMIT)
                        if p in slot_offsets:
                            offsets[p] = slot_offsets[p]

                    # Cluster status and counters
                    clu_status = 1 << 31
                    for p in range(PORTS):
                        clu_status |= result.clu_present[p] << p | result.clu_excluded[p] << (4 + p)
                        clu_status |= result.clu_bad[p] << (8 + p)
                        events = (not result.clu_present[p], result.clu_excluded[p], result.clu_bad[p])
                        for group in range(3):
                            if events[group]:
                                clu_counters[group][p] = min(clu_counters[group][p] + 1, COUNT_LIMIT)

            if kind == "W":
                self.writes += 1
                self.records.append((done, 3, f"APB {done} W {error}"))
                continue
            self.reads += 1
            value = 0
            addr &= 0xFFFC
            if error:
                value = 0
            elif addr == ADDR_ID:
                value = ID_VALUE
            elif addr == ADDR_STATUS:
                value = status
            elif addr == ADDR_CLU_STATUS:
                value = clu_status
            elif ADDR_DELAY <= addr < ADDR_DELAY + 16:
                value = self.delay((addr - ADDR_DELAY) // 4, setup - 1)
            elif ADDR_OFFSET <= addr < ADDR_OFFSET + 16:
                value = offsets[(addr - ADDR_OFFSET) // 4]
            elif ADDR_ABSENT <= addr < ADDR_BAD + 16:
                group, port = divmod(addr - ADDR_ABSENT, 16)
                value = counters[group][port // 4]
            elif ADDR_CLU_ABSENT <= addr < ADDR_CLU_BAD + 16:
                group, port = divmod(addr - ADDR_CLU_ABSENT, 16)
                value = clu_counters[group][port // 4]
            self.records.append((done, 3, f"APB {done} R {value:08x} {error}"))

    def write(self, path):
        with open(path, "w") as handle:
            handle.write("# sandflat-jf merger expected outputs, written by sfm_model.py\n")
            handle.write("\n".join(text for _, _, text in self.records))
            handle.write("\n")


def main():
    parser = argparse.ArgumentParser(description="sandflat-jf merger reference model")
    parser.add_argument("events")
    parser.add_argument("expected")
    args = parser.parse_args()

    began = time.time()
    events = read_events(args.events)
    merger = Merger(events)
    merger.run()
    merger.write(args.expected)
    print(f"sfm_model: {len(merger.slots)} slots, {merger.frames} jet and cluster frame pairs sent, "
          f"{merger.cut} cut by reset, "
          f"{merger.reads} APB reads, {merger.writes} APB writes, {merger.held} held through a reset, "
          f"{len(merger.cache)} distinct slots, "
          f"{events.clocks} clocks, {time.time() - began:.1f} s")


if __name__ == "__main__":
    main()
