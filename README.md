# sandflat-jf

sandflat-jf is a Level-1 calorimeter jet finder for a sector of 28 × 40
trigger towers. Twenty-eight lanes deliver one frame per bunch crossing, a
crossing every 12 clocks at 480 MHz. The block builds summed-area tables of
the tower energies, finds asymmetric local maxima of 5×5, 7×7 and 9×9
windows, subtracts pileup, calibrates, and sends the twelve leading jets of
each size in a 12-beat output frame a constant 39 clocks after the
crossing's nominal trailer. It has no back-pressure anywhere.

```
 lanes[28] -> rx -> cond -> sat -> lbuf -> win -> lmax -> compact -> pu -> cal -> merge -> tx -> out[4]
                     |                                             ^                     |
                     +------------- pu density (row means) --------+                     +-> sums, counts
 orbit ----> ttc (phase, crossing number, tokens, swap, latency)
 APB <-----> csr (registers, shadow configuration, counters, spy and playback)
```

## Features

- 28 lane receivers with header search over 7 clocks of skew, deskew,
  crossing-number check, zeroing of bad lanes and a CRC-32 check at 48 bits
  a clock.
- Orbit lock, crossing counter wrapping at a programmable orbit length,
  misplaced-marker counting, resync at a crossing boundary.
- Masking, noise threshold, saturated and bad-channel flags, summed-area
  tables modulo 2^17 with a narrow table of saturated and bad counts.
- 240 window sums a beat, local maxima on {window sum, central ET} with
  seed-gated neighbours, a 64-to-16 compactor per size.
- Pileup from row densities through a reciprocal table, exact subtraction,
  calibration with one round-to-nearest-even and saturation.
- Bitonic sort of every row group and a running top-12 merge per size,
  per-size ET sums and counts at four thresholds, suspect flags, an output
  CRC-32 at 256 bits a clock.
- APB4 registers with double-buffered configuration that swaps at an orbit
  marker under a common `swap_enable` input, per-lane error counters,
  latency measurement, and an 8-crossing spy of input and output with
  playback.

The interface, every register and the bit-exact arithmetic are specified in
[doc/interface.rst](doc/interface.rst). The unit timing contract is in
[doc/microarchitecture.rst](doc/microarchitecture.rst).

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Latency, nominal trailer to beat 0 | 38 clocks on every one of 10,006 frames, none lost | constant, at most 40 | `make test` (`full_occupancy`) |
| Calibrated ET against double precision | 100% of 215,232 jets within 1 LSB, largest difference 0.524 LSB | 99.9% within 1 LSB, all within 2 LSB | `make accuracy` after `make test` |
| Whole instance at 480 MHz, slow ASAP7 corner | worst slack -93.4 ps, 33 failing endpoints, 620,784 cells (missed); the layout estimate of synthesis meets the clock with 4 ps to spare | no negative slack | `make synth` |
| Synthesized netlist from X | `basic` passes, 18 frames and 3 responses match, every control output known on all 296 clocks after reset | one top-level test passes, control outputs known after reset | `make gatesim` after `make synth` |
| Line and branch coverage of the RTL | 360 of 360 lines, 348 of 348 branches, 38 of 38 cover points | 90% | `make coverage` |
| Layout of `sfj_cond` | 24,384 cells, no DRC or antenna violation, setup +693 ps and hold +25 ps over both corners, routed netlist equal to the RTL | every net routed, no violation, no negative slack | `make pnr PNR_UNITS=sfj_cond` |
| Layout of `sfj_ttc` | 1,365 cells, no DRC or antenna violation, setup +1,073.7 ps and hold +10.8 ps over both corners, routed netlist equal to the RTL | every net routed, no violation, no negative slack | `make pnr PNR_UNITS=sfj_ttc` |

Known issues and unmet targets are listed in
[dv/tests/known_issues.txt](dv/tests/known_issues.txt) and under
[Known issues](#known-issues) below.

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

- `make lint` runs Verilator `-Wall` and slang on the block and on every
  unit's file list, with the waivers and their reasons in `rtl/lint/`.
- `make test` runs the top-level, two-instance and unit tests of
  `dv/tests/tests.txt` in Verilator and in the four-state simulator, on
  fixed seeds with assertions on. Each test generates its events with
  `dv/model/gen_scenario.py`, and the reference model `dv/model/sfj_model.py`
  writes the expected frames. The longest runs start first. The Verilator
  build of `tb_top` counts lines and branches, and each of its runs leaves
  its coverage data in its run folder.
- `make elab` reads the block in synthesis lint and refuses latches,
  combinational loops and undriven or multiply driven nets.
- `make mutants` runs the one-line RTL faults of `dv/mutants/mutants.tsv`
  for the units listed in `dv/mutants/units_enabled.txt`.
- `make coverage` merges the line and branch data of the `tb_top` runs of
  the last `make test` and checks it against the exclusions and their
  reasons in `dv/coverage/`. A run whose data is missing, or was made from
  other sources, runs again first, so `make coverage` also works alone.
- `make formal` runs the SymbiYosys proofs of `dv/formal/` and the
  deliberate test bugs that show each proof can fail. Every proved property
  is also a concurrent assertion in the bound checkers, so it runs in every
  simulation.
- `make accuracy` compares the jets of the `accuracy` test with a
  double-precision model.
- `make synth` synthesizes and times the whole instance. `make gatesim`,
  after `make synth`, runs the `basic` test on the synthesized netlist with
  every flop starting unknown and checks that every control output is
  known from the first clock after reset. `make pnr` lays out the block
  unit by unit from one config (`syn/config.mk`) and one SDC
  (`syn/constraints.sdc`), because the instance is far past 40,000 cells.

In a fresh clone on 8 cores, `.ci/run` passed all six targets in 1,481 s,
well over the ten-minute aim: 85 test runs, 29 mutants killed and one
waived (m027, with its reason in the table), 19 proofs and deliberate test
bugs. The longest lane was `make test` (1,470 s), whose longest run,
`counters_saturate` in Verilator, took 625 s with the four lanes sharing
the cores.

Which tool runs each step, with versions and commands, is in
[tools/README.rst](tools/README.rst). The project needs Python 3 with NumPy
and SciPy.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | The RTL, one folder per unit, `sfj_top.f` and a file list per unit; `rtl/chk/` holds the bound checkers |
| `include/` | `sfj_regs.h`, the register header for software |
| `dv/` | Testbenches, reference model, test list, mutants, macro models; `dv/tests/cases/` holds small directed event files |
| `doc/` | Specification, microarchitecture, verification plan, design review, model |
| `syn/` | Timing constraints and the layout config |
| `tools/` | Tool-specific make include and scripts |
| `scripts/` | Test runner, mutant draw and run, report summaries |

## Known issues

These are the misses and gaps as they stand:

- The whole instance still misses 480 MHz at the slow corner in the timing
  report of `make synth`, after four rounds of RTL changes. The first
  measurement showed -404.2 ps with 4,511 failing endpoints, and the one
  before this last round -489.6 ps with 1,124. It now shows -93.4 ps with
  33 failing endpoints, in the compactor's slot select (-93.4 ps), the
  running merge (-40.0 ps) and the pileup subtraction (-23.6 ps). The
  layout estimate of the same run meets the clock with 4 ps to spare. The
  local-maximum comparisons showed -127.8 ps in one run of this round and
  none in the last, so their margin is small. Bitonic levels 2 and 3 share
  a clock, which synthesis shows they fit, and every other level has its
  own.
- Only `sfj_cond` and `sfj_ttc` have been laid out. `sfj_lbuf` cannot be
  laid out alone at the shared settings: its 26,442 port bits need a die
  perimeter of 1,692 um, and on a die of that size its inputs miss hold by
  up to 358 ps. `sfj_tx` misses the clock by 48.8 ps from `rst_n` in its
  own synthesis, which times the reset like a data input, so it has not
  been laid out. The other units have not been laid out.
- The formal proofs run at reduced sizes: the compactor bounded at depth 4
  with 12 free candidate positions a task, the timing control unbounded for
  orbit lengths of 1 to 4, one receiver lane bounded at depth 40, and the
  running merge unbounded for a list of 4 with a 2-bit ET and a sorter
  that is assumed. The spacing of the local maxima is proved unbounded at
  the full key for size 0, whose module the other sizes share, and its
  boundary cases are reached with 3-bit sums and 2-bit central ETs. The
  whole sorter has no closed proof; it is checked in simulation by the
  merge's concurrent twin and against a sorted reference in `unit_sort`.
- `m027` stays waived. Its equivalence proof leaves three bits of the
  output spy memory address unproven, which differ only while that memory
  is not enabled.
- Verilator line coverage places no point on continuous assignments and
  generate logic, so the line figure says little about the datapath.
  Toggle and expression coverage are not measured.
- The two-instance tests and the local-maximum unit bench run in the
  four-state simulator alone, to keep the Verilator builds within the CI
  budget.
