Unit tests
==========

Six testbenches exercise units on their own: the lane receivers
(``sfj_rx``), the local maxima (``sfj_lmax``), the sort
(``sfj_sort_compact`` and ``sfj_sort_merge``), the cluster sums and RoI
decision (``sfj_clu_win`` and ``sfj_clu_max``), the cluster sort
(``sfj_clu_sort``) and the cluster frame (``sfj_clu_tx``). Each testbench
drives its unit at the unit timing of :doc:`microarchitecture`, with the
token beside the data, and compares every output clock with a reference
written in the testbench from :doc:`interface`. The references are plain
behavioural code and share nothing with the RTL.

Every testbench draws its stimulus from a generator of its own, seeded by
``+seed``, so that Verilator and the four-state simulator see the same
stimulus. It prints its progress every 100 crossings (1,200 clocks for the
receivers, 500 crossings for the cluster frame), prints counts of the
stimulus and of each kind of error at the end, and ends with
``TEST PASSED <name>`` only when no check failed, no assertion of the bound
checkers failed and every minimum of the table below was reached. Otherwise
it ends with ``$error`` on a ``TEST FAILED`` line that gives both counts and
the minimums. The first few differences of each kind are printed as
``ERROR:`` lines. A cycle watchdog ends a run that passes ``+max_clocks`` (a
default above the run length) with ``$error``.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Unit
     - Crossings
     - Needed to pass
   * - ``dv/unit/rx/tb_rx.sv``
     - ``sfj_rx``
     - 400
     - 300 crossings, 200,000 comparisons, 100 columns with one layer
       zeroed and 100 with one layer's CRC bad
   * - ``dv/unit/lmax/tb_lmax.sv``
     - ``sfj_lmax``
     - 600
     - 400 crossings, 1,000,000 comparisons, 60 cut crossings of which 20
       by a reset, 10 window groups left undecided after a reset
   * - ``dv/unit/sort/tb_sort.sv``
     - ``sfj_sort_compact``, ``sfj_sort_merge``
     - 800
     - 400 crossings, 200,000 comparisons
   * - ``dv/unit/clu/tb_clu.sv``
     - ``sfj_clu_win``, ``sfj_clu_max``
     - 700
     - 400 crossings, 1,000,000 comparisons, one group with 16 candidates
   * - ``dv/unit/sort/tb_clu_sort.sv``
     - ``sfj_clu_sort``
     - 600
     - 400 crossings, 100,000 comparisons, 200 list groups with 16
       candidates, list neighbours of equal ET ordered by row and by column,
       400 lists checked with the token of slot 11
   * - ``dv/unit/sort/tb_clu_tx.sv``
     - ``sfj_clu_tx``
     - 2,000
     - 1,000 whole frames, 20 frames cut by a reset

Lane receivers
--------------

The testbench builds the whole run at the pins first: a lock, crossings
back to back with a short orbit so that the crossing number wraps, and a few
resyncs whose relock comes 62 to 91 clocks after the last issued slot began,
every other one in P+62, the first clock after the drain. Each
lane frame has a skew of 0 to 6 that is often held and sometimes changed,
so skews rise and drop between crossings. About a third of the frames carry
a fault: the lane is off, the header has the neighbouring crossing number
or another marker, the CRC has one bit flipped, the trailer marker is wrong,
a data word reads ``8'hA5`` (sometimes with the crossing number too), stuck
``8'hA5`` words with a wrong crossing number sit ahead of the real header,
a lane that is off sends a stuck ``8'hA5`` word, or the frame starts after
phase 6. Some lanes carry random words between frames, and lanes send
headers while the block is unlocked.

The reference runs one receiver per lane over the pin words, clock by
clock, as the specification states it, and computes each frame's CRC-32 bit
by bit (reflected polynomial ``0xEDB88320``, initial value and final
inversion ``0xFFFFFFFF``, 66 bytes, least significant byte first). The
testbench checks:

* ``m_tok`` in every slot (P+10+s), and no valid token outside a crossing;
* ``m_data`` for groups 0 to 9 on every lane, zero on a zeroed lane;
* ``m_flags_valid`` high at P+21 only, with the crossing number and the
  missing-header, crossing-mismatch and bad-CRC flags of all 56 lanes;
* the spy tap at P+9+k (``m_spy_valid``, ``m_spy_beat`` = k and the raw word
  of every lane that entered a frame), and no spy beat outside a crossing.

The testbench drives the TTC side as :doc:`microarchitecture` describes
under "Timing control to receivers". Lane words go in as they are at the
pins. ``s_phase``, ``s_xnum``, ``s_search``, ``s_flush`` and ``s_drain_end``
describe the pin word of the clock before. ``s_search`` is high through all
12 slots of every issued crossing, the phase and crossing number run on
through the drain, up to P+61 of the last issued slot, and then rest at
zero until the next lock, ``s_drain_end`` is high for P+61, and ``s_flush``
is high for the clock of each locking marker. A header marker in
phases 0 to 6 counts toward crossing mismatch even inside an earlier frame.
Playback is not driven by this testbench: ``s_play_valid`` stays low and
``s_play_data`` zero. The top-level spy tests replay captured crossings
through the receivers.

Every one of the 56 lanes draws its skew and its fault on its own, so the
EM and the hadronic lane of a column often fare differently. The testbench
counts the columns in which exactly one of the two lanes entered a frame,
and those in which both entered and only one failed its CRC, and it needs
at least 100 of each to pass.

Local maxima
------------

The testbench sends crossings of window sums, flags, central ET and
seed bits as window groups: window group g (centre rows 4g+2 to 4g+5) rides
slot g+2 with the token, so slots 1 to 11 carry window groups -1 to 9. It
expects row group j in slot j+2 two clocks later. Rows -2, -1, 40 and 41
carry random sums and flags with seed bits and central ET zero. In about
half of the crossings their seed bits and central ET are random too, and
random data rides beside every token without ``gvalid``, so a unit that
reads those rows as neighbours or reads the data of the previous crossing
fails. Crossings come back to back or with a few idle clocks. The kinds of
crossing are:

* jets over noise, with bad towers and saturated towers;
* lone towers, one of 1023 at row 20, column 12, and some in rows 0, 1, 38
  and 39;
* sums of 0 to 2 and central ET of 0 or 1, so keys are often equal;
* one flat block of equal towers, with a seed threshold that every tower
  passes or one that only the block passes;
* sums at ``17'h1FFFF`` and one below, with central ET 1023 and 1022;
* jets whose neighbours fail a high seed threshold;
* jets in rows 0, 1, 38 and 39 over uniform pileup;
* random bits everywhere;
* a grid of lone towers 3 apart that puts 12 candidates in groups 0, 3, 6
  and 9.

After the nine directed crossings, one crossing in six is cut after a
random window group from -1 to 8, in one of three ways:

* its groups stop and the next crossing starts at slot 0, at once or after
  idle clocks;
* a reset of one to three clocks follows with idle inputs, and the next
  crossing starts at slot 0 after it;
* a reset of one to three clocks comes while the crossing's slots go on
  through it and after it, as from a source that was not reset.

Window sums of the kinds built from towers are computed in the testbench
with rows clipped at the η edges. The reference checks every core position
of the crossing against its 24 neighbours by brute force: only neighbours
in rows 0 to 39 that pass the seed count, the key is {W, central ET}, and a
candidate must be strictly greater than every earlier neighbour and at
least equal to every later one in raster order.

The testbench decides which row groups leave from what it drove, clock by
clock. A window group arrives when it is driven with ``rst_n`` high. Row
group j is decided when window group j-1 of the same crossing arrived in
the clock before window group j, and it then leaves two clocks later with
``gvalid`` and group j in the token. Any other slot leaves with ``gvalid``
low and group 0. A reset clears the tokens driven in its own clock and in
the clock before, so they never leave. In the third way of cutting, the
first window group after the reset is therefore not decided, and the
following ones are.

For a decided group every candidate bit, ``m_sum``, ``m_hsat``, ``m_hbad``
and the token are compared with the reference of the whole crossing, which
is exact because the decision reads only window groups j-1 and j. Every
other output clock must carry no candidate, and no valid token outside a
crossing. On the unit's own output the testbench also checks that no two
candidates of one size lie within 2 rows and 2 columns, within a group and
across to the group of the clock before when that was group j-1 of the
same crossing, and that no group holds more than 12.

The cuts stay within the unit's input checks in ``sfj_lmax_chk``, which
require each window group after -1 to follow the one before it in the
clock before. A crossing that goes on in mid-crossing after idle clocks,
or another crossing's groups that follow at once, are not driven for that
reason.

Two deliberate test bugs were applied by hand to copies of ``sfj_lmax``
and run at seed 1 in the four-state simulator. One keeps the link to the
previous window group through a reset, and the other decides every window
group 0 to 9 without the link. The testbench without cut crossings passed
both. The present one fails both, with a token error on each of the 24
window groups left undecided after a reset, also with the bound checkers
left out. Neither bug is part of ``make test``.

Sort
----

The compactor and the merge run side by side on one token stream, with
groups in slots 2 to 11. The compactor gets random candidate vectors of up
to 12 bits, empty groups, a full group of 12 (rows 0 and 3, every third
column) and candidates at both ends of the vector. Its 16 slots are
checked three clocks later against the candidates in raster order, with the
valid bit, flags, column, row (from the token's group) and sum of each
record, and zero in every unused slot.

The merge gets groups of up to 12 jets at distinct positions, in raster
order in the first slots, with ETs that are random, all equal within a
group, between 0 and 2, or only 0 and 16383, and with empty and full
groups. In a third of the crossings every jet takes one ET chosen for the
whole crossing (in half of these some groups take that ET or one or two
above it), so that many jets of different groups tie; the bench counts the list neighbours with equal ET
from different groups. The merge takes the groups in pairs, so its list is
checked 11 clocks after every group against the first 12 of a full sort of
the crossing's jets up to the last odd group (ET descending, then lower
row, then lower column), with empty entries zero, and must be empty 11
clocks after group 0. Beside a token
without ``gvalid`` both units get random data, except that the candidate
bits are zero, because the compactor's bound checker requires it.

Cluster sums and RoI decision
-----------------------------

``sfj_clu_win`` and ``sfj_clu_max`` run chained as in the block. The
testbench builds the towers of a crossing in both layers first, forms the
two summed-area tables modulo 2^14 from them and sends table group j in
slot j (0 to 9) with the four layer flags of the group, as sat does. It
expects anchor group j in slot j+1 five clocks later
(``SFJ_LAT_CLU_WIN`` + ``SFJ_LAT_CLU_MAX``). The kinds of crossing are:

* showers over noise in either layer, with rare bad towers;
* one to five lone towers, a quarter of them in rows 0, 1, 38 and 39 and a
  third at 1023;
* a flat block of equal towers in one layer, 2 to 10 towers each way;
* the densest RoI pattern, a tower on every second row and column with ET
  rising across the crossing;
* showers at columns 5, 6, 7, 21, 22 and 23, half of them in rows 0 to 2
  and 37 to 39;
* showers in the core with every threshold set at, or one step past, the
  quantity of one RoI;
* showers in the core with a saturated tower at the centre or two rows
  away, or a bad tower at the centre or two rows or columns away;
* random ET and random flags in every tower;
* every tower at 1022 or 1023 in both layers;
* a single tower in one of the four positions of a 2 by 2 core.

The first ten crossings take one kind each and the next four the 2 by 2
positions, after which the kinds are drawn at random. A quarter of the
crossings follow up to four idle clocks. In half of the crossings the flush
slots and idle clocks carry random tables and flags, so a unit that reads
them as rows fails. About a third of the crossings, and every crossing of
the threshold kind, swap in new thresholds. Outside that kind each threshold
is drawn low enough for clusters to pass in most swaps and over the whole
width of its register in one in eight, and the e/γ hadronic veto stays open
at 4095 in a quarter. The threshold inputs hold the loaded values through a
swapping crossing and are random in every other clock, so a unit that loads
them at the wrong time fails. After crossing 20 about one crossing in 60 is
cut by a reset of three clocks at a random slot. It is not counted, and the
expected thresholds return to their reset values.

The reference forms E2, H2, R, Ei, Hi, Ec and Tc of every anchor of columns
5 to 22 as direct sums of the towers, with rows outside 0 to 39 as zero,
and the saturated and bad flags over the core and the window. It decides
each core anchor against its eight neighbours by brute force: only
neighbours in rows 0 to 39 count, an earlier one must have a smaller R and
a later one an R no greater. The e/γ and τ selection and isolation follow
:doc:`interface`. In every output clock the token is compared. With a group,
every core anchor is compared in both lists: the candidate bit, the ET (Ec
or Tc, at every anchor and not only at candidates), the isolated and
saturated bits, and the window-bad bit. Without a group the candidate bits
must be zero, and outside a crossing the token too. On the units' own
output the testbench also checks that no group holds more than 16 anchors
with a candidate and that no two such anchors are neighbours.

Cluster sort
------------

``sfj_clu_sort`` gets anchor group j in slot j+1 (slots 1 to 10), as
``sfj_clu_max`` sends it in the block. For each group and list the
candidate positions are random up to 16, empty, the densest legal pattern
(every second anchor of anchor rows 0 and 2 of the group, 16 in all), 16
random positions, or the two ends of the vector and a few more. The first
five crossings use one pattern throughout, and later groups draw it at
random. The ET of a cluster is random (a quarter of them 0 to 3), equal
within the group, between 0 and 2, or only 0 and 8191. In a sixth of the
crossings every cluster takes one ET chosen for the crossing, and in
another sixth that ET or one or two above it, so that many clusters of
different groups tie. The isolated, saturated and bad bits are random. A
fifth of the crossings follow one to four idle clocks. Beside a token
without ``gvalid`` the unit gets random ET and flags with the candidate
bits zero, because the compactor's bound checker requires it.

The compactor's 16 slots are checked three clocks later
(``SFJ_LAT_COMPACT``) against the candidates in raster order, with every
field of the cluster record (valid, saturated, bad, isolated, column, row
from the group and ET) and zero in every unused slot. The lists are checked
14 clocks after each group (``SFJ_LAT_CLU_SORT``) against the best 12 of
all clusters of the crossing up to the last odd group, found by repeated
search (ET descending, then lower row, then lower column), with empty
entries zero, and must be empty after group 0. The list is also checked
with the token of slot 11, in which ``sfj_clu_tx`` copies it, and must
still hold the list after group 9. The token is checked at both taps, and
no valid token may leave the unit outside a crossing. The testbench counts
the list neighbours with equal ET that are ordered by row and those ordered
by column, and needs both.

Cluster frame
-------------

``sfj_clu_tx`` is driven from a line of token registers that stands for
the pipeline and is cleared in reset like every token stage. The TTC token
enters it at P+9+s, and each input is taken from the tap at which the block
presents it:

========================= ============== ============== =======================
Input                     Tap (clocks)   Clock          Group in slot s
========================= ============== ============== =======================
Candidates                11             P+20+s         s-1
Lane flags (slot 0)       12             P+21           none
Lists                     25             P+34+s         s-1
Jet token of ``sfj_tx``   31             P+40+s         s-2
========================= ============== ============== =======================

The rx token is one clock behind the TTC token, and rx flags a crossing
eleven clocks after its rx token of slot 0. The other taps are sums of the
stage defines and follow a change of any of them. The sat tap is
``SFJ_LAT_COND`` and ``SFJ_LAT_SAT`` behind the rx token. The candidate tap
adds ``SFJ_LAT_CLU_WIN`` and ``SFJ_LAT_CLU_MAX``, and the list tap adds
``SFJ_LAT_CLU_SORT`` to it. The jet tap adds the depths of lbuf, win, lmax,
the compactor, pu, cal, the sorter and the merge to the sat tap. Each tap
rewrites ``gvalid`` and ``group`` of the token as its path does in the
block, with anchor group j in slot j+1 and row group j in slot j+2. Every
input shows its crossing's data only in its own clocks and random values
elsewhere, so a read in a wrong clock shows in the frame. The candidates of
a group come with its token, the final lists with the list token of slot
11, and the flags with ``s_flags_valid`` at the flags tap.

Each crossing has lane flags of at most one kind: none in a quarter of the
crossings, and otherwise one EM lane, one hadronic lane or random lanes of
the kind. Its candidates are none, 0 to 2, or 0 to 16 in every group and
list, or 16 in a quarter of the groups and 0 to 5 in the others. A third of
the ETs sit at one level of the crossing or one above, so that lists hold
ties. The testbench forms the final lists itself (ET descending, then lower
row, then lower column), the counts of e/γ, isolated e/γ, τ and isolated
τ, and the whole expected frame: beat 0 with the flags of both layers, the
counts, the list words with the suspect bit from the record's bad bit or
any flag of either lane of columns x-1 to x+2, beats 6 to 10 zero, and the
CRC-32 computed byte by byte.

Crossings come back to back with consecutive crossing numbers, and one in
ten is followed by a pause of up to four clocks. One crossing in twelve is
cut by a reset of one to four clocks at a random slot, so that frames are
cut at every beat, and the next crossing starts at slot 0 as after a lock.
The testbench checks:

* in every clock, that ``m_clu_valid``, ``m_clu_first`` and
  ``m_clu_beat`` equal ``m_out_valid``, ``m_out_first`` and ``m_out_beat``
  of an instance of ``sfj_tx`` fed from the jet token tap with zero data;
* that every frame starts two clocks after slot 8 of the jet token on the
  testbench's own token line, and that no beat leaves outside a frame;
* every beat of a frame against the expected frame of that crossing.

It counts whole frames and frames that a reset cut.

Known limitations
-----------------

* ``tb_clu_sort`` and ``tb_clu_tx`` send anchor groups in slots 1 to 10
  only, as the block does. No other placement is driven, because neither
  :doc:`interface` nor :doc:`microarchitecture` states that the units
  accept one.
* The frame clocks of ``tb_clu_tx`` are compared with ``sfj_tx`` of the
  design. The frame start is also checked against the testbench's own
  token line, which does not depend on the design.

Running
-------

Each testbench has a file list that pulls in the unit's own list from
``rtl/`` and its bound checkers from ``rtl/chk/``, so you can run it from
the repository root in either simulator. Verilator builds once and runs
with a random initial state:

.. code-block:: sh

   verilator --binary --timing --assert -Wno-fatal --top-module tb_lmax \
       -f dv/unit/lmax/tb_lmax.f -Mdir build/unit/lmax/verilator -o sim
   build/unit/lmax/verilator/sim +verilator+rand+reset+2 +seed=1

The four-state simulator compiles and runs in one step with the command
that ``tools/tools.mk`` gives as ``SIM4_CMD``.

Use ``tb_rx``, ``tb_sort``, ``tb_clu``, ``tb_clu_sort`` and
``tb_clu_tx`` with their own lists in the same way. The testbenches take
these plusargs:

====================== =================================================
Plusarg                Meaning
====================== =================================================
``+seed=N``            Seed of the stimulus (default 1)
``+test_name=NAME``    Name printed in the closing line (default
                       ``unit_`` and the unit: ``unit_rx``,
                       ``unit_lmax``, ``unit_sort``, ``unit_clu``,
                       ``unit_clu_sort`` or ``unit_clu_tx``)
``+crossings=N``       Crossings to run (the defaults are in the table
                       above)
``+max_clocks=N``      Watchdog limit in clocks
====================== =================================================

``make test`` runs all six testbenches, which ``dv/tests/tests.txt`` lists
with their file lists as ``unit_rx``, ``unit_lmax``, ``unit_sort``,
``unit_clu``, ``unit_clu_sort`` and ``unit_clu_tx``. ``unit_lmax`` runs in
the four-state simulator alone and the others in both simulators.
