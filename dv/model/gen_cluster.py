"""sandflat-jf cluster scenarios

Scenarios and their named seeds:

  clu_electron        100  isolated electrons, electrons with an EM or a
                           hadronic ring, each of the four EM pairs of a core
                           as the largest
  clu_photon_veto     101  photons beside hadronic energy in the core, H2 at,
                           one above and far above EG_HAD_VETO
  clu_tau             102  taus with a hadronic core, isolated and not, below
                           EG_THR so that they are no e/gamma
  clu_lone_tower      103  a lone tower at each of the four places of a 2x2
                           core, one RoI each
  clu_plateau         104  blocks of equal towers that give equal R on
                           neighbouring anchors, one RoI each
  clu_spacing         105  RoIs exactly 2 anchors apart in rows and columns
  clu_dense           106  16 RoIs in one group, in groups 0, 4 and 9, and
                           in every group of one crossing (160 of each list)
  clu_overflow        107  more than 12 candidates of each list, ties at
                           list places 12 and 13
  clu_thresholds      108  each of the nine cluster thresholds at its value
                           and one past it, in three sets swapped at markers
  clu_edges           109  anchors 5, 6, 21 and 22, towers on rows 0, 1, 38
                           and 39
  clu_saturated       110  saturated towers of either layer in a core and in
                           a ring
  clu_bad             111  bad towers of either layer in a ring, in a core
                           and one tower outside the window
  clu_layer_errors    112  one layer's lane missing, mismatched or with a
                           bad CRC while the other is good, at every offset of
                           the cluster reach and beyond; jets made suspect by
                           a hadronic lane
  clu_layer_sums      113  EM + HAD at 1022, 1023 and above, a layer at 1023
                           alone, saturated jets from unsaturated layers
  clu_swap_badcrc     114  cluster thresholds swapped at markers while an EM
                           and a hadronic lane send bad CRCs
  clu_reset           115  resets in traffic cutting both frames, an APB read
                           of a cluster threshold in the first clock after each
  clu_random          116  random two-layer physics with jets, electrons,
                           taus, pileup and saturated towers at several
                           occupancies, random thresholds swapped at markers,
                           one-layer lane errors (K, default 360)
  clu_full_occupancy  117  full occupancy in both layers, clusters and jets in
                           every group of every crossing (K, default 10000)
"""

import os
import subprocess
import sys
import tempfile

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_scenario as gs  # noqa: E402
import sfj_events  # noqa: E402
import sfj_model  # noqa: E402
from gen_scenario import (CTRL, EG_EM_ISO, EG_HAD_ISO, EG_HAD_VETO, EG_THR, NOISE_EM,  # noqa: E402
                          NOISE_HAD, NOISE_THR, ORBIT_LEN, ROI_THR, STATUS, SWAP_REQ, TAU_EM_ISO, TAU_THR)
from check_chip import EG, LIST_NAMES, TAU  # noqa: E402
from check_chip import cluster_reference as reference  # noqa: E402
from sfj_events import COLUMNS, HAD_LANE0, ROWS  # noqa: E402

CORE_FIRST = 6
CORE_LAST = 21
LIST_LENGTH = 12
GROUP_ROWS = 4
SATURATED = 0x3FF
BAD = 1 << 10
NAMES = {NOISE_EM: "NOISE_EM", NOISE_HAD: "NOISE_HAD", ROI_THR: "ROI_THR", EG_THR: "EG_THR",
         EG_HAD_VETO: "EG_HAD_VETO", EG_EM_ISO: "EG_EM_ISO", EG_HAD_ISO: "EG_HAD_ISO", TAU_THR: "TAU_THR",
         TAU_EM_ISO: "TAU_EM_ISO"}
# Thresholds of most directed cases: every cut well below the deposits, isolation at 30
DIRECTED = {NOISE_EM: 0, NOISE_HAD: 0, ROI_THR: 20, EG_THR: 20, EG_HAD_VETO: 20, EG_EM_ISO: 30, EG_HAD_ISO: 30,
            TAU_THR: 20, TAU_EM_ISO: 30}


def ranked(result, which):
    """Candidates of one list, best first: higher ET, then lower row, then lower column."""
    entries = [(row, x) + value for (kind, row, x), value in result.items() if kind == which]
    return sorted(entries, key=lambda e: (-e[2], e[0], e[1]))


def expected_lists(result):
    """Counts (e/gamma, isolated, tau, isolated) and the two lists of 12 as the frame carries them."""
    counts = []
    lists = []
    for which in (EG, TAU):
        entries = ranked(result, which)
        counts += [len(entries), sum(1 for e in entries if e[3])]
        lists.append(entries[:LIST_LENGTH])
    return counts, lists


# Cluster frames

def lane_word(beat_lanes, lane):
    return int(beat_lanes[lane])


def decode(frame):
    """Counts and lists of a cluster frame given as 12 beats of 4 lanes."""
    counts_word = lane_word(frame[1], 0)
    counts = [(counts_word >> (8 * k)) & 0xFF for k in range(4)]
    lists = []
    for which in (EG, TAU):
        entries = []
        for entry in range(LIST_LENGTH):
            word = (lane_word(frame[2 + 2 * which + entry // 8], (entry % 8) // 2) >> (32 * (entry % 2))) & 0xFFFFFFFF
            if word >> 27 & 1:
                entries.append(((word >> 13) & 0x3F, (word >> 19) & 0x1F, word & 0x1FFF, bool(word >> 24 & 1),
                                bool(word >> 25 & 1), bool(word >> 26 & 1)))
        lists.append(entries)
    return counts, lists


def lane_errors(frame):
    """Zeroed or bad-CRC flags per layer and column from beat 0 of a frame."""
    flags = lane_word(frame[0], 1) | lane_word(frame[0], 2) | lane_word(frame[0], 3)
    return [[bool(flags >> (32 * layer + c) & 1) for c in range(COLUMNS)] for layer in range(2)]


def model_thresholds(config):
    return {NOISE_EM: config.noise_em, NOISE_HAD: config.noise_had, ROI_THR: config.roi_thr, EG_THR: config.eg_thr,
            EG_HAD_VETO: config.eg_had_veto, EG_EM_ISO: config.eg_em_iso, EG_HAD_ISO: config.eg_had_iso,
            TAU_THR: config.tau_thr, TAU_EM_ISO: config.tau_em_iso}


class Crossing:
    """One live crossing of the model with the reference's view of it."""

    def __init__(self, model, index):
        live = model.live[index]
        self.index = index
        self.start = live.start
        self.xnum = live.xnum
        config = model.configs[live.config]
        self.thresholds = model_thresholds(config)
        self.em = model.layers[index, 0].astype(np.int64)
        self.had = model.layers[index, 1].astype(np.int64)
        self.frame = model.clu_out[index]
        self.errors = lane_errors(self.frame)
        self.result, self.q, self.rois = reference(self.em, self.had, self.thresholds, self.errors, config.mask)
        self.counts, self.lists = decode(self.frame)
        self.jets = model.results[index]

    def where(self):
        return f"crossing {self.xnum} issued in clock {self.start}"

    def disagreements(self):
        counts, lists = expected_lists(self.result)
        problems = []
        if counts != self.counts:
            problems.append(f"{self.where()}: counts {self.counts} in the model's frame, {counts} by the reference")
        for which in (EG, TAU):
            if lists[which] != self.lists[which]:
                problems.append(f"{self.where()}: {LIST_NAMES[which]} list {self.lists[which]} in the model's frame, "
                                f"{lists[which]} by the reference")
        return problems

    def candidate(self, which, row, x):
        """(ET, isolated, saturated, suspect) of a listed candidate, or None when it is not listed."""
        for entry in self.lists[which]:
            if entry[:2] == (row, x):
                return entry[2:]
        return None


def run_model(path, log=print):
    log(f"gen_cluster: running the model on {path}")
    return sfj_model.Model(sfj_events.read(path), log=lambda text: None).run()


def crossings_of(model):
    return [Crossing(model, index) for index in range(len(model.live))]


# Stimulus helpers on EM and hadronic planes (rows by 28 columns of tower words)

def planes():
    return np.zeros((ROWS, COLUMNS), np.int64), np.zeros((ROWS, COLUMNS), np.int64)


def layered(em, had):
    return np.concatenate([em, had], axis=1)


def put(plane, cells):
    for (row, col), value in cells.items():
        plane[row, col] = value


def core_block(plane, row, col, values):
    """Towers (r, x), (r, x+1), (r+1, x), (r+1, x+1) of the core at anchor (row, col)."""
    for (dr, dx), value in zip(((0, 0), (0, 1), (1, 0), (1, 1)), values):
        plane[row + dr, col + dx] = value


def threshold_pairs(values):
    return [(addr, values[addr]) for addr in sorted(values)]


def directed(sc, seed, cases, thresholds=DIRECTED, extra=(), pre=2, orbit_len=3564):
    """Lock after the thresholds are swapped in and send one crossing per case: (em, had, text)."""
    pairs = list(extra) + threshold_pairs(thresholds)
    lock = gs.slots_for(pairs) if pairs else pre
    sc.__init__(sc.name, seed, lock + len(cases) + 2, layered=True)
    if pairs:
        gs.configure_at_lock(sc, pairs, lock)
    sc.mark(lock)
    sc.number(lock, orbit_len)
    for k, (em, had, text) in enumerate(cases):
        sc.set_towers(lock + k, layered(em, had))
        if text:
            sc.note(lock + k, text)
    return lock


# Directed scenarios

def scenario_clu_electron(sc, crossings):
    cases = []
    em, had = planes()
    core_block(em, 4, 8, (120, 80, 60, 40))
    core_block(em, 12, 13, (200, 0, 0, 0))
    core_block(em, 20, 18, (90, 90, 90, 90))
    core_block(em, 30, 9, (300, 1, 1, 0))
    cases.append((em, had, "isolated electrons, no ring in either layer"))
    em, had = planes()
    core_block(em, 4, 8, (120, 80, 60, 40))
    put(em, {(3, 7): 31})
    core_block(em, 12, 13, (200, 0, 0, 5))
    put(had, {(14, 15): 31})
    core_block(em, 20, 18, (90, 90, 90, 90))
    put(em, {(19, 17): 10, (22, 20): 10, (21, 17): 10})
    put(had, {(19, 20): 30})
    cases.append((em, had, "electrons with an EM ring of 31, a hadronic ring of 31, and rings at EG_EM_ISO and EG_HAD_ISO"))

    # Each pair of the core as Ec: top row, bottom row, left column, right column
    em, had = planes()
    core_block(em, 4, 8, (100, 90, 10, 5))
    core_block(em, 12, 13, (10, 5, 100, 90))
    core_block(em, 20, 8, (100, 10, 90, 5))
    core_block(em, 28, 13, (10, 100, 5, 90))
    cases.append((em, had, "Ec from the lower row, the upper row, the lower column and the upper column of a core"))
    directed(sc, gs.SEEDS["clu_electron"], cases)


def confirm_clu_electron(sc, crossings):
    found = []
    for c in crossings:
        for (which, row, x), (et, isolated, _, _) in c.result.items():
            if which != EG:
                continue
            q = {name: int(values[row, x]) for name, values in c.q.items()}
            if isolated and q["Ei"] == 0 and q["Hi"] == 0:
                found.append("isolated electron")
            if isolated and q["Ei"] == c.thresholds[EG_EM_ISO] and q["Hi"] == c.thresholds[EG_HAD_ISO]:
                found.append("electron with both rings at their isolation thresholds")
            if not isolated and q["Ei"] > c.thresholds[EG_EM_ISO]:
                found.append("electron not isolated by its EM ring")
            if not isolated and q["Hi"] > c.thresholds[EG_HAD_ISO] and q["Ei"] <= c.thresholds[EG_EM_ISO]:
                found.append("electron not isolated by its hadronic ring")
            e = c.em
            pairs = [e[row, x] + e[row, x + 1], e[row + 1, x] + e[row + 1, x + 1], e[row, x] + e[row + 1, x],
                     e[row, x + 1] + e[row + 1, x + 1]]
            if et < q["E2"] and pairs.count(et) == 1:
                found.append(f"Ec from pair {pairs.index(et)} of the core")
    return found, ["isolated electron", "electron with both rings at their isolation thresholds",
                   "electron not isolated by its EM ring", "electron not isolated by its hadronic ring"] + [
                   f"Ec from pair {p} of the core" for p in range(4)]


def scenario_clu_photon_veto(sc, crossings):
    cases = []
    for had_core in ((20, 0, 0, 0), (21, 0, 0, 0), (0, 5, 8, 8), (300, 0, 0, 0)):
        em, had = planes()
        for row, col in ((6, 9), (18, 15), (30, 10)):
            core_block(em, row, col, (150, 100, 0, 0))
            core_block(had, row, col, had_core)
        cases.append((em, had, f"photons with hadronic core towers {had_core}, EG_HAD_VETO 20"))
    em, had = planes()
    core_block(em, 10, 12, (150, 100, 0, 5))
    put(had, {(12, 11): 200, (12, 14): 200})
    cases.append((em, had, "a photon with 400 of hadronic energy in its ring only, not vetoed"))
    directed(sc, gs.SEEDS["clu_photon_veto"], cases)


def confirm_clu_photon_veto(sc, crossings):
    found = []
    for c in crossings:
        for row, x in zip(*np.nonzero(c.rois)):
            q = {name: int(values[row, x]) for name, values in c.q.items()}
            if not CORE_FIRST <= x <= CORE_LAST or q["Ec"] < c.thresholds[EG_THR]:
                continue
            listed = c.candidate(EG, row, x) is not None
            veto = c.thresholds[EG_HAD_VETO]
            if q["H2"] == veto and listed:
                found.append("H2 at EG_HAD_VETO kept")
            if q["H2"] == veto + 1 and not listed and c.candidate(TAU, row, x) is not None:
                found.append("H2 one above EG_HAD_VETO vetoed, still a tau")
            if q["H2"] > 10 * veto and not listed:
                found.append("H2 far above EG_HAD_VETO vetoed")
            if q["H2"] == 0 and q["Hi"] > veto and listed:
                found.append("hadronic ring above EG_HAD_VETO not vetoed")
    return found, ["H2 at EG_HAD_VETO kept", "H2 one above EG_HAD_VETO vetoed, still a tau",
                   "H2 far above EG_HAD_VETO vetoed", "hadronic ring above EG_HAD_VETO not vetoed"]


def scenario_clu_tau(sc, crossings):
    cases = []
    em, had = planes()
    for row, col, em_core, had_core in ((4, 8, (10, 5, 0, 0), (200, 150, 100, 50)),
                                        (12, 14, (0, 0, 0, 0), (300, 0, 0, 0)),
                                        (22, 9, (15, 3, 0, 0), (80, 80, 80, 80)),
                                        (32, 17, (60, 40, 0, 0), (250, 100, 0, 0))):
        core_block(em, row, col, em_core)
        core_block(had, row, col, had_core)
    cases.append((em, had, "isolated taus with a hadronic core, EM below EG_THR or above it"))
    em, had = planes()
    core_block(em, 4, 8, (10, 5, 0, 0))
    core_block(had, 4, 8, (200, 150, 100, 50))
    put(em, {(3, 7): 31})
    core_block(em, 12, 14, (12, 0, 0, 0))
    core_block(had, 12, 14, (300, 0, 0, 10))
    put(em, {(14, 16): 30})
    put(had, {(14, 13): 200})
    cases.append((em, had, "taus with an EM ring of 31 (not isolated) and of 30 beside a hadronic ring (isolated)"))
    directed(sc, gs.SEEDS["clu_tau"], cases)


def confirm_clu_tau(sc, crossings):
    found = []
    for c in crossings:
        for (which, row, x), (et, isolated, _, _) in c.result.items():
            if which != TAU:
                continue
            q = {name: int(values[row, x]) for name, values in c.q.items()}
            if q["H2"] > q["E2"] and (EG, row, x) not in c.result:
                found.append("tau with a hadronic core and no e/gamma")
            if q["H2"] > 0 and isolated and q["Ei"] == c.thresholds[TAU_EM_ISO] and q["Hi"] > 0:
                found.append("isolated tau, EM ring at TAU_EM_ISO, hadronic ring ignored")
            if not isolated and q["Ei"] == c.thresholds[TAU_EM_ISO] + 1:
                found.append("tau not isolated, EM ring one above TAU_EM_ISO")
            if et == q["Ec"] + q["H2"] and q["Ec"] > 0 and q["H2"] > 0:
                found.append("tau ET from both layers")
    return found, ["tau with a hadronic core and no e/gamma", "isolated tau, EM ring at TAU_EM_ISO, hadronic ring ignored",
                   "tau not isolated, EM ring one above TAU_EM_ISO", "tau ET from both layers"]


LONE_PLACES = [(5, 8), (5, 14), (11, 19), (17, 10), (23, 16), (29, 7), (35, 13), (35, 20)]


def scenario_clu_lone_tower(sc, crossings):
    cases = []
    for dr, dx in ((0, 0), (0, 1), (1, 0), (1, 1)):
        for layer in ("EM", "hadronic"):
            em, had = planes()
            plane = em if layer == "EM" else had
            for n, (row, col) in enumerate(LONE_PLACES):
                plane[row + dr, col + dx] = 100 + 50 * n
            cases.append((em, had, f"lone {layer} towers at place ({dr},{dx}) of the 2x2 from anchors {LONE_PLACES}"))
    directed(sc, gs.SEEDS["clu_lone_tower"], cases)


def confirm_clu_lone_tower(sc, crossings):
    found = []
    for c in crossings:
        for plane, layer in ((c.em, "EM"), (c.had, "hadronic")):
            for row, col in zip(*np.nonzero(plane & 0x3FF)):
                place = [(int(row - r), int(col - x)) for r, x in LONE_PLACES if 0 <= row - r <= 1 and 0 <= col - x <= 1]
                # The earliest anchor whose core holds the tower is the one RoI
                expected = (row - 1, col - 1)
                near = [(r, x) for r, x in zip(*np.nonzero(c.rois)) if abs(r - row) <= 2 and abs(x - col) <= 2]
                which = EG if layer == "EM" else TAU
                if near != [expected]:
                    found.append(f"problem: {c.where()}: lone {layer} tower at ({row},{col}) gives RoIs {near}")
                elif c.candidate(which, *expected) is None:
                    found.append(f"problem: {c.where()}: lone {layer} tower at ({row},{col}) is not listed at {expected}")
                elif place:
                    found.append(f"one RoI for a lone {layer} tower at place {place[0]}")
    return found, [f"one RoI for a lone {layer} tower at place {(dr, dx)}" for layer in ("EM", "hadronic")
                   for dr in (0, 1) for dx in (0, 1)]


def scenario_clu_plateau(sc, crossings):
    cases = []
    for rows, cols, value in ((2, 3, 50), (3, 2, 50), (3, 3, 40), (2, 4, 30), (1, 3, 100), (3, 1, 100)):
        em, had = planes()
        for row, col in ((5, 9), (17, 14), (29, 8)):
            em[row : row + rows, col : col + cols] = value
        had[29 : 29 + rows, 16 : 16 + cols] = value
        cases.append((em, had, f"{rows}x{cols} blocks of {value}, equal R on neighbouring anchors"))
    directed(sc, gs.SEEDS["clu_plateau"], cases)


def plateaus(c):
    """RoIs whose equal-R neighbours (the plateau) hold no other RoI, with the plateau size."""
    values = c.q["R"]
    result = []
    for row, x in zip(*np.nonzero(c.rois)):
        if not CORE_FIRST <= x <= CORE_LAST:
            continue
        group = {(row, x)}
        frontier = [(row, x)]
        while frontier:
            r, y = frontier.pop()
            for dr in (-1, 0, 1):
                for dx in (-1, 0, 1):
                    rr, yy = r + dr, y + dx
                    if 0 <= rr < ROWS and 0 <= yy < COLUMNS - 1 and (rr, yy) not in group and values[rr, yy] == values[row, x]:
                        group.add((rr, yy))
                        frontier.append((rr, yy))
        others = [p for p in group if c.rois[p] and p != (row, x)]
        if len(group) > 1 and not others and min(group) == (row, x):
            result.append((row, x, len(group)))
    return result


def confirm_clu_plateau(sc, crossings):
    found = []
    for c in crossings:
        for row, x, size in plateaus(c):
            if c.candidate(EG, row, x) is not None or c.candidate(TAU, row, x) is not None:
                found.append(f"plateau of {size if size < 4 else '4+'} anchors with one RoI at its first")
    return found, ["plateau of 2 anchors with one RoI at its first", "plateau of 3 anchors with one RoI at its first",
                   "plateau of 4+ anchors with one RoI at its first"]


def lattice(group_rows, columns=range(7, 22, 2), first=100, step=7, plane=None):
    """Towers one row and column beyond every anchor of a 2-apart lattice, rising in raster order."""
    plane = np.zeros((ROWS, COLUMNS), np.int64) if plane is None else plane
    value = first
    for row in group_rows:
        for col in columns:
            plane[row, col] = value
            value += step
    return plane


def scenario_clu_spacing(sc, crossings):
    cases = []
    em, had = planes()
    lattice((9, 11), range(9, 16, 2), plane=em)
    cases.append((em, had, "EM towers 2 apart in rows 9 and 11, columns 9 to 15, rising: RoIs 2 apart"))
    em, had = planes()
    lattice((21, 23, 25), range(13, 18, 2), 60, 11, plane=had)
    cases.append((em, had, "hadronic towers 2 apart in rows 21 to 25, rising: RoIs 2 apart across a group boundary"))
    em, had = planes()
    lattice((1, 3), (7, 9), plane=em)
    lattice((37, 39), (19, 21), plane=em)
    cases.append((em, had, "EM towers 2 apart on rows 1 and 3, 37 and 39"))
    directed(sc, gs.SEEDS["clu_spacing"], cases)


def confirm_clu_spacing(sc, crossings):
    found = []
    for c in crossings:
        listed = {(row, x) for row, x, *_ in c.lists[EG] + c.lists[TAU]}
        for row, x in listed:
            if (row, x + 2) in listed and not c.rois[row, x + 1]:
                found.append("RoIs 2 anchors apart in a row")
            if (row + 2, x) in listed and not c.rois[row + 1, x]:
                found.append("RoIs 2 anchors apart in a column")
                if row // GROUP_ROWS != (row + 2) // GROUP_ROWS:
                    found.append("RoIs 2 anchors apart across a group boundary")
            if (row + 2, x + 2) in listed:
                found.append("RoIs 2 anchors apart on a diagonal")
    return found, ["RoIs 2 anchors apart in a row", "RoIs 2 anchors apart in a column",
                   "RoIs 2 anchors apart across a group boundary", "RoIs 2 anchors apart on a diagonal"]


def dense_group(group, plane, first=100, step=7):
    return lattice((4 * group + 1, 4 * group + 3), plane=plane, first=first, step=step)


def scenario_clu_dense(sc, crossings):
    cases = []
    for group, layer in ((0, "EM"), (4, "hadronic"), (9, "EM")):
        em, had = planes()
        dense_group(group, em if layer == "EM" else had)
        cases.append((em, had, f"16 RoIs in group {group} from {layer} towers"))
    em, had = planes()
    lattice(range(1, ROWS, 2), plane=em, first=20, step=6)
    cases.append((em, had, "16 RoIs in every group: 160 candidates of each list"))
    em, had = planes()
    dense_group(6, em)
    dense_group(6, had, first=50, step=3)
    cases.append((em, had, "16 RoIs in group 6 from towers in both layers"))
    directed(sc, gs.SEEDS["clu_dense"], cases)


def confirm_clu_dense(sc, crossings):
    found = []
    for c in crossings:
        groups = np.zeros(ROWS // GROUP_ROWS, int)
        for row, x in zip(*np.nonzero(c.rois[:, CORE_FIRST : CORE_LAST + 1])):
            groups[row // GROUP_ROWS] += 1
        if groups.max() > 16:
            found.append(f"problem: {c.where()}: {groups.max()} RoIs in one group")
        for group in np.flatnonzero(groups == 16):
            if c.counts[0] >= 16 and c.counts[2] >= 16:
                found.append("16 RoIs in one group, each a candidate of both lists")
        if (groups == 16).all() and c.counts[0] == 160 and c.counts[2] == 160:
            found.append("160 candidates of each list in a crossing")
    return found, ["16 RoIs in one group, each a candidate of both lists", "160 candidates of each list in a crossing"]


def scenario_clu_overflow(sc, crossings):
    rng = np.random.default_rng(gs.SEEDS["clu_overflow"])
    cases = []
    places = [(row, col) for row in range(1, ROWS, 5) for col in (8, 12, 16, 20)]
    em, had = planes()
    for n, (row, col) in enumerate(places):
        core_block(em, row, col, (40 + 13 * n, 0, 0, 0))
        core_block(had, row, col, (0, 5 * (n % 3), 0, 0))
    cases.append((em, had, f"{len(places)} clusters, each a candidate of both lists"))

    # Ties at list places 12 and 13, across groups and within one
    for tied, text in (((14, 22), "across groups 4 and 6"), ((12, 13), "in group 3, by phi")):
        em, had = planes()
        for n, (row, col) in enumerate(places):
            value = 400 + n if n < 11 else (300 if n in tied else 100 + n)
            core_block(em, row, col, (value, 0, 0, 0))
            core_block(had, row, col, (0, 0, 0, 10))
        cases.append((em, had, f"eleven leaders, a tie {text} at list places 12 and 13, more below"))
    em, had = planes()
    em += rng.poisson(1.0, em.shape)
    for row, col in places:
        core_block(em, row, col, tuple(int(v) for v in rng.integers(30, 400, 4)))
        core_block(had, row, col, tuple(int(v) for v in rng.integers(0, 60, 4)))
    cases.append((em, had, "random clusters over EM pileup"))
    directed(sc, gs.SEEDS["clu_overflow"], cases)


def confirm_clu_overflow(sc, crossings):
    found = []
    for c in crossings:
        if c.counts[0] > LIST_LENGTH:
            found.append("more than 12 e/gamma candidates")
        if c.counts[2] > LIST_LENGTH:
            found.append("more than 12 tau candidates")
        for which in (EG, TAU):
            entries = ranked(c.result, which)
            if len(entries) > LIST_LENGTH and entries[LIST_LENGTH - 1][2] == entries[LIST_LENGTH][2]:
                first, second = entries[LIST_LENGTH - 1], entries[LIST_LENGTH]
                kind = "in a group" if first[0] // GROUP_ROWS == second[0] // GROUP_ROWS else "across groups"
                found.append(f"{LIST_NAMES[which]} tie {kind} at list places 12 and 13")
    return found, ["more than 12 e/gamma candidates", "more than 12 tau candidates"] + [
        f"{name} tie {kind} at list places 12 and 13" for name in LIST_NAMES for kind in ("across groups", "in a group")]


# Thresholds at their values and one past, over three sets swapped at markers
# In every set TAU_THR is at most ROI_THR, so that an RoI at ROI_THR is a tau,
# and every isolation and veto threshold is 0 or at least the noise cut of
# its layer, so that a ring or a core can sum to it.
THRESHOLD_SETS = [
    {NOISE_EM: 50, NOISE_HAD: 40, ROI_THR: 120, EG_THR: 90, EG_HAD_VETO: 45, EG_EM_ISO: 60, EG_HAD_ISO: 45,
     TAU_THR: 110, TAU_EM_ISO: 70},
    {NOISE_EM: 1, NOISE_HAD: 1, ROI_THR: 60, EG_THR: 200, EG_HAD_VETO: 0, EG_EM_ISO: 0, EG_HAD_ISO: 0,
     TAU_THR: 50, TAU_EM_ISO: 0},
    {NOISE_EM: 300, NOISE_HAD: 250, ROI_THR: 1500, EG_THR: 1200, EG_HAD_VETO: 1000, EG_EM_ISO: 600,
     EG_HAD_ISO: 900, TAU_THR: 1400, TAU_EM_ISO: 700},
]
CLUSTER_PLACES = [(2, 8), (2, 15), (9, 11), (9, 18), (16, 7), (16, 14), (23, 10), (23, 17), (30, 8), (30, 15),
                  (36, 11), (36, 18)]
AT_MOST = (EG_HAD_VETO, EG_EM_ISO, EG_HAD_ISO, TAU_EM_ISO)


def pair(value):
    """Towers of the upper core row that sum to value, each at most 1023 and neither small.

    A value that fits one tower goes to the upper corner, so that the
    anchor is the earliest one to hold it.
    """
    if value <= SATURATED:
        return {(1, 1): value}
    return {(1, 0): value - value // 2, (1, 1): value // 2}


def threshold_cases(t):
    """Clusters at each threshold and one past it: (threshold, past, EM towers, hadronic towers).

    Towers are given by their offset from the anchor. The core's energy is
    in its upper row, so that no earlier anchor holds all of it, and rings
    are in the row below the core. A cluster of a threshold passes every
    other cut, and the one past it sits on the other side of that threshold
    alone.
    """
    cases = []
    for past in (0, 1):
        # A core tower at the noise cut, or one below it, in the tau's Ec or H2
        for threshold in (NOISE_EM, NOISE_HAD):
            level = t[threshold] - past
            if level < 1:
                continue
            cut = {(1, 0): SATURATED, (1, 1): level}
            other = {(1, 1): SATURATED}
            cases.append((threshold, past) + ((cut, other) if threshold == NOISE_EM else (other, cut)))

        # R, Ec and Tc at their thresholds, a diagonal core tower raising R to ROI_THR where needed
        for threshold in (ROI_THR, EG_THR, TAU_THR):
            value = t[threshold] - past
            em = pair(value)
            if threshold != ROI_THR and t[ROI_THR] > value:
                em[0, 0] = max(t[ROI_THR] - value, t[NOISE_EM])
            cases.append((threshold, past, em, {}))

        # H2 at the veto, rings at the isolation thresholds, beside a core that passes every other cut
        core = pair(max(t[EG_THR], t[ROI_THR], t[TAU_THR]) + 10)
        for threshold in AT_MOST:
            value = t[threshold] + past
            if not value:
                cases.append((threshold, past, dict(core), {}))
                continue
            towers = {(1, 0): value} if threshold == EG_HAD_VETO else {(-1, 0): value}
            if threshold in (EG_EM_ISO, TAU_EM_ISO):
                cases.append((threshold, past, {**core, **towers}, {}))
            else:
                cases.append((threshold, past, dict(core), towers))
    return cases


def place_threshold_case(em, had, row, col, case):
    _, _, em_towers, had_towers = case
    for (dr, dx), value in em_towers.items():
        em[row + dr, col + dx] = value
    for (dr, dx), value in had_towers.items():
        had[row + dr, col + dx] = value


def moved(thresholds, threshold, past):
    """The thresholds with one moved by one step, so that the case would fall on the other side."""
    step = 1 if (threshold not in AT_MOST) != bool(past) else -1
    return {**thresholds, threshold: thresholds[threshold] + step}


THRESHOLD_INTENT = []


def scenario_clu_thresholds(sc, crossings):
    orbit = 12
    first = THRESHOLD_SETS[0]
    pairs = [(ORBIT_LEN, orbit)] + threshold_pairs(first)
    lock = gs.slots_for(pairs)
    sc.__init__(sc.name, gs.SEEDS["clu_thresholds"], lock + len(THRESHOLD_SETS) * orbit + 2, layered=True)
    gs.configure_at_lock(sc, pairs, lock)
    sc.swen(lock + 1, 0)
    sc.mark(lock)
    sc.number(lock, orbit)
    THRESHOLD_INTENT.clear()
    for n, values in enumerate(THRESHOLD_SETS):
        marker = lock + n * orbit
        if n:
            sc.mark(marker)
            clock = sc.writes(sc.clock(marker - orbit + 5), threshold_pairs(values))
            sc.write(sc.free(clock), CTRL, SWAP_REQ)
            sc.swen(marker - 1, 1)
            sc.swen(marker + 1, 0)
            sc.note(marker, f"threshold set {n} swapped in")
        cases = threshold_cases(values)
        for first_case in range(0, len(cases), len(CLUSTER_PLACES)):
            slot = marker + 2 + first_case // len(CLUSTER_PLACES)
            em, had = planes()
            for place, case in zip(CLUSTER_PLACES, cases[first_case : first_case + len(CLUSTER_PLACES)]):
                place_threshold_case(em, had, place[0], place[1], case)
                THRESHOLD_INTENT.append((sc.clock(slot), n, place, case[0], case[1]))
            sc.set_towers(slot, layered(em, had))
            sc.note(slot, f"set {n}: thresholds at their values and one past")
    sc.mark(lock + len(THRESHOLD_SETS) * orbit)
    sc.read(sc.free(sc.clock(lock + 2 * orbit + 6)), ROI_THR)


def outcome(result, row, col):
    return result.get((EG, row, col)), result.get((TAU, row, col))


def confirm_clu_thresholds(sc, crossings):
    by_start = {c.start: c for c in crossings}
    found = []
    for start, n, (row, col), threshold, past in THRESHOLD_INTENT:
        c = by_start.get(start)
        side = "one past" if past else "at"
        if c is None:
            found.append(f"problem: the crossing issued in clock {start} is not live")
        elif c.thresholds != THRESHOLD_SETS[n]:
            found.append(f"problem: {c.where()} does not use threshold set {n}")
        elif outcome(c.result, row, col) == (None, None) and not (threshold in (ROI_THR, EG_THR, TAU_THR) and past):
            found.append(f"problem: {c.where()}: set {n}, no candidate for {NAMES[threshold]} {side} its value "
                         f"at ({row},{col})")
        else:
            other = reference(c.em, c.had, moved(c.thresholds, threshold, past), c.errors)[0]
            if outcome(other, row, col) == outcome(c.result, row, col):
                found.append(f"problem: {c.where()}: set {n}, the cluster at ({row},{col}) is not on the edge of "
                             f"{NAMES[threshold]}")
            else:
                found.append(f"{NAMES[threshold]} {side} its value")
    required = [f"{name} {side} its value" for name in NAMES.values() for side in ("at", "one past")]
    found += [f"{text} in two sets or more" for text in required if found.count(text) >= 2]
    return found, [f"{text} in two sets or more" for text in required]


def scenario_clu_edges(sc, crossings):
    cases = []
    em, had = planes()
    core_block(em, 6, 5, (100, 100, 0, 0))
    core_block(em, 14, 6, (100, 100, 0, 0))
    core_block(em, 22, 21, (100, 100, 0, 0))
    core_block(em, 30, 22, (100, 100, 0, 0))
    cases.append((em, had, "clusters on anchors 5, 6, 21 and 22"))
    em, had = planes()
    put(em, {(6, 6): 150, (14, 22): 150, (22, 5): 150, (30, 23): 150})
    put(had, {(6, 14): 150})
    cases.append((em, had, "lone towers on columns 6, 22, 5 and 23"))
    em, had = planes()
    put(em, {(0, 9): 120, (39, 14): 120, (1, 17): 130, (38, 19): 130})
    put(had, {(0, 12): 20, (39, 11): 140})
    cases.append((em, had, "towers on rows 0, 1, 38 and 39"))
    em, had = planes()
    core_block(em, 0, 9, (80, 80, 80, 80))
    put(em, {(2, 10): 20})
    core_block(em, 38, 15, (80, 80, 80, 80))
    put(had, {(37, 14): 20})
    cases.append((em, had, "clusters with their core on rows 0 and 1 and on rows 38 and 39, rings cut by the edge"))
    directed(sc, gs.SEEDS["clu_edges"], cases)


def confirm_clu_edges(sc, crossings):
    found = []
    for c in crossings:
        listed = {(row, x) for row, x, *_ in c.lists[EG] + c.lists[TAU]}
        for row, x in zip(*np.nonzero(c.rois)):
            if x in (5, 22) and (row, x) not in listed:
                found.append(f"RoI on halo anchor {x} not listed")
            if x in (6, 21) and (row, x) in listed:
                found.append(f"RoI on anchor {x} listed")
            if row == 0 and (row, x) in listed:
                found.append("RoI on row 0 listed")
            if row == ROWS - 2 and (row, x) in listed and (c.em[ROWS - 1, x : x + 2].any() or c.had[ROWS - 1, x : x + 2].any()):
                found.append("RoI on row 38 holding row 39")
        for x in (6,):
            if c.em[6, 6] or c.had[6, 6]:
                if c.rois[5, 5] and not any(row in (5, 6) for row, y in listed if y == 6):
                    found.append("lone tower on column 6 taken by halo anchor 5")
        if c.em[14, 22] and (13, 21) in listed:
            found.append("lone tower on column 22 reported at anchor 21")
        if c.rois[ROWS - 1].any():
            found.append("problem: an RoI on anchor row 39")
    return found, ["RoI on halo anchor 5 not listed", "RoI on halo anchor 22 not listed", "RoI on anchor 6 listed",
                   "RoI on anchor 21 listed", "RoI on row 0 listed", "RoI on row 38 holding row 39",
                   "lone tower on column 6 taken by halo anchor 5", "lone tower on column 22 reported at anchor 21"]


def scenario_clu_saturated(sc, crossings):
    cases = []
    # A saturated ring tower beside a core of 4000, so that the cluster keeps its RoI
    em, had = planes()
    core_block(em, 4, 8, (SATURATED, 50, 0, 0))
    core_block(em, 12, 14, (1000, 1000, 0, 0))
    core_block(had, 12, 14, (0, 0, 0, SATURATED))
    core_block(em, 20, 9, (1000, 1000, 1000, 1000))
    put(em, {(19, 8): SATURATED})
    core_block(em, 28, 16, (1000, 1000, 1000, 1000))
    put(had, {(30, 18): SATURATED})
    cases.append((em, had, "saturated EM and hadronic towers in a core and in a ring"))
    em, had = planes()
    core_block(em, 8, 10, (SATURATED, SATURATED, SATURATED, SATURATED))
    core_block(had, 8, 10, (SATURATED, SATURATED, SATURATED, SATURATED))
    core_block(em, 24, 15, (1022, 1022, 0, 0))
    cases.append((em, had, "a core saturated in both layers (R 8184, Ec 2046, Tc 6138), a core of 1022"))
    directed(sc, gs.SEEDS["clu_saturated"], cases, {**DIRECTED, EG_HAD_VETO: 0xFFF})


def confirm_clu_saturated(sc, crossings):
    found = []
    for c in crossings:
        for (which, row, x), (et, _, saturated, _) in c.result.items():
            listed = c.candidate(which, row, x)
            if listed is None or listed[2] != saturated:
                continue
            e_core = (c.em[row : row + 2, x : x + 2] & 0x3FF) == SATURATED
            h_core = (c.had[row : row + 2, x : x + 2] & 0x3FF) == SATURATED
            e_ring = (c.em[max(row - 1, 0) : row + 3, x - 1 : x + 3] & 0x3FF) == SATURATED
            h_ring = (c.had[max(row - 1, 0) : row + 3, x - 1 : x + 3] & 0x3FF) == SATURATED
            name = LIST_NAMES[which]
            if e_core.any() and saturated:
                found.append(f"{name} saturated by an EM core tower")
            if h_core.any() and not e_core.any():
                found.append(f"{name} {'saturated' if saturated else 'not saturated'} by a hadronic core tower")
            if (e_ring.any() or h_ring.any()) and not e_core.any() and not h_core.any() and not saturated:
                found.append(f"{name} not saturated by a ring tower")
            if e_core.all() and h_core.all() and et == (2046 if which == EG else 6138):
                found.append(f"{name} of a core saturated in both layers")
    return found, ["e/gamma saturated by an EM core tower", "tau saturated by an EM core tower",
                   "e/gamma not saturated by a hadronic core tower", "tau saturated by a hadronic core tower",
                   "e/gamma not saturated by a ring tower", "tau not saturated by a ring tower",
                   "e/gamma of a core saturated in both layers", "tau of a core saturated in both layers"]


def scenario_clu_bad(sc, crossings):
    cases = []
    em, had = planes()
    core_block(em, 4, 8, (200, 100, 0, 0))
    put(em, {(3, 7): BAD | 2})
    core_block(em, 12, 14, (200, 100, 0, 0))
    put(had, {(14, 16): BAD})
    core_block(em, 20, 9, (200, 100, 0, 0))
    put(em, {(19, 12): BAD})
    core_block(em, 28, 16, (200, 100, 0, 0))
    put(had, {(31, 16): BAD | 5})
    cases.append((em, had, "bad towers in rings: EM at (-1,-1), hadronic at (2,2), EM and hadronic one outside"))
    em, had = planes()
    core_block(em, 6, 10, (BAD | 200, 100, 0, 0))
    core_block(em, 18, 15, (200, 100, 0, 0))
    core_block(had, 18, 15, (0, 0, BAD, 0))
    core_block(em, 30, 8, (200, 100, 0, 0))
    put(em, {(32, 10): BAD})
    cases.append((em, had, "bad towers in a core of either layer and at the ring's far corner"))
    directed(sc, gs.SEEDS["clu_bad"], cases)


def confirm_clu_bad(sc, crossings):
    found = []
    for c in crossings:
        bad = ((c.em | c.had) >> 10) & 1
        for (which, row, x), (_, _, _, suspect) in c.result.items():
            listed = c.candidate(which, row, x)
            if listed is None or listed[3] != suspect:
                continue
            window = bad[max(row - 1, 0) : row + 3, x - 1 : x + 3]
            core = bad[row : row + 2, x : x + 2]
            around = bad[max(row - 2, 0) : row + 4, x - 2 : x + 4]
            if window.any() and not core.any() and suspect:
                found.append("suspect from a bad ring tower")
            if core.any() and suspect:
                found.append("suspect from a bad core tower")
            if around.any() and not window.any() and not suspect:
                found.append("not suspect from a bad tower just outside the window")
    return found, ["suspect from a bad ring tower", "suspect from a bad core tower",
                   "not suspect from a bad tower just outside the window"]


LAYER_FAULTS = ("off", "hdrm", "hdrx", "crcbad", "trlm")


def scenario_clu_layer_errors(sc, crossings):
    cluster_col = 12
    cases = []
    plans = []
    for layer in (0, 1):
        for offset in (-2, -1, 0, 1, 2, 3):
            kind = LAYER_FAULTS[(offset + 2 + 3 * layer) % len(LAYER_FAULTS)]
            em, had = planes()
            for row in (4, 16, 28):
                core_block(em, row, cluster_col, (150, 60, 0, 0))
                core_block(had, row, cluster_col, (0, 0, 30, 10))
            gs.compact_jet(em, 36, 8, 200, 40)
            cases.append((em, had, f"{('EM', 'hadronic')[layer]} lane of column {cluster_col + offset}: {kind}, "
                                   f"clusters at anchor column {cluster_col}"))
            plans.append([(layer, cluster_col + offset, kind)])

    # Jets made suspect by a hadronic lane alone: bad CRC at x-h-2 and x+h+3 of a jet at 13
    for offset, kind in ((-4, "crcbad"), (5, "crcbad"), (4, "off"), (-5, "hdrx"), (-6, "crcbad"), (6, "trlm")):
        em, had = planes()
        jet = np.zeros((ROWS, COLUMNS), np.int64)
        gs.compact_jet(jet, 20, 13, 300, 100)
        cases.append((jet // 2, jet - jet // 2, f"hadronic lane of column {13 + offset}: {kind}, a jet at (20,13)"))
        plans.append([(1, 13 + offset, kind)])

    # Both layers of one column, and the two layers of different columns
    em, had = planes()
    for row in (4, 16, 28):
        core_block(em, row, cluster_col, (150, 60, 0, 0))
    cases.append((em, had, "EM lane of column 11 off and hadronic lane of column 14 bad CRC"))
    plans.append([(0, 11, "off"), (1, 14, "crcbad")])
    lock = directed(sc, gs.SEEDS["clu_layer_errors"], cases)
    for k, faults in enumerate(plans):
        for layer, column, kind in faults:
            lane = column + HAD_LANE0 * layer
            slot = lock + k
            if kind == "off":
                sc.events.off[slot, lane] = True
            elif kind == "hdrm":
                sc.events.hdrm[slot, lane] = 0x00
            elif kind == "hdrx":
                sc.events.hdrx[slot, lane] = (sc.events.slots[slot].xnum + 1) & 0xFFF
            elif kind == "crcbad":
                sc.events.crcbad[slot, lane] = True
            elif kind == "trlm":
                sc.events.trlm[slot, lane] = 0x55


def confirm_clu_layer_errors(sc, crossings):
    found = []
    for c in crossings:
        for layer in (0, 1):
            for column in np.flatnonzero(c.errors[layer]):
                other = c.errors[1 - layer][column]
                if other:
                    continue
                for (which, row, x), (_, _, _, suspect) in c.result.items():
                    listed = c.candidate(which, row, x)
                    if listed is None or listed[3] != suspect:
                        continue
                    offset = column - x
                    name = ("EM", "hadronic")[layer]
                    if -1 <= offset <= 2 and suspect:
                        found.append(f"{name} lane at offset {offset} flags")
                    if offset in (-2, 3) and not suspect and not c.result[which, row, x][3]:
                        found.append(f"{name} lane at offset {offset} does not flag")
        for s in range(3):
            for row, x, *_, suspect, _, _ in c.jets[s].tolist():
                h = s + 2
                had_only = [col for col in range(COLUMNS) if c.errors[1][col] and not c.errors[0][col]]
                if had_only and all(abs(col - x) == h + 2 for col in had_only) and suspect:
                    found.append(f"jet suspect from a hadronic lane alone at x-h-2 or x+h+2 (size {s})")
    required = [f"{name} lane at offset {offset} flags" for name in ("EM", "hadronic") for offset in (-1, 0, 1, 2)]
    required += [f"{name} lane at offset {offset} does not flag" for name in ("EM", "hadronic") for offset in (-2, 3)]
    required += [f"jet suspect from a hadronic lane alone at x-h-2 or x+h+2 (size {s})" for s in range(3)]
    return found, required


def scenario_clu_layer_sums(sc, crossings):
    cases = []
    em, had = planes()
    for n, (e, h) in enumerate(((511, 511), (1000, 22), (600, 423), (512, 511), (1000, 23), (700, 700),
                                (1023, 0), (0, 1023), (1023, 1023), (1022, 0))):
        row, col = 2 + 4 * (n % 10), 8 + 5 * (n % 3)
        em[row, col] = e
        had[row, col] = h
    cases.append((em, had, "towers of EM + HAD at 1022, 1023 and above, and layers at 1023 alone"))
    em, had = planes()
    em[10:13, 10:13] = 600
    had[10:13, 10:13] = 500
    em[28:30, 15:17] = 511
    had[28:30, 15:17] = 511
    cases.append((em, had, "a 3x3 block whose towers sum to 1100 and a 2x2 block at 1022"))
    directed(sc, gs.SEEDS["clu_layer_sums"], cases, {**DIRECTED, EG_HAD_VETO: 0xFFF}, extra=[(NOISE_THR, 0)])


def confirm_clu_layer_sums(sc, crossings):
    found = []
    for c in crossings:
        total = (c.em & 0x3FF) + (c.had & 0x3FF)
        for s in range(3):
            for row, x, w, _, sat, *_ in c.jets[s].tolist():
                h = s + 2
                window = total[max(row - h, 0) : row + h + 1, x - h : x + h + 1]
                layers_full = ((c.em & 0x3FF) == SATURATED) | ((c.had & 0x3FF) == SATURATED)
                layer_window = layers_full[max(row - h, 0) : row + h + 1, x - h : x + h + 1]
                if (window == 1023).any() and not layer_window.any() and sat:
                    found.append(f"jet saturated by a sum at 1023 (size {s})")
                if (window > 1023).any() and not layer_window.any() and sat:
                    found.append(f"jet saturated by a sum above 1023 (size {s})")
                if window.max() == 1022 and not layer_window.any() and not sat:
                    found.append(f"jet not saturated by a sum at 1022 (size {s})")
        for (which, row, x), (_, _, saturated, _) in c.result.items():
            listed = c.candidate(which, row, x)
            core_total = total[row : row + 2, x : x + 2]
            if listed is not None and (core_total >= 1023).any() and not saturated and not listed[2]:
                found.append(f"{LIST_NAMES[which]} not saturated by a sum at or above 1023")
    return found, [f"jet saturated by a sum at 1023 (size {s})" for s in range(3)] + [
        f"jet saturated by a sum above 1023 (size {s})" for s in range(3)] + [
        "jet not saturated by a sum at 1022 (size 0)", "e/gamma not saturated by a sum at or above 1023",
        "tau not saturated by a sum at or above 1023"]


SWAP_INTENT = []


def scenario_clu_swap_badcrc(sc, crossings):
    orbit = 16
    sets = [dict(DIRECTED), {**DIRECTED, ROI_THR: 900, EG_THR: 300, TAU_THR: 1000, EG_HAD_VETO: 400, EG_EM_ISO: 0},
            {**DIRECTED, ROI_THR: 30, EG_HAD_VETO: 0, TAU_EM_ISO: 3}]
    pairs = [(ORBIT_LEN, orbit)] + threshold_pairs(sets[0])
    lock = gs.slots_for(pairs)
    sc.__init__(sc.name, gs.SEEDS["clu_swap_badcrc"], lock + len(sets) * orbit + 4, layered=True)
    rng = sc.rng
    gs.configure_at_lock(sc, pairs, lock)
    sc.swen(lock + 1, 0)
    sc.mark(lock)
    sc.number(lock, orbit)
    for k in range(lock, sc.slots):
        em, had = planes()
        em += rng.poisson(0.5, em.shape)
        had += rng.poisson(0.5, had.shape)
        for row in range(2, ROWS - 2, 6):
            col = int(rng.integers(6, 21))
            core_block(em, row, col, tuple(int(v) for v in rng.integers(20, 350, 4)))
            core_block(had, row, col, tuple(int(v) for v in rng.integers(0, 200, 4)))
        sc.set_towers(k, layered(em, had))
        sc.events.crcbad[k, 13] = True
        sc.events.crcbad[k, HAD_LANE0 + 17] = True
    sc.note(lock, "EM lane 13 and hadronic lane 17 send bad CRCs throughout")
    SWAP_INTENT.clear()
    for n in range(1, len(sets)):
        marker = lock + n * orbit
        sc.mark(marker)
        clock = sc.writes(sc.clock(marker - orbit + 6), threshold_pairs(sets[n]))
        sc.write(sc.free(clock), CTRL, SWAP_REQ)
        sc.swen(marker - 2, 1)
        sc.swen(marker + 2, 0)
        sc.note(marker, f"cluster threshold set {n} swapped in")
        sc.write(sc.clock(marker) + 20, ROI_THR, 77)
        sc.read(sc.clock(marker) + 26, ROI_THR)
        SWAP_INTENT.append((sc.clock(marker - 1), sc.clock(marker), sets[n - 1], sets[n]))
    sc.mark(lock + len(sets) * orbit)
    sc.read(sc.free(sc.clock(lock + len(sets) * orbit, 3)), STATUS)


def confirm_clu_swap_badcrc(sc, crossings):
    by_start = {c.start: c for c in crossings}
    found = []
    for before, after, old, new in SWAP_INTENT:
        for start, values in ((before, old), (after, new)):
            c = by_start.get(start)
            if c is None or c.thresholds != values:
                found.append(f"problem: the crossing issued in clock {start} does not use the intended thresholds")
                continue
            if c.errors[0][13] and c.errors[1][17] and any(entry[5] for entry in c.lists[EG] + c.lists[TAU]):
                found.append("swap on a crossing with bad CRCs in both layers and suspect clusters")
            alternative = reference(c.em, c.had, new if values is old else old, c.errors)[0]
            if alternative != c.result:
                found.append("candidates that the other threshold set would change")
    return found, ["swap on a crossing with bad CRCs in both layers and suspect clusters",
                   "candidates that the other threshold set would change"]


def scenario_clu_reset(sc, crossings):
    lock = gs.slots_for(threshold_pairs(DIRECTED))
    sc.__init__(sc.name, gs.SEEDS["clu_reset"], lock + 40, layered=True)
    rng = sc.rng
    for k in range(lock, sc.slots):
        sc.set_towers(k, cluster_physics(rng, "physics"))
    gs.configure_at_lock(sc, threshold_pairs(DIRECTED), lock)
    grid = sc.clock(lock)
    gs.grid_mark(sc, grid, "lock, cluster thresholds swapped in")
    sc.swen(lock + 2, 0)

    # A reset in beat 5 of a frame, reads of a threshold and of ID in the first clock after it
    restart = gs.grid_reset(sc, grid + gs.FIRST_BEAT + 12 * 6 + 5, 2, "reset in beat 5 of both frames")
    sc.read(restart, ROI_THR)
    grid = restart + 3
    gs.grid_mark(sc, grid, "relock three clocks after the reset, reset thresholds")
    restart = gs.grid_reset(sc, grid + gs.FIRST_BEAT + 12 * 4 + 10, 1, "one-clock reset in beat 10 of both frames")
    sc.read(restart, EG_HAD_VETO)
    gs.grid_mark(sc, restart, "relock in the first clock after reset")
    sc.reads(restart + 6, [TAU_EM_ISO, STATUS])
    gs.align_end(sc, restart)


def confirm_clu_reset(sc, crossings, expected_path=None):
    found = []
    cut = {"C": 0, "H": 0}
    with open(expected_path) as handle:
        for line in handle:
            if line[:2] in ("C ", "H "):
                cut[line[0]] += 1
    if cut["H"] >= 2 and cut["H"] == cut["C"]:
        found.append("cluster frames cut by reset beside the jet frames")
    if any(c.counts[0] or c.counts[2] for c in crossings):
        found.append("clusters in the traffic")
    return found, ["cluster frames cut by reset beside the jet frames", "clusters in the traffic"]


# Random physics in two layers

def cluster_physics(rng, kind):
    """EM and hadronic tower words of one crossing: sparse, physics-like, busy or full."""
    mean = {"sparse": 0.1, "physics": 0.8, "busy": 2.0, "full": 3.0}[kind]
    em = rng.poisson(mean, (ROWS, COLUMNS)).astype(np.int64)
    had = rng.poisson(mean, (ROWS, COLUMNS)).astype(np.int64)
    deposits = {"sparse": (1, 4), "physics": (3, 10), "busy": (10, 24), "full": (20, 36)}[kind]
    for _ in range(rng.integers(*deposits)):
        row, col = int(rng.integers(0, ROWS - 1)), int(rng.integers(3, COLUMNS - 4))
        what = rng.random()
        if what < 0.3:
            # Electron: EM core, little around
            core_block(em, row, col, tuple(int(v) for v in rng.integers(0, 400, 4)))
        elif what < 0.5:
            # Tau: narrow hadronic core with some EM
            core_block(had, row, col, tuple(int(v) for v in rng.integers(0, 500, 4)))
            core_block(em, row, col, tuple(int(v) for v in rng.integers(0, 80, 4)))
        elif what < 0.8:
            # Jet: a Gaussian deposit shared between the layers
            jet = np.zeros((ROWS, COLUMNS), np.int64)
            gs.gaussian_jet(jet, rng, row + rng.random(), col + rng.random(), rng.uniform(50, 1500),
                            rng.uniform(0.6, 1.6))
            share = rng.uniform(0.1, 0.9)
            em += np.rint(jet * share).astype(np.int64)
            had += jet - np.rint(jet * share).astype(np.int64)
        elif what < 0.9:
            (em if rng.random() < 0.5 else had)[row, col] = SATURATED
        else:
            em[row, col] += int(rng.integers(10, 1024))
    em = np.minimum(em, SATURATED)
    had = np.minimum(had, SATURATED)
    for plane in (em, had):
        plane |= (rng.random(plane.shape) < 0.001).astype(np.int64) << 10
        plane |= (rng.random(plane.shape) < 0.005).astype(np.int64) << 11
    return layered(em, had)


def random_thresholds(rng):
    return {NOISE_EM: int(rng.integers(0, 4)), NOISE_HAD: int(rng.integers(0, 4)), ROI_THR: int(rng.integers(10, 80)),
            EG_THR: int(rng.integers(10, 80)), EG_HAD_VETO: int(rng.integers(0, 200)),
            EG_EM_ISO: int(rng.integers(0, 120)), EG_HAD_ISO: int(rng.integers(0, 120)),
            TAU_THR: int(rng.integers(10, 120)), TAU_EM_ISO: int(rng.integers(0, 120))}


def scenario_clu_random(sc, crossings):
    orbit = 40
    orbits = max(3, (crossings or 360) // orbit)
    probe = np.random.default_rng(0)
    pairs = [(ORBIT_LEN, orbit)] + gs.random_config(probe) + threshold_pairs(random_thresholds(probe))
    lock = gs.slots_for(pairs)
    sc.__init__(sc.name, gs.SEEDS["clu_random"], lock + orbits * orbit + 2, layered=True)
    rng = sc.rng
    pairs = [(ORBIT_LEN, orbit)] + gs.random_config(rng) + threshold_pairs(random_thresholds(rng))
    gs.configure_at_lock(sc, pairs, lock)
    sc.swen(lock + 1, 0)
    sc.mark(lock)
    sc.number(lock, orbit)
    kinds = ("sparse", "physics", "busy", "full")
    skews = rng.integers(0, 7, 2 * COLUMNS)
    for k in range(lock, sc.slots):
        sc.set_towers(k, cluster_physics(rng, kinds[(k - lock) % 4]))
        # Skews only rise, each lane on its own
        skews = np.maximum(skews, np.where(rng.random(2 * COLUMNS) < 0.02, rng.integers(0, 7, 2 * COLUMNS), 0))
        sc.events.skew[k] = skews
        if rng.random() < 0.15:
            lane = int(rng.integers(0, 2 * COLUMNS))
            what = str(rng.choice(["crcbad", "off", "hdrx", "trlm"]))
            if what == "crcbad":
                sc.events.crcbad[k, lane] = True
            elif what == "off":
                sc.events.off[k, lane] = True
            elif what == "hdrx":
                sc.events.hdrx[k, lane] = (sc.events.slots[k].xnum + 3) & 0xFFF
            else:
                sc.events.trlm[k, lane] = 0x00
    for n in range(1, orbits):
        marker = lock + n * orbit
        sc.mark(marker)
        clock = sc.writes(sc.clock(marker - orbit + 5), threshold_pairs(random_thresholds(rng)))
        sc.write(sc.free(clock), CTRL, SWAP_REQ)
        sc.swen(marker - 1, 1)
        sc.swen(marker + 1, 0)
        sc.note(marker, "new cluster thresholds swapped in")
    sc.mark(lock + orbits * orbit)


def confirm_clu_random(sc, crossings):
    found = []
    for c in crossings:
        for which in (EG, TAU):
            if c.counts[2 * which] > LIST_LENGTH:
                found.append(f"more than 12 {LIST_NAMES[which]}")
            for _, _, _, isolated, saturated, suspect in c.lists[which]:
                if isolated:
                    found.append(f"isolated {LIST_NAMES[which]}")
                if saturated:
                    found.append(f"saturated {LIST_NAMES[which]}")
                if suspect:
                    found.append(f"suspect {LIST_NAMES[which]}")
        if any(a != b for a, b in zip(c.errors[0], c.errors[1])):
            found.append("a lane error in one layer")
    configs = {tuple(sorted(c.thresholds.items())) for c in crossings}
    found += ["several threshold sets"] * (len(configs) >= 3)
    required = [f"{prefix}{name}" for name in LIST_NAMES for prefix in ("more than 12 ", "isolated ", "saturated ",
                                                                       "suspect ")]
    return found, required + ["a lane error in one layer", "several threshold sets"]


def scenario_clu_full_occupancy(sc, crossings):
    count = crossings or 10000
    pairs = threshold_pairs(DIRECTED)
    lock = gs.slots_for(pairs)
    sc.__init__(sc.name, gs.SEEDS["clu_full_occupancy"], lock + count + 2, layered=True)
    rng = sc.rng
    gs.configure_at_lock(sc, pairs, lock)
    sc.mark(lock)
    sc.number(lock)
    sc.events.skew[:] = rng.integers(0, 7, 2 * COLUMNS)
    for k in range(lock, lock + count):
        if k % 2000 == 0:
            print(f"gen_cluster: crossing {k - lock}", flush=True)
        words = cluster_physics(rng, "full")
        em, had = words[:, :COLUMNS].copy(), words[:, COLUMNS:].copy()

        # An electron, a tau and a lone jet tower in every group
        # Each cluster's 4x4 window is cleared in both layers, and with it the
        # cores of all its neighbours, so the cluster is an RoI whatever lies
        # around it; the jet tower's 5x5 neighbours are cleared, so none of
        # them passes the seed.
        for group in range(ROWS // GROUP_ROWS):
            row = GROUP_ROWS * group + int(rng.integers(0, 2))
            col = int(rng.integers(6, 9))
            for x, plane, core in ((col, em, (1000, 900, 800, 700)), (col + 5, had, (900, 800, 700, 600))):
                em[row - 1 if row else 0 : row + 3, x - 1 : x + 3] = 0
                had[row - 1 if row else 0 : row + 3, x - 1 : x + 3] = 0
                core_block(plane, row, x, core)
            seed_row, seed_col = GROUP_ROWS * group + 1, 19 + group % 2
            em[max(seed_row - 2, 0) : seed_row + 3, seed_col - 2 : seed_col + 3] = 0
            had[max(seed_row - 2, 0) : seed_row + 3, seed_col - 2 : seed_col + 3] = 0
            em[seed_row, seed_col] = SATURATED
        sc.set_towers(k, layered(em, had))
        if k % 500 == 0 and k > lock + 10:
            sc.read(sc.free(sc.clock(k, 6)), gs.LATENCY)
    sc.read(sc.free(sc.clock(lock + count, 0)), gs.LATENCY)
    sc.read(sc.free(sc.clock(lock + count, 5)), STATUS)


def confirm_clu_full_occupancy(sc, crossings):
    found = []
    every = 0
    crossings = [c for c in crossings if c.em.any() or c.had.any()]
    for c in crossings:
        groups = {row // GROUP_ROWS for (which, row, x) in c.result}
        jet_groups = {int(row) // GROUP_ROWS for row in c.jets[0][:, 0]}
        if len(groups) == ROWS // GROUP_ROWS and len(jet_groups) == ROWS // GROUP_ROWS:
            every += 1
    if every == len(crossings) and crossings:
        found.append("clusters and jets in every group of every crossing")
    else:
        found.append(f"problem: {len(crossings) - every} of {len(crossings)} crossings miss a group")
    return found, ["clusters and jets in every group of every crossing"]


SCENARIOS = {
    "clu_electron": (scenario_clu_electron, confirm_clu_electron),
    "clu_photon_veto": (scenario_clu_photon_veto, confirm_clu_photon_veto),
    "clu_tau": (scenario_clu_tau, confirm_clu_tau),
    "clu_lone_tower": (scenario_clu_lone_tower, confirm_clu_lone_tower),
    "clu_plateau": (scenario_clu_plateau, confirm_clu_plateau),
    "clu_spacing": (scenario_clu_spacing, confirm_clu_spacing),
    "clu_dense": (scenario_clu_dense, confirm_clu_dense),
    "clu_overflow": (scenario_clu_overflow, confirm_clu_overflow),
    "clu_thresholds": (scenario_clu_thresholds, confirm_clu_thresholds),
    "clu_edges": (scenario_clu_edges, confirm_clu_edges),
    "clu_saturated": (scenario_clu_saturated, confirm_clu_saturated),
    "clu_bad": (scenario_clu_bad, confirm_clu_bad),
    "clu_layer_errors": (scenario_clu_layer_errors, confirm_clu_layer_errors),
    "clu_layer_sums": (scenario_clu_layer_sums, confirm_clu_layer_sums),
    "clu_swap_badcrc": (scenario_clu_swap_badcrc, confirm_clu_swap_badcrc),
    "clu_reset": (scenario_clu_reset, confirm_clu_reset),
    "clu_random": (scenario_clu_random, confirm_clu_random),
    "clu_full_occupancy": (scenario_clu_full_occupancy, confirm_clu_full_occupancy),
}
SEEDS = {name: 100 + n for n, name in enumerate(SCENARIOS)}
# Crossings compared frame by frame with the reference; a longer run is sampled evenly
FULL_COMPARE_LIMIT = 2000


def purposes():
    """One line per scenario, from the table above."""
    result = {}
    name = None
    for line in __doc__.splitlines():
        fields = line.split()
        if len(fields) >= 3 and fields[0] in SCENARIOS and fields[1].isdigit():
            name = fields[0]
            result[name] = " ".join(fields[2:])
        elif name and line.startswith("    ") and fields:
            result[name] += " " + " ".join(fields)
        else:
            name = None
    return result


def confirm(name, scenario, path, log=print):
    """Run the model on the written file and find the scenario's cases; True when all are there."""
    model = run_model(path, log)
    crossings = crossings_of(model)
    problems = []
    compared = crossings if len(crossings) <= FULL_COMPARE_LIMIT else crossings[:: len(crossings) // FULL_COMPARE_LIMIT]
    for c in compared:
        problems += c.disagreements()
    log(f"gen_cluster: the reference and the model's cluster frames compared in {len(compared)} of "
        f"{len(crossings)} crossings, {len(problems)} disagreements")
    confirm_case = SCENARIOS[name][1]
    if name == "clu_reset":
        with tempfile.TemporaryDirectory() as folder:
            expected = os.path.join(folder, "expected.txt")
            subprocess.run([sys.executable, os.path.join(os.path.dirname(os.path.abspath(__file__)), "sfj_model.py"),
                            path, expected], check=True, stdout=subprocess.DEVNULL)
            found, required = confirm_case(scenario, crossings, expected)
    else:
        found, required = confirm_case(scenario, crossings)
    problems += [text[len("problem: "):] for text in found if text.startswith("problem: ")]
    for case in required:
        log(f"gen_cluster: {case}: {found.count(case)}")
    missing = [case for case in required if case not in found]
    for text in problems[:30]:
        log(f"gen_cluster: ERROR: {name}: {text}")
    for case in missing:
        log(f"gen_cluster: ERROR: {name}: missing {case}")
    return not problems and not missing


# Add the cluster scenarios to the scenario generator's tables
gs.SCENARIOS.update({name: function for name, (function, _) in SCENARIOS.items()})
gs.SEEDS.update(SEEDS)
gs.PURPOSE.update(purposes())
