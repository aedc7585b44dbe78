# sandflat-jf

sandflat-jf is a Level-1 calorimeter jet finder for a sector of 28 × 40
trigger towers. Twenty-eight lanes deliver one frame per bunch crossing, a
crossing every 12 clocks at 480 MHz. The block builds summed-area tables of
the tower energies, finds asymmetric local maxima of 5×5, 7×7 and 9×9
windows, subtracts pileup, calibrates, and sends the twelve leading jets of
each size in a 12-beat output frame a constant 37 clocks after the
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
| Latency, nominal trailer to beat 0 | 37 clocks on every one of 10,006 frames, none lost | constant, at most 40 | `make test` (`full_occupancy`) |
| Calibrated ET against double precision | 100% of 215,232 jets within 1 LSB, largest difference 0.524 LSB | 99.9% within 1 LSB, all within 2 LSB | `make accuracy` after `make test` |
| Whole instance at 480 MHz, slow ASAP7 corner | worst slack -489.6 ps, 1,124 failing endpoints, 619,741 cells (missed) | no negative slack | `make synth` |
| Line and branch coverage of the RTL | 328 of 328 lines, 345 of 346 branches, 37 of 37 cover points | 90% | `make coverage` |
| Layout of `sfj_cond` | 24,384 cells, no DRC or antenna violation, setup +693 ps and hold +25 ps over both corners, routed netlist equal to the RTL | every net routed, no violation, no negative slack | `make pnr PNR_UNITS=sfj_cond` |

Known issues and unmet targets are listed in
[dv/tests/known_issues.txt](dv/tests/known_issues.txt) and under
[Known issues](#known-issues) below.

## Running the checks

The test command, which `.ci/run` runs after installing what it needs, is:

```
make lint test elab mutants coverage formal
```

- `make lint` runs Verilator `-Wall` and slang on the block and on every
  unit's file list, with the waivers and their reasons in `rtl/lint/`.
- `make test` runs the top-level, two-instance and unit tests of
  `dv/tests/tests.txt` in Verilator and in the four-state simulator, on
  fixed seeds with assertions on. Each test generates its events with
  `dv/model/gen_scenario.py`, and the reference model `dv/model/sfj_model.py`
  writes the expected frames.
- `make elab` reads the block in synthesis lint and refuses latches,
  combinational loops and undriven or multiply driven nets.
- `make mutants` runs the one-line RTL faults of `dv/mutants/mutants.tsv`
  for the units listed in `dv/mutants/units_enabled.txt`.
- `make coverage` measures line and branch coverage of the RTL over the
  tests of `tb_top` in Verilator, with the exclusions and their reasons in
  `dv/coverage/`.
- `make formal` runs the SymbiYosys proofs of `dv/formal/` and the
  deliberate test bugs that show each proof can fail.
- `make accuracy` compares the jets of the `accuracy` test with a
  double-precision model.
- `make synth` synthesizes and times the whole instance. `make pnr` lays
  out the block unit by unit from one config (`syn/config.mk`) and one SDC
  (`syn/constraints.sdc`), because the instance is far past 40,000 cells.

In a fresh clone on 8 cores, `.ci/run` passed all six targets in 1,488 s:
77 test runs, 29 mutants killed and one waived (m027, with its reason in
the table), 17 proofs and deliberate test bugs.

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

- The whole instance misses 480 MHz at the slow corner after two rounds of
  RTL changes (`make synth`). Before them the worst slack was -404.2 ps with
  4,511 failing endpoints; after them it is -489.6 ps with 1,124. The worst
  paths per unit are the spy memory enables and the APB read mux in
  `sfj_csr` (-490 ps), the pileup prefix differences in `sfj_pu` (-348 ps),
  the last bitonic level and the running merge loop in `sfj_sort_merge`
  (-245 ps and -45 ps), the compactor's slot select (-232 ps) and the
  coefficient pick in `sfj_cal` (-109 ps). No two bitonic levels share a
  clock.
- Only `sfj_cond` has been laid out. The other units, the equivalence check
  of their routed netlists and the netlist simulation from X have not been
  run.
- The formal proofs run at reduced sizes: the compactor bounded at depth 3
  with 12 free candidate positions a task, the timing control unbounded for
  orbit lengths of 1 to 4, one receiver lane bounded at depth 40. The
  running top-12 merge has no closed proof; its order is checked by an
  assertion in simulation and against a sorted reference in `unit_sort`.
- A reset while an output frame is on the pins is not tested, because the
  reference model does not predict a cut frame.
- The two-instance tests and the local-maximum unit bench run in the
  four-state simulator alone, to keep the Verilator builds within the CI
  budget.

