# sandflat-jf

sandflat-jf is a Level-1 calorimeter trigger block for a sector of 28 × 40
trigger towers. Fifty-six lanes, the electromagnetic (EM) and the hadronic
layer of each sector column, deliver one frame per bunch crossing, a
crossing every 12 clocks at 480 MHz. The block builds summed-area tables of
the tower energies, finds asymmetric local maxima of windows 5, 7 and 9
towers wide, square by default and up to 13 rows tall, subtracts pileup,
calibrates, and sends the twelve leading jets of each size, with per-size
sums, counts and missing-HT vectors, in a 12-beat jet frame a constant 39
clocks after the crossing's nominal trailer. Beside the jet path it finds
e/γ and τ candidates on the EM and hadronic layers apart and sends the
twelve leading of each, with their counts, in a cluster frame in the same
clocks. It has no back-pressure anywhere.

A companion block, `sfj_merge`, takes the jet and cluster frames of four
instances and sends one frame of each kind for the whole region of 64 × 40
towers a constant 16 clocks after the latest instance's frame. The merged
jet frame carries the twelve leading jets of each size over the four
cores, the summed ET sums and counts, the missing HT rounded once, and the
error flags of every instance. The merged cluster frame, sent in the same
clocks, carries the twelve leading e/γ and τ candidates over the four
cores, the summed cluster counts and the lane flags of both layers. This
is revision 2 of the merger (`ID` 0x53464D02).

Release 1.0 is revision 1 in the low byte of the `ID` register and is
commit 054fdc1. Revision 2 adds the missing-HT vector sum of each size
and its two column tables, and revision 3 a programmable window height per
size. This RTL is revision 4 of the instance, which takes two-layer lanes
and adds the e/γ and τ clustering and the cluster frame, with revision 2
of the merger, which merges the cluster frames. It also holds two mends
that change no register or frame: the receivers relock cleanly on a marker
in the first clock after a resync drain, and both register blocks answer an
APB access that the master holds through a reset of the block, with
PSLVERR in the clock after the first clock out of reset. The figures below
were measured on this RTL. Units whose RTL did not change keep the layout
figures of the revision that last changed them, and the figures of release
1.0 are kept in their own section further down.

```
 lanes[56] -> rx -> cond -> sat -> lbuf -> win -> lmax -> compact -> pu -> cal -> merge -> tx -> out[4]
                     |        |                                    ^        |            |
                     |        |                                    |        |            +-> sums, counts
                     +------------- pu density (row means) --------+        +-> mht (missing HT) -> tx
                              |
                              +-> clu_win -> clu_max -> clu_sort (compact, sort, merge) -> clu_tx -> clu[4]
 orbit ----> ttc (phase, crossing number, tokens, swap, latency)
 APB <-----> csr (registers, shadow configuration, counters, spy and playback)
```

## Features

- 56 lane receivers, an EM and a hadronic lane for each column, each with
  header search over 7 clocks of skew, deskew, crossing-number check,
  zeroing of a bad lane and a CRC-32 check at 48 bits a clock, so a column
  can lose one layer and keep the other.
- Conditioning of both layers in one clock: the jet tower is the sum of
  the layers limited to 1023, and each layer has its own noise cut for the
  cluster path.
- Orbit lock, crossing counter wrapping at a programmable orbit length,
  misplaced-marker counting, resync at a crossing boundary.
- Masking, noise threshold, saturated and bad-channel flags, summed-area
  tables modulo 2^17 with a narrow table of saturated and bad counts.
- 240 window sums a beat, local maxima on {window sum, central ET} with
  seed-gated neighbours, a 64-to-16 compactor per size.
- A programmable half height per size (`WIN_HEIGHT`), from the square
  window up to 13 rows, with out-of-range writes refused, swapped in with
  the rest of the configuration and used alike by the window sums and the
  pileup, at the same latency.
- Pileup from row densities through a reciprocal table, exact subtraction,
  calibration with one round-to-nearest-even and saturation.
- Bitonic sort of every row group and a running top-12 merge per size,
  per-size ET sums and counts at four thresholds, suspect flags, an output
  CRC-32 at 256 bits a clock.
- Missing HT per size: the calibrated ET of the counted jets summed by
  core column, multiplied by programmable cosine and sine tables and sent
  as exact 33-bit vectors with a saturated flag, so that the vectors of
  several instances add up exactly.
- e/γ and τ clustering on EM and hadronic summed-area tables modulo 2^14:
  2 × 2 cores and 4 × 4 windows per anchor, RoIs as asymmetric local
  maxima over 8 neighbours, e/γ selection with a hadronic veto and
  isolation, τ selection and isolation, saturated and suspect flags, two
  lists of 12 through the jets' compactor, bitonic sort and running merge
  at a bound of 16 candidates a group, counts over the whole crossing, and
  a cluster frame with its own CRC-32 in the clocks of the jet frame.
- The merger of four instances (`sfj_merge`): a delay line of 0 to 7
  clocks per port, slots started by the first beat 0, a crossing vote that
  excludes the ports of another crossing, a CRC-32 check of every port at
  256 bits a clock, empty words where a port's valid falls, one pipelined
  merge network for the three sizes with an order check of every list,
  exact vector sums rounded once to nearest even, and its own APB4
  registers with saturating per-port counters. It takes a column's lane
  flags from both layers of an instance. Revision 2 delays each port's
  cluster frame with its jet frame, includes it beside an included jet
  frame of the merged crossing, checks its CRC, merges the e/γ and τ lists
  in the same network, a set a clock from beat 3 to beat 7, sums the
  cluster counts and sends the merged cluster frame with its own CRC, with
  per-port counters of absent, excluded and bad cluster frames.
- APB4 registers with double-buffered configuration that swaps at an orbit
  marker under a common `swap_enable` input, error counters for the 56
  lanes, latency measurement, and an 8-crossing spy of the 56 input lanes
  and both output frames with playback.

```
 inst0..3 out[4 x 256] -+-> merge rx (entry, delay lines, slot, vote, frame CRCs) -+-> merge sort (one network, five lists a slot) ----+-> merge tx -> out[4]
 inst0..3 clu[4 x 256] -+           ^ DELAY                                        +-> merge sum (sums, counts, MHT, cluster counts) --+            -> clu[4]
 APB <-----> merge csr (ID, CTRL, STATUS, CLU_STATUS, DELAY, OFFSET, counters) <- slot status
```

The interface, every register and the bit-exact arithmetic of the instance
and the merger are specified in [doc/interface.rst](doc/interface.rst), and
the register maps for software are in [include/sfj_regs.h](include/sfj_regs.h)
and [include/sfj_merge_regs.h](include/sfj_merge_regs.h). The unit timing contract is in
[doc/microarchitecture.rst](doc/microarchitecture.rst).

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Latency, nominal trailer to beat 0 | 39 clocks on every one of 10,006 frames of both outputs with clusters and jets in every group of every crossing in both layers, none lost; also 39 on 10,006 frames with square windows and 10,006 with every size at a half height of 6 | constant, at most 40 | `make test` (`clu_full_occupancy`, `full_occupancy`, `full_occupancy_tall`) |
| Calibrated ET against double precision, towers split into two layers | square windows: 100% of 215,232 jets within 1 LSB, largest difference 0.524 LSB; every size at a half height of 6: 100% of 204,622 jets within 1 LSB, largest difference 0.534 LSB | 99.9% within 1 LSB, all within 2 LSB | `make accuracy` after `make test` |
| Whole instance at 480 MHz, slow ASAP7 corner | worst slack +428.4 ps, no failing endpoint; 1,320,362 cells, 252,353 of them registers, in 182,555.0 um2, built for speed; two runs on the same RTL wrote the same netlist | no negative slack | `make synth` |
| Synthesized netlist from X | `basic` passes, 18 jet frames, 18 cluster frames and 3 responses match, all six control outputs known on all 298 clocks after reset | one top-level test passes, control outputs known after reset | `make gatesim` after `make synth` |
| Line and branch coverage of the RTL, cover points | 513 of 513 lines, 506 of 506 branches, 315 of 315 cover points (264 of them in the datapath checkers); 55 points of functions that run only at elaboration are excluded, each with its reason | 90%, every cover point hit | `make coverage` |
| Layout of every unit, slow and fast corner | all 18 units pass: every net routed, no router DRC or antenna violation, no negative setup or hold slack, routed netlist proved equal to its RTL (table below) | every net routed, no violation, no negative slack, equivalent | `make pnr PNR_UNITS=...` |

The layout runs each took one unit on 2 or 3 threads of a shared machine.
Slacks are in ps at the slow (WC) and fast (BC) corner. Synthesis builds
every netlist for speed. `sfj_rx`, `sfj_ttc` and `sfj_csr`, which the
two mends change, were laid out from this RTL, the other units that
revision 4 adds or changes from its RTL, and the other six (`sfj_lbuf`,
`sfj_win`, `sfj_lmax`, `sfj_pu`, `sfj_cal` and `sfj_mht`) from the RTL of
revision 3, which revision 4 keeps.

| Unit | Cells | Die (um) | Setup WC / BC | Hold WC / BC | Measured by |
|---|---|---|---|---|---|
| `sfj_rx` | 185,103 | 192.4 x 192.4 | +712.8 / +1,144.9 | +36.8 / +8.7 | `make pnr PNR_UNITS=sfj_rx` |
| `sfj_ttc` | 1,503 | 22.2 x 22.2 | +1,217.5 / +1,366.0 | +47.9 / +13.5 | `make pnr PNR_UNITS=sfj_ttc` |
| `sfj_cond` | 54,528 | 98 x 98 | +938.3 / +1,246.4 | +22.1 / +14.4 | `make pnr PNR_UNITS=sfj_cond` |
| `sfj_sat` | 172,884 | 193 x 193 | +82.2 / +889.7 | +35.6 / +6.9 | `make pnr PNR_UNITS=sfj_sat` |
| `sfj_lbuf` | 236,522 | 200 x 200 | +868.9 / +1,199.7 | +37.4 / +7.1 | `make pnr PNR_UNITS=sfj_lbuf` |
| `sfj_win` | 145,028 | 216 x 216 | +935.8 / +1,254.6 | +31.6 / +9.6 | `make pnr PNR_UNITS=sfj_win` |
| `sfj_lmax` | 189,562 | 174 x 174 | +787.8 / +1,199.5 | +31.1 / +7.6 | `make pnr PNR_UNITS=sfj_lmax` |
| `sfj_sort_compact` | 114,857 | 141.7 x 141.7 | +963.4 / +1,273.3 | +41.3 / +8.0 | `make pnr PNR_UNITS=sfj_sort_compact` |
| `sfj_pu` | 100,170 | 138 x 138 | +1,033.1 / +1,299.2 | +38.8 / +8.9 | `make pnr PNR_UNITS=sfj_pu` |
| `sfj_cal` | 171,484 | 193 x 193 | +765.5 / +1,177.2 | +42.2 / +8.6 | `make pnr PNR_UNITS=sfj_cal` |
| `sfj_sort_merge` | 107,420 | 161.9 x 161.9 | +822.0 / +1,199.1 | +30.1 / +7.4 | `make pnr PNR_UNITS=sfj_sort_merge` |
| `sfj_mht` | 71,335 | 126 x 126 | +979.9 / +1,278.5 | +45.3 / +10.6 | `make pnr PNR_UNITS=sfj_mht` |
| `sfj_tx` | 29,182 | 81.7 x 81.7 | +1,129.1 / +1,317.0 | +22.3 / +12.5 | `make pnr PNR_UNITS=sfj_tx` |
| `sfj_clu_win` | 154,980 | 180.2 x 180.2 | +797.7 / +1,210.3 | +40.0 / +8.6 | `make pnr PNR_UNITS=sfj_clu_win` |
| `sfj_clu_max` | 39,353 | 84.8 x 84.8 | +1,035.2 / +1,294.5 | +21.8 / +8.1 | `make pnr PNR_UNITS=sfj_clu_max` |
| `sfj_clu_sort` | 128,398 | 168.7 x 168.7 | +812.3 / +1,200.9 | +40.0 / +7.3 | `make pnr PNR_UNITS=sfj_clu_sort` |
| `sfj_clu_tx` | 12,244 | 58.0 x 58.0 | +1,026.0 / +1,289.8 | +17.2 / +10.0 | `make pnr PNR_UNITS=sfj_clu_tx` |
| `sfj_csr` (50 spy macros) | 142,457 | 270 x 270 | +483.7 / +751.9 | +41.0 / +7.6 | `make pnr PNR_UNITS=sfj_csr` |

The largest layout, `sfj_lbuf`, took 10.1 minutes from synthesis to the
equivalence proof (7.6 minutes of layout flow, 2.87 GB at most). Up to
42% of the cells of `sfj_win` are hold buffers on registered inputs. The
figures of each run, with the tools that made them, are in
[tools/README.rst](tools/README.rst).

Known issues, unmet targets and gaps in the checks are listed, one a line
with its reason, in [dv/tests/known_issues.txt](dv/tests/known_issues.txt).

### Merger

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Latency, delayed beat 0 to merged beat 0 | 16 clocks for both merged frames in every slot of the 24 merger tests (824,754 beats of each merged frame in each simulator) and the 9 four-instance tests, checked in every slot by the monitor and by `a_out_latency` and `a_clu_with_out` | constant, at most 16 | `make test` (`merge_*`, `chip4_*`) |
| Merged lists, sums, counts and rounded vectors | every jet and cluster frame equal bit for bit to the merger model, whose frames the independent check confirms with a plain sort of the 48 entries of each list and Python integers; the four-instance tests also compare both merged frames with the jets and clusters of the whole 64-column region | the 12 leading entries, exact sums and one rounding | `make test` |
| Whole merger at 480 MHz, slow ASAP7 corner | worst slack +695.1 ps, no failing endpoint; 120,486 cells, 31,658 of them registers, built for speed; two runs on the same RTL wrote the same netlist | no negative slack | `make synth TOP=sfj_merge` |
| Layout of the whole merger, slow and fast corner | 152,226 cells on a 197.2 um die, setup +692.2 / +846.4 ps, hold +40.4 / +8.6 ps, every net routed, no router DRC or antenna violation, routed netlist proved equal to its RTL | every net routed, no violation, no negative slack, equivalent | `make pnr PNR_UNITS=sfj_merge` |
| Synthesized netlist from X | `merge_basic` passes on the speed-goal netlist, 240 beats of each merged frame and 40 responses match, all six control outputs known on all 440 clocks after reset | one merger test passes, control outputs known after reset | `make gatesim TOP=sfj_merge` after `make synth TOP=sfj_merge` |
| Line and branch coverage of the merger RTL, cover points | 118 of 118 lines, 140 of 140 branches, 83 of 83 cover points; 23 points of functions that run only at elaboration are excluded, each with its reason | 90%, every cover point hit | `make coverage` |
| Merge network proof | sorted, every output an entry of its own set with its data bits, listed once, none better left out, empty entries zero, with a set entering in every clock, by k-induction at lists of 3, 4 and 6 with a 2-bit ET; a cover of the five-set schedule (jet, cluster, jet, cluster, jet) to depth 18 | a proof at a reduced size | `make formal` |

## Release 1.0

Release 1.0 (commit 054fdc1) is the block without missing HT. Every unit but
`sfj_csr` and `sfj_tx` was laid out from the same RTL as in the table
above. These figures were measured on the release 1.0 RTL.

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Latency, nominal trailer to beat 0 | 39 clocks on every one of 10,006 frames, none lost | constant, at most 40 | `make test` (`full_occupancy`) |
| Calibrated ET against double precision | 100% of 215,232 jets within 1 LSB, largest difference 0.524 LSB | 99.9% within 1 LSB, all within 2 LSB | `make accuracy` after `make test` |
| Whole instance at 480 MHz, slow ASAP7 corner | worst slack +11.1 ps, no failing endpoint; 710,631 cells; two runs on the same RTL agree; the layout estimate of synthesis meets the clock with 59 ps to spare | no negative slack | `make synth` |
| Synthesized netlist from X | `basic` passes, 18 frames and 3 responses match, every control output known on all 298 clocks after reset | one top-level test passes, control outputs known after reset | `make gatesim` after `make synth` |
| Line and branch coverage of the RTL, cover points | 383 of 385 lines, 364 of 364 branches, 174 of 174 cover points (134 of them in the datapath checkers) | 90%, every cover point hit | `make coverage` |
| Layout of `sfj_csr` | 78,391 cells, 185 x 185 um, setup +598.8 / +811.2 ps, hold +50.3 / +11.2 ps, routed netlist proved equal | every net routed, no violation, no negative slack, equivalent | `make pnr PNR_UNITS=sfj_csr` |
| Layout of `sfj_tx` | 24,677 cells, 75.1 x 75.1 um, setup +712.6 / +1,220.8 ps, hold +19.7 / +10.0 ps, routed netlist proved equal | every net routed, no violation, no negative slack, equivalent | `make pnr PNR_UNITS=sfj_tx` |
| CI time in a fresh clone on 8 cores | 1,130 s for all six targets: 95 test runs, 29 mutants killed and m027 waived, 20 proofs and 9 deliberate test bugs | half an hour, at most 45 minutes | `.ci/run` |

## Running the checks

The test command, which `.ci/run` runs after installing what it needs, is:

```
make lint test elab mutants coverage formal
```

`.ci/run` runs the targets side by side in four lanes (test and then
coverage, formal, lint and then elab, and mutants). It prints each
target's result and time, and the whole log of every target that failed.
The logs are kept in `build/ci/`. With `make -j`, make runs coverage after
test when you ask for both.

The largest steps of the lanes together need more memory than an 8-core
host with 23 GB has, and the kernel once ended the Verilator lint of
`sfj_top` in a CI run. Every make target therefore shares one memory
budget, 90% of the host's memory (`MEMORY_BUDGET`), kept in the ledger
`build/memory.ledger` by `scripts/memory_budget.py`. A Verilator build,
a lint, an elaboration, a model run, a simulation or a proof first
reserves its measured peak from the budget, and waits while the steps
already running hold too much of it. The peaks are given beside their
figures in the Makefile, `scripts/run_tests.py` and
`dv/formal/run_formal.py`.

- `make lint` runs Verilator `-Wall` and slang on the instance, the merger
  and every unit's file list, with the waivers and their reasons in
  `rtl/lint/` or beside the lines they waive. Verilator runs on jemalloc
  where Debian's `libjemalloc2` is installed, which `.ci/run` installs,
  because it needs about half the processor time there. It also checks
  that every RTL and checker file is as Verible's formatter writes it, and
  that every assertion of a bound checker reports its failure through
  `sfj_chk_pkg`, which counts it in the testbench's verdict.
- `make test` runs the top-level, two-instance, merger, four-instance and
  unit tests of `dv/tests/tests.txt` in Verilator and in the four-state
  simulator, on fixed seeds with assertions on. Each instance test
  generates its events with `dv/model/gen_scenario.py`, and the reference
  model `dv/model/sfj_model.py` writes the expected frames. Each merger
  test takes its frame streams from `dv/model/gen_merge.py`, which runs
  the merger model `dv/model/sfm_model.py` and its independent check
  `dv/model/sfm_check.py`. For every scenario test of both test lists,
  `make test` also runs the model on the test's split towers and on the
  same towers unsplit, and fails on any jet frame that differs. These
  compares need no simulator, and the Verification document lists the
  tests they leave out under "Two layers and clusters". The longest runs
  start first. The Verilator builds of `tb_top` and `tb_merge` count lines
  and branches, and each of their runs leaves its coverage data in its run
  folder. The four-state runs of one testbench share the simulator's
  compile cache, which one of the shortest runs fills first.
  `counters_saturate` runs in a short form: the testbench presets every
  lane counter a few counts below 65535 and lane faults carry it to 65535,
  about 7,000 clocks in all. Counting from zero takes about 787,000
  clocks, which made the length of CI depend on the speed of the machine,
  so that full count is `counters_saturate_long` in
  `dv/tests/tests_long.txt`, and `make test-long` runs it outside CI.
- `make elab` reads the instance and the merger in synthesis lint and
  refuses latches, combinational loops and undriven or multiply driven
  nets.
- `make mutants` runs the one-line RTL faults of `dv/mutants/mutants.tsv`
  for the units listed in `dv/mutants/units_enabled.txt`.
- `make coverage` merges the line and branch data of the `tb_top` runs of
  the last `make test` and checks it against the exclusions and their
  reasons in `dv/coverage/`. It also counts the cover points of the
  datapath checkers (`rtl/chk/sfj_cov.f`) and fails when one of
  `dv/coverage/cover_points.txt` is missing or never hit, or is not hit by
  the test named beside it. It then does the same for the merger, from the
  `tb_merge` runs, with `dv/coverage/merge_exclusions.txt` and
  `dv/coverage/merge_cover_points.txt`. A run whose data is missing, or was
  made from other sources, runs again first, so `make coverage` also works
  alone.
- `make formal` runs the SymbiYosys proofs of `dv/formal/` and the
  deliberate test bugs that show each proof can fail. Every proved property
  is also a concurrent assertion in the bound checkers, so it runs in every
  simulation. It holds 33 proofs and 23 test bugs, four proofs and six
  test bugs of them for the merger's network.
- `make accuracy` compares the jets of the `accuracy` test (square
  windows) and of the `accuracy_tall` test (every size at a half height of
  6) with a double-precision model, each with its own figures.
- `make synth` synthesizes and times the whole instance, and `make synth
  TOP=sfj_merge` the whole merger. `make gatesim`, after `make synth`, runs
  the `basic` test on the synthesized netlist with every flop starting
  unknown and checks that every control output is known from the first
  clock after reset, and `make gatesim TOP=sfj_merge` does the same with
  `merge_basic`. `make pnr` lays out the instance unit by unit from one
  config (`syn/config.mk`) and one SDC (`syn/constraints.sdc`), because the
  instance is far past 40,000 cells. The merger is laid out whole, from the
  same config and SDC, with `make pnr PNR_UNITS=sfj_merge`.

In a fresh clone on 8 cores, with an empty `HOME`, `.ci/run` passed all
six targets in 1,082 s on the machine that measured the mends (commit
707624c), each lane beside the others: `make lint` in 448 s (25 builds,
the format of 90 files and the actions of 450 checker assertions), `make
test` in 1,079 s (236 runs of 127 tests and 81 split compares, of which 62
compared and 19 had nothing to compare), `make elab` in 13 s, `make
mutants` in 448 s (67 mutants killed, m027 and m043 waived and m048, m068
and m076 proved equivalent, each with its reason in the table), `make
coverage` in 3 s after the test runs and `make formal` in 535 s (33 proofs
and 23 deliberate test bugs). In `make test` the Verilator build of
`tb_top` with coverage counters took 579 s, and the longest run,
`clu_full_occupancy` in the four-state simulator, took 125 s of its limit
of 900 s. The targets took 247 s (lint), 5,747 s (test), 9 s (elab), 689 s
(mutants), 3 s (coverage) and 1,534 s (formal) of processor time. The
test runner stops a Verilator build after an hour and a run at the limit
of its line in the test list. An earlier run failed when the kernel ended
the Verilator lint of `sfj_top` for lack of memory, which the memory budget
now prevents. Merger revision 2 passed the same way in 1,512 s (c03ba82).
Revision 4 of the instance passed the same way in 1,125 s, revision 3 in
740 s and release 1.0 in 1,130 s.

`.ci/run` prints the processor time of each target beside its wall time,
and the cores, memory and load of the machine.

Which tool runs each step, with versions and commands, is in
[tools/README.rst](tools/README.rst). The project needs Python 3 with NumPy
and SciPy.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | The RTL, one folder per unit, `sfj_top.f`, `sfj_merge.f` and a file list per unit; `rtl/merge/` holds the merger and `rtl/chk/` the bound checkers |
| `include/` | `sfj_regs.h` and `sfj_merge_regs.h`, the register headers for software |
| `dv/` | Testbenches (`dv/tb/`, and `dv/merge/` for the merger), reference models, test list, mutants, macro models; `dv/tests/cases/` holds small directed event files |
| `doc/` | Specification, microarchitecture, verification plan, design review, model |
| `syn/` | Timing constraints and the layout config |
| `tools/` | Tool-specific make include and scripts |
| `scripts/` | Test runner, mutant draw and run, report summaries |

## Known issues

The one list of failing tests, missed targets, gaps in the checks and
features not yet built is [dv/tests/known_issues.txt](dv/tests/known_issues.txt).
