"""Missing-HT check by per-jet products"""

import numpy as np

SIZES = 3
CORE_FIRST = 6
CORE_COLS = 16
FIELD_BITS = 33
FLAG_BIT = 63


def entries(codes):
    """Table codes of 12 bits as signed int64."""
    codes = np.asarray(codes, np.int64) & 0xFFF
    return codes - ((codes >> 11) << 12)


def field(words):
    """Signed 33-bit field and the bits above it, from 64-bit lane words."""
    words = np.asarray(words, np.uint64)
    low = (words & np.uint64((1 << FIELD_BITS) - 1)).astype(np.int64)
    value = np.where(low >> (FIELD_BITS - 1) == 1, low - (1 << FIELD_BITS), low)
    return value, words >> np.uint64(FIELD_BITS)


def expected_vectors(jets, sum_threshold, cos, sin):
    """MHTx, MHTy and the saturated flag of one size of one crossing.

    jets holds one row per candidate: row, column, window sum, calibrated ET,
    saturated flag, and further fields that are not used here.
    """
    jets = np.asarray(jets, np.int64)
    counted = jets[jets[:, 3] >= sum_threshold]
    column = counted[:, 1] - CORE_FIRST
    if ((column < 0) | (column >= CORE_COLS)).any():
        raise AssertionError(f"missing HT: candidate outside the core columns {counted[:, 1].tolist()}")
    et = counted[:, 3]
    x = -np.sum(et * entries(cos)[column], dtype=np.int64)
    y = -np.sum(et * entries(sin)[column], dtype=np.int64)
    return int(x), int(y), bool((counted[:, 4] != 0).any())


def check(frames, results, configs):
    """Compare beats 8 and 9 of every frame with the per-jet sums; return the crossing count.

    frames is the (crossings, 12, 4) array of lane words, results the
    candidates of each crossing by size, and configs the datapath
    configuration of each crossing with sum_thr, mht_cos_codes and
    mht_sin_codes.
    """
    for index, (frame, by_size, config) in enumerate(zip(frames, results, configs)):
        x_values, x_high = field(frame[8, :3])
        y_values, y_high = field(frame[9, :3])
        flags = (x_high >> np.uint64(FLAG_BIT - FIELD_BITS)) & np.uint64(1)
        spare_x = x_high & np.uint64((1 << (FLAG_BIT - FIELD_BITS)) - 1)
        if spare_x.any() or y_high.any() or frame[8, 3] or frame[9, 3]:
            raise AssertionError(f"missing HT, crossing {index}: bits outside the fields of beats 8 and 9 are set")
        for s in range(SIZES):
            x, y, flag = expected_vectors(by_size[s], config.sum_thr[s], config.mht_cos_codes,
                                          config.mht_sin_codes)
            seen = (int(x_values[s]), int(y_values[s]), bool(flags[s]))
            if seen != (x, y, flag):
                raise AssertionError(f"missing HT, crossing {index}, size {s}: model gives x {seen[0]}, "
                                     f"y {seen[1]}, flag {int(seen[2])}; per-jet products give x {x}, y {y}, "
                                     f"flag {int(flag)}")
    return len(frames)
