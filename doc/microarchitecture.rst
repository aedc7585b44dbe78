Microarchitecture
=================

The block is one synchronous pipeline on ``clk`` with the synchronous
active-low reset ``rst_n``. Every stage moves one row group per clock and
never stalls. A crossing occupies 12 consecutive clocks at every stage: ten
row groups and two flush slots. The jet path and the cluster path share the
receivers, the conditioning and the summed-area tables, and then run side by
side until their transmitters send the jet frame and the cluster frame in
the same clocks. This page describes how the units connect inside
``sfj_top``. What is visible at the ports is specified in :doc:`interface`.

Pipeline
--------

.. code-block:: text

                           +-> clu_win -> clu_max -> clu_sort -> clu_tx -> clu out
                           |                 |                      ^
                           |                 +-- candidate counts --+
   lanes -> rx -> cond -> sat -> lbuf -> win -> lmax -> compact -> pu -> cal -> merge -> tx -> out
                   |                                              ^          |           ^
                   +-------------- pu density (cond tap) ---------+          +-> mht ----+
                                                                             +-> tx sums and counts
   rx lane flags -> tx, clu_tx, csr (counters, spy trigger)
   orbit -> ttc (phase, crossing, tokens, swap, latency)
   APB  <-> csr (registers, shadow configuration, counters, spy, playback)

Token
-----

The TTC issues one token per clock while it is locked and not draining.
Every unit registers the token beside its data, so each unit output is a
token plus the data that belongs to it. Units time everything from the
token they hold and keep no free-running count of their own.

========== ========= ==========================================================
Field      Bits      Meaning
========== ========= ==========================================================
valid      0         A crossing is issued in this slot
first      1         Slot 0 of the crossing
swap       2         The crossing uses the newly swapped configuration
gvalid     3         The data beside the token is a real row group
slot       7:4       Slot 0 to 11 within the crossing
group      11:8      Row group of the data beside the token, when gvalid is set
xnum       23:12     Crossing number
spy_rec    24        The crossing's input is recorded by the spy
spy_slot   27:25     Spy ring slot of the crossing
========== ========= ==========================================================

The look-ahead stages rewrite ``gvalid`` and ``group``. Up to sat, slot j
carries group j (slots 0 to 9). lbuf and win carry window group g in slot
g+2 (slots 1 to 11, window groups -1 to 9), as a 4-bit number modulo 16
with ``4'hF`` for -1, and slot 0 has ``gvalid`` low. Window group g
holds centre rows 4g+2 to 4g+5. lmax and every later stage of the jet path
carry row group j in slot j+2 (slots 2 to 11). clu_win, clu_max and
clu_sort carry anchor group j, the anchors of rows 4j to 4j+3, in slot j+1
(slots 1 to 10). A group never moves into a slot of another crossing.

Units load their active configuration from the shadow copy of ``sfj_csr``
when they hold a token with ``valid``, ``first`` and ``swap`` set.

A unit reads the window group ``4'hF`` as -1 and every other value as it
stands. Read as a 4-bit signed number the field would give -8 and -7 for
window groups 8 and 9.

The window heights reach lbuf and pu on ``m_cfg_height``, with H of size s
in bits 3s+2:3s. Every active copy resets to ``SFJ_HEIGHTS_RESET``, the
square windows, and changes only at a first slot, so every slot of a
crossing uses one height set. lbuf loads its copy from its input token and
pu from the token of its cond tap, as described after the unit interfaces.

Stage timing
------------

Times are in clocks after P, the clock in which phase 0 of crossing n's slot
is at the pins (for crossing 0 that is the clock of the orbit marker). The
nominal trailer is at P+11. The table gives the clock in which each unit's
output register holds slot s of crossing n.

================= ======== ================ =====================================
Unit              Clocks   Slot s at        Group carried
================= ======== ================ =====================================
ttc token         n/a      P+9+s            none (rx adds the data)
rx                3        P+10+s           s
cond              1        P+11+s           s
sat               4        P+15+s           s
lbuf              1        P+16+s           window group s-2
win               2        P+18+s           window group s-2
lmax              2        P+20+s           s-2
sort.compact      3        P+23+s           s-2
pu (subtract)     2        P+25+s           s-2
cal               4        P+29+s           s-2
sort.merge        9 + 2    P+40+s           s-2 (list after the last odd group)
mht               14       result at P+54   all ten groups of the crossing
tx                n/a      beat b at P+50+b
clu_win           3        P+18+s           anchor group s-1
clu_max           2        P+20+s           anchor group s-1
clu_sort.compact  3        P+23+s           anchor group s-1
clu_sort.merge    9 + 2    P+34+s           anchor group s-1 (list after the
                                            last odd group)
clu_tx token      6        P+40+s           none (valid and slot only)
clu_tx            n/a      beat b at P+50+b
================= ======== ================ =====================================

The last group reaches the merged list at P+51 (40 clocks after the nominal
trailer). tx presents beat 0 at P+50 and reads the lists for beat 2 at
P+52, so the latency is 39 clocks (``SFJ_LATENCY``). The stage depths are
the defines ``SFJ_LAT_*`` in ``sfj_defs.vh``. The cluster stages are
``SFJ_LAT_CLU_WIN`` (3), ``SFJ_LAT_CLU_MAX`` (2) and ``SFJ_LAT_CLU_SORT``,
which is ``SFJ_LAT_COMPACT + SFJ_LAT_BITONIC + SFJ_LAT_MERGE`` (14).

The last anchor group reaches the cluster list at P+44, seven clocks before
the jet list. clu_tx delays the valid bit and slot of the cluster list token
by 6 clocks, so that its delayed token is in the clock of the jet merge
token, and it arms its frame from slot 8 of that token as tx does. Both
frames therefore present beat 0 at P+50 in every crossing. Every token
stage of both paths is reset, so after a reset the delayed token equals the
jet merge token in every clock and the frames start together again.

The running merge takes the groups in pairs (2k, 2k+1), so its list changes
once every two clocks. Group 2k leaves the sorter and is held for a clock.
In the clock that group 2k+1 leaves the sorter, the held list is compared
with both groups and the two groups with each other, and for every entry
the numbers of jets of the two other lists that stay ahead of it are
registered one-hot. In the next clock every entry lands on its index in its
own list plus these two numbers, and the list takes the best 12. An entry
already in the list wins a tie against both groups, and group 2k wins a tie
against group 2k+1. The list after group 2k+1 is thus ready at P+40+s of
its slot, the clock it would reach with one group a clock, and while group
2k passes the list still holds the one after group 2k-1 (empty while group
0 passes). Only the list after group 9 leaves the block. The cluster merge
works in the same way on anchor groups, with the list after group 2k+1
ready at P+34+s of its slot.

rx also presents the raw aligned stream of all 56 lanes on its spy port
(2,688 bits, lane i at bits 48i+47:48i): beat k of crossing n (header
k = 0, data 1 to 10, trailer 11) at P+9+k. The per-crossing lane error flags
leave rx with ``m_flags_valid`` high for one clock at P+21, with the
crossing number. During playback the register block drives beat k of the
replayed crossing on ``m_play_data`` with ``m_play_valid`` high in P+8+k,
and the receivers take it in place of every deskewed lane word.

Lane flags
~~~~~~~~~~

Each of the 56 lanes has its own receiver, and ``m_flags_miss``,
``m_flags_mism`` and ``m_flags_crc`` carry one bit a lane. Bit i is EM
lane i for i below 28 and the hadronic lane of column i-28 above it. tx and
clu_tx each write the flags and the crossing number into a ring of four
entries at P+21 and read the oldest entry at the frame start (P+49). Both
place EM lane i in bit i and hadronic lane i in bit 32+i of lanes 1 to 3 of
beat 0. For the suspect reach each transmitter ORs the three kinds and the
two lanes of a column into one column error. tx marks a jet of size s at
column x when any column from x-h-2 to x+h+2 has an error, and clu_tx marks
a cluster at anchor column x when any column from x-1 to x+2 has one. The
register block counts the three kinds in 168 counters and triggers the spy
on any flag of the 56 lanes.

Conditioning
~~~~~~~~~~~~

cond takes the EM tower of a position from lane c and the hadronic tower
from lane 28+c, and conditions both in one clock. The 11-bit sum e + h
feeds the noise comparison with ``NOISE_THR`` and the three seed
comparisons side by side, unclamped. The clamp to 1023 runs beside them and
feeds only the ET register. Every threshold is at most 1023, so a
comparison of the sum equals one of the clamped ET. The layer noise cuts
compare e with ``NOISE_EM`` and h with ``NOISE_HAD`` beside the addition,
so the cluster path adds no depth to the clock. The jet tower is saturated
when the sum is 1023 or more, which covers a layer at 1023. The layer
saturated flags test the raw layer ET, and every flag is gated by the mask
alone.

Each comparison is made against the active set and against the shadow
inputs, and the result is chosen after the comparisons. Slot 0 of a
swapping crossing is conditioned in the clock that loads the active set,
so it takes the shadow set straight from the inputs, and the late token
stays off the compares.

Layer tables
~~~~~~~~~~~~

sat builds two more summed-area tables, of the conditioned EM and hadronic
ET, with the adders of the jet table (``sfj_sat_table``). The first clock
sums down the four rows of the group, the next two run the prefix across
the 28 columns two spans a clock, and the fourth adds the last span and the
rows above the group. The running sum restarts at group 0 with the jet
table. The layer tables are held modulo 2^14 (``SFJ_CLU_SUM_W``), which is
exact for every difference read later, because a 4 by 4 window sums to at
most 16 x 1023 = 16,368. The four layer flags (EM and hadronic saturated
and bad, 112 bits each) pass through sat's four registers beside the
central ET and seed bits, so they leave with the table rows of their group
at P+15+s.

Window groups
~~~~~~~~~~~~~

lbuf and win carry window group g in slot g+2, so window group 9 leaves
lbuf at P+27 and win at P+29, one slot later than the last row group did.
lmax decides row group j from window groups j-1 and j in the clock in
which window group j arrives (P+20+j) and sends it two clocks later in
slot j+2 (P+22+j), so group 9 still leaves lmax at P+31 and every later
stage keeps its timing.

lbuf selects from 17 rows of the summed-area table and of both count
tables. At 31 bits a tower (17 for the sum and 7 for each count) these
rows are 14,756 bits, of which the 13 rows in lbuf's own registers are
11,284 flops and group j+2 is its input. The central ET and seed bits are
regrouped beside the rows. Centre rows 0 and 1 of window group j are rows
2 and 3 of row group j, and centre rows 2 and 3 are rows 0 and 1 of row
group j+1. The window sums, central ET and seed bits of the lbuf and win
vectors are placed as before, row r being centre row 4g+2+r.

win forms each window from the selected rows in two clocks, the top row
from the bottom row in every column and then column x-h-1 from column x+h.
The sums wrap modulo 2^17 and the saturated and bad counts modulo 2^7,
which stays exact because the largest window holds 117 towers.

pu has no hold stage between its densities and its prefix. The clock
that the compactor leaves spare goes to the look-ahead, so the prefix
reaches row 4j+9 in the clock in which group j is differenced.

Missing HT
~~~~~~~~~~

``sfj_mht`` reads the output register of ``sfj_cal``, as the tx sums do.
For every group it compares each jet with the active ``SUM_THR`` of its
size, marks it in the match vector of its column and finds the lowest
counted jet of each column (P+30+s), picks the ET of that jet and of the
other counted jet (P+31+s), and adds both into that column's 18-bit sum
(P+32+s). The column sums and the saturated
flags restart at group 0, decoded from the token a clock ahead. A group
must hold at most two counted jets of a size in one column, because the
pick adds only two.

In the clock that adds group 9 (P+42) the column sums, the flags and the
token go to a copy, which holds them from P+43. Four multipliers per size
(x and y, even and odd column) then read one column pair a clock from P+43
to P+50. A product takes three clocks: an operand register, the partial
products reduced to two rows by carry-save adders, and a prefix adder.
The vector sums subtract the two products of each pair in the next clock.
The result register takes the vectors after the last pair, the flags and
the crossing number, and holds them from P+54 until the next crossing's
result replaces them at P+66. tx reads beat 8 in P+57 and beat 9 in P+58.
The next crossing's copy is taken in P+54, after the last column pair has
been read in P+50 and the result taken in P+53.

The sum thresholds load like those of the tx sums, from a token with
``valid``, ``first`` and ``swap`` set, so both count the same jets. The
missing-HT tables load with the copy of a crossing whose token has ``swap``
set, not with its first token. The products of the crossing before then
still use the old tables, and no crossing mixes two table sets. The shadow
tables are sampled in P+42 of the swapping crossing, while
``STATUS.SWAP_BUSY`` refuses shadow writes.

Cluster sums
~~~~~~~~~~~~

clu_win keeps the arriving group of both layer tables and the last two rows
of the group before it, over columns 4 to 23 (3,360 bits), with the flags
of the columns that a core or a window reaches. It decides anchor group j
in the clock in which table group j+1 arrives in the next slot of the same
crossing (P+16+j), and group 9 in the first flush slot, because it needs no
row past row 39. The decision then uses table rows 4j-2 to 4j+5. Rows above row 0
read zero and rows 40 and 41 repeat row 39, so every difference that
reaches past the crossing is zero. The towers of rows outside 0 to 39 thus
read as zero, and their flags are cleared.

Each stage subtracts rows or columns of the stage before. A difference is
kept only in the bits of the largest sum it can give, because modulo that
width it is still exact.

========== ========== =============================================================
Stage      Clock      Registers
========== ========== =============================================================
1          P+17+j     One-row EM strips of rows 4j to 4j+4 (11 bits), two-row strips
                      of both layers for anchor rows 4j-1 to 4j+4 (12 bits), four-row
                      strips of both layers for anchor rows 4j to 4j+3 (14 bits), and
                      the core and window flags of the 64 core anchors
2          P+18+j     E2 and H2 of anchor rows 4j-1 to 4j+4 and columns 5 to 22
                      (108 anchors), the 4 by 4 sums of both layers of the core
                      anchors, the EM sums of two towers across a row (rows 4j to
                      4j+4) and down a column (columns 6 to 22)
3          P+19+j     R of the 108 anchors, and for the core anchors H2, Ei and Hi
                      (window sum minus core sum) and Ec
========== ========== =============================================================

Stage 3 picks Ec from all six comparisons of the four pairs at once, so its
clock holds one comparison and a four-way select. The core EM saturated,
core saturated and window bad flags are formed from the held flag rows in
stage 1 and delayed beside the sums.

RoI decision
~~~~~~~~~~~~

clu_max decides anchor group j in the clock in which it arrives (P+19+j)
and registers the inputs of the lists a clock later. It loads its active
thresholds from a token with ``valid``, ``first`` and ``swap`` set, which
is slot 0 of the swapping crossing at P+18, ahead of anchor group 0.

In the first clock every pair of neighbouring anchors in the span that
holds a core anchor is compared once, 314 subtractions of R, and each
anchor reads the borrows of its eight pairs. An earlier neighbour (west,
north-west, north or north-east) must leave a borrow, that is a smaller R,
and a later neighbour must leave none. At group 0 the pairs that reach row
-1 pass, and at group 9 those that reach row 40, by the group number.
Anchors of columns 5 and 22 always exist. Beside the decision the same
clock compares R with ``ROI_THR``, Ec with ``EG_THR``, H2 with
``EG_HAD_VETO``, Ei and Hi with the isolation thresholds, and adds
Tc = Ec + H2.

In the second clock Tc is compared with ``TAU_THR``, the e/γ and τ
selections are ANDed with the registered RoI bit, and the unit registers
the candidate bits, the ET (Ec for e/γ, Tc for τ), the isolated and
saturated bits of each list and the window-bad bit of each anchor. Every
comparison in clu_win and clu_max is the borrow of one subtraction.

Cluster lists
~~~~~~~~~~~~~

``sfj_clu_sort`` is the jet path's compactor and merge with other
parameters. Its compactor builds the cluster record (``SFJ_CR_*``) from a
value of 14 bits a position, the ET over the isolated bit, and writes the
ET in bits 27:15 and the isolated bit in bit 3. The window-bad bit of an
anchor goes to both lists.

============= =================== =================== ==========================
Parameter     Jet compactor       Jet merge           Cluster compactor, merge
============= =================== =================== ==========================
``LISTS``     3                   3                   2
``POSITIONS`` 64                  n/a                 64
``BOUND``     12                  n/a                 16
``REC_W``     31 (``SFJ_CS_W``)   28 (``SFJ_JET_W``)  28 (``SFJ_CR_W``)
``ET_LSB``    14                  14                  15
``ET_W``      17                  14                  13
============= =================== =================== ==========================

The compactor's 16 slots and its rank match are the same for both bounds.
``BOUND`` sets only an elaboration check that it is at most 16, and the
bound checkers hold a group to ``BOUND`` candidates. The sorter is the same
network of 16 on {valid, ET, inverted slot}, and its last levels keep the
best 12, so the four clusters that a full group drops are its four lowest
and cannot reach the list. The running merge keys on {valid, ET}, keeps
the older entry on a tie and restarts at group 0, as for the jets. Slot
order is raster order, so equal ET goes to the lower row and then the lower
column.

Cluster frame
~~~~~~~~~~~~~

clu_tx builds the cluster frame in the clocks of the jet frame. Its token
delay is computed at elaboration from the stage defines, each name below
standing for its ``SFJ_LAT_`` define:

.. code-block:: text

   DELAY = (LBUF + WIN + LMAX + COMPACT + PU + CAL + BITONIC + MERGE)
         - (CLU_WIN + CLU_MAX + CLU_SORT)
         = 25 - 19 = 6

The first term is the depth of the jet path from the tables to the merged
list, and the second that of the cluster path from the same tables to its
list, so a change of any stage define keeps the two frames in the same
clocks. An elaboration check stops a delay outside 1 to 9, which the list copy
below cannot cover.

============== =============== =============================================
Input          Taken           Used
============== =============== =============================================
Lane flags     P+21, ring of 4 Beat 0 and the suspect reach, read at P+49
Candidates     P+20+s          Four 8-bit totals that restart at group 0,
                               and a ring of 4 that takes them after group 9
                               (P+31)
Lists          P+45 (slot 11)  Copy read for beats 2 to 5 in P+51 to P+54
============== =============== =============================================

The counts come from the clu_max output, one tree of adders a list for the
candidates and one for the isolated candidates. The count ring is read with
the flag ring's read pointer at the frame start, so beat 1 of a crossing
carries its own counts. The lists are copied with the list token of slot
11, because the merge list empties when the next crossing's group 0 passes
(P+47), and the next copy is taken at P+57. The words of the copy are
formatted as the cluster word of :doc:`interface`, with the suspect bit
from the record's bad bit and the reach register. The CRC is updated from
the beat on the pins with the parity rows of ``0xEDB88320``, which a
function computes at elaboration, as in tx.

APB timing
----------

In the setup clock the register block copies the address, the direction,
the write data and the strobes into registers and sets a decision flag for
the next clock. The APB inputs reach nothing else, apart from the phase
logic of ``s_apb_psel`` and ``s_apb_penable``, so every decode starts from
a flip-flop and not from the input delay of the pins. APB holds the inputs
through the access phase, so the copies stay equal to the bus until the
transfer completes.

The first clock of the access phase is the decision clock. In it the
block decodes the copies into the hit, the refusal and the write enable,
selects the read word, and registers them with ``s_apb_pready`` and
``s_apb_pslverr`` for the next clock. The clocks of an access are these:

================  =========================================  ==========================================
Clock             Register access                            Accepted spy memory access
================  =========================================  ==========================================
Setup             Copy the transfer                          Copy the transfer
Decision          Decode, select the read word               Decode, start the memory
Decision + 1      Complete, apply a write at the clock end   The macros read the row
Decision + 2                                                 Pick the word, merge a write into the row
Decision + 3                                                 Complete, write the merged row back
================  =========================================  ==========================================

A register read selects its word from the decode of the address copy.
The values are those of the setup clock, because the block copies status
into registers in every clock and the counters see their events and clears
one clock late. The spy registers copy the ring status, slot tags and valid
bits in every clock in the same way, and ``SPY_CTRL`` and ``SPY_PLAY``
change only when a write completes. Every block decodes the full address
and returns zero for a word it does not map, so a refused read is zero
without a gate, and the refusal decode stays out of the read data path.
The counter block splits the address copy into one-hot lines for the kind,
the upper two and the lower four bits of the lane, and selects each of the
168 lane counters with an AND of one line of each, which keeps the load on
the address copy small.

The shadow registers, ``SPY_CTRL``, ``SPY_PLAY`` and the spy commands
register their write selects from the decode of the decision clock. The
write enables of the completion clock then start from flip-flops, which
keeps the command decode out of the path to the spy capture enables.

``WIN_HEIGHT`` holds 3 bits a field, because every value in range fits in
them. The range check of a write compares each written 4-bit field with
its limits and gates the result with the field's strobe last. The held set
is always in range, so this equals a check of the merged value, and the
strobe copies, which fan out to every shadow register, reach the refusal
through one gate instead of through the compares.

``s_apb_pready`` is the AND of its register and ``rst_n``, so that no
transfer completes while the block is in reset. It is the only output with
a gate after its register.

A flag marks a transfer open from its setup clock until its
``s_apb_pready``, and reset clears it along with the decision flag. An
access phase that finds no open transfer had its setup phase before a
reset, and the master still holds it. The block answers it in the next
clock with ``s_apb_pready`` and ``s_apb_pslverr`` high and sets the open
flag, so it is answered once. It never sets the decision flag, so it
starts no spy memory access, applies no write and reads zero. Its detection
is one AND of ``s_apb_psel``, ``s_apb_penable`` and the flag, placed in
front of the ready and error registers.

Timing control to receivers
---------------------------

Besides the token, the TTC gives the receivers the phase, the expected
crossing number, a search enable, a flush and the drain end, all describing
the lane word that the receivers' entry register holds in that clock (the
pin word of the clock before).

=================== ================================================================
Signal              Behaviour
=================== ================================================================
``m_rx_phase``      Counts 0 to 11 while locked and through the drain after a resync;
                    rests at 0 while the block waits for a locking marker
``m_rx_xnum``       The crossing number of that slot; rests at 0 with the phase
``m_rx_search``     High in every clock of an issued crossing's slot and in the clock
                    of a locking marker
``m_rx_flush``      High in the clock of a locking marker only
``m_rx_drain_end``  High for the last clock of the drain (P+61) only, after which
                    the phase rests at 0; driven from a register
=================== ================================================================

The drain after a resync lasts until P+61 of the last issued crossing, the
last beat of its output frame (P+``SFJ_LATENCY``+22), so the phase runs on
while its lane frames and its output are still in flight.
The receivers decode their skew select, window, switch and header strobes
one clock ahead, from a predicted next phase: 0 after phase 11, after a
resting 0 without search and after the drain end, else the phase plus one.
The prediction is exact in every clock in which the receivers search,
including a relock in the first clock after the drain.

Unit interfaces
---------------

Tower vectors of a group are row-major: tower (k, c) of rows 4j to 4j+3 and
sector columns 0 to 27 sits at element ``k*28 + c``. Window vectors hold
columns 4 to 23 at element ``k*20 + (c-4)``, and candidate vectors hold the
core columns 6 to 21 at element ``k*16 + (c-6)``. Buses that cover the three
sizes place size s (0 for 5x5, 1 for 7x7, 2 for 9x9) in the most
significant position, at element ``s*N + i``. Cluster vectors hold the 64
core anchors of a group at element ``k*16 + (x-6)``, with k the anchor row
in the group, and buses that cover both lists place list l (0 for e/γ, 1
for τ) in the most significant position, at element ``l*64 + p``. The R
vector of clu_win holds anchor rows 4j-1 to 4j+4 and columns 5 to 22 at
element ``k*18 + (x-5)``, row k being anchor row 4j-1+k.

============== ==================================================================
Unit           Data out
============== ==================================================================
rx             aligned beat (2,688 bits), in which data beats of a zeroed lane are
               zero, and the flags of the 56 lanes
cond           conditioned ET (112 x 10), saturated and bad flags (112 each),
               central ET of columns 4 to 23 (80 x 10), seed-pass bits (3 x 80),
               EM and hadronic ET (112 x 10 each), EM and hadronic saturated and
               bad flags (112 each)
sat            ET table rows (112 x 17), saturated and bad counts (112 x 7 each),
               EM and hadronic table rows (112 x 14 each), central ET, seed bits
               and the four layer flags passed through
lbuf           per size and centre row, the bottom and top table rows (3 x 4 x 28
               of each table), central ET and seed bits of the window group
win            window sums (3 x 80 x 17), has-saturated and has-bad (3 x 80),
               central ET and seed bits
lmax           candidate bits (3 x 64), window sum and flags of each core position
sort.compact   16 slots per size (``SFJ_CS_*`` record)
pu             16 slots per size with ET_sub added (``SFJ_PS_*`` record)
cal            16 jets per size (``SFJ_JET_*`` record), slot order kept
sort.merge     running top 12 per size, best first, after each odd group
mht            per size MHTx and MHTy (3 x 33, two's complement), saturated flag
               (3), crossing number of the held result
tx             output frame
clu_win        R of 108 anchors (108 x 13), and for the 64 core anchors H2 (12),
               Ei and Hi (14 each), Ec (11), core EM saturated, core saturated and
               window bad
clu_max        per list and core anchor (2 x 64) the candidate bit, ET (13),
               isolated and saturated bits, and the window-bad bit of each anchor
               (64)
clu_sort       16 slots per list after the compactor (``SFJ_CR_*`` record), and
               the running top 12 per list, best first, after each odd group
clu_tx         cluster frame, and its beat number for the bound checker
============== ==================================================================

The bottom row selected by lbuf for size s and centre row c is
``min(c+H, 39)``, with H the active half height of the size. The top row is
``max(c-H, 0) - 1``, and row -1 reads as zero. While it selects for window
group j, lbuf holds the 17 rows from 4j-5 to 4j+11: its input group j+2,
groups j+1, j and j-1 and the last row of group j-2. Clipping keeps every
selected row inside rows 0 to 39 of the crossing, so a held row of the
crossing before or a flush slot is never selected. Centre rows -2, -1, 40
and 41 leave with central ET and seed bits zero.

The select of each bottom and top row is one-hot over the rows that some
window group and legal H can reach (at most six), and it is registered a
clock ahead. It is decoded from the slot of the input token plus one and
from the heights that the unit will hold in the next clock, so the output
register is fed by an AND-OR of the held rows alone. lbuf loads its active
heights from ``s_cfg_height`` with the input token that has ``valid``,
``first`` and ``swap`` set, so every slot of a crossing uses one height set.
win reads no group number and is unchanged.

lmax decides row group j (rows 4j to 4j+3) in the clock in which window
group j arrives. It keeps rows 2 and 3 of window group j-1 (rows 4j and
4j+1), and with window group j these hold the decided rows and every
neighbour within two rows. Pairs between the two kept rows are compared
from registers and every other pair on arrival. The pairs between rows
4j+2, 4j+3 and rows 4j+4, 4j+5 are held one clock longer, because the
decision on row group j+1 reads them again. A row group is decided only
when window groups j-1 and j come in consecutive clocks of one crossing.
Rows above row 0 and below row 39 are left out by the group number, not by
their seed bits.

pu forms the prefix P from the densities of the cond tap. Group j of a
crossing passes the cond tap at P+11+j, its densities are ready at
P+17+j, and the lower 14 bits of its prefix are in a register at P+20+j,
the upper bits a clock later. In clock P+22+j the prefix registers hold
rows 4j-7 to 4j+9, from the last three rows of group j-2 to the first two
of group j+2, and the active half height picks the bottom row
min(c+H, 39) and the top row max(c-H, 0) - 1 of every size and centre
row. The lower bits are differenced in that clock and the upper bits in
P+23+j, the ceiling of the pileup is registered at P+25+j, and the
compacted slots of group j are subtracted in that clock. Rows below row
39 are read from the two flush slots, which keep row 39, and rows above
row 0 from the slots ahead of group 0, which are cleared.

pu keeps two copies of the half heights. The first loads from the
cond-tap token with ``valid``, ``first`` and ``swap`` set (P+11), like the
cap. The upper bits of group 9 are differenced until P+20 of the next
crossing, so the differences read a second copy, which takes the first
when slot 0 reaches the differences and holds it from P+22.

The compactor takes candidate bits only in a clock whose token carries a
group. Candidates that lmax or clu_max still holds from before a reset are
dropped in this way, so every valid slot leaves with a group token.

Storage
-------

Deskew buffers, the line buffer, the lmax row buffer, the rows held by
clu_win, the flag and count rings and the active configuration copies are
flops. Only the spy memories exceed 4,096 bits. They sit behind the RAM
wrapper (``sfj_ram_sp``), which places one macro of 128 words of 64 bits
for every 64-bit column, and use 96 of the 128 rows.

============ ============ ======== ===============================================
Memory       Row          Macros   Content of a row
============ ============ ======== ===============================================
Input spy    2,688 bits   42       Aligned beat of the 56 lanes
Output spy   512 bits     8        Jet beat in bits 255:0, cluster beat in
                                   bits 511:256
============ ============ ======== ===============================================

The 50 macros are placed one 64-bit column at a time. Each input macro has
its own copy of the enable, write and address registers, because one
register cannot drive the pins of every column within the clock. The output
row is written with the valid and beat number of the jet frame, which equal
those of the cluster frame. The input rows fill the 8 kB pages 1 to 6 of
the register map and the output rows page 7, so the page alone keeps an
input row below 96.

Merger
------

``sfj_merge`` is a separate top level made of five units. Its ports and
rules are in the merger part of :doc:`interface`.

.. code-block:: text

   ports[4] -> merge_rx (entry registers, delay lines, slot, vote, frame CRC) -+-> merge_sort (one network, five lists a slot) -----+
                   ^                                                          +-> merge_sum (sums, counts, MHT, one rounding) -----+-> merge_tx -> out
                   | DELAY                                                    +-> slot status ----------------------------------+
   APB <-> merge_csr (ID, CTRL, STATUS, DELAY, OFFSET, counters) <- slot status

Times are in clocks after S, the clock in which the delayed streams present
beat 0 at the pins (the pin clock of a port with ``DELAY`` 0). The entry
registers hold pin beat b in S+b+1, and the delay line is a tap select
behind them, so the slot logic sees delayed beat b in S+b+1 and the ``DELAY``
register's value of that same clock.

==================== ======================================================= ===================
Unit output          Content                                                 Clock
==================== ======================================================= ===================
rx beat              beat b of the four ports, zeroed where not included     S+b+2
                     or valid low, with the included mask
rx cluster beat      cluster beat b of the four ports, zeroed where the      S+b+2
                     cluster frame is not included or valid low
rx slot status       present, excluded, bad, halo, crossing, offsets, and    pulse in S+14
                     the present, excluded and bad cluster frames
sort list            merged list of size s, suspect applied                  pulse in S+16+2s
sort cluster list    merged cluster list l (0 e/γ, 1 τ), suspect applied     pulse in S+17+2l
sum sums and counts  23-bit ET sums, 10-bit jet and cluster counts           pulse in S+6
sum vectors          rounded MHTx and MHTy, saturated flags                  pulse in S+14
csr registers        ``STATUS``, counters and offsets of the slot            written in S+16
tx output            merged jet and cluster beat b                           S+16+b
==================== ======================================================= ===================

Each output of a unit is a register that holds its value until the next
pulse of the same kind, so the frame of one slot never needs a second copy
while the next slot arrives.

Unit interfaces
~~~~~~~~~~~~~~~

=============== ============================================================================
Unit            Ports besides ``clk`` and ``rst_n``
=============== ============================================================================
merge_rx        in: ``s_in_data``, ``s_in_valid``, ``s_in_first``, ``s_clu_data``,
                ``s_clu_valid``, ``s_clu_first``, ``s_cfg_delay`` (3 bits a port); out:
                ``m_beat_valid``, ``m_beat_index``, ``m_beat_data`` (1024), ``m_included``,
                ``m_clu_beat_data`` (1024), ``m_clu_included``, ``m_status_valid``,
                ``m_status_present``, ``m_status_excluded``, ``m_status_bad``,
                ``m_status_halo``, ``m_status_xnum``, ``m_status_offset_valid``,
                ``m_status_offset`` (4 bits a port), ``m_status_clu_present``,
                ``m_status_clu_excluded``, ``m_status_clu_bad``
merge_sort      in: rx beat, rx cluster beat, ``s_status_valid``, ``s_status_bad``,
                ``s_status_clu_bad``; out: ``m_list_valid``, ``m_list_size``, ``m_list``
                (12 merged jet words), ``m_clu_list_valid``, ``m_clu_list_kind``,
                ``m_clu_list`` (12 merged cluster words)
merge_sum       in: rx beat, rx cluster beat; out: ``m_sums_valid``, ``m_etsum`` (3 x 23),
                ``m_count`` (12 x 10, index 4s+k), ``m_mht_valid``, ``m_mht_x``, ``m_mht_y``
                (3 x 26), ``m_mht_sat`` (3), ``m_clu_count`` (4 x 10)
merge_tx        in: rx beat, rx cluster beat, rx slot status, sort lists, sum outputs; out:
                ``m_out_data``, ``m_out_valid``, ``m_out_first``, ``m_clu_data``,
                ``m_clu_valid``, ``m_clu_first``
merge_csr       in: APB, rx slot status; out: APB, ``m_cfg_delay`` (the ``DELAY``
                registers)
=============== ============================================================================

Merger units
~~~~~~~~~~~~

``sfj_merge_rx`` holds each port's entry register and a line of 7
registers behind it (``sfj_merge_rx_delay``), and a tap select by the
port's ``DELAY`` value, so tap 0 is the entry register itself. The start
decision, the crossing vote and the zeroing of the words of ports that are
not included, or whose valid is low, share the clock after the tap and
load the beat register, which doubles as the slot state. The vote gives
each crossing number a leader, the lowest port that carries it, and a
leader loses to another with more support, or with equal support and a
lower port, which one subtraction of the two supports decides. Each port's
CRC runs one clock behind the beat register through ``sfj_merge_crc``, a
balanced parity tree per state bit built from a table that a function
computes at elaboration. The seed is loaded behind beat 11 and while idle,
so no select sits in front of the trees. The status registers load from
the CRC, the beat-11 word and the slot registers in S+13.

The cluster stream of each port has an entry register and delay line of
its own with the same tap select, so ``DELAY`` moves both frames of a port
together. The cluster words are zeroed and registered with the jet words,
so cluster beat b is on ``m_clu_beat_data`` in S+b+2, beside jet beat b,
and a second set of CRC trees checks them one clock behind. A cluster
frame is included when its jet frame is included and it carries the jet
frame's own crossing number, which for an included jet frame is the merged
one. The number compare therefore runs beside the vote, and only one AND
gate follows the vote on the way to the cluster zeroing. The cluster
present, excluded and bad flags load with the jet status. A cluster beat 0
inside a slot is taken as a plain word and keeps no offset.

Note that a cluster frame must start in the clock of its own jet frame.
One that starts a clock earlier or later is absent for the slot, and
``DELAY`` cannot realign it because it moves both streams. The ``DELAY``
select drives the taps of both lines, two 256-bit words a port, and in
``make synth TOP=sfj_merge_rx`` the slowest path of the unit runs from it
into the cluster beat register.

``sfj_merge_sort`` feeds one network five sets a slot, one a clock from
rx beat 3 to rx beat 7, in this order: jet size 0, the e/γ list, jet size
1, the τ list and jet size 2. A jet size starts in the clock of its odd
list beat, with the used fields of the even beat kept from the clock
before. The cluster beats are held in two registers, one loaded on every
even beat and one on every odd beat, so the e/γ list (cluster beats 2 and
3) is complete in the clock of beat 4 and the τ list (beats 4 and 5) in
that of beat 6. A select in front of the network takes the cluster entries
on even beats. The key conversion, the select, the first merge level and
the order check of each list (11 comparisons a port) share the start
clock, and the one order check serves every set.

A cluster entry is given the jet key {valid, ET, 63 - η, 63 - φg}, with its
13-bit ET zero-extended to the 14 bits of the jet field, so the same
comparators order both kinds. Every entry carries three data bits through
the network: saturated, suspect and isolated, which is zero for jets. The
side bits carry the set's kind and its order flag.

The network (``sfj_merge_net``) runs the two first merges side by
side and then the third, each as a first level of 8 compares and
half-cleaners at distances 8, 4, 2 and 1 pruned to the positions that the
later levels read (8, 8, 6 and 6 compare-exchanges), so 10 levels of one
clock and 108 compare-exchanges in all. An entry's port is read back from
the top two bits of its inverted global column, so no port field travels
with it. Empty entries enter with their other bits and are cleared beside
the first compare. The last stage applies the suspect bit, from the jet
or the cluster bad ports of the slot, and forms the merged word in the
list register of its kind, which holds it until the next list of that
kind. Every comparator is the borrow of one subtraction, built as a
parallel prefix (``sfj_merge_net_below``).

``sfj_merge_sum`` adds the ET sums and counts as two pairs and then their
halves. The vectors of x and y share one pipeline a clock apart: two
carry-save levels compress the four sign-extended fields, the next clock
adds the 10 fraction bits and decides the rounding, and a third carry-save
level folds the fraction carry and the rounding bit into the quotient
words before their 26-bit addition. The four cluster counts of lane 0 of
cluster beat 1 are added in the same two steps as the jet counts, so
``m_clu_count`` updates with ``m_sums_valid``.

``sfj_merge_tx`` copies the lane flags of beat 0 at the status pulse,
because the next slot's beat 0 arrives in that clock, and takes the lists
from the sort unit as they come, keeping entries 8 to 11 of each size in a
register of their own. The output CRC is updated from the beat on the
pins, and the CRC of beat 11 takes the zero beat 10 as one step of the
state after beat 9.

The cluster frame is assembled in ``sfj_merge_tx_clu`` from the same beat
enables, with output registers and a CRC of its own, so it leaves in the
clocks of the jet frame. The EM and hadronic lane flags of cluster beat 0
are kept apart for beats 0 and 6 and copied at the status pulse like the
jet flags. The sort unit holds each cluster list from its pulse until the
next one, which covers both beats of the list, so the lists are read
directly and need no register in tx. Beats 7 to 9 are stepped through the
CRC on the pins like any other beat, and beat 10 is taken ahead as in the
jet frame.

``sfj_merge_csr`` copies the request in the setup clock, decides in the
first access clock and answers in the second. In the setup clock it
samples, for every register group, the word of the addressed port, and it
picks the group in the decision clock, so a read still returns the values
of its setup clock while the select before the sampling registers stays
four words wide. An access phase held through a reset is answered with an
error from an open flag, as in the register block. The slot status of both
frames is copied at the rx pulse and written two clocks later, in S+16,
together with the jet and cluster counters and the offsets.
