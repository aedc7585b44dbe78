Reference model
===============

The reference model predicts, from an event file, every jet frame, every
cluster frame and every APB response of the block, clock by clock. It is written in Python
with NumPy from :doc:`interface` alone, and the testbench compares the
design with it. The model, the event generator and the accuracy check are
in ``dv/model``.

Running the model
-----------------

You generate an event file, run the model on it and hand both files to the
testbench:

.. code-block:: text

   python3 dv/model/gen_scenario.py --scenario basic --out build/model/basic.evt
   python3 dv/model/sfj_model.py build/model/basic.evt build/model/basic.exp

The generator takes ``--seed`` to override the scenario's own seed and
``--crossings`` where a scenario has a crossing count. The model exits with
status 2 when the event file puts something where the specification leaves
the outcome open (see `Cases the model refuses`_), and with a Python error
when one of its own checks fails. A 10,000-crossing file at full occupancy
takes about 20 s.

A file in which no frame leaves is valid. This is the case when no orbit
marker locks the block, when a reset comes before the first beat of every
issued frame, or when the file has no slot at all. The model then writes an
expected file with the title, its summary comment and the responses alone,
and exits with status 0. It skips the checks against its second
implementation (see `Independent checks`_) and says so, because they would
compare nothing. The testbench then fails on any frame, and it also fails
when the expected file lists no record at all, so you need at least one APB
transfer for such a run to pass.

Event file
----------

An event file is text with one record a line. Fields are separated by
spaces, ``#`` starts a comment, and numbers are decimal unless stated.
The first line is ``sfj-events 2``. Lanes are numbered as on the block's
input, 0 to 55: lane i (0 to 27) carries the EM towers of sector column i
and lane 28+i the hadronic towers of the same column.

======================== ======================================================
Record                   Meaning
======================== ======================================================
``RESET r``              ``rst_n`` is low in clocks 0 to r-1 (r at least 1)
``IDLE n``               n more clocks with ``rst_n`` high, lanes zero, no
                         marker; slot 0 starts at clock BASE = r + n
``SLOT k x``             Starts slot k (consecutive from 0), clocks BASE+12k to
                         BASE+12k+11; every lane header carries crossing x
``MARK p``               ``orbit_marker`` high in phase p of the slot
``SWEN v``               ``swap_enable`` = v from phase 0 of the slot on
``RST p n``              ``rst_n`` low for n clocks from phase p
``APB p W addr data s``  Write with its setup phase in phase p; addr 4 hex
                         digits, data 8, strobes 1
``APB p R addr``         Read with its setup phase in phase p
``LANE i skew s``        Lane i's frame starts in phase s (0 to 6, default 0)
``LANE i hdrx v``        Lane i's header carries crossing v
``LANE i hdrm hh``       Lane i's header marker byte is hh instead of A5
``LANE i crcbad``        Lane i's trailer CRC is inverted in bit 0
``LANE i trlm hh``       Lane i's trailer marker byte is hh instead of 5A
``LANE i off``           Lane i sends no frame in this slot
``TOW i t0 ... t39``     Lane i's 40 towers, rows 0 to 39, 3 hex digits each
``PRESET p k i v``       The lane counter of kind k (``miss``, ``mism`` or
                         ``crc``) of lane i holds v (0 to 65535) from phase p
                         of the slot on, and counts on from there
``END n``                n clocks after the last slot, at least 80
======================== ======================================================

A lane frame is sent in the 12 clocks from its header, and a later frame
replaces an earlier one from its header clock on. Clocks without a frame
word carry zero. The trailer CRC is computed over words 0 to 10 before
``crcbad`` is applied. Clock c means that the design samples the inputs,
and the testbench samples the outputs, at rising edge c. A generated file
starts an APB transfer at least 2 clocks after the previous one completes,
except ``register_read_edges`` and ``reset_apb_held``, which start a
transfer as early as the clock after the previous one completes.

Expected file
-------------

The expected file starts with ``sfj-expect 2`` and lists its records in
time order. Within one clock the jet frame comes first, then the cluster
frame, then a response:

``F c b0 ... b11``
   A jet frame whose beat 0 is sampled in clock c, beat j in clock
   c+j. Each beat is 64 hex digits of ``m_out_data[255:0]``, most
   significant first.

``G c b0 ... b11``
   The cluster frame sent in the same clocks, each beat 64 hex digits of
   ``m_clu_data[255:0]``, most significant first.

``R c data err``
   The next APB transfer completes in clock c. data is ``PRDATA`` in 8 hex
   digits, or ``xxxxxxxx`` for a write. err is ``PSLVERR``. A transfer
   with its setup phase in clock s has its decision clock in s+1 and
   completes in s+2, except an accepted spy memory access, which completes
   in s+4. The model applies a write in its completion clock and counts
   every later clock from there. It refuses a shadow write, a spy memory
   access and a write to ``SPY_CTRL``, ``SPY_PLAY`` or ``SPY_CMD`` from the
   swap and spy state of the decision clock.

   A transfer that a reset meets before it completes, or whose setup phase
   falls in a reset, is held on the bus. Let f be the first clock with
   ``rst_n`` high after that reset. The model lists the transfer in clock
   f+1 with data ``00000000`` and err 1, a write included, and a comment
   line above the record. It applies nothing of the transfer. When a
   second reset starts in clock f+1, the transfer is held again and listed
   in the clock after that reset.

``C c n b0 ... b(n-1)``
   A frame whose beat 0 is sampled in clock c and that a reset first
   sampled in clock c+n-1 cuts after n beats (1 to 11). Only the beats that
   leave are listed.

``H c n b0 ... b(n-1)``
   The cluster frame of the same crossing, cut after the same n beats.

A nibble written as ``x`` is not checked. The model writes it only where
the specification gives no exact clock for an update, and a comment line
above the record names the register. The testbench fails on a frame in
another clock, a missing or extra frame, a differing beat,
``m_out_valid`` or ``m_clu_valid`` outside a listed frame, and on any
response that differs
in clock, data or error.

Window heights
--------------

Every crossing takes the half heights H[s] from ``WIN_HEIGHT`` in its
active configuration, so a new height set is used from the swapping marker
on, with the rest of the shadow set. The window of size s at row c covers
rows max(c-H[s], 0) to min(c+H[s], 39), and its pileup is taken over the
same rows. The model applies a ``WIN_HEIGHT`` write only when every field
of the value after the strobed bytes are merged is in its range, and
otherwise responds with PSLVERR and keeps the old value. ``Config.height``
holds the three values for the generators and the checks, and
``sfj_model.WIN_HEIGHT`` is the register offset.

Layers and clusters
-------------------

The model takes the delivered towers of both layers from its receivers
(``Model.delivered_layers``, by crossing, layer, row and column) and
conditions the jet tower from their sum with the rules of the
specification. ``Model.towers`` and ``Model.delivered_towers`` hold that
jet tower as a tower word, min(EM + HAD, 1023) with the bad bit in bit 10,
so code written for one layer reads it unchanged. Each layer is then cut by
its own noise threshold for the cluster path.

The cluster path runs on whole chunks of crossings, like the jet path. It
pads each conditioned layer with one zero row above row 0 and two below row
39 and builds every quantity of the anchors of columns 5 to 22 from shifted
tower planes: E2 and H2 from the 2 × 2 core, Ei and Hi from the 4 × 4
window less the core, and Ec from the four pairs of core towers. An RoI is
found by comparing R with its 8 neighbours in the asymmetric order, with
rows outside 0 to 39 left out. The candidates of both lists are then
selected, flagged, counted and sorted per crossing and placed in beats 1 to
5. Beat 0 is copied from the jet frame.

The event generators build two-layer crossings with these helpers of
``sfj_events.py``:

============================================= ================================================
Helper                                        Result
============================================= ================================================
``split_towers(towers, rng)``                 Rows by 56 columns (EM 0 to 27, hadronic 28 to
                                              55) whose jet tower equals each of the 28 given
                                              tower words; a saturated tower keeps ``0x3FF``
                                              in one layer, and the bad and spare bits land in
                                              either layer or both
``jet_towers(layers)``                        The jet tower words of such a plane
``column_lanes(column)``                      The EM and hadronic lane of a column
``column_error(events, slot, column, what)``  A ``LANE`` option on both lanes of a column
``mirror_columns(events, slots)``             Every ``LANE`` option of lanes 0 to 27 copied
                                              to lanes 28 to 55
============================================= ================================================

A scenario whose towers are split this way and whose lane options are
mirrored keeps its jet lists, sums and counts. Two kinds of crossing are
the exception, because they carry words that are not towers. A lane frame
cut by the next header hands that header to the datapath as towers, now in
both layers, so the jet tower differs (the lane is flagged bad CRC in both
cases). A tower pattern that puts ``8'hA5`` into a data word no longer
does so once it is split, so the two lanes of the column get different
flags. The jet frame's beat 0 also carries the hadronic flags in bits 32
to 59, and so its CRC changes wherever a lane is flagged.

Open update clocks
------------------

For each of these the model computes the read value for every delay in
the range, and marks the nibbles that differ.

============================ ===================================== ===========
Value                        Event                                 Delay range
============================ ===================================== ===========
Lane counters                Crossing with phase 0 in clock P      P+8 to P+50
``MARKER_ERRORS``            Misplaced marker in clock m           m+2 to m+4
``LATENCY``                  Beat 0 in clock B                     B to B+3
``ORBIT_COUNT``              Wrap in clock W                       W to W+2
``CROSSING`` phase           Locking marker in clock M             read in M+1
``ORBIT_COUNT``              Resync until relock                   held or 0
============================ ===================================== ===========

A read that is far enough from these events is exact. Scenarios that check
a counter value wait at least 51 clocks after the last lane error.

Spy
---

The model records the spy ring as the specification describes it. A
crossing issued while the ring records takes the next slot at its phase 0.
Its input rows hold what each lane's receiver took as the frame (zero for a
lane that entered no frame), and its output rows hold both output frames,
the jet beat in words 0 to 7 and the cluster beat in words 8 to 15.
Memory reads are answered after the datapath has run, so that an output row
holds the frame that the model sent. ``PLAY`` replaces the lane words of the
played crossings, in their slot clocks and at skew 0, by the input rows, and
the receivers and the datapath then treat them as any other crossing. When
a played slot still holds a recorded crossing and is played under the same
crossing number and configuration, the model checks that both frames are
equal to the recorded ones.

The specification gives the clock of each spy change, but the model
predicts them only within these windows, in clocks, and writes ``x`` into a
nibble of ``SPY_STATUS`` or ``SPY_TAG`` that may differ inside them:

============================ =================================== ===============
Change                       Reference                           Window
============================ =================================== ===============
Any ``SPY_CMD`` command      Completion of the write in clock t  t+1 to t+2
Trigger seen in the state    Phase 0 of the trigger crossing, P  P to P+40
Freeze after the last count  Phase 0 of the last crossing, P     P+58 to P+68
Playback ends                Phase 0 of the last played, P       P+8 to P+24
Slot taken by a crossing     Phase 0 of the crossing, P          P-1 to P+11
Row or valid bit written     Nominal write clock w               w-3 to w+3
============================ =================================== ===============

The nominal write clock of input beat k is P+9+k, and that of output beat
k is P+50+k. While the ring records, the valid-slot count of
``SPY_STATUS`` is not checked. After a ``STOP`` that cuts a recording, a
slot or memory word inside a window reads as either of its values. A slot
that no crossing has taken since ``ARM`` has both valid bits clear, and its
tag field reads as its old value or zero.

Cases the model refuses
-----------------------

The model stops with an error instead of guessing in these cases:

* an ``ARM`` that would be accepted while locked, unless it completes in
  phase 9, because the first recorded crossing would depend on how the
  block decides it;
* a ``STOP`` of a recording that completes in phase 10, 11, 0 or 1;
* an APB transfer held through a reset that would complete after the last
  clock of the file;
* an access whose decision clock falls inside the window of a spy change
  that decides its acceptance, and a ``SPY_TAG`` read while the ring
  records;
* a ``SPY_CMD`` write that sets a bit above bit 2;
* a ``PLAY`` whose start crossing is issued within 2 clocks of the command
  acting, a ``STOP`` that acts within 2 clocks of a played crossing's
  boundary, a played row whose content is not certain, and live lane words
  in the crossing before a playback, during it and in the crossing after;
* an ``ORBIT_LEN`` write that completes within 3 clocks of a wrap or lock;
* a ``SWAP_REQ`` that acts one or two clocks after a swapping marker;
* a reset within two clocks of a swap, or a frame that runs past the end of
  the file;
* a ``PRESET`` within 3 clocks of a reset, of a ``CNT_CLEAR`` acting or of a
  read of the same counter, or inside the update window (P+8 to P+50,
  widened by the same 3 clocks) of a lane flag that the counter counts.

Independent checks
------------------

Every run compares the model with a second implementation and fails on any
difference:

* W, has-saturated and has-bad of the summed-area tables (held modulo
  2^17) against ``scipy.ndimage.uniform_filter`` of size 2H+1 rows by 2h+1
  columns with zero padding, at the crossing's heights, every crossing and
  size;
* the row densities and the pileup of every row against sums of shifted
  rows, with R(n) computed as floor((2^27 + n) / 2n), every crossing and
  size;
* every lane CRC and frame CRC of the table-driven CRC against ``zlib``;
* MHTx, MHTy and the missing-HT saturated flag of every frame against
  ``dv/model/mht_check.py``, which sums the product of each counted
  candidate's ET and its table entry in NumPy int64 where the model
  multiplies column sums by the tables, every crossing and size, and fails on a bit set outside the fields of beats 8 and 9;
* the vectorized local maxima against a position-by-position search of the
  24 neighbours on the windows of the uniform filter, and every list against
  Python's sort, on 256 crossings spread over the run (every crossing in a
  shorter run);
* the conditioned EM and hadronic ET, and E2, H2, Ei, Hi and Ec of every
  anchor of columns 5 to 22, against ``dv/model/clu_check.py``, which
  conditions the layers again and takes the sums from
  ``scipy.ndimage.uniform_filter`` with zero padding (2 × 2 and 4 × 4 blocks
  for the core and the window, 1 × 2 and 2 × 1 for the pairs of Ec), every
  crossing;
* beats 0 to 10 of the cluster frame against a search anchor by anchor in
  plain Python (RoI, selection, isolation, flags, counts and Python's sort
  of the lists) on the same 256 crossings, and every cluster frame CRC
  recomputed with ``zlib``.

Scenarios
---------

Each scenario has a fixed seed. ``gen_scenario.py`` lists them in its
docstring, and each event file names its scenario and seed in a comment.

======================= ==========================================================
Scenario                Content
======================= ==========================================================
``basic``               A few crossings with a few jets, reset configuration
``random``              Random physics and configuration, skews 0 to 6 that change
``full_occupancy``      10,000 busy crossings for the latency target, random missing-HT
                        tables and a lone tower in every core column
``lone_tower``          Lone towers, one candidate at the tower at every size
``compact_jet``         3x3 and 2x2 jets, one candidate at the peak
``plateau``             Flat blocks of equal towers, one candidate each
``eta_edge``            Jets on rows 0, 1, 38 and 39 over pileup, seeds 20
``core_halo``           Jets on columns 5, 6, 21 and 22, saturated halo towers
``pileup_above``        Pileup above the window sum, ET_sub clamped at zero
``lane_errors``         Header, trailer and skew faults, the suspect reach
``stuck_tower``         A data word that reads 8'hA5 where a header was lost
``swap_badcrc``         Swaps at orbit markers with a bad-CRC lane, busy window
``swap_enable``         A pending swap held by ``swap_enable`` for one marker
``marker_errors``       Late, stray and missing markers, long and short orbits
``marker_saturate``     ``MARKER_ERRORS`` counting to 65535 and holding
``orbit_wrap``          Orbits of 5, 7, 1 and 4095 crossings
``resync``              ``RESYNC`` acting in each phase, with and without a swap
``reset_mid``           Resets with crossings in flight, first-clock accesses
``reset_frame``         Resets first sampled in several beats of an output frame
``reset_spy``           Resets while the spy is armed, triggered and playing back
``reset_apb``           Resets that cut spy memory accesses and register reads
``reset_apb_held``      Transfers held through resets that start in each of their
                        clocks, accesses right after them
``reset_config``        A reset after a swap, the reset configuration afterwards
``registers``           Reset values, strobes, errors, clears meeting events
``accuracy``            10,000 crossings for the ET accuracy target
``review_*``            The worked cases of the design review
``spy_roundtrip``       Capture on a crossing number and with triggers off, played
                        back in later orbits with idle lanes; a replay under
                        another crossing number
``spy_trigger_xnum``    Trigger on a crossing number, count 8, ring read back
``spy_trigger_err``     Trigger on the first lane flag, count 8, ring read back
``spy_orbit_wrap``      Capture and playback across the wrap of a short orbit
``spy_apb``             Spy accesses while idle, armed, triggered, frozen and
                        playing, strobes, an edited slot played back
``spy_play_stop``       ``STOP`` in a running playback
``spy_undefined``       Spy memory bytes that were never written
``counters``            Every lane counter of every kind, ``CNT_CLEAR``
``counters_saturate``   Every lane counter preset 1 to 12 counts below 65535,
                        carried to 65535 by lane faults and held there, then
                        ``CNT_CLEAR`` acting in each phase while saturated
                        counters of each kind count
``list_ties``           12 candidates in a row group, more than 12 in a crossing,
                        ties in one group and across groups, tied pairs at list
                        places 12 and 13
``maxima_edges``        Plateaus, jets on rows 0 and 39 and columns 6 and 21
                        beside neighbours without a seed, pileup above the sum
``calib_bins``          Every ET bin in every η bin, every count band, jets on
                        ``SUM_THR`` and ``CNT_THR``, a tie in calibrated ET from
                        different window sums, calibrated ET at 16383, at 16383.5
                        and above
``suspect_reach``       Bad CRCs at x-h-2, x+h+2, x-h-3 and x+h+3 for each size,
                        saturated towers in the halo alone
``mht_random``          Random missing-HT tables with -2.0 and 2047/1024 over a mix of
                        random and directed crossings, a second set swapped in
``mht_colsum``          Column sums above 2^17 under entries of -2.0 and 2047/1024
``mht_swap``            Jets in every core column around a table swap at a marker, a
                        swap held by ``swap_enable`` low
``mht_threshold``       Jets at ``SUM_THR`` and one LSB below, saturated jets on both
                        sides of it
``mht_reset``           Tables through a resync and a reset under traffic
``register_read_edges`` Register reads in the clock before, of and after a change
                        of ``STATUS`` and ``CROSSING``, at the edges of the spy
                        windows below, and right before and after ``SPY_CTRL`` and
                        ``SPY_PLAY`` writes
``no_crossing``         Register accesses, ``CTRL`` commands, ``ARM``, ``STOP`` and a
                        reset while faulty lane frames arrive and no orbit marker
                        comes, so no crossing is issued and no frame leaves
======================= ==========================================================

``counters_saturate_long`` counts ``MISM_CNT`` of every lane from zero to
65535 and on, in 65,600 crossings, and runs only under ``make test-long``.

The ``review_*`` and ``register_read_edges`` event files are also kept in
``dv/tests/cases``.

Corner cases
------------

``corner_cases.py EVENTS`` runs the model on an event file and lists, for
each window size, the datapath corner cases that the model's candidates
contain: a row group of 12 candidates, ties in calibrated ET and where
they fall in the list, plateaus, seed-gated neighbours at the η edges,
plateaus and seed-gated neighbours across a row-group boundary, rows 0 and
39 and columns 6 and 21, pileup above and exactly equal to the window sum, each ET
and η bin, calibration overflow, count and sum thresholds, the suspect
reach of a single bad-CRC column and saturated towers in the halo. It also
finds a swap on a crossing with a bad CRC and a pending swap held by
``swap_enable`` low. Window sums, pileup and the calibrated quotient are
computed again from the delivered towers at the crossing's heights, and a
disagreement with the model is reported as an error.

The generator runs it after writing the file of a scenario listed in its
``CORNER_CASES`` table and exits non-zero when a listed case is missing at
any size, so a change that moves a jet out of its corner fails the test
before the simulator starts. ``--require CASE`` does the same by hand.

The missing-HT scenarios are confirmed the same way from the model's output
by the generator's ``MHT_CASES`` table:

================= ===========================================================
Scenario          Confirmed at every size
================= ===========================================================
``mht_colsum``    A column sum above 2^17 under entries of -2.0 and 2047/1024
                  in each of the three columns that hold the towers
``mht_threshold`` A counted jet exactly at ``SUM_THR``, a jet one LSB below,
                  the flag set by a counted saturated jet and clear beside a
                  saturated jet below ``SUM_THR``
``mht_swap``      The configuration changes only at crossing 0, both tables
                  change, and the crossings on both sides of each change
                  hold a jet in every core column
================= ===========================================================

``full_occupancy`` and ``mht_swap`` also check, while they generate each
crossing, that every core column holds a tower at or above the seed with no
other such tower within 2 rows and 2 columns, which makes it a candidate at
every size. For ``no_crossing`` the generator runs the model and fails when
it issues a crossing or gives no APB response. For ``reset_apb_held`` it
runs the model and fails unless every held transfer that the scenario sets
up is answered with ``PSLVERR`` and zero data in the clock after its reset.

Accuracy
--------

``accuracy.py EVENTS FRAMES`` reads the event file and the frames that the
design sent, in the ``F`` format above. For every listed jet it computes
the calibrated, pileup-subtracted ET in double precision from the delivered
towers of both layers, summed and limited to 1023 as the jet path does, with real row means and the ET bin from the raw window sum, and
compares it with the reported ET. The window and pileup rows follow the
heights of the crossing's configuration, which the script takes from the
register writes in the event file. The target is 99.9% of jets within 1 LSB
and every jet within 2 LSB. The script exits non-zero when the target is
missed or no jet was compared, and ``make accuracy`` runs it.

Merger model
------------

The merger of four instances has a model of its own,
``dv/model/sfm_model.py``, written from the merger sections of
:doc:`interface`. It reads a merger event file and writes the expected file
of ``tb_merge``, whose records :doc:`verification` describes under "Merger
event and expected files". The cluster pins of a port are given by
``CWORD`` records, in the form of the ``WORD`` records of the jet pins, and
the model writes a ``CLU`` record with the merged cluster beat in every
clock that has an ``OUT`` record. You normally run it through the scenario
generator, which writes both files and then runs the model and the
independent check:

.. code-block:: text

   python3 dv/model/gen_merge.py --scenario merge_clu_random --seed 90 \
       --out-dir build/merge/merge_clu_random --model

The generator exits non-zero when the model or the check fails. Every
scenario drives both streams of every port. The cluster frames come from a
random generator of their own, seeded from the scenario's seed, so the jet
frames of a scenario do not depend on them.

Slots are found from the delayed jet stream alone, and each slot then takes
the delayed words of both streams from its first 12 clocks. A port's
cluster frame is present when its delayed cluster word in the slot's first
clock has valid and first high. It is included when the port's jet frame is
included and bits 11:0 of lane 0 of its beat 0 carry the crossing number of
the jet vote, and it is excluded when it is present and not included. An
included frame is bad on a CRC mismatch or a valid low in beats 1 to 11.
Each cluster entry is converted to a 26-bit key and a merged word, and each
list is merged with the same network function as the jet lists, so a list
that is out of order gives the network's own result. The suspect bit of an
out-of-order list is set on valid entries only, and an empty entry stays
zero. The model then sums the four counts, copies the EM and hadronic core
flags into beats 0 and 6, and adds the CRC.

``CLU_STATUS`` and the three cluster counter arrays take the slot's groups
in the clock of its jet status. Within one clock edge a ``CNT_CLEAR`` is
applied before a slot's count, so an increment and a clear in the same
clock leave the counter at 1, as for the jet counters.

An APB access completes two clocks after its setup clock unless a reset
meets it, that is, ``rst_n`` is low in its setup clock or in either clock
of its access phase. Its master then holds the access phase, and the model
answers it in the clock after the first clock with ``rst_n`` high, or after
a later reset if ``rst_n`` is low again in that clock. The answer has
PSLVERR set and zero read data, and the access changes no register. The
model stops with an error when an access is set up before the previous one
has completed.

Merger check
~~~~~~~~~~~~

``dv/model/sfm_check.py`` checks an expected file against its event file
and shares no code with the model. It rebuilds the delayed streams from the
pins, the resets and the ``DELAY`` writes, finds the slot starts on its
own, and rebuilds both merged frames of every slot. For the cluster frame
it decides presence, inclusion and bad frames again, recomputes the counts,
the lane flags and the CRC with ``zlib``, and sorts the valid entries of the
included frames (48 at most a list) with Python's sort on ET, row and
global column. The first 12 must equal the merged list bit for bit, empty
entries included.

The order of a list that is out of order is set by the network alone,
which the check does not implement. For such a list it checks instead that
every nonzero merged entry is an entry of an included frame, valid and
flagged suspect, and used once, and that the frame's CRC matches its beats
0 to 10. It also requires a ``CLU`` record in exactly the clocks of the
``OUT`` records with the same first bit, and checks the reads of ``ID``
(0x53464D02), ``CLU_STATUS`` and the cluster counters against the headers of
the merged cluster frames, the clears and the resets. An access that a
reset meets is followed clock by clock to its response, which must carry
PSLVERR and zero read data.
