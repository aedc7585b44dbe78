"""sandflat-jf cluster check"""

import zlib

import numpy as np
from scipy import ndimage

ROWS = 40
COLUMNS = 28
HAD_LANE0 = 28
CORE_FIRST = 6
CORE_LAST = 21
ANCHOR_FIRST = 5
ANCHOR_LAST = 22
LIST_LENGTH = 12


def conditioned(layers, config):
    """EM and hadronic ET after the mask and the layer noise cuts, and the layer flags."""
    raw = layers.astype(np.int64)
    masked = config.mask[None]
    em, had = raw[:, 0] & 0x3FF, raw[:, 1] & 0x3FF
    em_et = np.where(masked | (em < config.noise_em), 0, em)
    had_et = np.where(masked | (had < config.noise_had), 0, had)
    em_sat = (em == 0x3FF) & ~masked
    had_sat = (had == 0x3FF) & ~masked
    bad = (((raw[:, 0] | raw[:, 1]) >> 10) & 1).astype(bool) & ~masked
    return em_et, had_et, em_sat, had_sat, bad


def box_sums(values, rows, cols, row_origin, col_origin):
    """Sums of rows x cols blocks by the uniform filter with zero padding.

    An origin of -1 puts the block at offsets 0 to 1 of a size of 2 and at
    -1 to 2 of a size of 4, which are the core and the window of an anchor.
    """
    mean = ndimage.uniform_filter(values.astype(np.float64), size=(1, rows, cols), mode="constant", cval=0.0,
                                  origin=(0, row_origin, col_origin))
    return np.rint(mean * rows * cols).astype(np.int64)


def anchor_quantities(em_et, had_et):
    """E2, H2, Ei, Hi and Ec of every anchor of columns 5 to 22, by crossing, row and column."""
    anchors = slice(ANCHOR_FIRST, ANCHOR_LAST + 1)
    e2 = box_sums(em_et, 2, 2, -1, -1)
    h2 = box_sums(had_et, 2, 2, -1, -1)
    ei = box_sums(em_et, 4, 4, -1, -1) - e2
    hi = box_sums(had_et, 4, 4, -1, -1) - h2

    # The two row pairs and the two column pairs of the core
    across = box_sums(em_et, 1, 2, 0, -1)
    down = box_sums(em_et, 2, 1, -1, 0)
    below = np.zeros_like(across)
    below[:, :-1] = across[:, 1:]
    right = np.zeros_like(down)
    right[:, :, :-1] = down[:, :, 1:]
    ec = np.maximum.reduce([across, below, down, right])
    return {name: value[:, :, anchors] for name, value in
            (("E2", e2), ("H2", h2), ("Ei", ei), ("Hi", hi), ("Ec", ec))}


def frame_crc(frame):
    payload = b"".join(int(frame[beat, lane]).to_bytes(8, "little") for beat in range(11) for lane in range(4))
    return zlib.crc32(payload)


def expected_frame(crossing, config, flags, sums, em_sat, had_sat, bad):
    """Beats 0 to 10 of the cluster frame by a search anchor by anchor, as lists of four lanes."""
    missing, mismatch, badcrc = flags
    e2, h2, ei, hi, ec = (sums[name].tolist() for name in ("E2", "H2", "Ei", "Hi", "Ec"))
    em_sat, had_sat, bad = em_sat.tolist(), had_sat.tolist(), bad.tolist()
    lane_error = [bool(missing[c] or mismatch[c] or badcrc[c] or missing[HAD_LANE0 + c] or mismatch[HAD_LANE0 + c]
                       or badcrc[HAD_LANE0 + c]) for c in range(COLUMNS)]

    def at(table, r, x):
        return table[r][x - ANCHOR_FIRST]

    def any_tower(flag, rows, cols):
        return any(flag[r][c] for r in rows for c in cols if 0 <= r < ROWS)

    egamma, tau = [], []
    for r in range(ROWS):
        for x in range(CORE_FIRST, CORE_LAST + 1):
            roi_sum = at(e2, r, x) + at(h2, r, x)
            if roi_sum < config.roi_thr:
                continue
            local_max = True
            for dr in (-1, 0, 1):
                for dx in (-1, 0, 1):
                    if (dr, dx) == (0, 0) or not 0 <= r + dr < ROWS:
                        continue
                    other = at(e2, r + dr, x + dx) + at(h2, r + dr, x + dx)
                    earlier = dr < 0 or (dr == 0 and dx < 0)
                    if (earlier and roi_sum <= other) or (not earlier and roi_sum < other):
                        local_max = False
            if not local_max:
                continue

            core_rows, core_cols = (r, r + 1), (x, x + 1)
            suspect = any_tower(bad, range(r - 1, r + 3), range(x - 1, x + 3)) or any(lane_error[x - 1 : x + 3])
            em_saturated = any_tower(em_sat, core_rows, core_cols)
            any_saturated = em_saturated or any_tower(had_sat, core_rows, core_cols)
            cluster_em = at(ec, r, x)
            if cluster_em >= config.eg_thr and at(h2, r, x) <= config.eg_had_veto:
                isolated = at(ei, r, x) <= config.eg_em_iso and at(hi, r, x) <= config.eg_had_iso
                egamma.append((cluster_em, r, x, isolated, em_saturated, suspect))
            cluster_tau = cluster_em + at(h2, r, x)
            if cluster_tau >= config.tau_thr:
                tau.append((cluster_tau, r, x, at(ei, r, x) <= config.tau_em_iso, any_saturated, suspect))

    beats = [[0] * 4 for _ in range(11)]
    beats[0][0] = crossing.xnum
    for lane, kind in ((1, missing), (2, mismatch), (3, badcrc)):
        beats[0][lane] = sum(1 << c for c in range(COLUMNS) if kind[c])
        beats[0][lane] |= sum(1 << (32 + c) for c in range(COLUMNS) if kind[HAD_LANE0 + c])
    counts = [len(egamma), sum(c[3] for c in egamma), len(tau), sum(c[3] for c in tau)]
    beats[1][0] = sum(count << (8 * k) for k, count in enumerate(counts))
    for kind, found in enumerate((egamma, tau)):
        ranked = sorted(found, key=lambda c: (-c[0], c[1], c[2]))[:LIST_LENGTH]
        for entry, (et, r, x, isolated, saturated, suspect) in enumerate(ranked):
            word = et | r << 13 | x << 19 | isolated << 24 | saturated << 25 | suspect << 26 | 1 << 27
            beats[2 + 2 * kind + entry // 8][(entry % 8) // 2] |= word << (32 * (entry % 2))
    return beats


def check(model, sample_size=256, log=None):
    """Compare the model's cluster path with this implementation; return the counts checked by name."""
    checked = {}
    count = len(model.live)
    if count <= sample_size:
        sample = set(range(count))
    else:
        sample = set(np.linspace(0, count - 1, sample_size).astype(int).tolist())

    searched = 0
    for part in model.cluster_parts:
        config = model.configs[model.live[part.chunk[0]].config]
        em_et, had_et, em_sat, had_sat, bad = conditioned(model.layers[part.chunk], config)
        for name, reference, value in (("EM ET", em_et, part.em_et), ("HAD ET", had_et, part.had_et)):
            if not np.array_equal(reference, value):
                local, row, col = np.argwhere(reference != value)[0]
                raise AssertionError(f"clusters: conditioned {name} differs at crossing {part.chunk[local]}, "
                                     f"row {row}, column {col}: {value[local, row, col]} against "
                                     f"{reference[local, row, col]}")

        sums = anchor_quantities(em_et, had_et)
        for name, reference in sums.items():
            value = getattr(part, name.lower())
            if not np.array_equal(reference, value):
                local, row, col = np.argwhere(reference != value)[0]
                raise AssertionError(f"clusters: {name} of the model and the uniform filter differ at crossing "
                                     f"{part.chunk[local]}, anchor ({row}, {col + ANCHOR_FIRST}): "
                                     f"{value[local, row, col]} against {reference[local, row, col]}")
        name = "E2, H2, Ei, Hi, Ec and layer ET against the uniform filter (crossing)"
        checked[name] = checked.get(name, 0) + len(part.chunk)

        # Search the sampled crossings anchor by anchor
        for local, index in enumerate(part.chunk):
            if index not in sample:
                continue
            flags = (model.missing[index], model.mismatch[index], model.badcrc[index])
            one = {name: value[local] for name, value in sums.items()}
            beats = expected_frame(model.live[index], config, flags, one, em_sat[local], had_sat[local], bad[local])
            frame = model.clu_out[index]
            for beat in range(11):
                for lane in range(4):
                    if int(frame[beat, lane]) != beats[beat][lane]:
                        raise AssertionError(f"clusters: crossing {index}, beat {beat}, lane {lane}: model "
                                             f"{int(frame[beat, lane]):016x} against {beats[beat][lane]:016x}")
            if not np.array_equal(frame[0], model.out[index, 0]):
                raise AssertionError(f"clusters: crossing {index}: beat 0 differs from the jet frame's")
            searched += 1
    checked["cluster frames by an anchor-by-anchor search (crossing)"] = searched
    if log:
        log(f"clu_check: searched {searched} crossings anchor by anchor")

    # CRC and the unused bits of beat 11
    for index in range(count):
        frame = model.clu_out[index]
        if int(frame[11, 0]) != frame_crc(frame) or frame[11, 1:].any():
            raise AssertionError(f"clusters: crossing {index}: beat 11 is {int(frame[11, 0]):016x}, zlib gives "
                                 f"{frame_crc(frame):08x}")
    checked["cluster frame CRCs recomputed with zlib (crossing)"] = count
    return checked
