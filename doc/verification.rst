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
                       CRC-32) and presents the 56 lane words clock by clock
``tb_apb_bfm``         APB4 master: setup and access phases, waits for ``s_apb_pready``
                       through any reset, drives ``PSTRB`` on writes and ``PPROT`` 0
``tb_ttc_driver``      ``orbit_marker`` and ``swap_enable``
``tb_out_monitor``     Compares frames and responses with the expected file, checks the
                       output protocol on its own and writes the received frames
``tb_watchdog``        Ends a run that stops producing expected records
``tb_pkg``             Constants and the table-driven CRC-32
``tb_counter_preset``  Writes the lane counter presets of the event file into the design,
                       bound into ``tb_top`` by ``dv/tb/tb_sim.f`` alone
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

A ``PRESET`` record of the event file sets lane counters to given values
without counting up to them. The counters have no load port, so
``tb_counter_preset`` writes the values straight into the counter register
of ``sfj_csr_cnt`` (``u_cnt.count_reg``) at the falling edge in the middle
of the preset clock. It also forces the copy that the register block
checker keeps for its step assertion (``a_count_step``) to the same values
until the next falling edge, because a preset is no step. A preset counter
that counts or clears at the end of that clock would lose its preset, so
the testbench fails the run there. The model refuses such a file before
the simulator starts (see :doc:`model`). The gate-level build has no such
register and does not bind the module, so a ``PRESET`` record fails its
run there.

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
  issued crossing must produce a frame whose beat 0 is exactly 39 clocks
  after the crossing's nominal trailer and carries the crossing's number.
  A crossing without its frame is reported as lost.
* Crossing numbers of consecutive frames increase by one, or wrap to 0 at an
  ``ORBIT_LEN`` that was in force, except for the first frame after a lock.
* No output is X or Z from the first clock after the initial reset, except
  read data nibbles that the expected file leaves open (unwritten spy
  memory).
* Every access has the wait states that the Registers section of
  :doc:`interface` gives for its kind: exactly three for an accepted spy
  memory access and one for every other access, read or write, refused or
  not. The monitor decides the kind from the address and ``PSLVERR``, and
  counts the accepted register accesses with one wait state and the spy
  memory accesses with three on a ``tb: cover`` line. A transfer that a
  reset held is checked by the reset rules below instead.

A frame cut by the end of the run is not compared.

``registers`` was run once in the four-state simulator on a copy of the
design whose register reads answer with no wait state from an unregistered
read select, a deliberate test bug. It failed on the wait-state check of
the monitor and on three assertions of the register block checker (the
first access clock of a read, the single wait state of a register read, and
read data from its register). That run was made before writes gained their
wait state, against the checker of that time.

Reset
~~~~~

The outputs leave from registers with a synchronous reset, so in the clock
in which ``rst_n`` is first sampled low (clock r) the pins still show what
was computed before the reset. The model and the monitor read the Reset
section of :doc:`interface` this way:

* A frame whose beat j is on the pins in clock r is cut after beat j. Beats
  0 to j leave in clocks r-j to r, ``m_out_valid`` is low from clock r+1,
  and no later beat of that frame appears. A reset first sampled in beat 11
  leaves the whole frame.
* Every crossing whose beat 0 would come after clock r is dropped, and its
  frame never appears. The first frame after the reset belongs to a
  crossing issued after the next lock, 39 clocks after its nominal trailer.
* From clock r+1 to the last clock of the reset, ``m_out_valid``,
  ``m_out_first`` and ``s_apb_pready`` are low.
* ``s_apb_pready`` is low in every clock in which ``rst_n`` is low, and a
  transfer whose completion would come in clock r or later has no effect.
  The monitor fails on any completion while ``rst_n`` is low.
* The APB master does not see ``rst_n``, as in a system. Once it has driven
  the setup phase of a transfer, it keeps ``PSEL``, ``PENABLE`` from the
  next clock, the address, the direction, the write data and the strobes
  until ``s_apb_pready`` is high, whatever ``rst_n`` does, and it also
  drives a transfer that the event file sets up in a reset clock. With f
  the first clock in which ``rst_n`` is high again, such a held transfer
  must complete in clock f+1 with ``PSLVERR`` high and ``PRDATA`` zero,
  for a write as well as a read. The model lists that response, and the
  monitor also checks the clock, ``PSLVERR`` and ``PRDATA`` on its own
  from ``rst_n``. A transfer whose setup phase is in clock f completes
  normally. Because the held transfer is still on the bus in clock f, the
  next access can start in clock f+2 at the earliest.

The model lists a cut frame as a ``C`` record that holds only the beats
that leave. The monitor compares them bit for bit and also checks the cut
on its own from ``rst_n``, so it fails on a listed whole frame that a reset
cuts, on a cut frame that goes on past clock r, and on one that stops
before it.

The run ends with ``TEST PASSED <name>`` only when no check failed, no
assertion of the bound checkers failed, every expected record was consumed
and at least one record matched. Otherwise it ends with ``$error`` on a
``TEST FAILED`` line that gives the number of errors and of failed
assertions, so the simulator exits with a nonzero status. Single differences
are printed as ``ERROR:`` lines (the first 40 of them), and the run stops
after 100 errors, failed assertions included.

Every checker under ``rtl/chk`` reports a failed assertion through
``rtl/chk/sfj_chk_pkg.sv``, which prints an ``ERROR:`` line with the
assertion's name and counts it for the testbench. The action blocks do not
call ``$error``, because Verilator stops a run at its first ``$error`` and
the testbench would then print no verdict. A new assertion needs the same
action block, and every testbench's file list must read the package before
the checkers.

The watchdog ends the run when listed frames went missing and no frame
matched for 240 clocks, when the same holds for register responses, or when
the run passes 4,000,000 clocks. The APB master has a watchdog of its own:
a transfer whose access phase has had 64 clocks with ``rst_n`` high without
``s_apb_pready`` fails the run and stops it in ``tb_top``. Clocks in reset
are not counted, because the block cannot answer while ``rst_n`` is low.

Cover points
~~~~~~~~~~~~

At the end of a run the testbench prints its cover points on lines that
start with ``tb: cover``. They count the stimulus (lane skew 0 to 6, skew
drops, slips, wrong header and trailer markers, bad CRCs, lanes off,
markers in each phase, resets in traffic, APB reads and writes, ``RESYNC``
and ``SWAP_REQ`` writes, ``swap_enable`` changes) and what the monitor saw
(back-to-back frames, orbit wraps, relocks, ``PSLVERR``, wait states,
accesses in the first clock after a reset, transfers held through a reset
and frames cut by reset). A run
with cut frames also prints how many were cut after each beat.

Running the tests
-----------------

``make test`` runs every test of ``dv/tests/tests.txt`` in Verilator and in
the four-state simulator, with assertions on. For each test it generates
the event file with ``dv/model/gen_scenario.py`` and the expected file with
``dv/model/sfj_model.py`` in ``build/test/<name>``, and runs each simulator
in ``build/test/<name>/<simulator>``. A run passes only when the simulator
exits with status 0 and its log holds the ``TEST PASSED`` line and no error
line. Tests listed in ``dv/tests/known_issues.txt`` are reported but do not
fail the target.
The target also compares the jet frames of split and unsplit towers in the
model for every scenario test of ``dv/tests/tests.txt`` and
``dv/tests/tests_long.txt``, as described under "Two layers and clusters".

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
:doc:`model`. Besides ``F`` and ``R`` records, the expected file can hold
``C c n b0 ... b(n-1)``, a frame whose beat 0 is in clock c and that a reset
cuts after n beats (1 to 11), with the n beats that leave. The testbench reads every record of both and fails on a line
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
``reset_frame``         35    Resets first sampled in beats 0, 1, 5, 6, 10 and 11 of an
                              output frame, of 1 to 6 clocks, each followed by a marker and
                              an APB access in the first clock after it; registers written
                              before a reset read back their reset values
``reset_spy``           36    Resets while the spy is armed, triggered before the ring
                              froze, and playing back; a spy access in the first clock after
                              each (``SPY_STATUS``, an accepted memory read, a refused
                              ``STOP``) and live lanes after the relock
``reset_apb``           37    Spy memory reads and writes whose access phase a reset cuts,
                              unlocked with idle lanes and under traffic, register reads and
                              writes cut in their wait state and in their completion clock,
                              each held to the clock after the reset and followed by an
                              access two clocks later
``reset_config``        38    A configuration swapped in at the lock, then a reset in
                              traffic; frames after the relock use the reset configuration
                              and the shadow registers read their reset values
``reset_apb_held``      130   Register and accepted spy memory transfers held through
                              resets first low in every clock of the transfer (an ``ID``
                              read with ``rst_n`` low in its first access clock alone,
                              resets from the setup, decision and completion clocks of 1 to
                              3 clocks, ``NOISE_THR`` and ``ORBIT_LEN`` writes, spy memory
                              reads and writes cut in each wait state and in the completion
                              clock), a read held by two resets in a row, setup phases in
                              the middle and in the last clock of a reset; each is followed
                              back to back by an access and by reads that show no effect.
                              Writes and reads set up in the first clock after a reset that
                              holds no transfer complete normally
``register_read_edges`` 43    Register reads with their setup phase in the clock before, of
                              and after a change of ``STATUS`` (lock, swap, ``SWAP_REQ``,
                              ``RESYNC``, relock) and ``CROSSING`` (crossing, orbit wrap,
                              ``RESYNC``, relock), at both edges of the model's spy windows
                              (``ARM``, ``STOP``, trigger, freeze, ``PLAY``, end of
                              playback), ``SPY_TAG`` after each freeze and ``STOP``, and
                              ``SPY_CTRL`` and ``SPY_PLAY`` right before a write and in the
                              clock after it completes; transfers back to back
``no_crossing``         122   Register writes and reads, ``SWAP_REQ``, ``RESYNC``, both
                              clears, ``ARM``, ``STOP`` and a reset while lane frames with
                              jets and faults arrive and no orbit marker comes, so no
                              crossing is issued; the lane counters read 0 and no frame
                              may leave
``review_lone_tower``   21    A lone tower of 1023 at row 20, column 12
``review_eta_edge``     22    A tower of 200 at row 0 over pileup, seed threshold 20
``review_badcrc_reach`` 23    A bad CRC on lane 14 beside a jet at column 12
``review_resync``       24    ``RESYNC`` in slot 4 of crossing 100 under traffic
``resync_relock_62``    162   Relocking markers in exactly P+62, the first clock after the
                              drain, after ``RESYNC`` acting in phases 5, 0 and 9 of a
                              6-crossing orbit with jets in every crossing. The lanes are
                              at skew 0 after the first two relocks and at skews 0 to 6
                              after the third. A relock in P+66 between them moves the
                              grid so that every skew fits the event file's slots.
                              ``CRC_CNT`` of nine lanes, ``MARKER_ERRORS``, ``LATENCY``
                              and ``STATUS`` are read back
``counters``            30    Every lane counter of every kind, ``CNT_CLEAR``
``counters_saturate``   31    Every lane counter preset 1 to 12 counts below 65535 and
                              carried to 65535 by lane faults whose kind turns from
                              crossing to crossing, then held there, with all 168 read
                              back after each of two bursts of 24 crossings. Then 36
                              trials in which the 56 counters of one kind are preset to
                              65534 and count every crossing, one of them reads 65535,
                              and ``CNT_CLEAR`` completes in phase 0 to 11, so that one
                              trial of each kind meets an increment. That counter reads
                              1 eleven clocks after the clear acts
``list_ties``           39    12 candidates in row groups 0, 3, 6 and 9, up to 84 in a
                              crossing, ties in calibrated ET in one group and across
                              groups, tied pairs at list places 12 and 13
``maxima_edges``        40    Plateaus of equal keys, one across a row-group boundary,
                              jets on rows 0, 2, 3, 36, 37 and 39 beside a neighbour
                              without a seed, jets on columns 6 and 21, pileup above
                              and exactly equal to the window sum
``calib_bins``          41    Every ET bin in every η bin, jets in every count band and
                              on ``SUM_THR`` and ``CNT_THR``, equal calibrated ET from
                              window sums of 180 and 240 at list places 12 and 13,
                              calibrated ET of exactly 16383, of 16383.5 (rounded to
                              even, so saturated) and above
``suspect_reach``       42    A bad CRC at x-h-2, x+h+2, x-h-3 and x+h+3 of a jet for
                              each size, saturated towers at halo columns 5 and 22 in
                              the windows of jets at columns 7 and 20
``plateau_wide``        89    Pairs of seed-passing towers within 2 rows and 2 columns
                              whose window sums reach 2048 and more, under the half
                              heights (2, 3, 4), (6, 6, 6) and (4, 5, 5): equal keys,
                              keys apart in sum bits 11 to 16 alone, keys equal there
                              and apart below, and keys apart in opposite directions
                              above and below bit 11
``mht_random``          44    240 crossings of random physics and of the directed scenarios
                              under random tables that hold -2.0 and 2047/1024, a second
                              table set and ``SUM_THR`` swapped in, table writes with strobes
                              and bits 31:12 set
``mht_colsum``          45    Towers of 1023 and 1022 every third row in three adjacent
                              columns with ``COEF`` 2.0, so that a column sum exceeds 2^17
                              (up to 229,362) under entries of -2.0 and 2047/1024
``mht_swap``            46    A lone tower in every core column in every crossing, a swap
                              held by ``swap_enable`` low, then a swap at the marker of a
                              20-crossing orbit, table writes at M+1, M+10, M+49 and M+60
``mht_threshold``       47    Jets exactly at ``SUM_THR`` and one LSB below for each size,
                              saturated jets above and below ``SUM_THR``, a calibration
                              overflow without a saturated tower
``mht_reset``           48    Tables swapped in at the lock, a resync and a 3-clock reset in
                              beat 9 of a frame under traffic, new tables swapped in at a
                              later relock
``mht_table_readback``  49    Every ``MHT_COS`` and ``MHT_SIN`` word written under all four
                              strobes with a value of its own, bits 31:12 set in some, then
                              read back
``spy_roundtrip``       25    Capture, then playback in later orbits with idle lanes
``spy_trigger_xnum``    26    Trigger on a crossing number, count 8, ring read back
``spy_trigger_err``     27    Trigger on the first lane flag, count 8, ring read back
``spy_orbit_wrap``      28    Capture and playback across the wrap of a short orbit
``spy_apb``             29    Spy accesses in every spy state, strobes, an edited slot
                              played back
``spy_play_stop``       32    ``STOP`` in a running playback, completing in P+5 of the third
                              played crossing, and in P+6 of it in a second playback
``spy_undefined``       33    Spy memory bytes that were never written
``full_occupancy``      3     10,000 consecutive busy crossings under random missing-HT
                              tables, with a lone tower in every core column, latency target
``accuracy``            20    10,000 crossings for the ET accuracy target
======================= ===== ============================================================

Long tests
~~~~~~~~~~

Counting a lane counter from zero to 65535 takes 65,536 crossings with a
lane fault, about 787,000 clocks, far longer than any other test. CI runs
``counters_saturate`` in its preset form instead, which reaches the cases
that the specification gives for the counters (each counter of each kind
carried to 65535 by a real increment and held there, and a clear in the
clock of an increment) in 6,950 clocks. This keeps the length of ``make test``
from depending on the speed of the machine. The full count needed about
1,800 s in ``make test`` on a slow machine and passed its limit of 1,500 s
there. On the machine where ``make test-long`` took 396 s for the full
count in Verilator with the coverage counters, the test runner took 3 s
for the preset form with the settings of ``make test``. The full
count stays as a long test of ``dv/tests/tests_long.txt``, which
``make test-long`` runs in both simulators outside CI. It shares the
builds and the output folder of ``make test``, so after ``make test`` it
reuses the Verilator build of ``tb_top``, and it writes its results to
``build/test/results_long.tsv``.

========================== ===== ============================================= ========================== ==================
Test                       Seed  Stimulus                                      Last result                Measured by
========================== ===== ============================================= ========================== ==================
``counters_saturate_long`` 50    A crossing mismatch on every lane in each of  Passed in both simulators, ``make test-long``
                                 65,600 crossings, so ``MISM_CNT`` of every    396 s in Verilator with
                                 lane counts from zero to 65535 and holds,     the coverage counters and
                                 then ``CNT_CLEAR``                            81 s in the four-state
                                                                               simulator, one run at a
                                                                               time at a load of 9 to 17
                                                                               on 8 cores
========================== ===== ============================================= ========================== ==================

The preset form counts only the last 1 to 12 steps below 65535, so a fault
that shows only on the way up from zero, for example in a carry into an
upper bit, is caught in CI only as far as ``counters`` and ``lane_errors``
count, and otherwise only by ``make test-long``.

Missing HT
~~~~~~~~~~

The model compares its missing HT of every frame with per-jet products
(see the Independent checks section of :doc:`model`), and the generator
confirms the cases of ``mht_colsum``, ``mht_threshold`` and ``mht_swap`` in
the model's output before the simulator starts. ``full_occupancy`` runs
under random tables with a lone tower in every core column, so every
column sum takes part in every crossing.

Each of these tests was run once in the four-state simulator against
expected frames from a copy of the model with a deliberately wrong rule and
its per-jet check turned off, and each of those runs failed on beat 8:

================================================== ===================
Deliberate test bug in the model copy              Test that failed
================================================== ===================
Column sums held as 18-bit signed numbers          ``mht_colsum``
Jets counted strictly above ``SUM_THR``            ``mht_threshold``
Crossing 0 of a swap uses the old tables           ``mht_swap``
================================================== ===================

Corner cases of the datapath
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``list_ties``, ``maxima_edges``, ``calib_bins`` and ``suspect_reach`` place
jets so that every window size meets the corner cases below, and the
generator confirms each case in the model's candidates before the
simulator starts (see the Corner cases section of :doc:`model`). The same
check confirms that ``swap_badcrc`` swaps on a crossing whose bad-CRC lane
flags jets suspect and that ``swap_enable`` holds a pending swap at a
marker with ``swap_enable`` low.

======================================================= ===================
Case, at each of the three sizes                        Test
======================================================= ===================
Row group with 12 candidates, crossing with more than   ``list_ties``
12, listed jets pushed out by later groups
Equal calibrated ET across groups and in one group,     ``list_ties``
by η and by φ, and a tied pair at places 12 and 13
Equal calibrated ET from different window sums, the     ``calib_bins``
smaller sum at place 12 by its lower η
Plateau with one candidate, also across a row-group     ``maxima_edges``
boundary
Candidate on row 0 or 39 that a neighbour without a     ``maxima_edges``
seed and with a larger window sum would suppress
Candidates on rows 0 and 39 and columns 6 and 21        ``maxima_edges``
Pileup above the window sum and exactly equal to it     ``maxima_edges``
Every ET bin in every η bin                             ``calib_bins``
Calibrated ET of exactly 16383, of 16383.5 rounded to   ``calib_bins``
16384 and saturated, and above it
Jets in every band of the four count thresholds, on a   ``calib_bins``
threshold, and on both sides of ``SUM_THR``
Bad CRC at x-h-2 and x+h+2 (suspect) and at x-h-3 and   ``suspect_reach``
x+h+3 (not suspect)
Saturated tower in the halo alone flags a core jet      ``suspect_reach``
======================================================= ===================

Every case is reachable at every size. The generator also reports a
candidate in a clipped edge row whose neighbour without a seed lies in the
next row group inward, which only 7x7 and 9x9 can meet (rows 2 and 37, and
for 9x9 also rows 3 and 36), so it is not required of 5x5. A row group can hold 12 candidates
even with 9x9 windows, because neighbours that fail the seed impose
nothing, so towers three rows or columns apart with nothing between them
are all candidates whatever their window sums. The tied pairs at places 12
and 13 use towers whose windows hold no other tower, so their window sums
and calibrated ET are the same at every size.

Each of these tests was run once in the four-state simulator against
expected frames from a copy of the model with a deliberately wrong rule,
and each of those runs failed:

================================================== ===================
Deliberate test bug in the model copy              Test that failed
================================================== ===================
Equal ET goes to the higher column                 ``list_ties``
Equal ET goes to the lower column before the row   ``list_ties``
Lists ordered by window sum, not calibrated ET     ``calib_bins``
Neighbours without a seed compete                  ``maxima_edges``
ET bin counts the edges strictly below W           ``calib_bins``
Counts and sum take ET strictly above a threshold  ``calib_bins``
Overflow judged on the quotient before rounding    ``calib_bins``
Suspect reach of x-h-1 to x+h+1                    ``suspect_reach``
================================================== ===================

The model's own brute-force check of the maxima and lists also stops on
the first three before the expected file is written, so those runs used a
copy with that check turned off.

Wide window sums
~~~~~~~~~~~~~~~~

The local maxima compare the key {W, central ET} in four parts of 7, 7, 7
and 6 bits from the ET end. The top part holds sum bits 11 to 16, which
only a window sum of 2048 or more sets.
``plateau_wide`` places pairs of positions within 2 rows and 2 columns of
each other whose keys are decided in that range. Both towers of a pair are
at least 1000 (1022 at most), the seed threshold of every size is 1000, and
the rest of both windows holds towers of 999 or less. Those fail the seed
and impose nothing, so each pair is decided between its two positions
alone. The windows of one pair hold no tower of another, and a crossing
holds at most 12 pairs, so every candidate is listed at every size.

==== ======================================================= =============
Kind Keys of the pair                                        Pairs a size
==== ======================================================= =============
a    Equal, with W at least 2048, so the earlier one wins    6
b    W apart in bits 11 to 16 alone                          12
c    W bits 11 to 16 equal and above zero, and W apart in    18
     bits 4 to 10, W apart in bits 0 to 3 alone, or W equal
     and the central ET apart
d    W bits 11 to 16 apart one way and bits 0 to 10 the      12
     other, the central ET equal or apart like bits 0 to 10
==== ======================================================= =============

Kinds b, c and d are placed with the greater key in the earlier position
and in the later one. The pairs of each size are spread over the core
columns, all 12 offsets of a later neighbour and rows in every row group,
with some pairs across a group boundary. The half heights (2, 3, 4),
(6, 6, 6) and (4, 5, 5) are swapped in at the markers of a 16-crossing
orbit, and each set holds 16 pairs of every size. W reaches bit 16 at 7x7
and 9x9. At 5x5 it stops at bit 15, because a window of 5 by 13 towers of
999 or less around two towers of 1022 sums to at most 64,981.

The generator recomputes both keys of every pair from the towers that the
model delivers, at the crossing's heights, and checks that they are of the
intended kind, that the rule of :doc:`interface` (Local maxima) picks the
intended position and that no other position that passes the seed lies
within 2 rows and 2 columns of the pair. It fails unless the model's
candidates hold the winner and not the other position. It prints the
number of decisions confirmed for each kind and size, and the number
decided in each part of the key (the highest part in which the two keys
differ), and it fails when a part decides no pair of some size. Parts 0, 1
and 2 decide 6 pairs a size (the central ET, sum bits 0 to 3 and sum bits
4 to 10) and part 3 decides 24.

A copy of ``sfj_lmax_size`` with the comparison of part 3 reversed, a
deliberate test bug (``lmax_top_reversed`` of the proof list), was run with
``plateau`` and ``plateau_wide`` in the four-state simulator. ``plateau``
passes on it. ``plateau_wide`` fails on it, with jet frames that differ
from the model's and the order checker's assertion firing.

``register_read_edges`` was run in the four-state simulator against each
of two copies of the model whose register reads take the value of another
clock than the setup phase, deliberate test bugs. Both runs failed, on
these reads:

========================================== ==========================================
Deliberate test bug in the model copy      Reads that failed
========================================== ==========================================
Value of the clock after the setup phase   6 ``STATUS``, 11 ``CROSSING``
Value of the clock before the setup phase  5 ``STATUS``, 10 ``CROSSING``, 1 ``SPY_CTRL``,
                                           2 ``SPY_PLAY``, 3 ``SPY_STATUS``
========================================== ==========================================

Before writes had a wait state, the test also failed against such copies
in Verilator, on the same reads as in the four-state simulator. Its
present version was not run in Verilator.

The specification gives the clock of every change of ``SPY_STATUS`` and
``SPY_TAG``, but the model leaves every nibble that may change inside its
windows unchecked, so a read of these two registers one clock late or
early fails only where it crosses a window edge. No spy read failed
against the late copy. The three ``SPY_STATUS`` reads that failed against
the early copy lie in the first clock of a command's window, which that
copy predicts from the clock before the window.

Every test that places a register write at an exact clock was also run
once in the four-state simulator against two copies of the model whose
register and ``SPY_CMD`` writes act one clock late or one clock early,
deliberate test bugs. In these copies the response stays in its
completion clock, and everything counted from the completion moves by
one clock: the value that a later read sees, the action of ``CTRL`` and
``SPY_CMD``, the ``STOP`` commit of a replayed crossing, the swap and spy
state that decides a refusal, and the ``ORBIT_LEN`` window. Of the twelve
tests run (``registers``, ``register_read_edges``, ``reset_apb``,
``spy_apb``, ``swap_enable``, ``shadow_hold``, ``spy_play_stop``,
``resync``, ``review_resync``, ``counters``, ``spy_roundtrip`` and
``swap_badcrc``), these failed:

========================== ======================= ========================================================================
Deliberate test bug        Test that failed        What failed
========================== ======================= ========================================================================
Writes act one clock late  ``registers``           A lane counter read in t+2 after ``CNT_CLEAR``
\                          ``register_read_edges`` 2 ``STATUS``, 1 ``CROSSING``, 1 ``SPY_CTRL``, 2 ``SPY_PLAY`` and
                                                   3 ``SPY_STATUS`` reads
\                          ``resync``              One crossing too many listed before each ``RESYNC`` that acts in phase 11
\                          ``swap_badcrc``         The shadow write completing in M+2 refused
\                          ``spy_play_stop``       The crossing whose ``STOP`` completes in P+5 replayed
Writes act one clock early ``register_read_edges`` 2 ``STATUS`` and 1 ``CROSSING`` reads
\                          ``resync``              The last crossing before a ``RESYNC`` that acts in phase 0 not listed
\                          ``swap_badcrc``         The shadow write completing in M+3 accepted
\                          ``spy_play_stop``       The crossing whose ``STOP`` completes in P+6 not replayed
========================== ======================= ========================================================================

Every other run passed. ``registers`` passed against the early copy,
which leaves open the counts read after its clears that meet events. Spy
memory writes keep their own clock in these copies. A second pair of
copies that also moves the response of every register write by one clock
was run on the same twelve tests. The early one failed all twelve at the
first register write, on the response clock. The late one failed eleven
the same way and stopped in the model on ``register_read_edges``, whose
back-to-back transfers then overlap.

Each reset test was run once against a model with a deliberately wrong
expectation (a cut frame one beat shorter or longer, a spy that stays
playing or busy after reset, a cut transfer that still answers, an active
configuration kept through reset), and each of those runs failed.

These tests first failed in the four-state simulator on bound checker
assertions in the last clock of a short reset, although every frame and
response matched. ``disable iff`` reads ``rst_n`` after the clock edge, so
an attempt that started at the last reset edge saw state that the reset had
just cleared. Every checker now also holds off in that clock, through a
register of ``rst_n``.

Elongated windows
~~~~~~~~~~~~~~~~~

The half height H of each size comes from ``WIN_HEIGHT`` and reaches the
datapath only through a swap, so every test below writes it into the
shadow copy and swaps it in, at the lock or at an orbit marker. The
generator runs the model on the event file and confirms the intended cases
of ``tall_random``, ``tall_eta_edge``, ``tall_saturated``, ``tall_swap``
and ``tall_reset`` in its candidates and in the height set of each crossing
before the simulator starts. A case that the model does not confirm stops
the test as a generator fault.

======================= ===== ============================================================
Test                    Seed  Stimulus and what it checks
======================= ===== ============================================================
``tall_random``         80    A random height set in each of 16 orbits of 12 crossings,
                              swapped at every marker together with ``PU_CAP``,
                              ``NOISE_THR`` and the seeds, so that every legal H of every
                              size is in force at least once. Crossings rotate between
                              sparse towers, physics with pileup and Gaussian jets, and
                              dense crossings, with jets long in η in the last two. Every
                              frame and every ``WIN_HEIGHT`` read is compared.
``tall_eta_edge``       81    Five height sets that hold every H of every size. A jet of 60
                              beside an inward neighbour of 30 on each of rows 0 to 6 and
                              33 to 39, the row beyond every window empty, must be reported
                              at every size. In the edge band of each size and H, the same
                              pair with towers of 3 on the one row beyond that size's window
                              must lose the jet to its neighbour. The crossing of design
                              review finding 19 (size 0 at H 6, towers of 2 over a noise
                              threshold of 1, seed threshold 20, a tower of 100 at row 2,
                              column 10) must report the jet. 212 cases are confirmed.
``tall_saturated``      82    Every size at H 6. The H 6 window of each size is filled with
                              saturated towers (119,691 for 9 x 13), with bad towers of 1000,
                              and with 64 of either, which a 6-bit count would lose. ET edges
                              one below, at and one above each full-window sum, with a
                              coefficient of their own per ET bin, make the listed ET show
                              the exact sum, and the flags show has-saturated and has-bad.
                              Saturated and bad towers 6 rows from one jet must flag it, and
                              7 rows from another must not.
``tall_swap``           83    Four height sets swapped at three markers of a 16-crossing
                              orbit with ``PU_CAP`` 12, dense crossings in the last
                              crossing of each orbit and in crossing 0. The generator
                              confirms that each of these crossings uses one height set and
                              holds a jet whose window sum differs under the other set, so
                              a crossing that mixed the two would show in its frame.
``tall_writes``         84    ``WIN_HEIGHT`` writes with one field below its half width or
                              above 6 (every such value of every field), writes with
                              partial strobes whose merged value is or is not legal, strobes
                              on bits 31:12 only, no strobe, two fields out of range, each
                              followed by a read. Then writes decided in M+8, M+30 and M+47
                              of the swap busy window (``PSLVERR``, no effect) and in M+51,
                              and a legal set swapped in at the next marker and read back.
``tall_reset``          85    Half heights 6, 5, 4 swapped in at the lock, a 3-clock reset
                              in traffic, a ``WIN_HEIGHT`` read in the first clock after it
                              and a relock in the same clock. Registers read their reset
                              values, and the generator confirms that every crossing after
                              the relock uses square windows and holds a jet whose window
                              sum differs under the heights before the reset.
``orbit1_height_swap``  131   ``ORBIT_LEN`` 1 written before the lock, so every crossing is
                              crossing 0 and every slot has an expected marker in its phase
                              0. Every tower holds pileup of at least 1 under ``PU_CAP``
                              12. Half heights (4, 5, 6) are swapped in with
                              ``swap_enable`` high, and (2, 3, 4) 36 crossings later, after
                              the request was held over two markers with ``swap_enable``
                              low. ``STATUS`` is read in M+1, M+5, M+46 and M+50 of each
                              swap and ``WIN_HEIGHT`` after each write. The generator
                              confirms that every crossing is crossing 0, uses the intended
                              heights, holds pileup below the cap in every row and a jet
                              whose ET the pileup lowers, and that the crossings on both
                              sides of each swap hold a jet whose window sum differs under
                              the other height set.
``full_occupancy_tall`` 86    As ``full_occupancy``, with every size at H 6: latency 39 on
                              every frame, none lost, every frame matched.
``accuracy_tall``       87    As ``accuracy``, with every size at H 6 and half of the jets
                              long in η, for the accuracy target at the largest windows.
======================= ===== ============================================================

``chip_tall`` is described with the two-instance tests.

Each of these tests was run once in the four-state simulator against
expected frames from a copy of the model with a deliberately wrong rule and
its independent window, pileup and maxima checks turned off, and each of
those runs failed:

=================================================== ===============================================
Deliberate test bug in the model copy               Tests that failed
=================================================== ===============================================
Half heights ignored, every window square           ``tall_eta_edge``, ``tall_random``,
                                                    ``tall_saturated``
Pileup taken over the rows of the square window     ``tall_random``, ``tall_swap``
has-saturated and has-bad over the square window    ``tall_saturated`` (the flag towers 6 rows away)
A half height of 6 used as 5                        ``tall_eta_edge``, ``tall_saturated``
Crossing 0 of a swap keeps the old configuration    ``tall_swap`` (the three crossings 0)
``WIN_HEIGHT`` range checked on the write data      ``tall_writes`` (15 responses)
instead of the merged value
=================================================== ===============================================

``check_chip.py`` also failed on the expected frames of ``chip_tall`` when
its global plane was given square windows.

Two layers and clusters
~~~~~~~~~~~~~~~~~~~~~~~

Each lane of the event file carries one layer: lane i (0 to 27) holds the
EM towers of sector column i and lane 28+i its hadronic towers. The
scenarios of ``gen_scenario.py`` still set towers and lane faults per
sector column, and the generator turns each plan into 56 lanes. Every tower
is split into two layers whose ET sums to the tower's: a quarter of the
towers go whole to the EM layer, a quarter whole to the hadronic layer and
the rest in a random share. A saturated tower keeps 0x3FF in one layer
beside any ET in the other, and the bad bit and the spare bit 11 go to
either layer or to both. A lane fault goes to both lanes of its column, so
a lane named in the tables above (lane 15 of ``swap_badcrc``, for example)
is now both lanes of that column. The jet path reads min(EM + HAD, 1023)
with the bad bits ORed, so the split leaves every jet frame of a test as
it was.

``make test`` checks this in the model for every scenario test of
``dv/tests/tests.txt`` and ``dv/tests/tests_long.txt``. The test runner
starts ``gen_scenario.py --compare-unsplit`` for each of them, which builds
the test's split file and a second file with every tower whole in the EM
layer, runs the model on each and compares the jet frames of every issued
crossing, beat 0 and the CRC included. It writes no event file and needs
no simulator. No scenario is cut short, so every slot is compared, the
65,622 slots of ``counters_saturate_long`` included. A difference fails
``make test``, and the runner prints the scenario, the crossing with its
slot and clock, the beats that differ and the words of the first of them.
A compare that crashes, passes its time limit or prints no result fails it
too, and the known-issues list does not apply to these compares. The log
of each is ``build/test/<name>/split.log``, and its row in
``build/test/results.tsv`` names the simulator ``split``. To run the
compares alone, use:

.. code-block:: sh

   python3 scripts/run_tests.py --compare-only --compare-unsplit dv/tests/tests.txt \
       --compare-unsplit dv/tests/tests_long.txt --jobs 8

Not every scenario test gets a full compare:

======================================= ==================================================
Tests                                   What the compare does
======================================= ==================================================
The 18 cluster tests (``clu_*``)        Nothing. Their scenarios set both layers
                                        themselves, so they have no unsplit form, and the
                                        runner reports them as ``LAYERED``.
``counters``, ``counters_saturate``,    No model run. No tower of these scenarios holds ET
``counters_saturate_long``,             or a flag, so the split file is the same as the
``marker_saturate``, ``spy_undefined``  unsplit one, which the generator confirms over
                                        every slot. The compare cannot fail on them unless
                                        the split puts ET or a flag into an empty tower.
``no_crossing``                         Both models run, and neither issues a crossing,
                                        so there is no jet frame to compare. The runner
                                        reports it as ``NO-FRAME``.
Two-instance and four-instance tests    Not run. ``gen_chip.py`` and ``gen_chip4.py``
(``chip_*``, ``chip4_*``)               split their own planes, and the jets of these
                                        tests are checked against the unsplit global plane
                                        by ``check_chip.py`` and by the global check of
                                        ``gen_chip4.py``.
======================================= ==================================================

The merger tests and the unit benches read no towers.

Run alone with the command above, on 8 cores that other work kept at a
load of 2 to 7, the 76 compares took 153 s of processor time and 31 s of
wall time at ``--jobs 8``, and 148 s and 75 s at ``--jobs 2``. The five
longest (the four tests of 10,000 crossings and ``counters_saturate_long``)
took 16 s to 25 s each, and the largest used 1.5 GB. Each compare runs
with one OpenBLAS thread, so it takes one core, the slot it holds. In
``make test`` a compare takes a slot only when no build, model or
simulation is ready, so the compares mostly fill the slots that the last
long runs leave idle.

The compare was run on copies of ``gen_scenario.py`` with deliberate test
bugs:

================================================ ================================================
Deliberate test bug in the generator copy        Result
================================================ ================================================
One unit of ET too many in the hadronic layer    Placed in 52 scenarios (not in the five without
of the largest tower below 1023 in the first     towers, nor in ``review_lone_tower``, whose one
slot that holds towers                           tower is 1023). 40 compares failed, among them
                                                 ``basic`` (crossing 0, beats 1, 2, 4, 6 and 11),
                                                 ``full_occupancy``, ``accuracy`` and both tall
                                                 forms. In the other 12 the bug changed no jet
                                                 frame, which was not examined further.
The compare raises an exception                  ``basic`` failed, with the exception in the
                                                 runner's line.
================================================ ================================================

The split towers also give every test a cluster frame. The model writes a
``G`` record (an ``H`` record when a reset cuts the frame) beside each
``F`` record, and the monitor compares both frames beat for beat. It
also fails a run in which ``m_clu_valid`` or ``m_clu_first`` differ from
``m_out_valid`` and ``m_out_first`` in any clock, or in which beat 0 of the
two frames differs.

The cluster tests below set both layers themselves, from
``dv/model/gen_cluster.py``. Their thresholds are written into the shadow
registers and swapped in at the lock or at a marker. For each test the
generator runs the model, compares the model's cluster frames with the
cluster reference of ``check_chip.py`` (which shares no code with the
model), and confirms the intended cases in the reference's candidates
before the simulator starts. A case that is not confirmed stops the test
as a generator fault.

======================== ===== ============================================================
Test                     Seed  Stimulus and what it checks
======================== ===== ============================================================
``clu_electron``         100   Isolated electrons, electrons with both rings at their
                               isolation thresholds and with an EM or a hadronic ring one
                               above, and each of the four EM pairs of a core as the largest,
                               so that Ec is taken from every pair
``clu_photon_veto``      101   Photons with H2 at, one above and far above ``EG_HAD_VETO``.
                               At the veto the e/γ is kept, above it only the τ stays, and a
                               hadronic ring above the veto vetoes nothing
``clu_tau``              102   Taus with a hadronic core below ``EG_THR``, so no e/γ, whose
                               ET takes both layers. With the EM ring at ``TAU_EM_ISO`` a τ
                               is isolated whatever its hadronic ring, one above it is not
``clu_lone_tower``       103   A lone EM or hadronic tower at each of the four places of a
                               2x2 core gives exactly one RoI
``clu_plateau``          104   Blocks of equal towers that give equal R on 2, 3 and 4 or
                               more neighbouring anchors, with one RoI at the first
``clu_spacing``          105   RoIs exactly two anchors apart in a row, in a column, on a
                               diagonal and across a row-group boundary
``clu_dense``            106   16 RoIs in one group, each a candidate of both lists, in
                               groups 0, 4, 6 and 9 from EM, hadronic and mixed towers, and
                               16 in every group of one crossing (160 of each list)
``clu_overflow``         107   32 clusters in a crossing, more than 12 of each list, and
                               ties in ET at list places 12 and 13 within a group and across
                               groups, in both lists
``clu_thresholds``       108   Each of the nine cluster thresholds at its value and one past
                               it, in three threshold sets swapped at markers. The generator
                               moves that one threshold by one step in the reference and
                               requires the case to change its outcome, in two sets or more
``clu_edges``            109   Clusters on anchors 5, 6, 21 and 22, lone towers on columns 5,
                               6, 22 and 23, towers on rows 0, 1, 38 and 39. An RoI on a halo
                               anchor is not listed, a lone tower of column 6 is taken by
                               halo anchor 5, one of column 22 is listed at anchor 21, and no
                               RoI is on anchor row 39
``clu_saturated``        110   Saturated towers of either layer in a core and in a ring. The
                               e/γ is saturated by an EM core tower only, the τ by a core
                               tower of either layer, and a ring tower flags neither. A core
                               saturated in both layers gives R 8184, Ec 2046 and Tc 6138
``clu_bad``              111   Bad towers of either layer in a ring and in a core make the
                               cluster suspect, one just outside the window does not
``clu_layer_errors``     112   One layer's lane off, with a wrong header marker, a crossing
                               mismatch, a bad CRC or a wrong trailer marker while the other
                               layer's lane is good, at offsets -2 to 3 from a cluster's
                               anchor column: offsets -1 to 2 flag it, -2 and 3 do not. Jets
                               made suspect by a hadronic lane alone at x-h-2 and x+h+2 of
                               every size
``clu_layer_sums``       113   Towers with EM + HAD at 1022, 1023 and above and layers at
                               1023 alone. Jets of every size are saturated by a sum at and
                               above 1023 from unsaturated layers and not by one of 1022, and
                               no cluster is saturated by such a sum
``clu_swap_badcrc``      114   Three cluster threshold sets swapped at markers while EM lane
                               13 and hadronic lane 17 send bad CRCs, and a ``ROI_THR`` write
                               in the busy window. The candidates of the crossings on either
                               side of each swap differ under the other set
``clu_reset``            115   Resets in beats 5 and 10 of both frames, cluster frames cut
                               beside the jet frames, a cluster threshold read in the first
                               clock after each reset and a relock in that clock
``clu_random``           116   360 crossings of random two-layer physics (electrons, taus,
                               jets shared between the layers, saturated towers, bad towers)
                               at four occupancies, lane skews rising lane by lane, random
                               faults on one lane of one layer, new random thresholds swapped
                               at every marker of a 40-crossing orbit
``clu_full_occupancy``   117   10,000 crossings at full occupancy in both layers with an
                               electron, a τ and a jet in every group of every crossing:
                               both frames at latency 39, none lost, every frame matched
======================== ===== ============================================================

The model also checks its own cluster path on every run with
``dv/model/clu_check.py``, an independent implementation that shares no
code with it. It applies the mask and the layer noise cuts with NumPy,
builds E2, H2, Ei, Hi and the four core pairs of Ec with SciPy's uniform
filter (zero padding outside the rows), searches up to 256 crossings of a
run anchor by anchor for RoIs, candidates, flags and list order, and
recomputes the CRC of every cluster frame with ``zlib``. Any difference
stops the model before the simulator starts.

``chip_clusters`` (seed 120) runs two instances on two-layer planes with
electrons, taus and split jets on the A/B boundary, the cluster thresholds
swapped in at the lock and the hadronic lanes on skews of their own.
``check_chip.py`` requires that the clusters of the global plane's core
columns appear in the lists and counts of the instance that owns their
column, with the ET, isolation, saturated and suspect flags of the plane,
and fails when no cluster was compared. ``chip4_layer_errors`` (seed 79)
runs four instances and the merger with bad CRCs and trailer markers on the
EM or the hadronic lane of one column while the other layer is good, on
core and halo lanes of every instance. The merger folds the two layers of a
column into one flag in the merged jet frame and keeps them apart in the
merged cluster frame, and a flag of either layer in columns 0 to 5 or 22 to
27 is a halo error of its port. Every fourth crossing also has a bad CRC on
one layer in the reach of its leading cluster, so merged clusters are
flagged suspect by a lane of one layer. Both tests run in the four-state simulator
alone, like the other two- and four-instance tests.

Three unit testbenches check the cluster units on their own, each against
a model inside the bench. ``unit_clu`` drives ``sfj_clu_win`` and
``sfj_clu_max`` with summed-area tables of both layers and compares every
output clock with clustering done straight from the towers, in crossings of
showers, lone towers, plateaus, the densest RoI pattern, edge clusters,
thresholds at and one past the quantities of an RoI, saturated and bad
towers and full-scale towers, with resets inside crossings.
``unit_clu_sort`` drives ``sfj_clu_sort`` with candidate patterns from
empty to the densest 16 a group and ET patterns full of ties, and checks
the compactor's slots and both lists against a repeated search for the
best 12. ``unit_clu_tx`` drives ``sfj_clu_tx`` and the jet frame sender in
the clocks of the pipeline, with random values outside them, and checks
every beat of the cluster frame, its CRC and its clocks against the jet
frame, with resets at every beat.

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
Local maxima: lone tower, compact jet, plateau       ``lone_tower``, ``compact_jet``,      model's brute-force maxima check,
                                                     ``plateau``, ``review_lone_tower``,   corner cases, key decisions
                                                     ``maxima_edges``, ``plateau_wide``
Jets at the η edge over pileup                       ``eta_edge``, ``review_eta_edge``,    corner cases
                                                     ``maxima_edges``
Core and halo boundary, saturated halo tower         ``core_halo``, ``suspect_reach``      corner cases
Pileup above the window sum                          ``pileup_above``, ``maxima_edges``    corner cases
Suspect reach of a lane error                        ``lane_errors``,                      corner cases
                                                     ``review_badcrc_reach``,
                                                     ``suspect_reach``
Calibration, rounding and ET bins                    ``accuracy``, ``random``,             corner cases
                                                     ``calib_bins``
Sort, ties, sums and counts                          every datapath test, ``list_ties``,   beat comparison, corner cases
                                                     ``calib_bins``
Constant latency of 39, nothing lost                 every test, ``full_occupancy``        monitor latency and loss checks
Back-to-back frames at full rate                     ``full_occupancy``                    frames back to back
Locking, misplaced and missing markers               ``marker_errors``,                    markers in phase 0-11
                                                     ``marker_saturate``
Orbit wrap and ``ORBIT_LEN`` changes                 ``orbit_wrap``                        orbit wraps, numbering check
Resync in every phase, markers in the drain          ``resync``,                           resync writes, relocks
                                                     ``review_resync``
Relock in the first clock after the drain (P+62)     ``resync_relock_62``                  relocks, skew 0-6
Configuration swap and ``swap_enable``               ``swap_enable``, ``swap_badcrc``      swap requests, swap_enable changes,
                                                                                           corner cases
Shadow writes in the busy window                     ``swap_badcrc``                       ``PSLVERR``
Reset in traffic, access and marker right after      ``reset_mid``, ``reset_frame``        resets in traffic, first-clock
                                                                                           accesses
Reset while a frame is on the pins (cut frame)       ``reset_frame``, ``reset_spy``,       frames cut by reset, monitor
                                                     ``reset_apb``                         reset checks
Registers and spy idle after reset                   ``reset_frame``, ``reset_spy``
No crossing while unlocked, lanes and registers      ``no_crossing``                       monitor, no frame expected
Reset during spy capture and playback                ``reset_spy``
APB transfer cut by reset                            ``reset_apb``, ``reset_apb_held``     monitor reset checks, transfers held
                                                                                           through reset
Active configuration after reset                     ``reset_config``
Register map, strobes, errors, counter clears        ``registers``, ``lane_errors``        ``PSLVERR``
Read value taken in the setup clock of the read      ``register_read_edges``               model copies reading one clock late
                                                                                           and early
Write taking effect in its completion clock          ``register_read_edges``,              model copies acting one clock late
                                                     ``registers``, ``resync``,            and early
                                                     ``swap_badcrc``, ``spy_play_stop``
Output frame CRC and unused bits                     every test                            monitor format check
Unknown values on outputs                            every test in the four-state          monitor X check
                                                     simulator
Error counters, clearing and saturation              ``counters``,                          ``PSLVERR``
                                                     ``counters_saturate``
Spy capture, triggers and playback                   ``spy_roundtrip``,                    wait states
                                                     ``spy_trigger_xnum``,
                                                     ``spy_trigger_err``,
                                                     ``spy_orbit_wrap``,
                                                     ``spy_play_stop``
Spy access rules and undefined contents              ``spy_apb``, ``spy_undefined``        ``PSLVERR``, wait states
Two instances on shared halo columns                 none yet                              none
Missing HT, its flag and its tables                  ``mht_random``, ``mht_colsum``,       model's per-jet product check,
                                                     ``mht_threshold``, ``chip_mht``       missing-HT cases
Missing-HT tables in a swap and after reset          ``mht_swap``, ``mht_reset``,          missing-HT cases
                                                     ``full_occupancy``
Window half heights in the sums, pileup and flags    ``tall_random``, ``tall_saturated``,  model's uniform-filter and pileup
                                                     ``accuracy_tall``                     checks, elongated-window cases
Jets in the η edge band at every half height         ``tall_eta_edge``                     elongated-window cases
Half heights in a swap, after reset, in two          ``tall_swap``, ``tall_reset``,        elongated-window cases
instances                                            ``chip_tall``
Pileup of two instances at tall and square heights,  ``chip_pileup``                       ``check_chip.py`` pileup reference
towers at the cap
``WIN_HEIGHT`` range, strobes and busy window        ``tall_writes``                       ``PSLVERR``
Latency and loss at H 6                              ``full_occupancy_tall``               monitor latency and loss checks
Two layers split from every scenario's towers        every instance test                   split compare of ``make test``
Lane faults on one layer's lane only                 ``clu_layer_errors``, ``clu_random``, ``c_suspect_em_lane``,
                                                     ``chip4_layer_errors``                ``c_suspect_had_lane``
Layer sums at the clamp, one-layer saturated and bad ``clu_layer_sums``,                   ``sfj_cond_cov`` points
flags                                                ``clu_saturated``, ``clu_bad``
Layer noise cuts and masked towers                   ``clu_thresholds``, ``clu_random``,   noise points,
                                                     ``shadow_hold``                       ``c_masked_both_layers``,
                                                                                           ``clu_check.py``
Cluster sums, RoIs, plateaus and spacing             ``clu_lone_tower``, ``clu_plateau``,  ``clu_check.py``, ``sfj_clu_max_cov``
                                                     ``clu_spacing``, ``clu_dense``,       points
                                                     ``clu_edges``, ``unit_clu``
e/γ and τ candidates, veto and isolation             ``clu_electron``,                     threshold points, ``c_eg_vetoed``
                                                     ``clu_photon_veto``, ``clu_tau``,
                                                     ``clu_thresholds``
Saturated and suspect clusters                       ``clu_saturated``, ``clu_bad``,       ``sfj_clu_win_cov`` points, suspect
                                                     ``clu_layer_errors``                  causes
Cluster lists, counts and ties                       ``clu_overflow``, ``clu_dense``,      ``sfj_clu_tx_cov`` points
                                                     ``unit_clu_sort``
Cluster frame layout, CRC and timing                 every instance test,                  monitor checks, ``clu_check.py``
                                                     ``clu_full_occupancy``,
                                                     ``unit_clu_tx``
Cluster frame cut by reset                           ``clu_reset``, ``reset_frame``,       frames cut by reset
                                                     ``unit_clu_tx``
Cluster thresholds in a swap and the busy window     ``clu_thresholds``,                   register write points,
                                                     ``clu_swap_badcrc``, ``clu_random``   ``c_cluster_busy_refused``
Clusters of two instances on shared halo columns     ``chip_clusters``                     ``check_chip.py`` cluster check
Layer flags folded in the merger                     ``merge_extremes``,                   ``c_flag_had_only``,
                                                     ``chip4_layer_errors``                ``c_halo_had_only``
Counters and spy memory of 56 lanes                  ``counters``, ``counters_saturate``,  ``c_had_count_max``, spy word points
                                                     ``spy_apb``
==================================================== ===================================== =====================================

Datapath cover points
---------------------

The testbench's cover lines count stimulus and frame timing only. The
corner cases of the specification inside the block are counted by cover
properties in bound checkers of their own, listed in ``rtl/chk/sfj_cov.f``
(which ``rtl/sfj_chk.f`` includes). Each checker is bound to a unit and
reads only its ports and tokens. Where a point needs history, the checker
keeps a small shadow state: the active edges and thresholds (loaded with
the swapping crossing like the units), the lane flags of the crossings in
flight, the saturated towers of two crossings, the last two rows of keys
and seeds of the previous row group, the row densities of two crossings,
and the jets of each group until the group leaves the merge together with
the list of the previous clock. Lags are taken from the ``SFJ_LAT_*``
defines or matched through the token's group. The copies of two
crossings are picked by the order of the first slots and not by the
crossing number, because an orbit of one crossing gives every crossing
the number 0.

Verilator keeps a separate count for each instance, but merges the points
of a generate loop into one. The checkers therefore instantiate their
per-size part three times by name (``u_5x5``, ``u_7x7``, ``u_9x9``) and
write every bin as a cover property of its own. ``coverage_off`` in
``dv/coverage/coverage.vlt`` removes only the line, branch and toggle
counters of ``rtl/chk``, so the cover properties stay counted there.

``make coverage`` reads the expected points from
``dv/coverage/cover_points.txt``, one point a line with the tests that hit
it. The target fails when a listed point is missing from the merged data,
when the data holds a cover property that is not listed, when a point was
never hit, when a listed test passed but did not hit its point, and when a
point is not named in this test plan. The listed tests are checked on
their own runs, so the table below is measured rather than written by
hand.

The merge tie points count a tie in the clock that its jets meet, so a tie
is counted even when both jets leave the list later. How each counted tie
is resolved is checked on the list by ``a_proof_list`` of the merge twin
(``sfj_sort_proof_chk.sv``), which compares every list after an odd group
with its own model, and by ``a_tie_order`` in ``sfj_sort_merge_cov``, which
requires at every pair merge that the jet with the lower η, then the lower
φ, is listed wherever its tied partner is. ``a_list_sorted`` of
``sfj_sort_merge_chk`` checks the order within the list.

Every point applies to every size except three. The missing-HT tables are
shared by the sizes, so their swap is one point of ``sfj_mht_cov``. With
5x5 windows the clipped edge rows (0, 1, 38 and 39) have no neighbour
outside their own row group, so the seed gate across a row-group boundary
is written once for 7x7 and once for 9x9 in ``sfj_lmax_cov`` itself. The
spacing rule of the local maxima allows 12 candidates in one group at each
size (two rows three apart, six columns three apart, with seeds that leave
the empty positions out), the windows of every size are clipped at both η
edges, and the suspect reach of 9x9 (columns x-6 to x+6) still leaves a
core column with a lane just outside it on each side. The half heights
of the sizes have ranges of their own (2 to 6, 3 to 6 and 4 to 6), so each
height of each size is one point of ``sfj_pu_cov`` itself.

================================================= ======================================================================================================================================== =============================================
Point                                             Reached when                                                                                                                             Test that hits it
================================================= ======================================================================================================================================== =============================================
``sfj_sort_compact_cov`` ``c_group_full``         A group with 12 candidates, the most the compactor takes                                                                                 ``lone_tower``
``sfj_sort_compact_cov`` ``c_crossing_over``      More than 12 candidates in one crossing, so the list drops jets                                                                          ``lone_tower``
``sfj_sort_merge_cov`` ``c_tie_list``             A jet that the sorter passes to the merge ties in ET with a jet of the list it meets there, or with a jet of the other group of its pair ``list_ties``
``sfj_sort_merge_cov`` ``c_tie_group_row``        Two jets of one group on different rows tie in ET, and the sorter keeps the first                                                        ``list_ties``
``sfj_sort_merge_cov`` ``c_tie_group_column``     Two jets of one row tie in ET, and the sorter keeps the first                                                                            ``list_ties``
``sfj_lmax_cov`` ``c_plateau_one``                Two seed-passing neighbours in one group have equal keys, and the first is a candidate                                                   ``compact_jet``
``sfj_lmax_cov`` ``c_plateau_one_across``         A seed-passing position in rows 2 or 3 of a group and one in the next group have equal keys, and the first is a candidate                ``maxima_edges``
``sfj_lmax_cov`` ``c_seed_gated_edge``            A candidate in a clipped edge row has a neighbour without a seed whose key would have suppressed it                                      ``eta_edge`` (5x5, 7x7); ``lone_tower`` (9x9)
``sfj_lmax_cov`` ``c_seed_gated_edge_across_7x7`` A 7x7 candidate in a clipped edge row has a neighbour without a seed in the next row group whose key would have suppressed it            ``maxima_edges``
``sfj_lmax_cov`` ``c_seed_gated_edge_across_9x9`` The same for 9x9                                                                                                                         ``maxima_edges``
``sfj_lmax_cov`` ``c_row_first``                  A candidate in η row 0                                                                                                                   ``lone_tower``
``sfj_lmax_cov`` ``c_row_last``                   A candidate in η row 39                                                                                                                  ``lone_tower``
``sfj_lmax_cov`` ``c_col_first``                  A candidate in core column 6                                                                                                             ``lone_tower``
``sfj_lmax_cov`` ``c_col_last``                   A candidate in core column 21                                                                                                            ``lone_tower``
``sfj_lmax_cov`` ``c_eta_band_top``               A candidate in rows 0 to 5, the top η edge band of the tallest window (H = 6)                                                            ``tall_eta_edge``
``sfj_lmax_cov`` ``c_eta_band_bottom``            A candidate in rows 34 to 39, the bottom η edge band of the tallest window                                                               ``tall_eta_edge``
``sfj_pu_cov`` ``c_clamp_above``                  A window with a non-zero sum leaves the pileup unit with ET_sub 0, and its pileup is above W * 2^14                                      ``pileup_above``, ``maxima_edges``
``sfj_pu_cov`` ``c_clamp_equal``                  The same with a pileup of exactly W * 2^14                                                                                               ``maxima_edges``
``sfj_pu_cov`` ``c_height_5x5_2``                 A 5x5 jet leaves the pileup unit in a crossing whose active half height of its size is 2                                                 ``tall_random``
``sfj_pu_cov`` ``c_height_5x5_3``                 The same for 5x5 and half height 3                                                                                                       ``tall_random``
``sfj_pu_cov`` ``c_height_5x5_4``                 The same for 5x5 and half height 4                                                                                                       ``tall_random``
``sfj_pu_cov`` ``c_height_5x5_5``                 The same for 5x5 and half height 5                                                                                                       ``tall_random``
``sfj_pu_cov`` ``c_height_5x5_6``                 The same for 5x5 and half height 6                                                                                                       ``tall_random``
``sfj_pu_cov`` ``c_height_7x7_3``                 The same for 7x7 and half height 3                                                                                                       ``tall_random``
``sfj_pu_cov`` ``c_height_7x7_4``                 The same for 7x7 and half height 4                                                                                                       ``tall_random``
``sfj_pu_cov`` ``c_height_7x7_5``                 The same for 7x7 and half height 5                                                                                                       ``tall_random``
``sfj_pu_cov`` ``c_height_7x7_6``                 The same for 7x7 and half height 6                                                                                                       ``tall_random``
``sfj_pu_cov`` ``c_height_9x9_4``                 The same for 9x9 and half height 4                                                                                                       ``tall_random``
``sfj_pu_cov`` ``c_height_9x9_5``                 The same for 9x9 and half height 5                                                                                                       ``tall_random``
``sfj_pu_cov`` ``c_height_9x9_6``                 The same for 9x9 and half height 6                                                                                                       ``tall_random``
``sfj_pu_cov`` ``c_number_repeated``              Two consecutive crossings reach the pileup stage of the pileup unit with one crossing number                                             ``orbit1_height_swap``
``sfj_cal_cov`` ``c_et_bin0``                     ET bin 0 selected from the active edges                                                                                                  ``lone_tower``
``sfj_cal_cov`` ``c_et_bin1``                     ET bin 1 selected from the active edges                                                                                                  ``random``
``sfj_cal_cov`` ``c_et_bin2``                     ET bin 2 selected from the active edges                                                                                                  ``random``
``sfj_cal_cov`` ``c_et_bin3``                     ET bin 3 selected from the active edges                                                                                                  ``random``
``sfj_cal_cov`` ``c_et_bin4``                     ET bin 4 selected from the active edges                                                                                                  ``random``
``sfj_cal_cov`` ``c_et_bin5``                     ET bin 5 selected from the active edges                                                                                                  ``random``
``sfj_cal_cov`` ``c_et_bin6``                     ET bin 6 selected from the active edges                                                                                                  ``random``
``sfj_cal_cov`` ``c_et_bin7``                     ET bin 7 selected from the active edges                                                                                                  ``random``
``sfj_cal_cov`` ``c_eta_bin0``                    η bin 0 selected                                                                                                                         ``lone_tower``
``sfj_cal_cov`` ``c_eta_bin1``                    η bin 1 selected                                                                                                                         ``lone_tower``
``sfj_cal_cov`` ``c_eta_bin2``                    η bin 2 selected                                                                                                                         ``compact_jet``
``sfj_cal_cov`` ``c_eta_bin3``                    η bin 3 selected                                                                                                                         ``lone_tower``
``sfj_cal_cov`` ``c_eta_bin4``                    η bin 4 selected                                                                                                                         ``lone_tower``
``sfj_cal_cov`` ``c_eta_bin5``                    η bin 5 selected                                                                                                                         ``lone_tower``
``sfj_cal_cov`` ``c_eta_bin6``                    η bin 6 selected                                                                                                                         ``lone_tower``
``sfj_cal_cov`` ``c_eta_bin7``                    η bin 7 selected                                                                                                                         ``lone_tower``
``sfj_cal_cov`` ``c_eta_bin8``                    η bin 8 selected                                                                                                                         ``lone_tower``
``sfj_cal_cov`` ``c_eta_bin9``                    η bin 9 selected                                                                                                                         ``lone_tower``
``sfj_cal_cov`` ``c_et_overflow``                 Calibrated ET 16383 with the saturated flag, in a window without a saturated tower                                                       ``compact_jet``
``sfj_halo_cov`` ``c_halo_saturated``             A core jet flagged saturated whose saturated towers are all in the halo                                                                  ``core_halo``
``sfj_tx_cov`` ``c_reach_low``                    A listed jet without a bad tower and a bad CRC at column x-h-2, no other lane flag in its reach                                          ``lane_errors``
``sfj_tx_cov`` ``c_reach_high``                   The same at column x+h+2                                                                                                                 ``lane_errors``
``sfj_tx_cov`` ``c_outside_low``                  A bad CRC at column x-h-3 and no lane flag in the reach                                                                                  ``lane_errors``
``sfj_tx_cov`` ``c_outside_high``                 The same at column x+h+3                                                                                                                 ``lane_errors``
``sfj_tx_cov`` ``c_sum_split``                    A crossing with candidates both at or above and below ``SUM_THR[s]``                                                                     ``random``
``sfj_tx_cov`` ``c_count_split0``                 The same for ``CNT_THR[s][0]``                                                                                                           ``random``
``sfj_tx_cov`` ``c_count_split1``                 The same for ``CNT_THR[s][1]``                                                                                                           ``random``
``sfj_tx_cov`` ``c_count_split2``                 The same for ``CNT_THR[s][2]``                                                                                                           ``random``
``sfj_tx_cov`` ``c_count_split3``                 The same for ``CNT_THR[s][3]``                                                                                                           ``random``
``sfj_tx_cov`` ``c_swap_badcrc``                  A crossing that swaps in the new configuration has a bad CRC                                                                             ``swap_badcrc``
``sfj_ttc_cov`` ``c_swap_req_disabled``           ``SWAP_REQ`` acts while ``swap_enable`` is low                                                                                           ``eta_edge``
``sfj_ttc_cov`` ``c_swap_held``                   An orbit marker arrives with a swap pending and ``swap_enable`` low                                                                      ``swap_enable``
``sfj_ttc_cov`` ``c_drain_end_search``            The receivers search in the clock after the drain end, which only a locking marker in P+62, the first clock after the drain, gives       ``resync_relock_62``
``sfj_csr_cov`` ``c_height_illegal_refused``      A ``WIN_HEIGHT`` write with a field out of range ends with PSLVERR while the swap is idle                                                ``tall_writes``
``sfj_csr_cov`` ``c_height_busy_refused``         A ``WIN_HEIGHT`` write ends with PSLVERR because ``STATUS.SWAP_BUSY`` is high                                                            ``tall_writes``
``sfj_mht_cov`` ``c_all_columns``                 Every core column holds a counted jet of the size in one crossing                                                                        ``mht_swap``
``sfj_mht_cov`` ``c_coef_min``                    A non-zero column sum is multiplied by a table entry of -2.0 (``0x800``)                                                                 ``mht_random``, ``mht_colsum``
``sfj_mht_cov`` ``c_coef_max``                    The same with an entry of 2047/1024 (``0x7FF``)                                                                                          ``mht_random``, ``mht_colsum``
``sfj_mht_cov`` ``c_colsum_high``                 A column sum above 2^17 in a finished crossing                                                                                           ``mht_colsum``
``sfj_mht_cov`` ``c_saturated``                   A missing-HT result is stored with the saturated flag                                                                                    ``mht_threshold``
``sfj_mht_cov`` ``c_table_swap``                  A swap loads missing-HT tables that differ from the active ones                                                                          ``mht_swap``
``sfj_lbuf_cov`` ``c_height_5x5_2``               A window group leaves the row buffer with half height 2 active for 5x5                                                                   ``tall_random``
``sfj_lbuf_cov`` ``c_height_5x5_3``               A window group leaves the row buffer with half height 3 active for 5x5                                                                   ``tall_random``
``sfj_lbuf_cov`` ``c_height_5x5_4``               A window group leaves the row buffer with half height 4 active for 5x5                                                                   ``tall_random``
``sfj_lbuf_cov`` ``c_height_5x5_5``               A window group leaves the row buffer with half height 5 active for 5x5                                                                   ``tall_random``
``sfj_lbuf_cov`` ``c_height_5x5_6``               A window group leaves the row buffer with half height 6 active for 5x5                                                                   ``tall_random``
``sfj_lbuf_cov`` ``c_height_7x7_3``               A window group leaves the row buffer with half height 3 active for 7x7                                                                   ``tall_random``
``sfj_lbuf_cov`` ``c_height_7x7_4``               A window group leaves the row buffer with half height 4 active for 7x7                                                                   ``tall_random``
``sfj_lbuf_cov`` ``c_height_7x7_5``               A window group leaves the row buffer with half height 5 active for 7x7                                                                   ``tall_random``
``sfj_lbuf_cov`` ``c_height_7x7_6``               A window group leaves the row buffer with half height 6 active for 7x7                                                                   ``tall_random``
``sfj_lbuf_cov`` ``c_height_9x9_4``               A window group leaves the row buffer with half height 4 active for 9x9                                                                   ``tall_random``
``sfj_lbuf_cov`` ``c_height_9x9_5``               A window group leaves the row buffer with half height 5 active for 9x9                                                                   ``tall_random``
``sfj_lbuf_cov`` ``c_height_9x9_6``               A window group leaves the row buffer with half height 6 active for 9x9                                                                   ``tall_random``
``sfj_lbuf_cov`` ``c_height_swap``                A swapping first slot loads half heights that differ from the active ones                                                                ``tall_swap``
================================================= ======================================================================================================================================== =============================================

Cluster and two-layer cover points
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The checkers of the cluster units and of the two-layer lanes are listed in
``rtl/chk/sfj_cov.f`` with the others and follow the same rules.
``sfj_cond_cov`` reads the EM and hadronic word of every tower of a group
at the conditioning unit, with the mask and the noise cuts in force.
``sfj_clu_win_cov`` keeps the saturated and bad flags of every table group
with the crossing's serial number, and finds the local maxima of R from the
sums that the window unit sends, without the threshold, so that its points
show which towers of a window set its flags. ``sfj_clu_max_cov`` lines the
unit's inputs up with its registered outputs and keeps the last two rows of
RoIs of the previous group, so that two RoIs two rows apart are also seen
across a group boundary. A lone tower is found from its footprint: an RoI
with empty rings whose diagonal neighbour below holds its whole sum has one
tower at that neighbour's anchor, and the four lone-tower points split
these by the parity of the tower's row and column, so that each place of a
2x2 core is counted. ``sfj_clu_tx_cov`` keeps the lane flags of beat 0 of a
frame by layer and reads the list register while beats 2 to 5 leave, so
that the cause of each suspect word is known. The suspect points of
``sfj_tx_cov`` count a listed jet whose reach holds lane flags of one layer
only. The register points of ``sfj_csr_cov`` judge a transfer by the
address of its setup clock, because a spy memory access completes three
clocks after its decision clock.

The cluster sort reuses ``sfj_sort_compact`` and ``sfj_sort_merge``, whose
checkers are bound there too. Their jet points are held off in the cluster
sort (``COUNTED`` clear), so they count jets only, and the cluster lists
are counted by ``sfj_clu_tx_cov`` at the frame.

====================================================== ================================================================================================ =====================
Point                                                  Reached when                                                                                     Test that hits it
====================================================== ================================================================================================ =====================
``sfj_cond_cov`` ``c_sum_1022``                        An unmasked tower whose layers sum to 1022, one below the clamp                                  ``clu_layer_sums``
``sfj_cond_cov`` ``c_sum_1023``                        The same with a sum of exactly 1023                                                              ``clu_layer_sums``
``sfj_cond_cov`` ``c_sum_above_1023``                  The same with a sum above 1023, which the jet tower clamps                                       ``clu_layer_sums``
``sfj_cond_cov`` ``c_sat_em_only``                     An EM layer at 1023 beside a hadronic layer below it                                             ``clu_layer_sums``
``sfj_cond_cov`` ``c_sat_had_only``                    A hadronic layer at 1023 beside an EM layer below it                                             ``clu_layer_sums``
``sfj_cond_cov`` ``c_bad_em_only``                     A tower whose EM layer alone has its bad bit set                                                 ``clu_bad``
``sfj_cond_cov`` ``c_bad_had_only``                    A tower whose hadronic layer alone has its bad bit set                                           ``clu_bad``
``sfj_cond_cov`` ``c_masked_both_layers``              A masked tower with ET in both layers                                                            ``shadow_hold``
``sfj_cond_cov`` ``c_noise_em_at``                     An EM layer exactly at a non-zero ``NOISE_EM`` in force                                          ``clu_thresholds``
``sfj_cond_cov`` ``c_noise_em_below``                  An EM layer one below a non-zero ``NOISE_EM``, which the cut zeroes                              ``clu_thresholds``
``sfj_cond_cov`` ``c_noise_had_at``                    A hadronic layer exactly at a non-zero ``NOISE_HAD``                                             ``clu_thresholds``
``sfj_cond_cov`` ``c_noise_had_below``                 A hadronic layer one below a non-zero ``NOISE_HAD``                                              ``clu_thresholds``
``sfj_clu_win_cov`` ``c_sat_core``                     A local maximum of R with a saturated tower in its core                                          ``clu_saturated``
``sfj_clu_win_cov`` ``c_sat_ring_only``                A local maximum whose window holds saturated towers in its ring only                             ``clu_saturated``
``sfj_clu_win_cov`` ``c_bad_ring_only``                A local maximum flagged bad whose bad towers are all in its ring                                 ``clu_bad``
``sfj_clu_max_cov`` ``c_lone_tower_row_even_col_even`` An RoI of a lone tower at an even row and an even column                                         ``clu_lone_tower``
``sfj_clu_max_cov`` ``c_lone_tower_row_even_col_odd``  The same at an even row and an odd column                                                        ``clu_lone_tower``
``sfj_clu_max_cov`` ``c_lone_tower_row_odd_col_even``  The same at an odd row and an even column                                                        ``clu_lone_tower``
``sfj_clu_max_cov`` ``c_lone_tower_row_odd_col_odd``   The same at an odd row and an odd column                                                         ``clu_lone_tower``
``sfj_clu_max_cov`` ``c_plateau``                      An RoI with a later neighbour of equal R in its own group                                        ``clu_plateau``
``sfj_clu_max_cov`` ``c_plateau_across``               An RoI with a later neighbour of equal R in the next group                                       ``clu_lone_tower``
``sfj_clu_max_cov`` ``c_roi_two_rows``                 Two RoIs two anchor rows apart in one column, also across a group boundary                       ``clu_spacing``
``sfj_clu_max_cov`` ``c_roi_two_cols``                 Two RoIs two anchor columns apart in one row                                                     ``clu_spacing``
``sfj_clu_max_cov`` ``c_roi_16``                       16 RoIs in one group, the bound of the compactor                                                 ``clu_dense``
``sfj_clu_max_cov`` ``c_roi_thr_met``                  An RoI with R exactly at ``ROI_THR``                                                             ``clu_thresholds``
``sfj_clu_max_cov`` ``c_roi_thr_missed``               A local maximum with R one below ``ROI_THR``                                                     ``clu_thresholds``
``sfj_clu_max_cov`` ``c_eg_thr_met``                   An e/γ candidate with Ec exactly at ``EG_THR``                                                   ``clu_thresholds``
``sfj_clu_max_cov`` ``c_eg_thr_missed``                An RoI within the veto with Ec one below ``EG_THR``                                              ``clu_thresholds``
``sfj_clu_max_cov`` ``c_eg_had_veto_met``              An e/γ candidate with H2 exactly at ``EG_HAD_VETO``                                              ``clu_thresholds``
``sfj_clu_max_cov`` ``c_eg_had_veto_missed``           An RoI with Ec at ``EG_THR`` or above and H2 one above ``EG_HAD_VETO``                           ``clu_thresholds``
``sfj_clu_max_cov`` ``c_eg_em_iso_met``                An isolated e/γ with Ei exactly at ``EG_EM_ISO``                                                 ``clu_thresholds``
``sfj_clu_max_cov`` ``c_eg_em_iso_missed``             An e/γ with Ei one above ``EG_EM_ISO`` and Hi within ``EG_HAD_ISO``                              ``clu_thresholds``
``sfj_clu_max_cov`` ``c_eg_had_iso_met``               An isolated e/γ with Hi exactly at ``EG_HAD_ISO``                                                ``clu_thresholds``
``sfj_clu_max_cov`` ``c_eg_had_iso_missed``            An e/γ with Hi one above ``EG_HAD_ISO`` and Ei within ``EG_EM_ISO``                              ``clu_thresholds``
``sfj_clu_max_cov`` ``c_tau_thr_met``                  A τ candidate with Tc exactly at ``TAU_THR``                                                     ``clu_thresholds``
``sfj_clu_max_cov`` ``c_tau_thr_missed``               An RoI with Tc one below ``TAU_THR``                                                             ``clu_thresholds``
``sfj_clu_max_cov`` ``c_tau_em_iso_met``               An isolated τ with Ei exactly at ``TAU_EM_ISO``                                                  ``clu_thresholds``
``sfj_clu_max_cov`` ``c_tau_em_iso_missed``            A τ with Ei one above ``TAU_EM_ISO``                                                             ``clu_thresholds``
``sfj_clu_max_cov`` ``c_eg_vetoed``                    An RoI with Ec at ``EG_THR`` or above that the hadronic veto takes off the e/γ list              ``clu_photon_veto``
``sfj_clu_max_cov`` ``c_roi_col_6``                    An RoI on core column 6                                                                          ``clu_edges``
``sfj_clu_max_cov`` ``c_roi_col_21``                   An RoI on core column 21                                                                         ``clu_edges``
``sfj_clu_max_cov`` ``c_roi_row_0``                    An RoI on anchor row 0                                                                           ``clu_edges``
``sfj_clu_max_cov`` ``c_roi_row_38_edge``              An RoI on anchor row 38, whose core reaches the last row                                         ``clu_edges``
``sfj_clu_max_cov`` ``c_halo_col_5_wins``              An anchor of column 6 at ``ROI_THR`` or above that only a halo anchor of column 5 beats          ``clu_edges``
``sfj_clu_max_cov`` ``c_halo_col_22_wins``             The same for column 21 and a halo anchor of column 22                                            ``clu_edges``
``sfj_clu_max_cov`` ``c_eg_and_tau``                   One RoI that is a candidate of both lists                                                        ``clu_electron``
``sfj_clu_tx_cov`` ``c_eg_over_12``                    A cluster frame that counts more than 12 e/γ candidates                                          ``clu_overflow``
``sfj_clu_tx_cov`` ``c_tau_over_12``                   A cluster frame that counts more than 12 τ candidates                                            ``clu_overflow``
``sfj_clu_tx_cov`` ``c_group_full``                    A group with 16 candidates of one list, the bound, reaches the counts                            ``clu_dense``
``sfj_clu_tx_cov`` ``c_tie_eta``                       Two neighbours of a sent list tie in ET on different rows                                        ``clu_plateau``
``sfj_clu_tx_cov`` ``c_tie_phi``                       Two neighbours of a sent list tie in ET on one row                                               ``clu_plateau``
``sfj_clu_tx_cov`` ``c_list_empty``                    A cluster frame whose e/γ or τ list is empty                                                     ``clu_tau``
``sfj_clu_tx_cov`` ``c_suspect_had_lane``              A suspect cluster word whose reach holds flagged hadronic lanes only, without a bad tower        ``clu_layer_errors``
``sfj_clu_tx_cov`` ``c_suspect_em_lane``               The same with flagged EM lanes only                                                              ``clu_layer_errors``
``sfj_clu_tx_cov`` ``c_suspect_bad_tower``             A suspect cluster word with a bad tower and no flagged lane in its reach                         ``clu_bad``
``sfj_tx_cov`` ``c_suspect_had_lane``                  A listed jet without a bad tower whose reach holds flagged hadronic lanes and no flagged EM lane ``clu_layer_errors``
``sfj_tx_cov`` ``c_suspect_em_lane``                   The same with flagged EM lanes and no flagged hadronic lane                                      ``clu_layer_errors``
``sfj_halo_cov`` ``c_halo_saturated_had``              ``c_halo_saturated`` with a saturated hadronic layer among the halo towers                       ``core_halo``
``sfj_csr_cov`` ``c_noise_em_write``                   An accepted write of ``NOISE_EM``                                                                ``clu_thresholds``
``sfj_csr_cov`` ``c_noise_had_write``                  An accepted write of ``NOISE_HAD``                                                               ``clu_thresholds``
``sfj_csr_cov`` ``c_roi_thr_write``                    An accepted write of ``ROI_THR``                                                                 ``clu_thresholds``
``sfj_csr_cov`` ``c_eg_thr_write``                     An accepted write of ``EG_THR``                                                                  ``clu_thresholds``
``sfj_csr_cov`` ``c_eg_had_veto_write``                An accepted write of ``EG_HAD_VETO``                                                             ``clu_thresholds``
``sfj_csr_cov`` ``c_eg_em_iso_write``                  An accepted write of ``EG_EM_ISO``                                                               ``clu_thresholds``
``sfj_csr_cov`` ``c_eg_had_iso_write``                 An accepted write of ``EG_HAD_ISO``                                                              ``clu_thresholds``
``sfj_csr_cov`` ``c_tau_thr_write``                    An accepted write of ``TAU_THR``                                                                 ``clu_thresholds``
``sfj_csr_cov`` ``c_tau_em_iso_write``                 An accepted write of ``TAU_EM_ISO``                                                              ``clu_thresholds``
``sfj_csr_cov`` ``c_cluster_busy_refused``             A write of a cluster threshold refused because ``STATUS.SWAP_BUSY`` is high                      ``clu_swap_badcrc``
``sfj_csr_cov`` ``c_had_count_max``                    A lane counter of a hadronic lane steps from 65534 to 65535                                      ``counters_saturate``
``sfj_csr_cov`` ``c_spy_in_word_83``                   An accepted access of word 83 of an input spy row, the last in the map                           ``spy_apb``
``sfj_csr_cov`` ``c_spy_in_word_84_refused``           An access of word 84 of an input spy row, refused with PSLVERR                                   ``spy_apb``
``sfj_csr_cov`` ``c_spy_out_word_15``                  An accepted access of word 15 of an output spy row, the last cluster frame word                  ``spy_apb``
``sfj_csr_cov`` ``c_apb_held_reset``                   An access phase held through a reset is answered with PSLVERR in the next clock                  ``reset_apb_held``
====================================================== ================================================================================================ =====================

No anchor of row 39 is an RoI. The core of an anchor on row 39 holds rows
39 and 40, and row 40 reads as zero, so the anchor above it on row 38
holds every tower of that core and has an R at least as large. That anchor
is earlier, so it suppresses the anchor on row 39. The last row of RoIs is
therefore row 38, and ``c_roi_row_38_edge`` covers an RoI there whose core
reaches row 39. The assertion ``a_no_roi_row_39`` of the cluster checker
holds the rule in every test, and ``clu_edges`` places towers on rows 38
and 39 and treats an RoI on row 39 as a fault.

The ties of ``clu_overflow`` lie at list places 12 and 13, so only one
entry of each tie is sent, and the tie points of the frame are hit by
``clu_plateau``, whose equal blocks give clusters of equal ET on different
rows and on one row.

Targets
-------

``full_occupancy`` measures the latency of every frame and prints it on a
line that starts with ``tb: latency``, with the make target that ran it.
The requirement is a constant latency of at most 40 clocks over 10,000
consecutive full-occupancy crossings with none lost, and the specification
fixes it at 39.

``accuracy`` checks that the design's frames equal the model's bit for bit.
The target (calibrated ET within 1 LSB of a double-precision model for 99.9%
of the jets and within 2 LSB for all) is measured on the frames that this
test received by ``make accuracy``, which must run after ``make test``.
``make accuracy`` measures the same target on ``accuracy_tall`` too and
prints the figures of each test on lines of their own. It fails a test whose
received file holds fewer frames than its event file issues, so a run that
stopped early is never measured. ``full_occupancy_tall`` holds the latency
target at H 6 for every size.

On the four-state frames (``make accuracy ACCURACY_SIM=fourstate``) of the
design with the elongated windows, ``accuracy`` compared 215,232 jets with a
largest difference of 0.524 LSB and ``accuracy_tall`` 204,622 jets with a
largest difference of 0.534 LSB, all within 1 LSB, and the Verilator frames
of ``accuracy_tall`` gave the same figures. ``full_occupancy_tall``
measured a latency of 39 on all 10,006 frames, none lost, in the
four-state simulator under ``scripts/run_tests.py``, the runner of ``make test``.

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
records and APB traffic, and the lanes of each are the EM and hadronic
lanes of its own 28 columns. The
two copies of a shared column get independent skews. In ``chip_mht`` the
missing-HT table writes of B carry B's own entries. The expected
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
``chip_mht``          35    Missing-HT tables of the 32 global core columns, each instance
                            loaded with the 16 of its own core, and ``SUM_THR`` swapped in
                            at the lock, then the crossings of ``chip_clean`` and 24
                            random ones
``chip_tall``         88    Half heights 6, 4, 5 swapped in at the lock and 3, 6, 6 at the
                            next marker of a 32-crossing orbit, the crossings of
                            ``chip_clean`` in both, random planes with jets long in η
                            between them
``chip_pileup``       123   ``PU_CAP`` 12, half heights 6, 4, 5 and calibration
                            coefficients swapped in at the lock, then ``PU_CAP`` 40,
                            ``NOISE_THR`` 3 and square windows at the next marker of a
                            24-crossing orbit. After each swap come rows at the cap and
                            one below it, three column bands of different density, a seed
                            tower in an empty hole of a busy plane and jets on both η
                            edges, then random planes whose row densities differ between
                            A's and B's own columns, with towers at the cap and one either
                            side of it and jets short and long in η
===================== ===== ==============================================================

The generator keeps at most 12 candidates of a size in each instance's core
for the clean scenarios, and at most 9 of the clean plane for the error
scenarios, so every candidate is listed. Every scenario but ``chip_pileup``
keeps ``PU_CAP`` at 0, so the subtracted ET equals the window sum in both
instances. In ``chip_pileup`` each instance takes the row density over its
own 28 columns, so A and B subtract different pileup from windows over the
same towers.

Checks
~~~~~~

Each monitor compares every frame and register response of its instance
with the model, as in ``tb_top``, and writes the received frames. The run
ends with ``TEST PASSED <name>`` only when both instances pass and no
assertion of their checkers failed. Otherwise the ``TEST FAILED`` line gives
both counts, as in ``tb_top``.

``dv/model/check_chip.py`` then reads ``global.npz`` and both received-frame
files and checks, without the model:

* for ``chip_clean``, ``chip_swap``, ``chip_mht``, ``chip_tall``, ``chip_pileup`` and
  ``chip_clusters``, that the jets reported by A and B
  together equal the local maxima of the 44-column plane at global columns
  6 to 37, size by size and crossing by crossing, each reported exactly
  once and by the instance that owns the column, with the calibrated ET,
  saturated and suspect flags computed from the plane and the active
  configuration;
* for the same scenarios, that each instance's MHTx, MHTy and saturated
  flag equal the exact sums over the plane's candidates in its own core at
  or above ``SUM_THR``, and that the two vectors add up to the sum over
  both cores, compared as integers. ``chip_mht`` fails when no sum carries
  fraction bits;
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
sums built from shifted additions, with windows of the active heights
clipped at the η edges. The pileup of a jet is computed from the row
densities over the 28 columns of the instance that owns its column, with
the reciprocal table, the truncated density, the prefix and the clamp of
the interface specification in integers, and the calibrated ET is rounded
once to the nearest integer with ties to even. The reference accepts every
``PU_CAP`` from 0 to 1023 and every half height from h to 6. It takes none of its code
from the model. The script prints what it compared and fails when no
crossing or no jet was compared. It also prints how many candidates had
pileup subtracted, how many of those were clamped at zero and how many
have a tower at exactly ``PU_CAP`` in the rows of their window, and
``chip_pileup`` fails when any of the three is zero. Frames of crossings
issued after the last slot carry no event data and are not compared.

Two deliberate test bugs, each applied to a copy, were run by hand against
the frames that the four-state simulator received in ``chip_pileup``, and
both were reported. A copy of ``received_a.txt`` with the ET of one jet
raised by one failed on that jet. A copy of ``check_chip.py`` that counts a
tower at exactly ``PU_CAP`` in the row density failed on most jets of the
test. The same copy passes ``chip_tall``, because with a cap of 0 every
row density is zero either way.

Running the test
~~~~~~~~~~~~~~~~

``make test`` runs the two-instance tests through the test runner, which
generates both event files with ``generator=chip`` and runs the check with
``check=chip``. To run one by hand, generate the files, build the testbench
once, run it and check the received frames:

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

Formal proofs
-------------

SymbiYosys proves, at small sizes, the properties that simulation misses
most easily in four units: that the compactor loses, duplicates and
reorders no candidate, that the timing unit swaps, issues tokens and relocks
exactly as :doc:`interface` states, that a lane receiver takes only a
valid header and delivers zero for a zeroed lane, that no two local
maxima of one size lie within 2 rows and 2 columns of each other, and that
a local maximum is found exactly where the rule of the specification puts
it, with the right key winning every comparison. A bounded proof shows that
the row buffer selects the bottom and top rows that the active half heights
give, from its own crossing only. Each
proof has a harness in ``dv/formal/<name>/<name>_fv.sv`` that instantiates
the unit unchanged, constrains its inputs with assumptions and compares it
with a model written from the specification, using immediate assertions.
Yosys reads the harnesses with its built-in slang front end.

Proofs
~~~~~~

A bounded proof checks every input sequence up to its depth in clocks from
the initial state. k-induction and PDR prove the property in every reachable
state. The compactor and the bitonic levels hold no state beyond their own
latency and are checked from an arbitrary initial state, so their bounded
proofs cover every clock.

======================== ===================== ============ ====== ================ =======================
Proof                    Unit                  Kind         Depth  Solver           Run time (CPU)
======================== ===================== ============ ====== ================ =======================
``sort_compact``         ``sfj_sort_compact``  Bounded      4      Yices            206-247 s (145-164 s)
``sort_bitonic_level``   ``sfj_sort_bitonic``  k-induction  2      Yices            2-7 s (3-10 s)
``ttc``                  ``sfj_ttc``           k-induction  12     Yices            13 s (12 s)
``rx_lane``              ``sfj_rx``            Bounded      40     Yices            168 s (128 s)
``sort_merge``           ``sfj_sort_merge``    k-induction  14     Yices, Bitwuzla  78 s (68 s)
``lmax_spacing``         ``sfj_lmax``          k-induction  8      Yices            101 s (88 s)
``lmax_spacing_reach``   ``sfj_lmax``          Cover        20     Yices            238 s (172 s)
``lmax_order``           ``sfj_lmax``          k-induction  7      Yices            102-125 s (93-106 s)
``merge_net_list3``      ``sfj_merge_net``     k-induction  8      Yices            5 s (5 s)
``merge_net_list4``      ``sfj_merge_net``     k-induction  8      Yices            17 s (22 s)
``merge_net_list6``      ``sfj_merge_net``     k-induction  10     Bitwuzla         37 s (49 s)
``merge_net_schedule``   ``sfj_merge_net``     Cover        18     Yices            3 s (3 s)
``lbuf_rows``            ``sfj_lbuf``          Bounded      30     ABC (bmc3)       48-53 s (47-50 s)
======================== ===================== ============ ====== ================ =======================

The ``merge_net`` proofs take the merger's network module at lists of 3, 4
and 6 entries with a 2-bit ET. A set of four free lists can enter in every
clock, with a free valid bit and four free side bits, so sets follow each
other back to back as in the merger's slot of five sets (jet size 0, e/γ,
jet size 1, τ and jet size 2). Every entry carries three free data bits
right above its key, as a cluster entry does, and a tag of its own above
them, so the network's ``DATA_W`` in the proof is 3 plus the width of the
tag. The lists of a set are assumed sorted only when a free order bit of
the set is high, and empty entries may hold garbage. Once the pipeline has
filled, every output is compared in every clock with the set that entered
``2 * levels_of(LIST)`` clocks before it, 6 clocks for lists of 3 and 4
and 8 for lists of 6. The valid and side bits must be that set's, every
valid output entry must be an entry of that set with its own key and data
bits and must appear once, and an empty output must be all zero. For a set
in order, the output must also be sorted, and no input entry whose key
beats an output entry may be left out. Lists of 3 and 6 use the padding and
the pruning of the full size of 12, which lists of 4 do not need. The full
size was not proved. The same properties run at the full size in every
merger simulation, in ``sfj_merge_sort_chk``.

Because the valid and side bits are free, the proofs hold for the slot of
five sets as for any other sequence. The cover ``merge_net_schedule``
shows that this shape is reachable under the assumptions, with lists of 6.
It needs an idle clock, five valid sets in order whose side values name
the five lists and whose valid entries carry the third data bit in the two
cluster sets only, and another idle clock, seen at the input and again
exactly 8 clocks later at the output. It reaches the shape at step 15.
Since the two shapes must line up, the cover cannot be reached when the
network shifts the side bits against the entries. The four ``merge_net``
rows were measured with ``python3 dv/formal/run_formal.py --jobs 2 --only
merge_net_list3 merge_net_list4 merge_net_list6 merge_net_schedule``, which
passed the four and their six test bugs in 45 s at a load of 10 to 11.

The run times in the tables come from one run of ``make formal JOBS=2``,
which passed all 23 proofs and 11 test bugs in 1,693 s, with 2,578 s of
processor time, on 8 cores at a load of 8 to 20. The local maxima rows
were measured before ``sfj_lmax`` took window groups. On the present unit,
``dv/formal/run_formal.py --jobs 2`` with the six lmax proofs and their
four test bugs passed all ten in about 6 minutes at a load of 10 to 18:
``lmax_spacing`` 46 s (39 s), ``lmax_spacing_reach`` 93 s (78 s), the
four ``lmax_order`` rows 52 to 62 s (42 to 52 s), and the test bugs 54 to
82 s (32 to 43 s). The runner prints the
processor time of SymbiYosys and every process that it started beside the
wall time, and the tables give it in parentheses, because it depends less
on the load. A k-induction proof runs its base case and its induction side
by side, so it can use two cores. The induction of ``sort_merge`` closes
only at the last step that depth 14 allows. ``rx_lane`` is bounded, and its
depth of 40 is what reaches the first crossings after a lock.

``sort_compact`` runs in seven tasks. Each leaves twelve candidate positions
of one size free and holds the others at zero, because the solver closed no
proof over all 64 positions with a counting assumption of at most 12 or 16
candidates within 10 minutes. Five tasks of size 0 take positions o, o+5,
and so on up to o+55 for o from 0 to 4, size 1 takes positions 52 to 63,
and size 2 takes the positions from 2. The window sums, flags and row group
are free. The harness checks that every valid slot holds the record of a
candidate (its sum, flags, row ``4*group + position/16`` and column
``6 + position%16``), that valid slots come first in strictly increasing
raster order, that every candidate is in a slot and that empty slots are
zero. Together these show that each candidate appears exactly once, in
raster order from slot 0, and that the number of valid slots equals the
number of candidates. A reset at any clock is allowed.

``sort_bitonic_level`` proves four levels of the sorter at their real size:
level 1 (blocks of 2, empty jets cleared), level 7 (the merge of two halves
of 8), level 8 (the level that drops the last four entries) and level 10
(12 entries, slot index dropped). Each pair must leave in the order of its
block on {valid, ET, inverted slot}. The proof does not show that the four
dropped entries are never among the best 12, which depends on the levels
before. Levels 2 and 3 share a clock in ``sfj_sort_bitonic`` itself and
are checked in simulation only, by the merge twin and ``unit_sort``.

``ttc`` runs with ``ORBIT_LEN`` held for the run at any value from 1 to
4,095. The model runs in pin time. A locking marker in clock M is phase 0
of crossing 0 and ``LOCKED`` is set from M+2. A swap happens at a marker
that locks, or that is in phase 0 of crossing 0 while locked, when
``swap_enable`` is high in that clock and a request arrived by that clock,
and ``SWAP_BUSY`` is then high from M+2 to M+49. A ``RESYNC`` acting in
clock t (``s_resync`` at the unit) while locked, from M+2 on, ignores
markers up to P+61 of the slot that contains t, and the next marker
relocks. Slot s of every issued crossing leaves as a token in P+9+s with
its slot, group, crossing number and swap bit, and no token leaves
otherwise. The harness checks ``m_tok`` (without the spy fields, which come
from the register block), ``m_swap_busy``, ``m_swap_pending``,
``m_locked``, ``m_resyncing``, ``m_phase`` and ``m_xnum`` against the model
in every clock after the first reset.

The ``ttc`` harness also asserts helper invariants, which are proved with
the properties and never assumed. They state each register of the unit
that the properties depend on as a function of the model state: the lock
state, the receiver phase and crossing number (those of the model one
clock earlier), the orbit length read at the orbit start, the drain count,
the issue and swap flags of the crossing, the swap of the clock and the
busy count (49 minus the age of the last swap). Further invariants bound
the model's own counters and require every stage of the token line to hold
a well-formed token, whose slot follows from the phase and which continues
the token one clock younger. Properties and invariants together are
inductive over one clock, so k-induction closes at its first step for every
orbit length, and the base case checks the first 12 clocks. In three runs of
``dv/formal/run_formal.py --only ttc``, one after the other on 8 cores at a
load of about 3, the proof took 4 s each. The earlier proof of the same
properties by PDR, for ``ORBIT_LEN`` up to 4 and without the invariants,
took between 468 s and 3,418 s on 8 cores. PDR on the harness with the
invariants took 70 s for ``ORBIT_LEN`` up to 4 at a load of about 6, so the
proof uses k-induction.

A fault in ``sfj_ttc`` that first shows later than 12 clocks after reset
leaves the induction undecided. ``make formal`` fails on that as on any
other result than PASS, but a deliberate test bug only counts as caught
when the proof fails, so a test bug for ``ttc`` must show within 12 clocks.

``rx_lane`` drives ``sfj_rx`` from ``sfj_ttc`` as in the block, with a free
orbit marker, ``RESYNC`` and ``ORBIT_LEN``, any word on lanes 0 and 28 (the
EM and hadronic lanes of column 0), zero on the other 54 lanes and playback
off. The model follows the receiver input register of each free lane on its
own, so a lane that takes the other's header or flags is caught. It enters a frame on the first word with ``8'hA5`` in bits 47:40
and the expected crossing number in bits 11:0 while searching in phases 0
to 6 and not inside a frame (or at a relock). Group s of the crossing must
then be the word s+1 clocks after the header, and zero when the lane
entered no frame, and the flags must report a missing header or a mismatch
as the specification states. Depth 40 covers a lock, the data of the first
crossings and their flags. The run time in the proof table was measured
when lane 0 alone was free.

``lbuf_rows`` runs ``sfj_lbuf`` unchanged on a narrow sector, set up by the
``sfj_defs_small.vh`` of its folder: 2 columns, a 2-bit sum table, 1-bit
counts, a 1-bit central ET and one window column. Every column and bit of a
row takes the same select, so the row logic does not depend on these
sizes. The tokens follow the frame of the unit input, and the register
block may offer any legal height set in any clock. The harness watches one
free row of the sector, fixed for the trace, records it when its row group
arrives and counts it as known until the next crossing starts. For every
window group g, size and row r of the group, with centre row c = 4g+2+r and
the active H of the harness's own copy, the bottom row must be the watched
record whenever min(c+H, 39) is the watched row, and the top row must be
zero when max(c-H, 0)-1 is -1 and the watched record when it is the watched
row. The central ET and seed bits must be the watched record when c is the
watched row and zero for centre rows outside 0 to 39. The data of every row
are free, so a select of any other row, or of a row of another crossing,
shows on some watched row. The harness also checks the token rewrite and
that the unit's active heights equal its own copy. Depth 30 covers a reset,
two crossings back to back with a height swap at each, and the last slot of
the second. The proof is bounded, so a fault that first shows after step 30
is not found by it. The same comparison runs at the full size in every
simulation, as ``rows_bottom_top`` and ``centre_rows`` of ``sfj_lbuf_chk``.
It uses ABC's ``bmc3`` because Yices took about 45 s a step by step 6 on
an earlier form of the select decode. Its run times were measured with
``dv/formal/run_formal.py --only lbuf_rows --jobs 2``.

``sort_merge`` proves the running merge at a reduced size, through its
ports: a list of 4 instead of 12 (``sfj_defs_small.vh`` redefines
``SFJ_LIST``), a 2-bit ET, size 0 only with the other sizes held at zero.
The bitonic sorter is replaced by a stand-in (``sort_bitonic_stub.sv``)
that passes its input through with the sorter's latency, and the harness
feeds groups that are already sorted with empty jets zero, so the sorter
itself is assumed here. The merge takes the groups in pairs (2k, 2k+1) and
relies on the order of the block's tokens, so the harness assumes it:
groups 0 to 9 only, an even group followed in the next clock by the next
odd group unless a reset comes between, and an odd group only in the clock
after the even group before it. The other token fields and the clocks
between crossings stay free. 11 clocks after each odd group the list must
equal the best 4 of every jet fed since the last group 0 after a reset, the
older entry winning ties, sorted and with empty entries zero; it must read
empty 11 clocks after a group 0 and keep the list after group 2k-1 11
clocks after group 2k. The harness also asserts that its own full list
equals the shown one outside a pair, which holds in every reachable state
and which the induction needs, because idle clocks can hold a state where
the two differ for any number of clocks. For the earlier merge of one
group a clock, a list of 8 also passed, in 262 s, and with a list of 12
the first merge into a held list did not finish within 2.5 minutes, so
neither ran in ``make formal``. The pair merge has been proved with a
list of 4 only.

``lmax_spacing`` proves the spacing invariant of :doc:`interface` (Local
maxima) through the ports of ``sfj_lmax``, at the full key of a 17-bit
window sum and a 10-bit central ET. The window sums and central ETs of
size 0, every seed bit and ``rst_n`` are free. The three sizes are
instances of the one module ``sfj_lmax_size`` with no parameter, which
share the token, ``s_decide``, ``s_above`` and ``s_below`` and differ only
in their input slices. Only size 0 is observed, so Yosys drops the other
two, and because every input of the observed instance is free, the proof
holds for each size. The harness checks, in every clock after the first
reset:

* no two candidates of the output group lie within 2 rows and 2 columns;
* when the output group is group j+1 of the crossing whose group j left in
  the clock before, no candidate in rows 0 and 1 lies within 2 rows and 2
  columns of a candidate in rows 2 and 3 of group j.

The link between two row groups is taken from the input tokens two, three
and four clocks earlier (window groups j-1, j and j+1 with gvalid set, in
consecutive clocks of one crossing), not from ``m_tok``. The token at the
input is assumed to follow the unit timing of :doc:`microarchitecture`
(Token):

* a crossing is 12 valid tokens in consecutive clocks, with slots 0 to 11,
  ``first`` set in slot 0 only, and one crossing number;
* slots 1 to 11 carry gvalid and window groups -1 to 9 (window group -1 as
  ``4'hF``), and no other token carries gvalid;
* between crossings, any number of clocks carry no valid token;
* after a reset, the next valid token is slot 0 of a crossing.

The crossing number of each new crossing is free, so crossings may follow at
once, after a gap, or with a repeated number, as after a resync or with a
short orbit. The other token fields are free. The inputs of rows -2, -1, 40
and 41 are free too, seed bits included. The k-induction closes at step
5, so the proof is unbounded.

Note that both decisions on a pair of positions read one comparison bit, so
the spacing holds whatever that bit computes, and the proof shows nothing
about which key wins. Run by hand on a copy whose comparison was replaced by
an XOR of two key bits, it still passed. Which key wins is proved by
``lmax_order`` below. Run by hand with the token assumptions
taken out, the proof also passed, so the present RTL does not rely on the
timing frame for its spacing.

``lmax_spacing_reach`` runs the same harness with 3-bit sums and 2-bit
central ETs, to reach two cases within depth 20: candidates in the last row
of group j and the first row of group j+1 (step 6), and candidates in the
same column of row 39 of one crossing and row 0 of the crossing that follows
at once, which the restart at group 0 allows (step 17). This shows that the
assumptions leave both boundaries open to the proof.

``lmax_order`` proves which key wins. Through the ports of ``sfj_lmax``,
with the token assumptions of ``lmax_spacing`` and free window sums of size
0, central ETs, seeds and ``rst_n``, the harness keeps the inputs of window
groups j-1 and j, which hold row group j and every neighbour of it, and
applies the rule of
:doc:`interface` (Local maxima) with plain comparisons (``>``, ``>=``) on
the whole key {W, central ET}. A core position of a decided group must be a
candidate exactly when it passes the seed, its key is greater than that of
every earlier seed-passing neighbour and at least equal to that of every
later one. Row group j is decided when window groups j-1 and j of one
crossing arrived in consecutive clocks and j is 0 to 9. The rows above group
0 and below group 9 do not exist, which the harness takes from the group
number, not from the unit's link, and their inputs are free. When no group
is decided, the output must be empty. The check holds in every clock after
the first reset.

The unit compares the key in four parts of 7, 7, 7 and 6 bits, counted from
the ET end, and passes the borrow up through equal parts. The proof holds
every key bit at zero except the top bit of each part (ET bit 6 and sum bits
3, 10 and 16), which the harness clears on the way into the unit. With one
free bit, each part can be below, equal or above on its own, a tie can pass
through all four parts, and a borrow read from the wrong bit of a part shows
up. The full key (task ``full``) did not finish within 13 minutes over all
four rows at depth 6, while other jobs loaded the 8 cores to about 50, nor
within 7 minutes on row 0 alone at a load of about 7. Two free bits a part
(the top two of each) did not finish within 10 minutes over all four rows
at the higher load, nor within 7 minutes on row 0 alone at the lower one.
Neither runs in ``make formal``. The other key bits are compared in
simulation only, by the order twin, and ``plateau_wide`` drives decisions
in each part of the key at the top level. The four tasks ``row0`` to ``row3``
each check the 16 positions of one row, so that Yosys drops the comparisons
that the row does not read. The induction closes over 4 clocks, so the
proof is unbounded. Depth 7 lets the base case reach the decisions of
groups 0 and 1, which a test bug needs to end in a failure rather than an
undecided induction.

Only size 0 is observed. As in ``lmax_spacing``, the three sizes are
instances of ``sfj_lmax_size`` with no parameter and every input of the
observed instance is free, so the proof holds for the comparison and
decision of each size. The input slices that ``sfj_lmax`` hands to sizes 1
and 2 are checked by the twin only. The task ``reach`` covers a candidate
beside a seed-passing earlier neighbour whose key is equal above one part
and differs inside it, once for each part. It is not run by ``make
formal``. Run on its own, it reached all four covers at step 5 in 331 s.

Solvers
~~~~~~~

Every proof runs ``yosys-smtbmc`` with Yices, except two. ``merge_net_list6``
uses Bitwuzla for its base case and its induction. ``sort_merge`` has two
engines, Yices for the base case (``--basecase``) and Bitwuzla for the
induction (``--induction``), and SymbiYosys combines their results into one
proof by k-induction. The kind and the depth of both proofs are unchanged.
The solvers were compared by running SymbiYosys on one task at a time, on 8
cores that other jobs loaded to between 13 and 19, and the table gives the
processor time of each run.

============================== ======= ======== =========
Proof                          Yices   Bitwuzla Boolector
============================== ======= ======== =========
``merge_net_list6``            466 s   74 s     over 168 s
``sort_merge``                 323 s   98 s     210 s
``rx_lane``                    112 s   316 s
``sort_compact_size0_offset0`` 152 s   157 s
``lmax_order_row0``            92 s    178 s
============================== ======= ======== =========

Boolector was stopped on ``merge_net_list6`` after 168 s, more than twice
the time that Bitwuzla needed. For ``sort_merge``, Yices took 19 s for the
base case alone, and Bitwuzla about as long for the base case as for the
induction, so each solver takes the half that it does faster. PDR (``abc
pdr``) did not prove ``sort_merge`` within 420 s, and it cannot take the
``merge_net`` harness, whose netlist keeps undefined bits that the AIG
export refuses. Yices without its check of the assumptions at each step
(``--nopresat``) took 161 s on ``sort_compact_size0_offset3``, against
158 s with it.

Nearly all the time of ``merge_net_list6`` goes to the first clock whose
output list is checked, which is step 8 of the base case and the induction
over 8 clocks. With Yices, the proof took 466 s of processor time. In
copies of the harness that kept one group of assertions each, its base case
up to step 8 took 4 s for the order, 38 s for the own key and the empty
entries, 15 s for listing each entry once and 10 s for leaving none out.
Checking all of them at once is therefore what costs the time, and
Bitwuzla takes the whole proof in 74 s.

Proofs that do not close
~~~~~~~~~~~~~~~~~~~~~~~~

``sort_bitonic`` checks the whole sorter against a rank model and is not
run by ``make formal``, because it did not finish within 15 minutes with a
1-bit ET. That the four entries dropped by the sorter are never among the
best 12 is therefore checked only in simulation, by the merge twin below.

Concurrent twins
~~~~~~~~~~~~~~~~

Every proved property is written a second time as concurrent SVA, in
``rtl/chk/sfj_ttc_proof_chk.sv``, ``sfj_rx_proof_chk.sv``,
``sfj_sort_proof_chk.sv`` and ``sfj_lmax_proof_chk.sv``. They are bound to
the unit ports, listed in ``rtl/sfj_chk.f`` and in the unit benches of rx,
lmax and sort, and so run in every top-level and unit test in both
simulators. Each twin holds the same model as its proof at full size, with
these differences:

* the ttc twin takes ``ORBIT_LEN`` in the clock after each orbit start,
  because the register block can change it at any time. It also holds the
  helper invariants of the proof (``a_proof_model_*``, ``a_proof_line_*``
  and ``a_proof_unit_*``), which read the unit's registers through the
  bind, and compares the orbit length register with its own copy;
* the rx twin checks all 56 lanes and pauses for 24 clocks after any clock
  with playback data, because the proof has playback off;
* the compactor twin checks all 64 positions of all three sizes;
* the bitonic level twin is bound to every level with its parameters, has
  no reset and checks only clocks whose input is known;
* the merge twin models the list of 12 from the raw 16-slot groups at the
  port, so it also covers the sorter in front of the merge, and like the
  proof it expects the list after the last odd group;
* the local maxima twins check all three sizes and hold off while
  ``rst_n`` is low and in the clock after, where the proofs check every
  clock after the first reset. The spacing checks of ``sfj_lmax_chk.sv``
  stay as they are and link groups by ``m_tok`` instead;
* the order twin (``a_proof_order``) compares the full keys of every size
  and takes no token assumption. A row group is decided when window groups
  j-1 and j of one crossing arrived in consecutive valid clocks with j from
  0 to 9, and then every position is checked. In every other clock the
  output must hold no candidate.

``dv/formal/twin_bugs.tsv`` lists deliberate test bugs for the twins, each
applied to a copy of the RTL with a test that must fail on the twin's
assertion in the four-state simulator. The table also holds one for
``a_tie_order`` of the merge cover checker (``merge_tie_even_odd``, which
lets the odd group of a pair win ties against the even one), and
``list_ties`` fails on it, and one for ``a_phase_ahead`` of the receiver
checker (``rx_drain_end_ignored``, which predicts the phase without the
drain end), on which ``unit_rx`` fails. They are not run in CI. You run
them with the simulator variables of ``tools/tools.mk`` set:

.. code-block:: sh

   python3 dv/formal/run_twin_bugs.py --out build/twin_bugs

On revision 4 all ten were run in the four-state simulator, and each was
caught by the assertion of its row. ``ttc_drain_end_late`` and
``rx_drain_end_ignored``, added with the receivers' drain-end input, were
run with ``ttc_busy_short`` and were caught by theirs.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

These are deliberate test bugs. Each one is applied by
``dv/formal/run_formal.py`` to a copy of the unit in
``build/formal/bugs/<name>``, never to the product, and the proof must fail
on the copy. ``dv/formal/test_bugs.tsv`` lists them. ``ttc_busy_short``
fails first on the helper invariant of the busy count, at step 3 of the
base case.

======================== ============================================ ============================== ==============
Bug                      Change in the copy                           Proof that fails               Run time (CPU)
======================== ============================================ ============================== ==============
``compact_short_prefix`` ``LEVELS`` of ``sfj_sort_compact`` is 5, so  ``sort_compact``, size 0,      128 s (113 s)
                         ranks count only the last 32 positions       positions from 0
``level_direction``      A bitonic level orders its pairs by          ``sort_bitonic_level``,        2 s (2 s)
                         ``DISTANCE`` instead of ``BLOCK``            level 1
``ttc_busy_short``       ``BUSY_LAST`` of ``sfj_ttc`` is 46, a        ``ttc``                        4 s (3 s)
                         47-clock busy window
``rx_xnum_low_byte``     ``sfj_rx_lane`` compares only bits 7:0 of    ``rx_lane``                    27 s (25 s)
                         the crossing number
``merge_tie_incoming``   The incoming entry wins a tie in             ``sort_merge``                 21 s (19 s)
                         ``sfj_sort_merge``
``lmax_below_dropped``   A neighbour in the group below imposes       ``lmax_spacing``               83 s (78 s)
                         nothing in ``sfj_lmax_size``
``lmax_earlier_dropped`` An earlier neighbour in the same group       ``lmax_spacing``               77 s (68 s)
                         imposes nothing in ``sfj_lmax_size``
``lmax_tie_later``       Part 0 of the comparison in                  ``lmax_order``, row 1          88 s (84 s)
                         ``sfj_lmax_size`` lets the later key win a
                         tie
``lmax_top_reversed``    Part 3 of the comparison in                  ``lmax_order``, row 2          102 s (84 s)
                         ``sfj_lmax_size`` is reversed, so the lower
                         sum wins there
``lbuf_bot_unclipped``   ``sfj_lbuf_select`` clips a bottom row of    ``lbuf_rows``                  20 s (17 s)
                         40 to 39 no longer
``lbuf_top_zero_read``   A window with c-H = 0 reads row -1 from the  ``lbuf_rows``                  15 s (12 s)
                         buffer, a row of another crossing
``lbuf_centre_kept``     Centre rows -2 and -1 keep the central ET    ``lbuf_rows``                  15 s (12 s)
                         of the crossing before
======================== ============================================ ============================== ==============

Six more deliberate test bugs break the merger's network:

================================= ========================================= ====================== ==============
Bug                               Change in the copy                        Proof that fails       Run time (CPU)
================================= ========================================= ====================== ==============
``merge_net_rising_distance``     The half-cleaner distances of a merge run ``merge_net_list4``    3 s (2 s)
                                  upward instead of downward
``merge_net_empty_not_cleared``   The first level keeps an empty second     ``merge_net_list3``    3 s (3 s)
                                  entry with its garbage instead of
                                  clearing it
``merge_net_side_early``          The side bits leave one clock early,      ``merge_net_list4``    3 s (2 s)
                                  beside the entries of the set ahead of
                                  theirs
``merge_net_side_early_schedule`` The same change as                        ``merge_net_schedule`` 3 s (2 s)
                                  ``merge_net_side_early``
``merge_net_data_bit_dropped``    A half-cleaner level clears data bit 2    ``merge_net_list6``    11 s (8 s)
                                  (the isolated bit of a cluster entry) of
                                  the entry that it sends to the higher
                                  position
``merge_net_entry_early``         A half-cleaner level passes its input     ``merge_net_list3``    2 s (1 s)
                                  entry 0 on unregistered, so it leaves one
                                  clock early in the set ahead of its own
================================= ========================================= ====================== ==============

Running the proofs
~~~~~~~~~~~~~~~~~~

``make formal`` runs ``dv/formal/run_formal.py``, which runs every proof of
``dv/formal/proofs.tsv`` and every deliberate test bug in parallel. It
prints a line as each one starts and ends, with its wall time and the
processor time of SymbiYosys and everything it started, and closes with
``formal: N passed, N failed``. A proof passes only when SymbiYosys reports
PASS, and a test bug passes only when its proof reports FAIL. An error, a
time-out or an undecided proof fails, and so does a missing tool. Each run
has a process group of its own, so that a time-out also stops the solvers
of that run. The proofs start in the order of ``dv/formal/proofs.tsv``,
longest first, and the test bugs follow in the order of their proofs. Each run
leaves its SymbiYosys folder and log under ``build/formal``, and a failed
proof leaves its counterexample there as ``engine_0/trace.vcd``. You can
run some of the proofs and test bugs by name:

.. code-block:: sh

   python3 dv/formal/run_formal.py --only ttc ttc_busy_short

To run a harness that ``make formal`` leaves out, call SymbiYosys from the
top of the repository:

.. code-block:: sh

   sby -f --prefix build/formal/sort_merge dv/formal/sort_merge/sort_merge.sby prove

Coverage
--------

``make coverage`` measures the line and branch coverage of the RTL with
Verilator. It builds ``tb_top`` from ``dv/tb/tb_sim.f`` once with
``--coverage-line --coverage-user``, runs every test of
``dv/tests/tests.txt`` that uses that top and file list, and merges the
coverage data of the runs with ``verilator_coverage``. The unit tests and
the two-instance tests have tops of their own and are not counted. A test on
the known-issues list that fails is reported, and its data is left out of
the merge. Any other failure, a time-out, a missing coverage file or an
unparsed cover line fails the target.

Only the files of ``rtl/sfj_top.f`` are measured. Counters are left out of
the bound checkers, the macro models and the testbench at build time by
``dv/coverage/coverage.vlt``. Verilator counts a line point for each block
of statements and a branch point for each arm of an ``if``, a ``case`` or a
conditional operator. Continuous assignments and instances carry no point,
so ``sfj_top.v`` and ``sfj_ram_sp.v`` have none. A
point in a module with several instances is covered when any instance
reaches it.

The target is 90% of the line points and 90% of the branch points, each
counted over the whole RTL, and a hit in every cover point of the test
plan. The cover points are read from the ``tb: cover`` lines of the passing
runs and summed over the tests, and the cover properties of the datapath
checkers are read from the coverage data (see `Datapath cover points`_).

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` lists the excluded points by file and line
range, each with its reason. The script refuses an entry without a reason
or outside the RTL, and one that no longer excludes any point. Line ranges
must be moved when their file changes. The ranges marked build are
``coverage_off`` lines of ``dv/coverage/coverage.vlt``, which remove the
counters from the build, so the script cannot see a range there that has
gone stale. Check them against their functions when the file changes.

================================ ======= ===================================================
Range                            Where   Reason
================================ ======= ===================================================
``sfj_rx_crc.v`` 20 to 64        data    ``crc_word``, ``data_taps`` and ``state_taps`` only set
                                         parameters, so they run at elaboration
``sfj_tx.v`` 142 to 157          data    ``crc_rows`` only sets ``CRC_ROWS``, so it runs at
                                         elaboration
``sfj_clu_tx.v`` 163 to 178      data    ``crc_rows`` of the cluster frame, the same
``sfj_lbuf_select.v`` 38 to 83   data    ``bottom_position``, ``top_position`` and ``pairs_of``
                                         only set parameters of each selected row
``sfj_csr_cfg.v`` 67 to 96       data    ``clu_width`` and ``clu_reset`` only set the width and
                                         reset value of each cluster path register
``sfj_lmax_size.v`` 65 to 164    build   The index functions take only generate constants.
                                         With counters in them, Verilator calls them in every
                                         evaluation and a run is about twice as slow
``sfj_clu_max.v`` 66 to 130      build   The pair functions of the cluster maxima are used in
                                         the same way, and ``pair_index`` loops over every pair
                                         of the span, so they are left out for the same reason
================================ ======= ===================================================

Running coverage
~~~~~~~~~~~~~~~~

.. code-block:: sh

   make coverage

The target merges the data that the ``tb_top`` runs of the last
``make test`` left in ``build/test``, which takes a few seconds. A run whose
data is missing, or whose key no longer matches the sources, the build or
its line of the test list, runs again first on the same build, so after a
change of the RTL the target rebuilds ``tb_top`` and reruns every test. The
slowest runs are ``full_occupancy`` and ``accuracy``, 10,000 crossings each,
which took 58 s to 78 s and 55 s to 81 s in Verilator with the counters,
in two rounds in which the test runner ran them one at a time with the
settings of ``make test`` on a shared machine (load 7 to 13 on 8 cores).

The coverage build of ``tb_top`` is single-threaded. A build with
Verilator's ``--threads 2`` gave the same coverage data, point for point,
in all 49 ``tb_top`` runs, and so did ``--threads 4`` in the 8 runs
compared. Two pairs of builds side by side on 2 jobs each took 507 s and
497 s single-threaded against 451 s and 447 s with two threads, but every
threaded run was slower than its single-threaded pair (``accuracy`` 85 s
and 103 s against 81 s and 63 s, ``full_occupancy`` 89 s and 78 s against
78 s and 62 s) and keeps two cores busy where the test runner counts one
job. The build and its longest run together came out 2% to 8% shorter
with two threads, within the spread of the build times on the shared
machine (load 2 to 16 on 8 cores), so the threads were not taken.

All outputs are placed in ``build/cov``:

======================= ============================================================
File                    Contents
======================= ============================================================
``summary.txt``         Line and branch figures per unit, the target and cover points
``annotated/``          RTL sources annotated with the count of every point
``uncovered.txt``       Every uncovered point by file, line and type
``cover_points.txt``    Summed count of every cover point
``rtl.dat``             Merged data of the RTL after the exclusions
``rtl.info``            The same data in lcov format
``data/``, ``tests/``   Coverage data and log of each run
======================= ============================================================

Results
~~~~~~~

The figures below were printed by ``make coverage`` from the data of the 80
``tb_top`` runs of the ``.ci/run`` recorded in the README, all of which
passed.

========== ================ ================
Unit       Lines            Branches
========== ================ ================
sfj_cal    31 of 31         12 of 12
sfj_clu    57 of 57         64 of 64
sfj_cond   6 of 6           22 of 22
sfj_csr    139 of 139       126 of 126
sfj_lbuf   10 of 10         18 of 18
sfj_lmax   8 of 8           8 of 8
sfj_mht    42 of 42         30 of 30
sfj_pu     70 of 70         30 of 30
sfj_rx     27 of 27         54 of 54
sfj_sat    8 of 8           8 of 8
sfj_sort   31 of 31         20 of 20
sfj_ttc    31 of 31         78 of 78
sfj_tx     47 of 47         34 of 34
sfj_win    6 of 6           2 of 2
Total      513 of 513       506 of 506
           (100.0%)         (100.0%)
========== ================ ================

``sfj_clu`` holds the units of ``rtl/clu``, and the cluster sort is counted
with ``sfj_sort``. 55 points of the functions in `Exclusions`_ are left
out. All 315 cover points were hit, the 51 counts of the testbench and
the 264 cover properties of the datapath checkers, each by the test named
beside it.

The merger's part of ``make coverage`` met its target on the 24
``tb_merge`` runs of the same CI run: 118 of 118 lines, 140 of 140
branches and all 83 cover points, each hit by its test.

Mutation testing
----------------

``make mutants`` plants one-line faults in copies of the RTL and checks that
the test named for each one fails. These are deliberate test bugs: each is
applied to a copy under ``build/mutants/<id>``, never to the design.

The faults are kept in ``dv/mutants/mutants.tsv``, one row each:

========== ==================================================================
Column     Content
========== ==================================================================
``id``     Mutant name, ``m001`` and up
``unit``   Unit that holds the line
``file``   RTL file
``line``   Line number at the draw
``old``    Text of the line at the draw
``new``    Text of the line with the fault
``kind``   ``control`` or ``data``
``test``   Test of ``dv/tests/tests.txt`` that must fail
``status`` ``drawn``, or ``equivalent`` or ``waived`` with a reason
========== ==================================================================

``scripts/mutants_draw.py`` draws the lines and picks each fault from a
fixed list of operators. The table is committed before any run. A row
leaves it only when its mutant does not build or its line is gone, and a
later draw only adds rows.

Each unit has a first share of two or three faults, split into control and
data faults, and a feature that changed the unit later adds a share on top
of it. The missing-HT unit ``sfj_mht`` has one of each, and its faults are
checked by ``mht_colsum``.

``scripts/mutants_run.py`` runs the rows of the units listed in
``dv/mutants/units_enabled.txt``, which lists every unit of the instance and
the merger. The event and expected files of each named test do not depend on
the RTL, so they are generated once, under ``build/mutants/tests``. The runner
then copies ``rtl`` for each mutant, replaces the line (found by its exact
text when it has moved), copies the test's files in, and runs the row's test
in the four-state simulator. A mutant is killed when the test fails, which
includes a failed assertion of the bound checkers and the testbench watchdog.
A build error or a wall-clock time-out is no kill. The simulator builds and
runs the copy in one step, and no separate elaboration is made when the log of
a failed run holds the testbench's first line (``tb: test NAME, seed ...``),
which only a design that built can print. A failed run without that line is
elaborated on its own, and counts as no kill when the elaboration fails. A
test on the known-issues list kills nothing. Rows marked ``equivalent`` or
``waived`` are not run. The verdicts and the time of each mutant go to
``build/mutants/results.tsv``, and the target fails unless every run mutant
is killed.

Each run gets ``+max_errors=1``, so that the testbench stops at the first
error that it counts instead of running on to its error limit. The testbench
stops only after an error and then fails the test, so the plusarg changes no
verdict. The mutants whose tests have the most crossings start first.

The test of a row may be replaced by another test of ``dv/tests/tests.txt``
only when a run of the mutant against that test kills it. Most rows of the
datapath units, the receiver, the timing control and the output unit name
``pileup_above``, a test of 10 crossings that kills each of them, and the two
rows of ``sfj_mht`` name ``mht_colsum``.

To run the mutants of one unit, list only that unit in a copy of the units
file and pass it to the runner:

.. code-block:: sh

   python3 scripts/mutants_run.py --units my_units.txt --out build/mutants --jobs 8

The runner needs the four-state simulator commands that ``tools/tools.mk``
exports, so run it through ``make`` or export them first.

Tests added for mutants
~~~~~~~~~~~~~~~~~~~~~~~

=============== ===== ==============================================================
Test            Seed  Stimulus
=============== ===== ==============================================================
``shadow_hold`` 34    Masks, ``NOISE_THR`` 3 and ``PU_CAP`` 8 swapped in at the lock,
                      with masked towers in rows 1 and 2 of the swapping crossing.
                      A second set (other masks, ``NOISE_THR`` 1, ``PU_CAP`` 20) is
                      written to the shadow copy after the busy window and held for
                      an orbit of 16 crossings under jets on the masked towers of
                      both sets, then swapped in at the next marker
=============== ===== ==============================================================

It checks that a shadow write reaches no stage before its swap and that the
swapping crossing is conditioned with the new mask.

Survivors of the trial run
~~~~~~~~~~~~~~~~~~~~~~~~~~

The trial run named a test for each row before the spy tests existed, and
nine mutants survived it. Each was run again against the tests below.

======== ============================= ============================================ ==================
Mutant   Line                          Behaviour that the fault changes             Outcome
======== ============================= ============================================ ==================
``m005`` ``sfj_ttc.v`` lock clear      ``ORBIT_COUNT`` reads 1 after a lock         ``orbit_wrap``
``m006`` ``sfj_cond.v`` mask copies    Active and shadow masks change places        ``shadow_hold``
``m007`` ``sfj_cond.v`` tower pass     Mask and ``NOISE_THR`` are ignored           ``shadow_hold``
``m017`` ``sfj_pu.v`` cap load         ``PU_CAP`` is loaded from the shadow copy    ``swap_enable``
                                       at every crossing
``m027`` ``sfj_tx.v`` idle token       Frame token is all ones between frames       Waived, see below
``m028`` ``sfj_csr_spy_mem.v``         Captured output rows hold stale data, and    ``spy_apb``
         write data                    APB writes to them lose the merge
``m029`` ``sfj_csr_spy.v`` play beat   Playback stops after beat 0                  ``spy_orbit_wrap``
``m030`` ``sfj_csr_spy_mem.v``         Bit 0 of every output memory read is 1       ``spy_apb``
         read select
``m031`` ``sfj_lmax_size.v`` pair      Two neighbour compares share one bit         ``core_halo``
         base
======== ============================= ============================================ ==================

``m027`` changes ``frame_tok_reg`` only in clocks where ``m_out_valid`` is
low. The register drives only the record and slot inputs of the spy
capture, and the capture writes only while ``m_out_valid`` is high, so no
output can change. The row stays waived on that reason. Its sequential
proof ``dv/mutants/eqy/m027.ys`` reads ``sfj_top`` twice, with and without
the mutant, with every unit other than ``sfj_tx`` and ``sfj_csr`` as a black
box whose ports are compared, adds the frame token masked by
``out_valid_reg`` to both copies (``m027.probe``) and proves the matched
nets equal by one step of induction with the Yosys ``equiv_simple`` and
``equiv_induct`` commands, from the same all-zero state. On the register
block as it stands, 156,208 of the 156,211 matched nets are proved. The
other three are bits 2, 4 and 6 of the output spy memory address, which the
ring state selects in every clock but which the memory uses only while it
is enabled, so the proof does not close and the row is one of the two
permitted waivers. It takes about 4 minutes of CPU time. You run it with:

.. code-block:: sh

   python3 dv/mutants/eqy/prove.py m027 --out build/mutants/eqy

Results
~~~~~~~

``make mutants`` in the CI run recorded in the README killed all 59
mutants that it runs, in the four-state simulator. ``m027`` and ``m043``
were not run (waived), and ``m048``, ``m068`` and ``m076`` were not run
because they are proved equivalent. ``m077`` to ``m084`` were drawn after
that run (see Merge of the cluster lists below). The paragraphs below give
the history of the table. In the CI run of release 1.0, 31 mutants were killed, and
six rows then left the table because the RTL no longer holds their
line: ``m022`` and ``m024`` (the calibration bin and the merge restart were
rewritten), ``m016`` and ``m018`` (the pileup prefix restart became a
register), ``m025`` (the compactor slot select was rewritten) and ``m034``
(the pileup clamp takes its sign from a carry tree). Each was killed while
its line existed. ``m032`` to ``m037`` were drawn in their place by
``make mutants-draw``.

After that run the output unit's list word hold was changed to load on its
beat enable, so the line of ``m026`` is gone and the row left the table.
``m038``, on the new line, was drawn in its place by ``make mutants-draw``.
The rows of ``sfj_cal`` and ``sfj_tx`` were then run on their own in the
four-state simulator: ``m021``, ``m032`` and ``m038`` were killed and
``m027`` was not run (waived).

``m039`` and ``m040`` of ``sfj_mht`` were drawn by
``scripts/mutants_draw.py`` when the unit got its share, and the rows were
run on their own in the four-state simulator. Both were killed by
``mht_random``, whose frames differed in beats 8 and 9 and in the CRC:

======== ============================= ============================================ ==================
Mutant   Line                          Behaviour that the fault changes             Outcome
======== ============================= ============================================ ==================
``m039`` ``sfj_mht.v`` vector sum      The vector sums load only outside the        Killed
         enable                        product clocks, so a result holds the last
                                       pair added to a stale sum
``m040`` ``sfj_mht.v`` lowest set bit  No jet is the lowest match of its column,    Killed
                                       so two jets of one column in a group are
                                       ORed instead of added
======== ============================= ============================================ ==================

The merger's share of eight rows, ``m041`` to ``m048``, was drawn by
``make mutants-draw`` once its tests passed, four in control logic and four
in data, and the rows were run on their own in the four-state simulator
before the merger's units joined ``dv/mutants/units_enabled.txt``:

======== ================================ ============================================ ==================
Mutant   Line                             Behaviour that the fault changes             Outcome
======== ================================ ============================================ ==================
``m041`` ``sfj_merge_rx.v`` vote           A port loses the lead of its number where    Killed by
                                           no lower port carries it                     ``merge_random``
``m042`` ``sfj_merge_rx.v`` zeroing        The reset term is ORed into the beat mask,   Killed by
                                           so every word is kept outside reset          ``merge_random``
``m043`` ``sfj_merge_sort.v`` held beat    The even list beat is also captured on odd   Survived, waived
                                           beats and while idle                         (reason in the table)
``m044`` ``sfj_merge_net_below.v``         The borrow prefix ANDs a generate term       Killed by
         comparator                                                                     ``merge_random``
``m045`` ``sfj_merge_sum.v`` vectors       The high bits of the rounding increment are  Killed by
                                           ones                                         ``merge_extremes``
``m046`` ``sfj_merge_tx.v`` flag copy      The lane flags are copied from every beat    Killed by
                                           but beat 0                                   ``merge_basic``
``m047`` ``sfj_merge_csr.v`` decode        The control group of the decode is inverted  Killed by
                                                                                        ``merge_registers``
``m048`` ``sfj_merge_csr.v`` read select   A default that the port loop always          Survived, proved
                                           overwrites                                   equivalent
======== ================================ ============================================ ==================

``m048`` is proved equivalent by ``dv/mutants/eqy/m048.ys`` in 2.3 s, and
the same script ends unproven, as it must, on a copy that inverts the
select that the loop writes. ``m043`` changes only held words that are
overwritten before they are read, because the receiver always sends the
even list beat in the clock before the odd one. A sequential equivalence
of ``sfj_merge`` at one step could not pair the network registers, which
run freely and differ between slots, and a SymbiYosys miter of two sort
units under that beat order had proved 11 steps of the base case and no
step of the induction when it was stopped after 8 minutes. The row is
waived, beside ``m027``. ``dv/mutants/eqy/prove.py`` now copies every
header of ``rtl/`` into both copies, because the merger's stubs need
``sfj_merge_defs.vh``, and ``m027`` ends as before with 3 bits unproven.

The programmable window heights rewrote the row selection of
``sfj_lbuf``, so the lines of ``m011`` and ``m012`` are gone and the rows
left the table. ``scripts/mutants_draw.py`` gives each unit that the
heights changed (``sfj_lbuf``, ``sfj_lmax``, ``sfj_pu`` and ``sfj_csr``) a
further share of one control and one data fault, on top of its first
share, and ``make mutants-draw`` drew ``m049`` to ``m058``: the two rows
that replace ``m011`` and ``m012`` and the eight of that share, five in
control logic and five in data. Each row was run on its own in the
four-state simulator:

======== ================================ ============================================ ==================
Mutant   Line                             Behaviour that the fault changes             Outcome
======== ================================ ============================================ ==================
``m049`` ``sfj_lbuf.v`` group field       The window group is written only in slots    Killed by
                                          without a group                              ``tall_random``
``m050`` ``sfj_lbuf_select.v`` height     Every half height but the active one         Killed by
                                          selects its rows                             ``tall_random``
``m051`` ``sfj_lbuf_select.v`` bottom     The bottom row is c-H instead of c+H         Killed by
                                                                                       ``tall_random``
``m052`` ``sfj_lbuf_select.v`` pairs      Every row pair starts selected               Killed by
                                                                                       ``tall_random``
``m053`` ``sfj_pu.v`` height decode       Every taller half height but the active one  Killed by
                                          picks its rows                               ``tall_random``
``m054`` ``sfj_pu_row.v`` density         A carry of the density sum is ANDed instead  Killed by
                                          of ORed                                      ``tall_random``
``m055`` ``sfj_lmax.v`` group above       Rows above exist only for group 0            Killed by
                                                                                       ``tall_eta_edge``
``m056`` ``sfj_lmax_size.v`` pair base    Two neighbour compares share one bit         Killed by
                                                                                       ``core_halo``
``m057`` ``sfj_csr_cfg.v`` decode         Every word but SUM_THR[s] selects            Killed by
                                          SUM_THR[s]                                   ``registers``
``m058`` ``sfj_csr_spy.v`` play count     Playback never counts its crossings down     Killed by
                                                                                       ``spy_roundtrip``
======== ================================ ============================================ ==================

``m056`` survived ``tall_eta_edge``, ``plateau`` and ``maxima_edges``, and
``m058`` survived ``registers`` and ``spy_play_stop``, the tests that the
draw or the first rerun named, so their rows name the tests that killed
them.

Clustering
~~~~~~~~~~

``scripts/mutants_draw.py`` gives each cluster unit (``sfj_clu_win``,
``sfj_clu_max`` and ``sfj_clu_tx``) a first share of one control and one
data fault, checked by ``clu_random``. The units that clustering changed get
a further share on top of their first one:

================== ======= ====
Unit               Control Data
================== ======= ====
``sfj_rx``         1       0
``sfj_cond``       1       1
``sfj_sat``        0       1
``sfj_sort``       1       1
``sfj_tx``         1       0
``sfj_csr``        1       1
``sfj_merge_rx``   1       0
================== ======= ====

``sfj_sort`` has no file list of its own name, so its lines are drawn from
every file of ``rtl/sort``, which holds the cluster wrapper
``sfj_clu_sort.v`` beside the sorter, compactor and merge that the jet and
cluster lists share.

The drawer takes the current place of every existing row's line as well as
its place at the draw, and it skips a line whose text repeats in its file,
because the runner finds a moved line by its text alone. It also no longer
drops the operand of a reduction operator, which would leave an empty
assignment.

Before the draw, the two-layer conditioning had reformatted the line of
``m007``, so its text is no longer in ``sfj_cond.v`` and the row left the
table. ``make mutants-draw`` then drew ``m059`` to ``m075``: the row in
place of ``m007`` and the sixteen of the new shares, nine in
control logic and eight in data. ``m074`` dropped the operand of a
reduction, did not build, and left the table, and ``m076`` was drawn in its
place. Each row was run on its own in the four-state simulator:

======== ================================ ============================================ ==================
Mutant   Line                             Behaviour that the fault changes             Outcome
======== ================================ ============================================ ==================
``m059`` ``sfj_rx_lane.v`` header         A word is a header only when its marker      Killed by
                                          differs from the header marker               ``lane_errors``
``m060`` ``sfj_cond.v`` jet tower         A tower that passes mask and noise cut       Killed by
                                          becomes zero, and one that fails keeps ET    ``core_halo``
``m061`` ``sfj_cond.v`` active mask       The active mask is always clear              Killed by
                                                                                       ``shadow_hold``
``m062`` ``sfj_cond.v`` hadronic noise    The hadronic noise cut adds NOISE_HAD        Killed by
                                          instead of subtracting it                    ``clu_thresholds``
``m063`` ``sfj_sat_table.v`` row 1        The upper bits of every row-1 value are      Killed by
                                          ones                                         ``random``
``m064`` ``sfj_sort_bitonic.v`` place     An entry lands in every place but its own    Killed by
                                                                                       ``random``
``m065`` ``sfj_sort_compact.v`` carry     A carry of the slot count ORs where it       Killed by
                                          should AND                                   ``random``
``m066`` ``sfj_tx.v`` jet reach           A jet takes the lane error reach of every    Killed by
                                          column but its own                           ``suspect_reach``
``m067`` ``sfj_csr_spy.v`` input slot     An input spy slot is finished in every       Killed by
                                          clock but the one that ends it               ``registers``
``m068`` ``sfj_csr_spy_mem.v`` enable     The input spy macros also read in idle       Survived, proved
                                          clocks                                       equivalent
``m069`` ``sfj_clu_win.v`` last rows      The select of the two hadronic rows below    Killed by
                                          the group is inverted                        ``clu_random``
``m070`` ``sfj_clu_win.v`` EM pair        The top pair is ORed into Ec whether or      Killed by
                                          not it is picked                             ``clu_random``
``m071`` ``sfj_clu_max.v`` neighbour      The row offsets of the neighbour directions  Killed by
                                          are inverted                                 ``clu_random``
``m072`` ``sfj_clu_max.v`` local maximum  An anchor with a row below it is never       Killed by
                                          an RoI                                       ``clu_random``
``m073`` ``sfj_clu_tx.v`` frame beat      The frame restarts at beat 0 in every clock  Killed by
                                          but its start                                ``clu_random``
``m075`` ``sfj_merge_rx.v`` offset        A port's offset is recorded while it is not  Killed by
                                          ignored instead of when it is                ``merge_random``
``m076`` ``sfj_clu_tx.v`` count tree      Each leaf of the group count adds 126        Survived, proved
                                                                                       equivalent
======== ================================ ============================================ ==================

``m061`` survived ``core_halo``, ``m062`` survived ``core_halo`` and
``m066`` survived ``basic``, the tests that the draw named, so their rows
name the tests that killed them. ``m063`` to ``m065`` lie in files that the
jet and cluster paths share, and no row of the clustering share landed on
``sfj_clu_sort.v``.

``m076`` is proved equivalent by ``dv/mutants/eqy/m076.ys`` in about 40 s.
Each of the 64 leaves of the count tree gains 126, and together they gain
63 times 128, so the 7-bit group counts do not change. The same script ends
unproven, as it must, on a copy that inverts the leaf bit.

``m068`` enables the read of the input spy macros in every clock that does
not use the output macro. A read data word is only used in the clock after
the read that the access itself enables, so no output of ``sfj_csr``
changes. ``dv/mutants/eqy/m068.ys`` reads ``sfj_csr`` twice with a macro
model whose read word is a free input shared by both copies
(``m068.ram.v``), leaves the input macro read path unmatched, and proves
every other net equal by induction, with the configuration and counter
blocks as black boxes. ``m068.probe`` assumes the bus protocol, that no
setup phase comes while a transfer is open. A form of the proof without
that assumption left the 32 read data bits unproven, and the limit is
listed in ``dv/tests/known_issues.txt``. The proof takes about 7 minutes of
CPU time, and the same script ends unproven, as it must, on a copy whose
APB reads of the input macros are never enabled.

Results
^^^^^^^

``make mutants`` with three jobs on a shared machine ran 59 mutants in
143 s and killed every one, each in the four-state simulator. Every row of
the earlier shares that still runs was killed by its own test, and each
of their lines was found by its text. ``m027`` and ``m043`` stay waived,
and ``m048``, ``m068`` and ``m076`` are proved equivalent.

Merge of the cluster lists
~~~~~~~~~~~~~~~~~~~~~~~~~~

Revision 2 of the merger also merges the cluster frames of the four
instances, which changed all five merger units. ``scripts/mutants_draw.py``
gives each of them a further share on top of its earlier ones:

==================== ======= ====
Unit                 Control Data
==================== ======= ====
``sfj_merge_rx``     1       1
``sfj_merge_sort``   1       1
``sfj_merge_sum``    0       1
``sfj_merge_tx``     1       1
``sfj_merge_csr``    1       0
==================== ======= ====

A unit's lines are drawn from the files of its file list.
``rtl/sfj_merge_tx.f`` holds the cluster frame ``sfj_merge_tx_clu.v``
beside ``sfj_merge_tx.v`` and the CRC step ``sfj_merge_crc.v``. The
receiver's list holds the CRC step too, so a fault in that file reaches
every CRC of the merger, in the receiver and in the output unit.

No row left the table. ``scripts/mutants_draw.py``, run as
``make mutants-draw`` runs it, drew ``m077`` to ``m084``, four in control
logic and four in data. Before any run, each new row was given the
shortest merger test that was expected to kill it, in place of the unit's
default test. ``merge_badcrc`` is the shortest
merger test at 373 clocks, and it sends a random cluster frame beside every
jet frame.

======== ================================ ============================================ ====================
Mutant   Line                             Behaviour that the fault changes             Outcome
======== ================================ ============================================ ====================
``m077`` ``sfj_merge_rx.v`` cluster       The missing cluster words are kept from the  Killed by
         missing words                    last step alone, so a frame whose valid      ``merge_clu_badcrc``
                                          falls in one inner beat is not bad
``m078`` ``sfj_merge_crc.v`` CRC input    The state is ORed into the data instead of   Killed by
                                          XORed, so every CRC of the merger is wrong   ``merge_badcrc``
``m079`` ``sfj_merge_net_merge.v``        The first merges clear every entry, not      Killed by
         empty entries                    only the empty ones                          ``merge_badcrc``
``m080`` ``sfj_merge_sort.v`` cluster     A merged cluster word is suspect only when   Killed by
         suspect                          its own suspect bit and a bad frame meet     ``merge_badcrc``
``m081`` ``sfj_merge_sum.v`` rounding     An even quotient whose sum word has bit 0    Killed by
                                          set counts as odd, so an exact half rounds   ``merge_extremes``
                                          up
``m082`` ``sfj_merge_tx_clu.v`` flag      The cluster lane flags are copied from       Killed by
         copy                             every cluster beat but beat 0                ``merge_badcrc``
``m083`` ``sfj_merge_tx.v`` header        Every unused bit of the merged jet header    Killed by
                                          beat is one                                  ``merge_badcrc``
``m084`` ``sfj_merge_csr.v`` page decode  No address of page 0 decodes, so a register  Killed by
                                          read ends with ``PSLVERR``                   ``merge_badcrc``
======== ================================ ============================================ ====================

The rows of the earlier merger shares keep their tests. All but ``m044``
are on lines that moved in the new RTL, and the runner found each of them
by its text:

======== ============================ ============= ========
Mutant   File                         Line at draw  Line now
======== ============================ ============= ========
``m041`` ``sfj_merge_rx.v``           134           177
``m042`` ``sfj_merge_rx.v``           163           206
``m043`` ``sfj_merge_sort.v``         80            115
``m044`` ``sfj_merge_net_below.v``    25            25
``m045`` ``sfj_merge_sum.v``          171           185
``m046`` ``sfj_merge_tx.v``           119           136
``m047`` ``sfj_merge_csr.v``          189           232
``m048`` ``sfj_merge_csr.v``          146           174
``m075`` ``sfj_merge_rx.v``           212           251
======== ============================ ============= ========

Results
^^^^^^^

The merger's rows were run on their own, with a units file that lists the
five merger units and nothing else:

.. code-block:: sh

   python3 scripts/mutants_run.py --units merge_units.txt --out build/mutants --jobs 2

The runner ran 15 mutants in 8 s at two jobs in the four-state simulator
and killed every one with the test of its row, each in about a second. The
six tests that the rows name passed on the design just before. ``m043``
(waived) and ``m048`` (equivalent) were not run. ``m048`` was proved again
on the new RTL with ``python3 dv/mutants/eqy/prove.py m048`` in about 1 s,
and the script still ends unproven on a copy that inverts the port select
of the loop.

``m043`` stays waived, and its reason still holds for the new
``sfj_merge_sort.v``. ``held_reg`` reaches the network only in the clocks
of jet beats 3, 5 and 7, which the receiver always sends one clock after
beats 2, 4 and 6. The sets of beats 4 and 6 take the held cluster words
instead. As a probe, the mutant was also run against nine merger tests
(``merge_random``, ``merge_clu_random``, ``merge_reset``,
``merge_clu_reset``, ``merge_beat0_inside``, ``merge_clu_beat0``,
``merge_gaps``, ``merge_unsorted`` and ``merge_clu_unsorted``) and survived
each, which supports the reason but proves nothing.

``make mutants`` now runs 67 mutants. In the CI run of merger revision 2
it killed all 67 in 595 s with four jobs, beside the other lanes, and
``m027``, ``m043``, ``m048``, ``m068`` and ``m076`` were not run, as
before.

Merger
------

``sfj_merge`` is verified at its own top level by the testbench
``tb_merge`` (``dv/merge``). It drives the four ports, each with its jet
and its cluster stream, and the APB port from an events file, and compares
every beat of both merged frames and every APB response with an expected
file from the merger model, ``dv/model/sfm_model.py``. Both
formats are given below. A second script, ``dv/model/sfm_check.py``, checks the expected file against
the events file on its own, so that a fault shared by the model and the
design is still found.

Testbench
~~~~~~~~~

========================= ==============================================================
Module                    Role
========================= ==============================================================
``tb_merge``              Clock, ``sfj_merge``, ``RESET`` and ``CLOCKS`` records, report
``tb_merge_port_driver``  Drives the ``WORD`` and ``CWORD`` records of the four ports
                          clock by clock
``tb_merge_apb_driver``   APB4 master for the ``APB`` records, which holds every
                          transfer through a reset until ``s_apb_pready``
``tb_merge_monitor``      Compares the outputs with the ``OUT``, ``CLU`` and ``APB``
                          records of the expected file and checks the frame rules on
                          its own
``tb_merge_watchdog``     Ends a run that passes its clock limit
========================= ==============================================================

Clocks are numbered as in :doc:`interface`. The drivers set the inputs of
clock t after rising edge t-1, and the monitor samples the outputs of clock t
at rising edge t. Besides the comparison, the monitor fails a run on
``m_out_first`` without ``m_out_valid``, nonzero data while
``m_out_valid`` is low, a frame that is not 12 beats long unless a reset
cut it, a merged frame within 16 clocks of a reset, a bit that the frame
layout leaves unused, an empty jet word that is not zero, a wrong CRC in
beat 11, and ``s_apb_pready`` outside an access phase or while ``rst_n``
is low. For the merged cluster frame it fails a run on ``m_clu_valid`` or
``m_clu_first`` that differs from ``m_out_valid`` or ``m_out_first`` in any
clock, nonzero ``m_clu_data`` while ``m_clu_valid`` is low, an unused bit
that is set, an empty cluster word that is not zero and a wrong CRC in beat
11. An ``OUT`` record without a ``CLU`` record in the same clock, or an
expected file with ``OUT`` records and no ``CLU`` record, fails the run.
``tb_merge`` prints no ``tb: cover`` lines.

The run ends with ``TEST PASSED <name>`` only when the testbench found no
error and no assertion of the checkers bound into the merger failed.
Otherwise it prints a summary and ends with ``$error`` on a ``TEST FAILED``
line that gives both counts, so the simulator exits with a nonzero status.
The watchdog also ends with ``$error``, and so does the APB driver when an
access phase sees 16 clocks with ``rst_n`` high and no ``s_apb_pready``,
because every merger access has one wait state. A failed assertion counts towards
``+max_errors`` (1000 by default), after which the run stops early.

The merger's checkers report a failed assertion through
``rtl/chk/sfj_chk_pkg.sv`` as the instance's checkers do (see the checks of
``tb_top``).

Merger event and expected files
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both files are text, one record a line, with ``#`` starting a comment and
numbers in decimal unless they are hex fields. Clock t is the clock that
rising edge t ends, counted from 0 at the start of the run.

============================== ==============================================================
Record of ``merge_events.txt`` Meaning
============================== ==============================================================
``CLOCKS n``                   The run has clocks 0 to n-1
``RESET t0 t1``                ``rst_n`` is low in clocks t0 to t1; the first is ``RESET 0 k``
``WORD t p v f HEX``           The pins of port p in clock t: valid v, first f and 64 hex
                               digits of data; a port and clock not listed is all zero
``CWORD t p v f HEX``          The cluster pins of port p in clock t, placed the same way
``APB t R ADDR``               A read with its setup phase in clock t
``APB t W ADDR DATA STRB``     A write with its setup phase in clock t
============================== ==============================================================

The APB driver holds ``psel``, ``penable`` and the request until it sees
``pready``, whatever ``rst_n`` does, as an APB master must, and it drives a
record whose setup clock has ``rst_n`` low like any other. A transfer that a
reset meets therefore completes in the clock after the first clock with
``rst_n`` high, and the next record must come after that clock. The
generator, the model and the check refuse records that overlap, and the
driver fails a run in which a record falls due before the previous access
has ended, and starts that record once the bus is free.

================================ ============================================================
Record of ``merge_expected.txt`` Meaning
================================ ============================================================
``OUT t F HEX``                  ``m_out_valid`` is high in clock t, with ``m_out_first`` F
                                 and the data; every clock not listed is idle and zero
``APB t R DATA ERR``             A read completes in clock t with ``prdata`` and
                                 ``pslverr``; ``pready`` is low in every clock not listed
``APB t W ERR``                  A write completes in clock t. A transfer held through a
                                 reset completes with ERR 1, and a read also with DATA 0
``CLU t F HEX``                  ``m_clu_valid`` is high in clock t, with ``m_clu_first`` F
                                 and the data; listed in exactly the clocks of the ``OUT``
                                 records
``LAT S``                        A slot started in clock S, so both merged beats 0 follow in
                                 S+16
================================ ============================================================

Model and independent check
~~~~~~~~~~~~~~~~~~~~~~~~~~~

``sfm_model.py`` computes every merged frame and every APB response from
the events file, with the merge network of the specification.
``sfm_check.py`` shares no code with it. It finds the slot starts from the
pins and the ``DELAY`` writes, rebuilds each merged frame with a plain vote,
a plain sort of the 48 entries for lists that are in order and a
membership check for lists that are not, and exact fractions for the
vectors, and checks that every access has one response two clocks after
its setup and that ``ID`` and ``STATUS`` reads match the frame headers. It
walks an access that a reset meets clock by clock to the clock after the
first clock with ``rst_n`` high, and requires the response there with
PSLVERR and zero data, and no effect on ``DELAY`` or the counters.
For the cluster frames it rebuilds presence, inclusion and bad frames from
the ``CWORD`` records, sorts the up to 48 valid entries of each cluster
list plainly by ET, row and global column, and recomputes the counts, the
flags of both layers, the CRC with zlib, ``CLU_STATUS`` and the cluster
counters.
``gen_merge.py --model`` runs both and fails when either does.

Tests
~~~~~

Each test is one scenario of ``dv/model/gen_merge.py``, run with the seed
given in ``dv/tests/tests.txt``.

======================== ==============================================================
Test                     Stimulus
======================== ==============================================================
``merge_basic``          20 aligned slots of random instance frames, an ``ID`` read
                         in the first clocks, every register read at the end
``merge_random``         300 slots with absent ports, other crossing numbers and bad
                         CRCs at random, back to back or with gaps, reads in traffic
``merge_extremes``       Vectors at 2^32 - 1 and -2^32 on every port, sums that end in
                         exactly half an LSB with even and odd quotients and their
                         neighbours, full, empty and zero-ET lists, equal ET across
                         ports, sums and counts at their field maximum
``merge_absent``         Every port absent alone and every port present alone
``merge_vote``           Votes of 3-1, 2-2, 2-1-1 and 1-1-1-1 in several arrangements,
                         and votes with two or three present ports
``merge_badcrc``         A flipped CRC bit or data bit on each port, a bad CRC on an
                         excluded port, two bad ports in one slot
``merge_valid_fall``     ``s_in_valid`` falling in each of beats 1 to 11 on each port
``merge_unsorted``       Lists out of order in each size on each port, by ET and by an
                         invalid entry, on an excluded port, columns outside the core
``merge_offset``         A late port at offsets 1 to 7, then ``DELAY`` set to line it
                         up, and a ``DELAY`` write while frames arrive
``merge_beat0_inside``   Beat 0 of a present and of an absent port in each of S+1 to
                         S+11, two in one slot, a beat 0 in S+11 with the next slot in
                         S+12
``merge_gaps``           Slots back to back and with gaps of 1 to 30 clocks
``merge_reset``          Resets at many places of a slot and of an output frame, with
                         reads and ``DELAY`` writes around them, ten of them held
                         through the reset, and the next access in the first clock
                         after the reset or right after the held one
``merge_reset_apb_held`` Reads of ``ID`` and ``STATUS`` set up in clock s with
                         ``rst_n`` first low in s, s+1 or s+2 for one to three
                         clocks, ``DELAY`` and ``CTRL.CNT_CLEAR`` writes held
                         through a reset and ``DELAY`` read back, setup phases in
                         clocks with ``rst_n`` low, a second reset in the clock
                         that would answer, and accesses that end just before a
                         reset with one set up in its first clock after it. Frames
                         arrive on the four ports throughout
``merge_counters``       ``CNT_CLEAR`` meeting a slot update, then one pattern for 65,545
                         slots so that the counters stop at 65535, and a clear there
``merge_registers``      Reset values, unmapped and read-only addresses, address bits
                         1:0, ``DELAY`` with every strobe pattern, ``CTRL`` writes that
                         do not clear
``merge_clu_random``     2,000 slots of random sorted cluster lists of every length 0
                         to 12, counts up to 255, ties on ET across ports, cluster
                         faults at random, most slots back to back
``merge_clu_absent``     A cluster frame absent beside a good jet frame, a cluster
                         frame beside an absent jet frame, a port that sends neither
``merge_clu_xnum``       A cluster frame with another crossing number, and a good
                         cluster frame beside an excluded jet frame
``merge_clu_badcrc``     A bad cluster CRC, the cluster valid falling in each of
                         beats 1 to 11, a bad or cut jet frame beside a good cluster
                         frame, short lists beside a bad frame
``merge_clu_unsorted``   An unsorted e/γ list and an unsorted τ list on each port,
                         with short lists
``merge_clu_beat0``      A cluster beat 0 in each of S+1 to S+11 and in a clock
                         without a slot
``merge_clu_offset``     Ports late by 1 to 7 clocks on both streams, with ``DELAY``
                         unset and then set
``merge_clu_counters``   ``CNT_CLEAR`` meeting a cluster counter increment, the
                         cluster counters and ``CLU_STATUS`` read after each update
``merge_clu_reset``      Resets inside slots with cluster frames, and an access in
                         the first clock after each
======================== ==============================================================

Every other merger test sends a random sorted cluster frame beside each jet
frame, in the same clocks, from a random generator of its own, so its jet
frames are those of revision 1.

======================== ==============================================================
Test                     Stimulus
======================== ==============================================================
======================== ==============================================================

Checkers
~~~~~~~~

Each unit of the merger has a checker of its own in ``rtl/chk``, and
``sfj_merge_chk`` is bound to the top. It reads only the top's ports, the
``DELAY`` registers (``u_csr.m_cfg_delay``) and the ports of the units, and
rebuilds the delayed streams from the pins: entry registers cleared in
reset, a line of 7 registers behind them, and a tap chosen by the
``DELAY`` value of the same clock. From these it finds each slot start S
by the rule of the specification and checks the timing of every unit
against it.

================================ ==============================================================
Assertion                        Rule
================================ ==============================================================
``a_rx_index_range``             Receiver beat indices are 0 to 11
``a_rx_run_continues``           A receiver beat below 11 is followed by the next index
``a_rx_run_starts_at_zero``      A run of receiver beats starts with beat 0
``a_rx_status_after_beat0``      The receiver status pulse comes 12 clocks after its beat 0
``a_rx_beat0_latency``           Receiver beat 0 in S+2, and only there
``a_rx_status_latency``          Receiver status pulse in S+14, and only there
``a_sums_latency``               Sum and count pulse in S+6, and only there
``a_mht_latency``                Vector pulse in S+14, and only there
``a_list_latency``               List pulses in S+16, S+18 and S+20, and only there
``a_list_size``                  Sizes 0, 1 and 2 in that order
``a_out_latency``                ``m_out_valid`` and ``m_out_first`` in S+16
``a_out_first_has_slot``         No merged frame without a slot start 16 clocks before
``a_out_first_with_valid``       ``m_out_first`` only with ``m_out_valid``
``a_out_first_on_beat0``         ``m_out_first`` only on beat 0
``a_out_twelve_beats``           ``m_out_valid`` stays high for 12 beats
``a_out_valid_in_frame``         ``m_out_valid`` only within a frame of 12 beats
``a_out_idle_zero``              ``m_out_data`` is zero while ``m_out_valid`` is low
``a_list_sorted``                The 12 entries of a merged list are in non-increasing key
                                 order when every included port's list of that size is in
                                 order
``a_list_empty_zero``            An empty merged entry is zero
``a_clu_with_out``               ``m_clu_valid`` and ``m_clu_first`` equal ``m_out_valid``
                                 and ``m_out_first``
``a_clu_idle_zero``              ``m_clu_data`` is zero while ``m_clu_valid`` is low
``a_clu_unused_zero``            The bits that the merged cluster frame leaves unused are zero
``a_clu_list_empty_zero``        An empty merged cluster entry is zero
``a_clu_list_sorted``            The 12 entries of a merged cluster list are in
                                 non-increasing key order unless every valid entry of it is
                                 suspect
``a_mht_rounded``                The rounded vectors equal the sums of the receiver beats,
                                 rounded to nearest with ties to even
``a_mht_saturated``              The saturated flags are the OR of the ports' flags
``a_pready_low_in_reset``        ``s_apb_pready`` is low in reset
``a_pready_second_access_clock`` ``s_apb_pready`` only in the second clock of an access phase
``a_pready_one_wait_state``      ``s_apb_pready`` in every second access clock
``a_pslverr_with_pready``        ``s_apb_pslverr`` only with ``s_apb_pready``
================================ ==============================================================

The order of a port's list is computed from the sorter's input beats,
where the words of ports that are not included are already zero, so only
included ports count. The keys are converted as in the specification,
with the global column taken from the port number. Counter saturation is
checked in the register block's own checker. ``a_clu_list_sorted`` reads
the merged cluster frame on the pins, so it skips a list whose valid
entries are all suspect for any reason, and only the comparison with the
model checks that the order flag is set exactly when a list is out of
order.

Merger cover points
~~~~~~~~~~~~~~~~~~~

``sfj_merge_cov`` is bound to the top next to the checker, and uses the
same rebuilt slot starts. Every cover property is written on its own,
because Verilator merges the points of a generate loop. ``make coverage``
reads the points from ``dv/coverage/merge_cover_points.txt`` and fails on
them as on the instance's points (see `Datapath cover points`_).

====================== ========================================================================= ======================
Point                  Reached when                                                              Test that hits it
====================== ========================================================================= ======================
``c_absent_p0``        A status pulse with port 0 absent                                         ``merge_absent``
``c_absent_p1``        A status pulse with port 1 absent                                         ``merge_absent``
``c_absent_p2``        A status pulse with port 2 absent                                         ``merge_absent``
``c_absent_p3``        A status pulse with port 3 absent                                         ``merge_absent``
``c_vote_3_1``         Four present ports with a 3-1 vote, one port excluded                     ``merge_vote``
``c_vote_2_2``         Four present ports with a 2-2 vote, two ports excluded                    ``merge_vote``
``c_vote_2_1_1``       Four present ports with a 2-1-1 vote, two ports excluded                  ``merge_vote``
``c_bad_crc``          An included port is bad although its valid stayed high                    ``merge_badcrc``
``c_valid_fall_b1``    The valid of a present port falls in beat 1                               ``merge_valid_fall``
``c_valid_fall_b2``    The valid of a present port falls in beat 2                               ``merge_valid_fall``
``c_valid_fall_b3``    The valid of a present port falls in beat 3                               ``merge_valid_fall``
``c_valid_fall_b4``    The valid of a present port falls in beat 4                               ``merge_valid_fall``
``c_valid_fall_b5``    The valid of a present port falls in beat 5                               ``merge_valid_fall``
``c_valid_fall_b6``    The valid of a present port falls in beat 6                               ``merge_valid_fall``
``c_valid_fall_b7``    The valid of a present port falls in beat 7                               ``merge_valid_fall``
``c_valid_fall_b8``    The valid of a present port falls in beat 8                               ``merge_valid_fall``
``c_valid_fall_b9``    The valid of a present port falls in beat 9                               ``merge_valid_fall``
``c_valid_fall_b10``   The valid of a present port falls in beat 10                              ``merge_valid_fall``
``c_valid_fall_b11``   The valid of a present port falls in beat 11                              ``merge_valid_fall``
``c_unsorted_s0``      An included port's list of size 0 is out of order                         ``merge_unsorted``
``c_unsorted_s1``      An included port's list of size 1 is out of order                         ``merge_unsorted``
``c_unsorted_s2``      An included port's list of size 2 is out of order                         ``merge_unsorted``
``c_offset_1``         A beat 0 is ignored at offset 1                                           ``merge_offset``
``c_offset_2``         A beat 0 is ignored at offset 2                                           ``merge_offset``
``c_offset_3``         A beat 0 is ignored at offset 3                                           ``merge_offset``
``c_offset_4``         A beat 0 is ignored at offset 4                                           ``merge_offset``
``c_offset_5``         A beat 0 is ignored at offset 5                                           ``merge_offset``
``c_offset_6``         A beat 0 is ignored at offset 6                                           ``merge_offset``
``c_offset_7``         A beat 0 is ignored at offset 7                                           ``merge_offset``
``c_offset_11``        A beat 0 is ignored at offset 11                                          ``merge_beat0_inside``
``c_beat0_after_last`` A slot starts in S+12 after a beat 0 was ignored in S+11                  ``merge_beat0_inside``
``c_delay_change``     A ``DELAY`` register changes in a slot or while a port is valid           ``merge_offset``
``c_back_to_back``     A slot starts 12 clocks after the previous one                            ``merge_gaps``
``c_gap_1``            A slot starts one clock after the end of the previous one                 ``merge_gaps``
``c_gap_2_to_11``      The same after 2 to 11 clocks                                             ``merge_gaps``
``c_gap_12_or_more``   The same after 12 clocks or more                                          ``merge_gaps``
``c_reset_in_slot``    A reset starts inside a slot                                              ``merge_reset``
``c_reset_in_frame``   A reset starts in beat 0 to 10 of an output frame                         ``merge_reset``
``c_apb_after_reset``  An access with its setup phase in the first clock after a reset completes ``merge_reset``
``c_apb_held_reset``   An access phase held through a reset is answered with PSLVERR             ``merge_reset_apb_held``
``c_saturated_clear``  A ``CNT_CLEAR`` write completes after a counter read returned 65535       ``merge_counters``
``c_mht_top``          A rounded vector of 2^24                                                  ``merge_extremes``
``c_mht_bottom``       A rounded vector of -2^24                                                 ``merge_extremes``
``c_tie_even``         A vector sum ends in exactly half an LSB with q even                      ``merge_extremes``
``c_tie_odd``          The same with q odd                                                       ``merge_extremes``
``c_flag_had_only``    A port's beat 0 flags a core column in its hadronic lane alone            ``merge_extremes``
``c_halo_had_only``    A port's halo error comes from flags of hadronic halo lanes alone         ``merge_extremes``
====================== ========================================================================= ======================

The vote points classify the crossing numbers of the rebuilt delayed
streams at the slot start and require the receiver's status to exclude as
many ports as the vote implies. ``c_bad_crc`` requires the port's valid to
be high in all 12 beats of the rebuilt stream, so it counts a CRC that
differs and not a fall of valid. The register block's counter names are
not read by the checker, so ``c_saturated_clear`` is taken from the APB
port alone. The two layer points read the flag lanes of each port's beat 0 at
the receiver, where bit c is the EM lane and bit 32+c the hadronic lane of
column c.

The cluster points of revision 2 are in the same module:

========================= ================================================================================================ ======================
Point                     Reached when                                                                                     Test that hits it
========================= ================================================================================================ ======================
``c_clu_absent_jet_good`` A port's jet frame is included and good while its cluster frame is absent                        ``merge_clu_absent``
``c_clu_jet_absent``      A port's cluster frame is present while its jet frame is absent                                  ``merge_clu_absent``
``c_clu_xnum``            An included jet frame's cluster frame carries another crossing number                            ``merge_clu_xnum``
``c_clu_jet_excluded``    A port's jet frame is excluded while its cluster frame is present and good                       ``merge_clu_xnum``
``c_clu_bad_crc``         An included cluster frame's CRC differs although its valid stayed high                           ``merge_clu_badcrc``
``c_clu_valid_fall_b1``   The cluster valid of a present port falls in beat 1                                              ``merge_clu_badcrc``
``c_clu_valid_fall_b2``   The cluster valid of a present port falls in beat 2                                              ``merge_clu_badcrc``
``c_clu_valid_fall_b3``   The cluster valid of a present port falls in beat 3                                              ``merge_clu_badcrc``
``c_clu_valid_fall_b4``   The cluster valid of a present port falls in beat 4                                              ``merge_clu_badcrc``
``c_clu_valid_fall_b5``   The cluster valid of a present port falls in beat 5                                              ``merge_clu_badcrc``
``c_clu_valid_fall_b6``   The cluster valid of a present port falls in beat 6                                              ``merge_clu_badcrc``
``c_clu_valid_fall_b7``   The cluster valid of a present port falls in beat 7                                              ``merge_clu_badcrc``
``c_clu_valid_fall_b8``   The cluster valid of a present port falls in beat 8                                              ``merge_clu_badcrc``
``c_clu_valid_fall_b9``   The cluster valid of a present port falls in beat 9                                              ``merge_clu_badcrc``
``c_clu_valid_fall_b10``  The cluster valid of a present port falls in beat 10                                             ``merge_clu_badcrc``
``c_clu_valid_fall_b11``  The cluster valid of a present port falls in beat 11                                             ``merge_clu_badcrc``
``c_clu_jet_bad``         A port's jet frame is bad while its cluster frame is included and good                           ``merge_clu_badcrc``
``c_clu_short_bad``       A merged cluster list has an empty entry in a slot with a bad cluster frame                      ``merge_clu_badcrc``
``c_clu_unsorted_eg``     An included cluster frame's e/γ list is out of order                                             ``merge_clu_unsorted``
``c_clu_unsorted_tau``    An included cluster frame's τ list is out of order                                               ``merge_clu_unsorted``
``c_clu_short_unsorted``  A merged cluster list has an empty entry while that list of an included port is out of order     ``merge_clu_unsorted``
``c_clu_tie_ports``       Neighbours in a merged cluster list have equal ET and come from two ports                        ``merge_clu_random``
``c_clu_back_to_back``    A slot with cluster frames starts 12 clocks after a slot with cluster frames                     ``merge_clu_random``
``c_clu_beat0_s11``       A cluster beat 0 arrives in S+11                                                                 ``merge_clu_beat0``
``c_clu_beat0_inside``    A cluster beat 0 arrives in S+1 to S+10                                                          ``merge_clu_beat0``
``c_clu_beat0_no_slot``   A cluster beat 0 arrives in a clock in which no slot starts or runs                              ``merge_clu_beat0``
``c_clu_offset_1``        A port's jet and cluster beat 0 both arrive at offset 1                                          ``merge_clu_offset``
``c_clu_offset_2``        A port's jet and cluster beat 0 both arrive at offset 2                                          ``merge_clu_offset``
``c_clu_offset_3``        A port's jet and cluster beat 0 both arrive at offset 3                                          ``merge_clu_offset``
``c_clu_offset_4``        A port's jet and cluster beat 0 both arrive at offset 4                                          ``merge_clu_offset``
``c_clu_offset_5``        A port's jet and cluster beat 0 both arrive at offset 5                                          ``merge_clu_offset``
``c_clu_offset_6``        A port's jet and cluster beat 0 both arrive at offset 6                                          ``merge_clu_offset``
``c_clu_offset_7``        A port's jet and cluster beat 0 both arrive at offset 7                                          ``merge_clu_offset``
``c_clu_count_clear``     A ``CNT_CLEAR`` write completes in S+15 of a slot that counts a cluster event                    ``merge_clu_counters``
``c_clu_reset_in_slot``   A reset starts inside a slot with a present cluster frame                                        ``merge_clu_reset``
``c_clu_apb_after_reset`` After such a reset, an access with its setup phase in the first clock completes                  ``merge_clu_reset``
========================= ================================================================================================ ======================

The cluster points rebuild each port's delayed cluster stream from the pins
and the ``DELAY`` registers, as the slot points do for the jet stream, and
take the jet status and the merged crossing number from beat 0 of the
merged jet frame in S+16. A cluster frame counts as included when its jet
frame is present and not excluded and its crossing number equals the merged
one, and as good when its CRC matches and its valid stayed high in beats 1
to 11. ``c_clu_back_to_back`` is reached by almost every test and says
little on its own.

Running the merger tests and coverage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make test`` runs the merger tests of ``dv/tests/tests.txt`` with the
others. For each one the runner calls ``gen_merge.py --model`` in
``build/test/<name>`` and runs each simulator in
``build/test/<name>/<simulator>``. The Verilator build of ``tb_merge``
counts lines and branches like the one of ``tb_top``.

``make coverage`` then runs ``scripts/coverage.py`` twice, for the instance
as described in `Coverage`_ and for the merger with the files of
``rtl/sfj_merge.f`` in scope, the points of
``dv/coverage/merge_cover_points.txt`` and the exclusions of
``dv/coverage/merge_exclusions.txt``. The targets are the same (90% of the
line points and 90% of the branch points of the merger, and every listed
point hit by its test). Either run failing fails the target, and both
always run. The merger's outputs are placed in ``build/cov/merge``, with
the files of the table in `Running coverage`_.

Four instances and the merger
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``tb_chip4`` connects four ``sfj_top`` instances to one ``sfj_merge``, each
instance's ``m_out_data``, ``m_out_valid`` and ``m_out_first`` driving its
port and its ``m_clu_data``, ``m_clu_valid`` and ``m_clu_first`` driving
the cluster inputs of the same port. Instance p covers global core columns 16p to 16p+15 of a plane of 64
by 40 towers, and its sector column c is global column 16p - 6 + c, so
global columns -6 to -1 and 64 to 69 are the outer halos of instances 0 and
3. ``dv/model/gen_chip4.py`` draws the global plane, writes the event file
of each instance and runs the instance model on it, turns the four
instances' expected jet and cluster frames, at their clocks, into the
``WORD`` and ``CWORD`` records of a merger events file with the merger's own reset and ``DELAY`` writes, and
runs the merger model and its independent check on that file. It also
checks the merged frames against an answer taken from the global plane
alone: each size's list is the best 12 jets of the region, and the sums,
counts, rounded vectors, present and bad bits and crossing numbers agree,
with every merged frame 16 clocks after the latest instance's beat 0. The
merged cluster frames are checked the same way: each list is the best 12
clusters of the region, found by the cluster definitions of the two-instance
check on the plane, core anchors only, with the global column, sorted with
plain Python integers. The four counts, the header bits, the EM flags of
beat 0, the hadronic flags of beat 6, the unused lanes and the CRC are
compared as well, and both merged frames must leave in the same clocks.

The bench drives each instance with the lane, TTC and APB models of
``tb_top`` (``dv/tb/chip4_instance.sv``), compares each instance's frames
with ``tb_out_monitor``, and compares the merged output and the merger's APB
responses with ``tb_merge_monitor``. Its verdict counts the failed
assertions of the checkers of the four instances and the merger as
``tb_merge`` does. Each instance file ends with a ``RESYNC`` in its last
slot and no later marker, so that the last merged frame is whole when the
run ends.

======================= ===== =============================================================
Test                    Seed  Stimulus
======================= ===== =============================================================
``chip4_clean``         71    14 directed crossings with jets on every boundary between two
                              instances and deposits that straddle them, towers in both
                              outer halos, 16 jets in one crossing and equal-ET ties, then
                              8 random crossings
``chip4_reset``         72    Instance 3 reset in beat 1 of a frame while the others run
``chip4_reset_beat9``   74    Instance 3 reset in beat 9
``chip4_reset_port1``   78    Instance 1 reset in beat 3
``chip4_delay``         73    Instance 2's marker, lanes and APB 3 clocks late, the other
                              ports' ``DELAY`` set to 3
``chip4_delay_1``       76    Instance 1 late by 1 clock
``chip4_delay_7``       77    Instance 3 late by 7 clocks
``chip4_layer_errors``  79    Lane faults in one layer only, with a one-layer bad CRC in
                              the reach of the leading cluster in every fourth crossing
``chip4_clusters``      75    Five directed crossings with clusters at anchors 5, 6, 21
                              and 22 of every instance, ties across every boundary, 16
                              e/γ and 32 τ candidates in one crossing, broken isolation,
                              saturated and bad towers, then 12 random two-layer crossings
======================= ===== =============================================================

An instance that is reset stays unlocked, so its port is bad in the slot
that its reset cuts and absent after. The tests swap in missing-HT tables
(each instance with its own 16 columns), sum and count thresholds at the
lock, so the merged sums and vectors are not trivial. They run in the
four-state simulator alone, at 40 to 70 s a run on a loaded machine. Every
test reads ``CLU_STATUS`` and the cluster counters of the merger, which
only the merger model predicts. An excluded cluster frame never occurs at
this level, because the instances never slip a crossing, and a bad cluster
frame only in a slot cut by a reset, so both are left to the ``merge_clu``
tests. Verilator is not used for them: a
Verilator build of four instances had produced no C++ after 12 minutes at
two jobs and used about 10 GB.
