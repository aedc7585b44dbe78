Verification
============

sfj_top is verified at the top level by a module-based SystemVerilog
testbench, ``tb_top``, that drives the block from an event file and compares
every output frame and every APB response with an expected file. The
expected file comes from the Python reference model in ``dv/model``, which
reads the same event file. The testbench and the model each build the lane
word stream on their own from the event records, so a fault in the framing,
the CRC or the skew handling of either one shows up as a difference.

Both were written from :doc:`interface`. Where the testbench and the model
disagree with the design, the specification decides which one is fixed.

Testbench
---------

The testbench is a set of modules with tasks. It uses no classes.

====================== ==================================================================
Module                 Role
====================== ==================================================================
``tb_top``             Clock, ``sfj_top``, event reader, clock-by-clock scheduler, report
``tb_lane_bfm``        Builds every lane frame (header, ten data words, trailer with
                       CRC-32) and presents the 28 lane words clock by clock
``tb_apb_bfm``         APB4 master: setup and access phases, waits for ``s_apb_pready``,
                       drives ``PSTRB`` on writes and ``PPROT`` 0
``tb_ttc_driver``      ``orbit_marker`` and ``swap_enable``
``tb_out_monitor``     Compares frames and responses with the expected file, checks the
                       output protocol on its own and writes the received frames
``tb_watchdog``        Ends a run that stops producing expected records
``tb_pkg``             Constants and the table-driven CRC-32
====================== ==================================================================

A clock is numbered by the rising edge that ends it, as in the
specification. The clock period is 2 ns, so a time t in ns in a log is
clock (t - 1) / 2. The scheduler in ``tb_top`` runs once per rising edge. It
first lets the APB model see the sampled ``s_apb_pready``, then reads the next
slot from the event file when the slot starts in the next clock, and then
sets every input for the next clock with nonblocking assignments. The
monitor samples the outputs in its own process at the same edge, so it
sees the values of the clock that the edge ends. Only one process writes
the inputs, which keeps the order of the BFM calls fixed in every
simulator.

The lane model keeps a ring of 32 words per lane. A slot's frames are
written into the ring when the slot is read, one clock before its phase 0.
A later frame overwrites an earlier one from its header clock on, which is
the override rule of the event file. Words that no frame wrote are zero.

Checks
~~~~~~

The monitor fails the run on any difference from the expected file: a frame
at another clock, a frame that is not listed, a listed frame that is
missing, a differing beat, an APB completion in another clock, or differing
read data or ``PSLVERR``. Nibbles written as ``x`` in a response are not
compared.

It also checks these rules on its own, without the model:

* ``m_out_first`` is high only with ``m_out_valid`` and only on beat 0, and
  every frame has 12 beats. ``m_out_data`` is zero while ``m_out_valid`` is
  low.
* Beat 11 holds the CRC-32 of beats 0 to 10, and every bit that the frame
  layout leaves unused is zero.
* The monitor follows the timing frame from the pins (locking marker,
  crossing counter with ``ORBIT_LEN``, ``RESYNC`` writes and resets). Every
  issued crossing must produce a frame whose beat 0 is exactly 37 clocks
  after the crossing's nominal trailer and carries the crossing's number.
  A crossing without its frame is reported as lost.
* Crossing numbers of consecutive frames increase by one, or wrap to 0 at an
  ``ORBIT_LEN`` that was in force, except for the first frame after a lock.
* No output is X or Z from the first clock after the initial reset, except
  read data nibbles that the expected file leaves open (unwritten spy
  memory).
* Registers below ``0x8000`` answer with no wait state, and every word of
  the spy memories with exactly two.

A frame cut by a reset is accepted only when its last beat is in the first
clock of the reset. A frame cut by the end of the run is not compared. The
model does not generate events that cut a frame by reset.

The run ends with ``TEST PASSED <name>`` only when no check failed, every
expected record was consumed and at least one record matched. Otherwise it
ends with ``$error``. Single differences are printed as ``ERROR:`` lines (the
first 40 of them), and the run stops after 100 errors.

The watchdog ends the run when listed frames went missing and no frame
matched for 240 clocks, when the same holds for register responses, or when
the run passes 4,000,000 clocks.

Cover points
~~~~~~~~~~~~

At the end of a run the testbench prints its cover points on lines that
start with ``tb: cover``. They count the stimulus (lane skew 0 to 6, skew
drops, slips, wrong header and trailer markers, bad CRCs, lanes off,
markers in each phase, resets in traffic, APB reads and writes, ``RESYNC``
and ``SWAP_REQ`` writes, ``swap_enable`` changes) and what the monitor saw
(back-to-back frames, orbit wraps, relocks, ``PSLVERR``, wait states and
accesses in the first clock after a reset).

Running the tests
-----------------

``make test`` runs every test of ``dv/tests/tests.txt`` in Verilator and in
the four-state simulator, with assertions on. For each test it generates
the event file with ``dv/model/gen_scenario.py`` and the expected file with
``dv/model/sfj_model.py`` in ``build/test/<name>``, and runs each simulator
in ``build/test/<name>/<simulator>``. A run fails on any error line in its
log, so a failed assertion of the design's bound checkers fails it even
when the testbench closes with ``TEST PASSED``. Tests listed in
``dv/tests/known_issues.txt`` are reported but do not fail the target.

To run one test by hand in Verilator, generate its files, build the
testbench once and start it:

.. code-block:: sh

   mkdir -p build/test/basic
   python3 dv/model/gen_scenario.py --scenario basic --out build/test/basic/events.txt
   python3 dv/model/sfj_model.py build/test/basic/events.txt build/test/basic/expected.txt
   verilator --binary --timing --assert -Wno-fatal --top-module tb_top \
       -f dv/tb/tb_sim.f -Mdir build/verilator -o sim
   build/verilator/sim +verilator+rand+reset+2 +test_name=basic +test_dir=build/test/basic

``python3 scripts/run_tests.py --only basic --sim verilator`` does the same
for one test of the list.

The file list ``dv/tb/tb_sim.f`` holds the design (``rtl/sfj_top.f``), its
bound checkers (``rtl/sfj_chk.f``), the simulation models of the RAM macros
(``dv/macros/macros.f``) and the testbench (``dv/tb/tb_top.f``).
Verilator builds it with ``--binary --timing --assert`` and runs with
``+verilator+rand+reset+2``, so every register starts from a random value.
In the four-state simulator a test with ``random_start=sfj_top`` starts the
design from a random two-state value, and the others start it from X.

The testbench takes these plusargs:

====================== =================================================
Plusarg                Meaning
====================== =================================================
``+test_name=NAME``    Name printed in the closing line
``+test_dir=DIR``      Folder of the files below
``+events=FILE``       Event file (default ``DIR/events.txt``)
``+expect=FILE``       Expected file (default ``DIR/expected.txt``)
``+received=FILE``     Received frames (default ``DIR/received.txt``)
``+seed=N``            Printed only, the stimulus is in the event file
``+max_errors=N``      Errors after which the run stops (default 100)
``+watchdog=N``        Watchdog limit in clocks (default 240)
``+max_clocks=N``      Longest run (default 4,000,000)
``+make_target=NAME``  Target named with the measured latency
``+lane_dump=FILE``    Writes every nonzero lane beat, for debugging
====================== =================================================

The received file has the format of the expected file, with ``F`` lines
only. ``make accuracy`` reads it.

Event and expected files
------------------------

The formats of the event file and the expected file are given in
:doc:`model`. The testbench reads every record of both and fails on a line
that it cannot parse. It drives clock c of the event file so that the
design samples the inputs at rising edge c, and it compares the outputs
sampled at the same edge with the expected file.

Tests
-----

The seed of every test is its scenario's own seed, so a test always runs
the same events.

======================= ===== ============================================================
Test                    Seed  Stimulus
======================= ===== ============================================================
``basic``               1     A few crossings with a few jets, reset configuration
``random``              2     2,000 crossings of random physics and configuration, skew
                              0 to 6 changing from crossing to crossing
``lane_errors``         10    Missing headers, slips, bad CRCs and trailer markers, skew
                              rises and drops, lanes off; flags and counters read back
``lone_tower``          4     Lone towers, one candidate at every size
``compact_jet``         5     3x3 and 2x2 jets, one candidate at the peak
``plateau``             6     Flat blocks of equal towers, one candidate each
``eta_edge``            7     Jets on rows 0, 1, 38 and 39 over pileup
``core_halo``           8     Jets on columns 5, 6, 21 and 22, saturated towers in the halo
``pileup_above``        9     Pileup above the window sum, subtracted ET clamped at zero
``stuck_tower``         11    A data word with ``8'hA5`` in its marker byte on a lane that
                              loses one header
``swap_badcrc``         12    Swaps at orbit markers while lane 15 sends bad CRCs, shadow
                              writes around the busy window
``swap_enable``         13    ``SWAP_REQ`` with ``swap_enable`` low at one marker and high
                              at the next
``marker_errors``       14    Late, stray and missing markers, long and short orbits
``marker_saturate``     15    ``MARKER_ERRORS`` counting to 65535 and holding
``orbit_wrap``          16    Short orbits, ``ORBIT_LEN`` changes and ``ORBIT_LEN`` 1
``resync``              17    ``RESYNC`` in every phase, with and without a pending swap,
                              markers in the drain
``reset_mid``           18    Resets in traffic, a marker and an APB access in the first
                              clock after reset
``registers``           19    Reset values, strobes, read-only and unmapped addresses,
                              ``ORBIT_LEN`` 0, ``CNT_CLEAR`` and ``LAT_CLEAR`` meeting events
``review_lone_tower``   21    A lone tower of 1023 at row 20, column 12
``review_eta_edge``     22    A tower of 200 at row 0 over pileup, seed threshold 20
``review_badcrc_reach`` 23    A bad CRC on lane 14 beside a jet at column 12
``review_resync``       24    ``RESYNC`` in slot 4 of crossing 100 under traffic
``counters``            30    Every lane counter of every kind, ``CNT_CLEAR``
``counters_saturate``   31    ``MISM_CNT`` of every lane counting to 65535 and holding
``spy_roundtrip``       25    Capture, then playback in later orbits with idle lanes
``spy_trigger_xnum``    26    Trigger on a crossing number, count 8, ring read back
``spy_trigger_err``     27    Trigger on the first lane flag, count 8, ring read back
``spy_orbit_wrap``      28    Capture and playback across the wrap of a short orbit
``spy_apb``             29    Spy accesses in every spy state, strobes, an edited slot
                              played back
``spy_play_stop``       32    ``STOP`` in a running playback
``spy_undefined``       33    Spy memory bytes that were never written
``full_occupancy``      3     10,000 consecutive busy crossings, latency target
``accuracy``            20    10,000 crossings for the ET accuracy target
======================= ===== ============================================================

Features and risks
------------------

==================================================== ===================================== =====================================
Feature or risk                                      Tests                                 Cover points and checks
==================================================== ===================================== =====================================
Frame entry at skew 0 to 6, skew changes             ``random``, ``lane_errors``           skew 0-6, skew drops
Missing header, slip, zeroing and their flags        ``lane_errors``, ``stuck_tower``      slips, header markers, lanes off
Bad CRC and trailer marker flags, counters           ``lane_errors``, ``swap_badcrc``      bad CRCs, trailer markers
False header on a stuck tower                        ``stuck_tower``                       header markers
Window sums, clipping at the η edges                 ``eta_edge``, ``random``              model's uniform-filter check
Local maxima: lone tower, compact jet, plateau       ``lone_tower``, ``compact_jet``,      model's brute-force maxima check
                                                     ``plateau``, ``review_lone_tower``
Jets at the η edge over pileup                       ``eta_edge``, ``review_eta_edge``
Core and halo boundary, saturated halo tower         ``core_halo``
Pileup above the window sum                          ``pileup_above``
Suspect reach of a lane error                        ``lane_errors``,
                                                     ``review_badcrc_reach``
Calibration, rounding and ET bins                    ``accuracy``, ``random``
Sort, ties, sums and counts                          every datapath test                   beat comparison
Constant latency of 37, nothing lost                 every test, ``full_occupancy``        monitor latency and loss checks
Back-to-back frames at full rate                     ``full_occupancy``                    frames back to back
Locking, misplaced and missing markers               ``marker_errors``,                    markers in phase 0-11
                                                     ``marker_saturate``
Orbit wrap and ``ORBIT_LEN`` changes                 ``orbit_wrap``                        orbit wraps, numbering check
Resync in every phase, markers in the drain          ``resync``,                           resync writes, relocks
                                                     ``review_resync``
Configuration swap and ``swap_enable``               ``swap_enable``, ``swap_badcrc``      swap requests, swap_enable changes
Shadow writes in the busy window                     ``swap_badcrc``                       ``PSLVERR``
Reset in traffic, access and marker right after      ``reset_mid``                         resets in traffic, first-clock
                                                                                           accesses
Register map, strobes, errors, counter clears        ``registers``, ``lane_errors``        ``PSLVERR``
Output frame CRC and unused bits                     every test                            monitor format check
Unknown values on outputs                            every test in the four-state          monitor X check
                                                     simulator
Error counters, clearing and saturation              ``counters``,                          ``PSLVERR``
                                                     ``counters_saturate``
Spy capture, triggers and playback                   ``spy_roundtrip``,                    spy wait states
                                                     ``spy_trigger_xnum``,
                                                     ``spy_trigger_err``,
                                                     ``spy_orbit_wrap``,
                                                     ``spy_play_stop``
Spy access rules and undefined contents              ``spy_apb``, ``spy_undefined``        ``PSLVERR``, spy wait states
Two instances on shared halo columns                 none yet                              none
==================================================== ===================================== =====================================

Targets
-------

``full_occupancy`` measures the latency of every frame and prints it on a
line that starts with ``tb: latency``, with the make target that ran it.
The requirement is a constant latency of at most 40 clocks over 10,000
consecutive full-occupancy crossings with none lost, and the specification
fixes it at 37.

``accuracy`` checks that the design's frames equal the model's bit for bit.
The target (calibrated ET within 1 LSB of a double-precision model for 99.9%
of the jets and within 2 LSB for all) is measured on the frames that this
test received by ``make accuracy``, which must run after ``make test``.

Tests that fail for a reason in the design, and checks not yet built, are
listed in ``dv/tests/known_issues.txt``.

Two-instance test
-----------------

The chip-level testbench ``tb_chip`` places two ``sfj_top`` instances side
by side on one clock, as on the trigger ASIC. They share ``rst_n``,
``orbit_marker`` and ``swap_enable``, and each has its own lanes, APB port,
lane and APB models (``chip_stimulus``), output monitor and watchdog. The
test covers 44 global φ columns:

========= ==================== ============== ======================
Instance  Sector columns 0-27  Core           Shared halo columns
========= ==================== ============== ======================
A         global 0 to 27       global 6-21    22-27 (B's core)
B         global 16 to 43      global 22-37   16-21 (A's core)
========= ==================== ============== ======================

``dv/model/gen_chip.py`` draws one global event and writes an event file
for each instance. Both files hold the same slots, markers, ``swap_enable``
records and APB traffic, and the lanes of each are its own 28 columns. The
two copies of a shared column get independent skews. The expected
frames of each instance come from the reference model run on its own
event file. ``chip_stimulus`` drives the common pins from A's file and fails
the run in any clock where B's file asks for a different reset, marker or
``swap_enable``.

Scenarios
~~~~~~~~~

===================== ===== ==============================================================
Scenario              Seed  Stimulus
===================== ===== ==============================================================
``chip_clean``        31    Jets, plateaus and saturated towers on the A/B boundary
                            (global 21 and 22), in the shared halos and in the outer
                            halos, bad-channel towers, then 40 random crossings
``chip_halo_missing`` 32    One instance misses the header of its copy of a shared column
                            (wrong marker, no frame or wrong crossing number) under a jet,
                            the other sees it intact
``chip_halo_badcrc``  33    One instance sees a bad CRC on its copy of a shared column, 4
                            to 7 columns from a jet, so the column lies in the window, just
                            inside the reach or just beyond it
``chip_swap``         34    A new configuration and ``SWAP_REQ`` in both instances, held by
                            ``swap_enable`` at one marker and swapped at the next
===================== ===== ==============================================================

The generator keeps at most 12 candidates of a size in each instance's core
for the clean scenarios, and at most 9 of the clean plane for the error
scenarios, so every candidate is listed. The reset configuration, or in
``chip_swap`` the configuration in force, has ``PU_CAP`` = 0, so the
subtracted ET equals the window sum in both instances.

Checks
~~~~~~

Each monitor compares every frame and register response of its instance
with the model, as in ``tb_top``, and writes the received frames. The run
ends with ``TEST PASSED <name>`` only when both instances pass.

``dv/model/check_chip.py`` then reads ``global.npz`` and both received-frame
files and checks, without the model:

* for ``chip_clean`` and ``chip_swap``, that the jets reported by A and B
  together equal the local maxima of the 44-column plane at global columns
  6 to 37, size by size and crossing by crossing, each reported exactly
  once and by the instance that owns the column, with the calibrated ET,
  saturated and suspect flags computed from the plane and the active
  configuration;
* for ``chip_halo_missing`` and ``chip_halo_badcrc``, that every reported
  jet that is missing from, moved from or duplicated against the clean
  global plane, or whose ET differs from it, is suspect, and that a jet of
  the clean plane goes unreported only when its owner zeroed a column in
  its reach;
* in every scenario, that the suspect flag of each reported jet follows the
  reach rule (a bad tower in the window, or a zeroed or bad-CRC column of
  that instance from x-h-2 to x+h+2), and that the lane error flags of
  beat 0 equal the injected faults.

The local maxima are found by a plain search of the 24 neighbours on window
sums built from shifted additions, with windows clipped at the η edges. The
script prints what it compared and fails when no crossing or no jet was
compared. Frames of crossings issued after the last slot carry no event
data and are not compared.

Running the test
~~~~~~~~~~~~~~~~

The test runner does not run a test with two event files yet, so you run
it by hand. Generate the files, build the testbench once, run it in each
simulator and check the received frames:

.. code-block:: sh

   python3 dv/model/gen_chip.py --scenario chip_clean --out-dir build/chip/chip_clean --model
   verilator --binary --timing --assert -Wno-fatal --top-module tb_chip \
       -f dv/tb/tb_chip.f -Mdir build/chip/verilator -o sim
   mkdir -p build/chip/chip_clean/verilator
   build/chip/verilator/sim +verilator+rand+reset+2 +test_name=chip_clean +seed=31 \
       +test_dir=build/chip/chip_clean +received_a=build/chip/chip_clean/verilator/received_a.txt \
       +received_b=build/chip/chip_clean/verilator/received_b.txt
   python3 dv/model/check_chip.py build/chip/chip_clean/global.npz \
       build/chip/chip_clean/verilator/received_a.txt build/chip/chip_clean/verilator/received_b.txt

The four-state simulator takes the same plusargs (see ``tools/tools.mk``
for its command). ``tb_chip`` reads ``events_a.txt``, ``events_b.txt``,
``expected_a.txt`` and ``expected_b.txt`` from ``+test_dir`` and writes
``received_a.txt`` and ``received_b.txt`` there. ``+events_a``,
``+events_b``, ``+expect_a``, ``+expect_b``, ``+received_a`` and
``+received_b`` name other files, and ``+test_name``, ``+seed``,
``+max_errors``, ``+watchdog`` and ``+max_clocks`` work as in ``tb_top``.
Note that the monitors print their errors without the instance name, so
you compare a printed beat with ``expected_a.txt`` and ``expected_b.txt``
to tell which instance sent it.
