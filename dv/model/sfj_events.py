"""sandflat-jf event files"""

import zlib

import numpy as np

COLUMNS = 28
HAD_LANE0 = 28
LANES = 56
ROWS = 40
SLOT_CLOCKS = 12
MAX_SKEW = 6
HEADER_MARKER = 0xA5
TRAILER_MARKER = 0x5A
EVENT_TITLE = "sfj-events 2"
COUNTER_KINDS = ("miss", "mism", "crc")
COUNT_MAX = 0xFFFF
LANE_OPTIONS = ("skew", "hdrx", "hdrm", "trlm", "crcbad", "off")


class Slot:
    def __init__(self, xnum):
        self.xnum = xnum
        self.marks = []
        self.swen = None
        self.resets = []
        self.apb = []
        self.presets = []
        self.comments = []


class Events:
    """One event file: timing records per slot and lane frames as arrays."""

    def __init__(self, slots=0, reset=4, idle=8, end=96):
        self.reset = reset
        self.idle = idle
        self.end = end
        self.slots = [Slot(k % 4096) for k in range(slots)]
        self.comments = []
        self._alloc(slots)

    def _alloc(self, count):
        self.skew = np.zeros((count, LANES), np.int8)
        self.hdrx = np.full((count, LANES), -1, np.int32)
        self.hdrm = np.full((count, LANES), HEADER_MARKER, np.int16)
        self.trlm = np.full((count, LANES), TRAILER_MARKER, np.int16)
        self.crcbad = np.zeros((count, LANES), bool)
        self.off = np.zeros((count, LANES), bool)
        self.towers = np.zeros((count, LANES, ROWS), np.uint16)

    @property
    def base(self):
        return self.reset + self.idle

    @property
    def clocks(self):
        return self.base + SLOT_CLOCKS * len(self.slots) + self.end

    def slot_clock(self, slot, phase=0):
        return self.base + SLOT_CLOCKS * slot + phase

    def locate(self, clock):
        """Slot and phase of an absolute clock."""
        slot, phase = divmod(clock - self.base, SLOT_CLOCKS)
        if clock < self.base or slot >= len(self.slots):
            raise ValueError(f"clock {clock} is outside the slots")
        return slot, phase


# Reading

HEX_VALUE = np.full(256, 255, np.uint8)
for _digit, _char in enumerate("0123456789abcdef"):
    HEX_VALUE[ord(_char)] = _digit
    HEX_VALUE[ord(_char.upper())] = _digit


def _hex_towers(tails):
    """Decode TOW tails, each 40 three-digit hex numbers joined by single spaces."""
    width = ROWS * 4 - 1
    if any(len(t) != width for t in tails):
        bad = next(i for i, t in enumerate(tails) if len(t) != width)
        raise ValueError(f"TOW record {bad}: expected {ROWS} towers of three hex digits")
    text = np.frombuffer((" ".join(tails) + " ").encode(), np.uint8).reshape(len(tails), ROWS, 4)
    digits = HEX_VALUE[text[:, :, :3]].astype(np.uint16)
    if (digits == 255).any() or (text[:, :, 3] != ord(" ")).any():
        raise ValueError("a TOW record holds a tower that is not three hex digits")
    return (digits[:, :, 0] << 8) | (digits[:, :, 1] << 4) | digits[:, :, 2]


def read(path):
    with open(path) as handle:
        lines = handle.read().splitlines()
    if not lines or lines[0].split("#")[0].strip() != EVENT_TITLE:
        raise ValueError(f"{path}: first line is not '{EVENT_TITLE}'")

    # Split records first so that the lane arrays can be sized once
    records = []
    slot_count = 0
    for number, line in enumerate(lines[1:], 2):
        # Take the common TOW record apart without splitting every tower
        if line.startswith("TOW ") and "#" not in line:
            head, lane, tail = line.split(" ", 2)
            tail = tail.strip()
            if len(tail) != ROWS * 4 - 1:
                tail = " ".join(tail.split())
            records.append((number, (head, lane, tail)))
            continue
        body = line.split("#", 1)[0].split()
        if not body:
            continue
        records.append((number, body))
        if body[0] == "SLOT":
            slot_count += 1

    events = Events(0)
    events._alloc(slot_count)
    events.reset = events.idle = events.end = None
    current = -1
    tower_rows = []
    tower_keys = []
    for number, body in records:
        try:
            key = body[0]
            if key == "RESET":
                events.reset = int(body[1])
                if events.reset < 1:
                    raise ValueError("RESET must be at least 1")
            elif key == "IDLE":
                events.idle = int(body[1])
            elif key == "SLOT":
                k, x = int(body[1]), int(body[2])
                if k != current + 1:
                    raise ValueError(f"slot {k} follows slot {current}")
                if not 0 <= x < 4096:
                    raise ValueError("crossing number out of range")
                current = k
                events.slots.append(Slot(x))
            elif key == "END":
                events.end = int(body[1])
            else:
                if current < 0:
                    raise ValueError(f"{key} before the first SLOT")
                slot = events.slots[current]
                if key == "MARK":
                    slot.marks.append(_phase(body[1]))
                elif key == "SWEN":
                    slot.swen = int(body[1]) & 1
                elif key == "RST":
                    slot.resets.append((_phase(body[1]), int(body[2])))
                elif key == "APB":
                    phase = _phase(body[1])
                    if body[2] == "W":
                        slot.apb.append((phase, "W", int(body[3], 16), int(body[4], 16), int(body[5], 16)))
                    elif body[2] == "R":
                        slot.apb.append((phase, "R", int(body[3], 16), 0, 0))
                    else:
                        raise ValueError("APB kind must be W or R")
                elif key == "PRESET":
                    slot.presets.append(_preset_record(body))
                elif key == "LANE":
                    _lane_record(events, current, body)
                elif key == "TOW":
                    lane = int(body[1])
                    tower_keys.append((current, lane))
                    if not 0 <= lane < LANES:
                        raise ValueError("lane out of range")
                    tower_rows.append(body[2] if len(body) == 3 else " ".join(body[2:]))
                else:
                    raise ValueError(f"unknown record {key}")
        except (ValueError, IndexError) as error:
            raise ValueError(f"{path}:{number}: {error}") from None

    if events.reset is None or events.idle is None or events.end is None:
        raise ValueError(f"{path}: RESET, IDLE and END are all required")
    if tower_keys:
        keys = np.array(tower_keys)
        try:
            events.towers[keys[:, 0], keys[:, 1]] = _hex_towers(tower_rows)
        except ValueError as error:
            raise ValueError(f"{path}: {error}") from None
    return events


def _phase(text):
    phase = int(text)
    if not 0 <= phase < SLOT_CLOCKS:
        raise ValueError("phase out of range")
    return phase


def _preset_record(body):
    """(phase, kind, lane, value) of a counter preset."""
    if len(body) != 5:
        raise ValueError("PRESET takes a phase, a counter kind, a lane and a value")
    phase, kind, lane, value = _phase(body[1]), body[2], int(body[3]), int(body[4])
    if kind not in COUNTER_KINDS:
        raise ValueError(f"unknown counter kind {kind}")
    if not 0 <= lane < LANES:
        raise ValueError("lane out of range")
    if not 0 <= value <= COUNT_MAX:
        raise ValueError("counter value out of range")
    return phase, COUNTER_KINDS.index(kind), lane, value


def _lane_record(events, slot, body):
    lane = int(body[1])
    if not 0 <= lane < LANES:
        raise ValueError("lane out of range")
    what = body[2]
    if what == "skew":
        skew = int(body[3])
        if not 0 <= skew <= MAX_SKEW:
            raise ValueError("skew out of range")
        events.skew[slot, lane] = skew
    elif what == "hdrx":
        events.hdrx[slot, lane] = int(body[3]) & 0xFFF
    elif what == "hdrm":
        events.hdrm[slot, lane] = int(body[3], 16) & 0xFF
    elif what == "trlm":
        events.trlm[slot, lane] = int(body[3], 16) & 0xFF
    elif what == "crcbad":
        events.crcbad[slot, lane] = True
    elif what == "off":
        events.off[slot, lane] = True
    else:
        raise ValueError(f"unknown lane option {what}")


# Writing

def write(events, path, progress=None):
    with open(path, "w") as out:
        out.write(EVENT_TITLE + "\n")
        for comment in events.comments:
            out.write(f"# {comment}\n")
        out.write(f"RESET {events.reset}\n")
        out.write(f"IDLE {events.idle}\n")
        for k, slot in enumerate(events.slots):
            if progress and k and k % 2000 == 0:
                progress(k)
            for comment in slot.comments:
                out.write(f"# {comment}\n")
            out.write(f"SLOT {k} {slot.xnum}\n")
            for phase in sorted(slot.marks):
                out.write(f"MARK {phase}\n")
            if slot.swen is not None:
                out.write(f"SWEN {slot.swen}\n")
            for phase, count in slot.resets:
                out.write(f"RST {phase} {count}\n")
            for phase, kind, addr, data, strb in sorted(slot.apb, key=lambda a: a[0]):
                if kind == "W":
                    out.write(f"APB {phase} W {addr:04x} {data:08x} {strb:x}\n")
                else:
                    out.write(f"APB {phase} R {addr:04x}\n")
            for phase, kind, lane, value in sorted(slot.presets):
                out.write(f"PRESET {phase} {COUNTER_KINDS[kind]} {lane} {value}\n")
            for lane in range(LANES):
                if events.skew[k, lane]:
                    out.write(f"LANE {lane} skew {events.skew[k, lane]}\n")
                if events.hdrx[k, lane] >= 0:
                    out.write(f"LANE {lane} hdrx {events.hdrx[k, lane]}\n")
                if events.hdrm[k, lane] != HEADER_MARKER:
                    out.write(f"LANE {lane} hdrm {events.hdrm[k, lane]:02x}\n")
                if events.crcbad[k, lane]:
                    out.write(f"LANE {lane} crcbad\n")
                if events.trlm[k, lane] != TRAILER_MARKER:
                    out.write(f"LANE {lane} trlm {events.trlm[k, lane]:02x}\n")
                if events.off[k, lane]:
                    out.write(f"LANE {lane} off\n")
            busy = np.flatnonzero(events.towers[k].any(axis=1))
            for lane in busy:
                out.write(f"TOW {lane} " + " ".join(f"{t:03x}" for t in events.towers[k, lane].tolist()) + "\n")
        out.write(f"END {events.end}\n")


# Word streams

class Streams:
    def __init__(self, clocks):
        self.clocks = clocks
        # Pad past the end so that a frame entered late can still be sliced
        self.words = np.zeros((clocks + 32, LANES), np.uint64)
        self.rst_low = np.zeros(clocks, bool)
        self.marker = np.zeros(clocks, bool)
        self.swap_enable = np.zeros(clocks, bool)
        self.apb = []


def lane_frames(events):
    """Words 0 to 11 of every lane frame, before any crcbad, trailer CRC included."""
    count = len(events.slots)
    xnum = np.array([s.xnum for s in events.slots], np.int64)
    frames = np.zeros((count, LANES, 12), np.uint64)

    # Header
    header_x = np.where(events.hdrx >= 0, events.hdrx, xnum[:, None]).astype(np.uint64) & np.uint64(0xFFF)
    frames[:, :, 0] = (events.hdrm.astype(np.uint64) << np.uint64(40)) | header_x

    # Data words
    towers = events.towers.astype(np.uint64).reshape(count, LANES, 10, 4)
    for m in range(4):
        frames[:, :, 1:11] |= towers[:, :, :, m] << np.uint64(12 * m)

    # Trailer
    crc = lane_crc_zlib(frames[:, :, :11].reshape(-1, 11)).reshape(count, LANES)
    crc ^= events.crcbad.astype(np.uint64)
    frames[:, :, 11] = (events.trlm.astype(np.uint64) << np.uint64(40)) | crc
    return frames


def lane_crc_zlib(words):
    """zlib CRC-32 of each row of 11 words, six bytes a word, LSB first."""
    rows, count = words.shape
    raw = np.ascontiguousarray(words.astype("<u8")).view(np.uint8).reshape(rows, count, 8)[:, :, :6]
    raw = np.ascontiguousarray(raw).reshape(rows, count * 6)
    return np.fromiter((zlib.crc32(row.tobytes()) for row in raw), np.uint64, len(words))


def build_streams(events):
    streams = Streams(events.clocks)
    base = events.base

    # Reset and control pins
    streams.rst_low[: events.reset] = True
    swap_enable = False
    for k, slot in enumerate(events.slots):
        start = base + SLOT_CLOCKS * k
        if slot.swen is not None:
            swap_enable = bool(slot.swen)
        streams.swap_enable[start : start + SLOT_CLOCKS] = swap_enable
        for phase in slot.marks:
            streams.marker[start + phase] = True
        for phase, count in slot.resets:
            streams.rst_low[start + phase : start + phase + count] = True
        for phase, kind, addr, data, strb in slot.apb:
            streams.apb.append((start + phase, kind, addr, data, strb))
    streams.swap_enable[base + SLOT_CLOCKS * len(events.slots) :] = swap_enable
    streams.apb.sort(key=lambda a: a[0])

    # Lane words, slot by slot so that a later header cuts the earlier frame
    frames = lane_frames(events)
    offsets = np.arange(12)
    lanes = np.arange(LANES)
    for k in range(len(events.slots)):
        sending = ~events.off[k]
        if not sending.any():
            continue
        start = base + SLOT_CLOCKS * k + events.skew[k].astype(np.int64)
        clocks = start[sending, None] + offsets
        streams.words[clocks, lanes[sending, None]] = frames[k, sending]
    streams.words[streams.clocks :] = 0
    return streams


# Two layers

def column_lanes(column):
    """EM and hadronic lane of a sector column."""
    return column, HAD_LANE0 + column


def split_towers(towers, rng):
    """Split 28-column tower words into EM and hadronic layers, columns 0 to 27 EM then 28 to 55 hadronic.

    The jet path reads min(EM + HAD, 1023) with the bad bits ORed, so the
    split keeps every jet result of the unsplit plane: a saturated tower
    keeps 0x3FF in one layer beside any ET in the other, and the bad bit and
    the spare bit 11 land in either layer or both.
    """
    towers = np.asarray(towers, np.int64)
    if towers.shape[-1] != COLUMNS:
        raise ValueError(f"split_towers takes {COLUMNS} columns, got {towers.shape[-1]}")
    et = towers & 0x3FF
    shape = et.shape

    # Share the ET, a quarter all EM, a quarter all hadronic
    share = rng.integers(0, 4, shape)
    fraction = rng.random(shape)
    em = np.where(share == 0, et, np.where(share == 1, 0, np.floor(fraction * (et + 1)).astype(np.int64)))
    em = np.minimum(em, et)
    had = et - em

    # Keep 0x3FF whole in one layer of a saturated tower
    saturated = et == 0x3FF
    to_em = rng.random(shape) < 0.5
    other = np.where(rng.random(shape) < 0.5, 0, rng.integers(0, 0x400, shape))
    em = np.where(saturated, np.where(to_em, 0x3FF, other), em)
    had = np.where(saturated, np.where(to_em, other, 0x3FF), had)

    # Place the bad bit and the spare bit
    for bit in (10, 11):
        flag = (towers >> bit) & 1
        where = rng.integers(0, 3, shape)
        em |= np.where(where != 1, flag, 0) << bit
        had |= np.where(where != 0, flag, 0) << bit
    return np.concatenate([em, had], axis=-1).astype(np.uint16)


def jet_towers(layers):
    """Tower words as the jet path reads them, from EM columns 0 to 27 and hadronic 28 to 55."""
    layers = np.asarray(layers, np.int64)
    em, had = layers[..., :COLUMNS], layers[..., COLUMNS:]
    total = np.minimum((em & 0x3FF) + (had & 0x3FF), 0x3FF)
    bad = ((em | had) >> 10) & 1
    return total | bad << 10


def column_error(events, slot, column, what, value=None):
    """Apply a lane option to both lanes of a column, as a LANE record would."""
    if what not in LANE_OPTIONS:
        raise ValueError(f"unknown lane option {what}")
    lanes = list(column_lanes(column))
    if what in ("crcbad", "off"):
        getattr(events, what)[slot, lanes] = True if value is None else bool(value)
    else:
        getattr(events, what)[slot, lanes] = value


def mirror_columns(events, slots=slice(None)):
    """Copy every lane option of the EM lanes to the hadronic lanes of the same columns."""
    for what in LANE_OPTIONS:
        array = getattr(events, what)
        array[slots, HAD_LANE0 : HAD_LANE0 + COLUMNS] = array[slots, :COLUMNS]
