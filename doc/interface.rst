Interface specification
=======================

sandflat-jf finds jets, electrons, photons and τ leptons in a sector of 28
by 40 calorimeter trigger towers. For every bunch crossing it receives 56
lane frames, the electromagnetic (EM) and the hadronic layer of each sector
column, and sends two output frames a fixed 39 clocks after the crossing's
nominal trailer. The jet frame holds the twelve leading jets at each of
three window sizes (5, 7 and 9 towers wide, each of a programmable height),
their pileup-subtracted and calibrated transverse energies, per-size sums,
counts and missing-HT vectors, the lane error flags and a CRC. The cluster
frame holds the twelve leading e/γ and τ candidates, found on the two
layers apart, their counts, the lane error flags and a CRC. The block runs
on one 480 MHz clock, twelve clocks per 25 ns crossing, and never applies
back-pressure.

This page is the reference for integrating and verifying the block. Every
rule that decides a bit of the output frame or a register is given here.

Ports
-----

All ports are synchronous to the rising edge of ``clk``. Lane words, the
orbit marker and the swap enable are registered on entry. All outputs are
driven from registers, and ``s_apb_pready`` is also held low in every clock
in which ``rst_n`` is low.

==================== ====== ===== ===============================================
Port                 Width  Dir   Description
==================== ====== ===== ===============================================
``clk``              1      in    480 MHz clock
``rst_n``            1      in    Synchronous reset, active low
``s_lane_data``      2688   in    56 lane words of 48 bits; lane i at bits
                                  ``48*i+47 : 48*i``
``orbit_marker``     1      in    Orbit marker, high for one clock
``swap_enable``      1      in    Allows a requested configuration swap
``m_out_data``       256    out   Output beat; lane l at bits ``64*l+63 : 64*l``
``m_out_valid``      1      out   High for the 12 beats of every output frame
``m_out_first``      1      out   High on beat 0 of every output frame
``m_clu_data``       256    out   Cluster frame beat; lane l at bits
                                  ``64*l+63 : 64*l``
``m_clu_valid``      1      out   High for the 12 beats of every cluster frame
``m_clu_first``      1      out   High on beat 0 of every cluster frame
``s_apb_psel``       1      in    APB4 select
``s_apb_penable``    1      in    APB4 enable
``s_apb_pwrite``     1      in    APB4 write
``s_apb_paddr``      16     in    APB4 byte address; bits 1:0 are ignored
``s_apb_pwdata``     32     in    APB4 write data
``s_apb_pstrb``      4      in    APB4 write strobes
``s_apb_pprot``      3      in    APB4 protection, ignored
``s_apb_pready``     1      out   APB4 ready
``s_apb_prdata``     32     out   APB4 read data
``s_apb_pslverr``    1      out   APB4 error
==================== ====== ===== ===============================================

In this page a clock is named by the rising edge that ends it, and a signal
"in clock t" is the value sampled at that edge.

Timing frame
------------

The block counts a phase from 0 to 11 and a crossing number from 0 to
``ORBIT_LEN`` - 1, wrapping to 0. After reset the block is unlocked. The
first orbit marker locks it, including a marker in the first clock after
reset: the clock of that marker is phase 0 of crossing 0. The crossing
counter then wraps by itself at ``ORBIT_LEN`` (3,564 after reset), and the
orbit counter counts the wraps.

While locked, a marker is expected in phase 0 of crossing 0. A marker in any
other clock is counted in ``MARKER_ERRORS`` and otherwise ignored: the phase
and the crossing number never change. A missing marker changes nothing.
Only reset or a resync changes the numbering.

The slot of crossing n is the 12 clocks from its phase 0 (clock P) to its
phase 11 (clock P+11). P+11 is the crossing's nominal trailer, the clock in
which a lane with zero skew presents its trailer.

Latency
~~~~~~~

Beat 0 of crossing n's output frame is on the output pins in clock P+50,
39 clocks after the nominal trailer, and beats 1 to 11 follow in the next
clocks. The cluster frame of the crossing is sent in exactly the same
clocks, so ``m_clu_valid`` equals ``m_out_valid`` and ``m_clu_first``
equals ``m_out_first`` in every clock. The latency is the same for every crossing, whatever the data,
lane errors, register accesses, swaps or window heights. Output frames of
consecutive crossings are back to back. ``LATENCY`` reports the value
measured by the block from the nominal trailer to beat 0.

Resync
~~~~~~

Writing ``CTRL.RESYNC`` stops the block at a crossing boundary. The crossing
whose slot is in progress is the last one issued, and it is processed and
sent in full. The block then reports ``STATUS.RESYNCING``, ignores orbit
markers (without counting them) until that crossing's output frame has
left, and relocks on the next orbit marker, whose clock becomes phase 0 of
crossing 0. A frame that a receiver had entered is dropped at relock. A
pending swap stays pending through a resync. Writing ``CTRL.RESYNC`` while
already resyncing or unlocked has no effect.

In exact terms, let t be the clock in which the ``RESYNC`` write completes.
The last crossing issued is the one whose slot contains clock t+1. With P
the first clock of that slot, markers up to and including clock P+61 (the
last beat of its output frame) are ignored, and the first marker in P+62
or later relocks the block.

Lane frames
-----------

Each lane presents one 48-bit word every clock. There is no valid signal. A
lane frame is 12 consecutive words.

====== ============================================================================
Word   Content
====== ============================================================================
0      Header: bits 47:40 are ``8'hA5``, bits 11:0 the crossing number, bits 39:12
       reserved (sent as zero, ignored)
1-10   Data word k holds the towers of rows 4(k-1) to 4(k-1)+3 of the lane's column;
       row 4(k-1)+m is in bits ``12*m+11 : 12*m``
11     Trailer: bits 47:40 are ``8'h5A``, bits 31:0 the CRC, bits 39:32 reserved
====== ============================================================================

A tower is 12 bits: ET in bits 9:0 in steps of 0.5 GeV (``10'h3FF`` means
saturated), the bad-channel bit in bit 10 and a spare in bit 11, which is
ignored. Lane i (0 to 27) carries the EM layer of sector column i, and lane
28+i its hadronic layer. Columns 6 to 21 form the core, and columns 0 to 5
and 22 to 27 the halo. Every lane is received, checked, zeroed and counted
on its own, so a column can lose one layer and keep the other.

The CRC is the CRC-32 of zlib (reflected Ethernet polynomial ``0xEDB88320``,
initial value and final inversion ``0xFFFFFFFF``) over words 0 to 10, 66
bytes in all, each word sent least significant byte first.

Skew
~~~~

A lane's header for crossing n may arrive in phases 0 to 6 of crossing n's
slot. The phase is the lane's skew for that crossing. It may change from one
crossing to the next. The integrator delays the orbit marker so that the
earliest lane has skew 0.

Receiver
~~~~~~~~

Each lane has a receiver that is either searching or inside a frame. While
searching in phases 0 to 6 of an issued crossing's slot, it enters a frame
at the first word whose bits 47:40 are ``8'hA5`` and whose bits 11:0 equal
the crossing number. It then takes the next 11 words as the frame, whatever
they hold, and searches again from the following clock. Words outside
phases 0 to 6 are never taken as headers.

A lane that enters no frame by the end of phase 6 is zeroed for that
crossing. It is flagged crossing mismatch when any word in phases 0 to 6
carried ``8'hA5`` in bits 47:40, even a word taken as part of an earlier
frame, and missing header otherwise. A zeroed lane
delivers ten data words of zero to the datapath. A skew that drops by d
clocks from one crossing to the next puts the new header inside the old
frame, so the new crossing is normally lost.

On the trailer the receiver checks the marker and compares the CRC. A wrong
trailer marker or CRC flags the lane bad CRC. A bad CRC arrives after the
data has been used, so it zeroes nothing. A zeroed lane is never flagged
bad CRC.

Each flag is counted in the lane's counter and reported in the output frame
of the crossing.

Processing
----------

Conditioning
~~~~~~~~~~~~

Each tower position has an EM and a hadronic layer, with raw ET e and h.
The jet path works on one tower per position, made from both layers.

* A position whose mask bit is set becomes ET 0 with its flags clear, in
  the jet tower and in both layers.
* The jet tower's sum is e + h. An unmasked jet tower whose sum is below
  ``NOISE_THR`` becomes ET 0. Otherwise its ET is the sum, limited to 1023.
* An unmasked jet tower is saturated when e or h is ``10'h3FF`` or the sum
  is 1023 or more. Its ET stays as above.
* An unmasked jet tower is bad when either layer has the bad-channel bit
  set. Its ET is used.

Every threshold is at most 1023, so comparing a threshold with the sum
gives the same result as comparing it with the limited ET. With the
hadronic layer at zero, the jet tower is the EM tower conditioned as in
revision 3.

The cluster path works on each layer apart.

* An unmasked EM tower with e below ``NOISE_EM`` becomes ET 0, and an
  unmasked hadronic tower with h below ``NOISE_HAD`` becomes ET 0.
* A layer's tower is saturated when its raw ET is ``10'h3FF`` and bad when
  its bad-channel bit is set, whether or not the noise cut zeroed its ET.

Later stages use only conditioned ET and these flags.

Windows
~~~~~~~

For size s the half width is h = s+2, so sizes 0, 1 and 2 are 5, 7 and 9
columns wide. Each size also has a half height H, set by its field of
``WIN_HEIGHT`` from h up to 6. The window of size s at centre row c and
column x covers rows ``max(c-H, 0)`` to ``min(c+H, 39)`` and columns x-h to
x+h, so away from the η edges it is 2h+1 columns by 2H+1 rows. After reset
H = h for every size, so the windows are square and the block sends the
frames of revision 2. This page names the sizes 5x5, 7x7 and 9x9 after
these square windows.

The window sum W is the exact sum of the conditioned ET in the window.
has-saturated and has-bad tell whether the window holds a saturated or a
bad tower. The block computes W through a summed-area table held modulo
2^17, which is exact because the largest window, 9 by 13 towers, sums to
at most 117 x 1023 = 119,691 < 2^17.

Local maxima
~~~~~~~~~~~~

Positions are ordered in raster order: (c1, x1) is earlier than (c2, x2)
when c1 < c2, or c1 = c2 and x1 < x2. The key of a position is the pair
{W, central ET}, compared as W first, then the conditioned ET of the centre
tower.

A position passes the seed of size s when its central conditioned ET is at
or above ``SEED_THR[s]``. A core position (c, x), x in 6 to 21, is a
candidate of size s when it passes the seed and its key is strictly greater
than that of every earlier seed-passing neighbour and at least equal to that
of every later seed-passing neighbour, where the neighbours are the 24
positions (c+dc, x+dx) with dc and dx each from -2 to 2, other than (c, x)
itself. Neighbours outside rows 0 to 39 do not exist. Neighbours that fail
the seed impose nothing.

The neighbours are those within 2 rows whatever the window height. So two
candidates of one size are never within 2 rows and 2 columns of each
other, a plateau of equal keys yields only its first position in raster
order, and no group of four rows holds more than 12 candidates.

A window cut by an η edge lies inside the window of the next row inward.
For a size with half height H this edge band is rows 0 to H-1 and 40-H to
39. For c in 0 to H-1 the window at (c+1, x) holds the window at (c, x) and
one more row, row c+H+1. For c in 40-H to 39 the window at (c-1, x) holds
the window at (c, x) and row c-H-1. W at (c, x) is therefore at most W at
its inward neighbour, and equal exactly when that one row holds no
conditioned ET in columns x-h to x+h. When that row is empty the central ET
decides the tie under the rule above, and a jet in the band that wins it is
reported, other neighbours permitting. The jet is lost to its inward
neighbour when that row holds any energy and the neighbour passes the seed.
A neighbour that fails the seed imposes nothing, so a jet in the band whose
inward neighbours all fail the seed is reported whatever that row holds.
Letting only seed-passing neighbours compete keeps such jets, because under
pileup every row holds energy and an inward neighbour without a seed would
otherwise always win. The square windows (H = h) have the same band.

Pileup
~~~~~~

For each row r of the crossing, let N(r) be the number of the 28 towers of
the row whose conditioned ET is below ``PU_CAP``, and S(r) the sum of their
conditioned ET. With ``PU_CAP`` = 0, N(r) is 0 for every row.

The reciprocal table holds R(n) = floor((2^27 / n + 1) / 2), which is
2^26/n rounded to the nearest integer, for n = 1 to 28. R(1) is 2^26 and
every value fits 27 bits.

The density is ρ(r) = floor(S(r) * R(N(r)) / 2^12), an unsigned number with
14 fraction bits, and ρ(r) = 0 when N(r) = 0. Its prefix is
P(r) = ρ(0) + ... + ρ(r), with P(-1) = 0, exact.

The pileup of the window of size s at centre row c is
U = (2h+1) * (P(b) - P(t)), with b = min(c+H, 39) and t = max(c-H, 0) - 1,
where H is the half height of size s in the crossing's configuration. The
factor 2h+1 is the width of the window in columns. The subtracted ET is
ET_sub = max(0, W * 2^14 - U), exact, with 14 fraction bits (31 bits in
all, because U stays below 9 x 13 x 1023 x 2^14 < 2^31).

Calibration
~~~~~~~~~~~

The η bin of a candidate in row c is floor(c / 4), 0 to 9. The ET bin is
the number of the seven edges ``ET_EDGE[s][0..6]`` that are at or below the
raw window sum W, 0 to 7. The edges are used as written and are meant to
be ascending. The coefficient C = ``COEF[s][η bin][ET bin]`` is an unsigned
12-bit number with 10 fraction bits.

The calibrated ET, in steps of 0.25 GeV, is ET_sub * C / 2^23 (the product
ET_sub * C has 24 fraction bits, and the factor 2 converts 0.5 GeV to
0.25 GeV steps). It is rounded once, to the nearest integer with ties to
even. A result above 16383 becomes 16383 and sets the jet's saturated
flag. A jet's saturated flag is this overflow or has-saturated.

With the reset values (C = 1.0 everywhere and ``PU_CAP`` = 0) the calibrated
ET is 2W, saturated at 16383.

Suspect jets
~~~~~~~~~~~~

A jet of size s at column x is suspect when its window holds a bad tower,
or when the EM or the hadronic lane of any column from x-h-2 to x+h+2 was
zeroed (missing header or crossing mismatch) or flagged bad CRC in this
crossing. The column range is
the reach of the local-maximum decision, which compares windows up to two
columns beyond the jet's own.

Lists
~~~~~

For each size the output carries the 12 candidates of the crossing with the
highest calibrated ET, best first. Equal ET goes to the lower row, then the
lower column. Fewer than 12 candidates leave the remaining entries empty.

Sums and counts
~~~~~~~~~~~~~~~

For each size the frame carries the sum of the calibrated ET of every
candidate of the crossing whose ET is at or above ``SUM_THR[s]``, and for
k = 0 to 3 the number of candidates whose ET is at or above
``CNT_THR[s][k]``. These cover all candidates, not only the 12 listed. A
crossing has at most 84 candidates per size, so the sum (21 bits) and the
counts (8 bits) never overflow.

Missing HT
~~~~~~~~~~

For each size the frame carries the negative vector sum of the calibrated
ET of the jets that the ET sum counts, that is every candidate of the
crossing whose calibrated ET is at or above ``SUM_THR[s]``. The direction
of a jet comes from its column through two tables, ``MHT_COS[c]`` and
``MHT_SIN[c]``, with one entry for each core column 6 + c (c = 0 to 15).
An entry is a 12-bit two's complement number with 10 fraction bits, from
-2.0 (``0x800``) to 2047/1024 (``0x7FF``).

Let colsum[c] be the sum of the calibrated ET (0.25 GeV steps) of the
counted candidates of size s in column 6 + c. A column holds at most 14
candidates of one size in a crossing, so colsum[c] is at most 229,362 and
needs 18 bits, unsigned. The vector sums are

* MHTx = -(colsum[0] * MHT_COS[0] + ... + colsum[15] * MHT_COS[15])
* MHTy = -(colsum[0] * MHT_SIN[0] + ... + colsum[15] * MHT_SIN[15])

with every table entry read as a signed number. They are exact integers in
units of 0.25 GeV / 1024 (10 fraction bits in 0.25 GeV steps) and are sent
as 33-bit two's complement numbers, which never overflow. The block does
not round them, so that the vectors of several instances can be added
exactly and rounded once.

The missing-HT saturated flag of size s is set when any counted candidate
of size s carries the jet saturated flag (see `Calibration`_). It applies
to the ET sum and the missing HT of that size alike. The flag is sent from
reset, whatever the tables hold, and with the tables at their reset value
of zero MHTx and MHTy are zero.

Each instance covers only its own 16 core columns, so the missing HT of a
detector is the sum of the vectors of its instances.

Clusters
~~~~~~~~

e/γ and τ candidates are found on the conditioned EM and hadronic layers
apart from the jet path. They are neither pileup-subtracted nor
calibrated, and their ET is in steps of 0.5 GeV.

A cluster position is an anchor (r, x), the lower-row, lower-column tower
of a 2 by 2 core: rows r and r+1, columns x and x+1. Its window is the 4 by
4 block of rows r-1 to r+2 and columns x-1 to x+2. Towers of rows outside 0
to 39 read as zero. The block decides anchors of rows 0 to 39 and core
columns 6 to 21. Anchors of columns 5 and 22 are not decided, but they
exist as neighbours, because the halo holds their towers.

=============== ========================================================= =====
Quantity        Definition                                                Bits
=============== ========================================================= =====
E2, H2          Conditioned EM and hadronic ET of the core                12
R               E2 + H2                                                   13
Ei, Hi          EM and hadronic ET of the window minus that of the core   14
Ec              Largest of the four EM sums of two core towers: each row
                (r, x)+(r, x+1) and (r+1, x)+(r+1, x+1), and each column
                (r, x)+(r+1, x) and (r, x+1)+(r+1, x+1)                   11
Tc              Ec + H2                                                   13
=============== ========================================================= =====

The neighbours of an anchor are the anchors of rows r-1 to r+1 and columns
x-1 to x+1 other than itself. Neighbours outside rows 0 to 39 do not exist.
An anchor is an RoI when R is at least ``ROI_THR``, R is strictly greater
than the R of every earlier neighbour (a lower row, or the same row and a
lower column) and at least equal to that of every later neighbour. A lone
tower gives the four anchors whose cores hold it the same R, and only the
earliest of them is an RoI. Two RoIs are therefore never neighbours, and a
group of 4 anchor rows by 16 core columns holds at most 16 RoIs. The core
of an anchor in row 39 lies inside the core of the anchor above it in row
38, which is an earlier neighbour, so no anchor of row 39 is an RoI. A
deposit in row 39 is reported by an anchor of row 38.

An RoI is an e/γ candidate when Ec is at least ``EG_THR`` and H2 is at most
``EG_HAD_VETO``. It is isolated when Ei is at most ``EG_EM_ISO`` and Hi is
at most ``EG_HAD_ISO``. Its ET is Ec. An RoI is a τ candidate when Tc is at
least ``TAU_THR``, and isolated when Ei is at most ``TAU_EM_ISO``. Its ET
is Tc. An RoI can be both.

An e/γ candidate is saturated when an EM tower of its core is saturated,
and a τ candidate when a tower of its core is saturated in either layer. A
candidate is suspect when either layer has a bad tower in its window, or
when the EM or the hadronic lane of any column from x-1 to x+2 was zeroed
or flagged bad CRC in this crossing.

For each list (e/γ and τ) the cluster frame carries the 12 candidates of
the crossing with the highest ET, best first. Equal ET goes to the lower
row, then the lower column. It also carries four counts over every
candidate of the crossing, not only the 12 listed: e/γ, isolated e/γ, τ and
isolated τ. A crossing has at most 160 candidates in each list, so 8 bits
hold every count.

Several instances
~~~~~~~~~~~~~~~~~

Adjacent instances share halo columns through duplicated links. When both
receive identical data on the shared columns of both layers and use the
same configuration, a jet centred in a core column and a cluster anchored
in a core column are each reported by exactly one instance, because every
decision about a core position reads only columns within 6 of it. The ET may differ, because each instance takes the row
density over its own 28 columns. When one instance zeroes or sees a bad CRC
on a shared column, every jet whose reach touches that column is flagged
suspect. To keep the configuration identical, drive ``swap_enable`` of all
instances from one source (see `Configuration swap`_).

Output frame
------------

Every frame is 12 beats of four 64-bit lanes. Unused bits are zero.

====== ====== ========== ========================================================
Beat   Lane   Bits       Content
====== ====== ========== ========================================================
0      0      11:0       Crossing number
0      1      59:0       Missing-header flags, bit i for EM lane i and bit
                         32+i for hadronic lane 28+i (i = 0 to 27)
0      2      59:0       Crossing-mismatch flags, placed the same way
0      3      59:0       Bad-CRC flags, placed the same way
1      s      20:0       ET sum of size s (s = 0, 1, 2)
1      s      39:32      Count at ``CNT_THR[s][0]``
1      s      47:40      Count at ``CNT_THR[s][1]``
1      s      55:48      Count at ``CNT_THR[s][2]``
1      s      63:56      Count at ``CNT_THR[s][3]``
2-7    all    all        Jet lists, see below
8      s      32:0       MHTx of size s, two's complement (s = 0, 1, 2)
8      s      63         Missing-HT saturated flag of size s
9      s      32:0       MHTy of size s, two's complement
10     all    all        Zero
11     0      31:0       CRC-32
====== ====== ========== ========================================================

Entry i (0 to 11, best first) of size s is the 32-bit jet word in beat
2 + 2s + floor(i/8), lane floor((i mod 8)/2), bits 31:0 for even i and
63:32 for odd i. Lanes 2 and 3 of beats 3, 5 and 7 are zero.

====== ====================================================
Bits   Jet word field
====== ====================================================
13:0   Calibrated ET, 0.25 GeV steps
19:14  η, the centre row 0 to 39
24:20  φ, the sector column 6 to 21
25     Saturated
26     Suspect
27     Valid
31:28  Zero
====== ====================================================

Lane 3 of beats 8 and 9, and bits 62:33 of their other lanes, are zero.
An empty entry is all zero. A listed candidate has the valid bit set, even
when its calibrated ET is 0.

The CRC is zlib's CRC-32 over the 352 bytes of beats 0 to 10, taken beat by
beat, lane 0 to 3 within a beat, least significant byte first within a
lane.

``m_out_valid`` is low, and ``m_out_data`` zero, whenever no frame is sent.

Cluster frame
-------------

The cluster frame has the jet frame's 12 beats of four 64-bit lanes, its
clocks and its CRC rule. Unused bits are zero.

====== ====== ========== ========================================================
Beat   Lane   Bits       Content
====== ====== ========== ========================================================
0      all    all        As beat 0 of the jet frame (crossing number, flags)
1      0      7:0        Count of e/γ candidates
1      0      15:8       Count of isolated e/γ candidates
1      0      23:16      Count of τ candidates
1      0      31:24      Count of isolated τ candidates
2-3    all    all        e/γ list
4-5    all    all        τ list
6-10   all    all        Zero
11     0      31:0       CRC-32
====== ====== ========== ========================================================

Entry i (0 to 11, best first) of list l (0 for e/γ, 1 for τ) is the 32-bit
cluster word in beat 2 + 2l + floor(i/8), lane floor((i mod 8)/2), bits
31:0 for even i and 63:32 for odd i. Lanes 2 and 3 of beats 3 and 5 are
zero.

====== ====================================================
Bits   Cluster word field
====== ====================================================
12:0   ET, 0.5 GeV steps (Ec for e/γ, Tc for τ)
18:13  η, the anchor row 0 to 39
23:19  φ, the anchor column 6 to 21
24     Isolated
25     Saturated
26     Suspect
27     Valid
31:28  Zero
====== ====================================================

An empty entry is all zero. The CRC is zlib's CRC-32 over the 352 bytes of
beats 0 to 10, in the order of the jet frame. ``m_clu_valid`` is low, and
``m_clu_data`` zero, whenever no frame is sent.

Configuration swap
------------------

The thresholds, including the noise and cluster thresholds of the layers,
the mask, the ET edges, the coefficients, the missing-HT tables and the
window heights are double-buffered. APB reads
and writes the shadow copy, and the datapath uses an active copy. Setting ``CTRL.SWAP_REQ`` makes a swap pending. The swap
happens at the first orbit marker that is in phase 0 of crossing 0 (or
locks the block) while ``swap_enable`` is high in the same clock. That
crossing 0 and every later one use the new copy in every stage, and no
crossing ever mixes the two copies.

A ``SWAP_REQ`` write that completes in clock M-1 or earlier is pending at
a marker in clock M. Let M be the clock of the swapping marker.
``STATUS.SWAP_BUSY`` is high for 48 clocks, from M+2 to M+49. A shadow
write whose decision clock falls in that window, so that it completes in
M+3 to M+50, ends with PSLVERR and has no effect. A shadow write that
completes in M+2 or earlier joins the swap. The pending bit clears at M+2.
Software sets all instances' requests first and then raises their common
``swap_enable``, away from a marker, so that every instance swaps at the
same marker.

Registers
---------

Every register is 32 bits wide. Reads of unused bits return zero. A write
updates only the bytes whose strobe is set.

Every access has at least one wait state. The block copies the address,
the direction, the write data and the strobes in the setup clock, and
decides in the first clock of the access phase, from those copies, whether
the access hits the map, whether it is refused and what a write does. That
clock is the access's decision clock. A register access then completes in
the second clock of its access phase: ``s_apb_pready`` is low in the
decision clock and high, with ``s_apb_prdata`` and ``s_apb_pslverr``, in
the next. An accepted spy memory access has exactly three wait states,
reads and writes alike, because the memory is started from the decision
clock and a write reads the 64-bit memory row, merges the strobed bytes and
writes it back. Every other access, including one that ends with PSLVERR,
has one wait state.

=========================================== ===========
Access                                      Wait states
=========================================== ===========
Read or write of a register                 1
Read or write of an unmapped address        1
Accepted spy memory read or write           3
Refused spy memory read or write            1
=========================================== ===========

A write takes effect in the clock in which it completes, so the register
holds the new value from the next clock on. Every rule below that counts
clocks from a write counts them from the clock in which it completes. A
refusal that depends on the state of the block (``STATUS.SWAP_BUSY``, the
spy state) uses the state in the decision clock, the clock before
completion.

An access ends with PSLVERR and has no effect, and a read returns zero, in
these cases:

* an address that is not in the map, or a write to a read-only register;
* a write to a shadow register while ``STATUS.SWAP_BUSY`` is high;
* a ``WIN_HEIGHT`` write that would leave a field out of its range;
* a spy memory access, or a write to ``SPY_CTRL`` or ``SPY_PLAY``, while the
  spy is armed or triggered or playback runs;
* a ``SPY_CMD`` command that the spy state does not allow;
* an access phase that a reset cut, answered after the reset (see `Reset`_).

Control and status
~~~~~~~~~~~~~~~~~~

=========== ================= ====== ============ ===========================================
Offset      Name              Access Reset        Fields
=========== ================= ====== ============ ===========================================
``0x0000``  ``ID``            RO     0x53464A04   31:8 ``SFJ`` in ASCII, 7:0 revision
``0x0004``  ``CTRL``          WO     0            0 SWAP_REQ, 1 RESYNC, 2 LAT_CLEAR,
                                                  3 CNT_CLEAR; write 1 to act, reads 0
``0x0008``  ``STATUS``        RO     0            0 LOCKED, 1 RESYNCING, 2 SWAP_PENDING,
                                                  3 SWAP_BUSY
``0x000C``  ``ORBIT_LEN``     RW     3564         11:0 crossings per orbit, 1 to 4095
``0x0010``  ``CROSSING``      RO     0            11:0 current crossing, 19:16 phase
``0x0014``  ``ORBIT_COUNT``   RO     0            Orbits since lock, wraps
``0x0018``  ``LATENCY``       RO     0x0000FF00   7:0 last, 15:8 minimum, 23:16 maximum,
                                                  31 valid
``0x001C``  ``MARKER_ERRORS`` RO     0            15:0 misplaced orbit markers, saturating
=========== ================= ====== ============ ===========================================

``ID`` holds the letters ``SFJ`` in ASCII in bits 31:8 and the revision of
the register map and output frame in bits 7:0. Revision 1 is release 1.0.
Revision 2 adds the missing-HT tables and beats 8 and 9 of the output
frame. Revision 3 adds ``WIN_HEIGHT``, the half height of the windows of
each size. Its reset value gives square windows, so the frames are those
of revision 2 until it is changed. Revision 4 takes 56 lanes in two layers,
adds the cluster path, its nine shadow registers and the cluster frame,
carries the flags of both layers in beat 0, and moves the lane counters,
the spy registers and the input spy memory to the offsets below.

A register read returns the value of the clock of its setup phase. This
holds for status, counters and ``LATENCY`` alike: the word is sampled in
that clock and held through the wait state, so a change in the wait state
is not seen.
``CROSSING`` gives the crossing number and phase of that clock, and 0 in
every clock in which ``LOCKED`` reads 0, the clock after a locking marker
and the resync drain included. ``CTRL`` acts in the clock after the write completes, so with t
the completion clock of a ``CTRL`` write, a read whose setup phase is in
t+2 or later sees its effect in ``STATUS``. ``LOCKED`` is cleared and
``RESYNCING`` set from t+2 after a ``RESYNC`` write. With M the clock of a
locking or relocking marker, ``LOCKED`` is set and ``RESYNCING`` cleared
from M+2. ``SWAP_PENDING`` is set from t+2 after a ``SWAP_REQ`` write and
cleared at M+2.

The counters and ``LATENCY`` are updated a few clocks after their event,
and a read inside that window may return the old or the new value. The
lane counters count crossing n's flags between P+8 and P+50 of its slot,
``MARKER_ERRORS`` counts a marker in clock m between m+2 and m+4,
``LATENCY`` takes a measurement within 3 clocks after beat 0, and
``ORBIT_COUNT`` changes within 2 clocks of the wrap. ``ORBIT_COUNT`` is
cleared when the block locks and holds its value while resyncing.

A ``SWAP_REQ`` write that completes in clock M or later, M being a
swapping marker, is a new request for the next swap, so ``SWAP_PENDING``
stays set. A ``RESYNC`` write whose action clock t+1 is the clock of a
locking marker or the clock after it has no effect.

``ORBIT_LEN`` is read in phase 0 of crossing 0 of every orbit, the locking
clock included, so a write that completes in that clock or earlier sets the
length of the orbit that starts there. A write that would leave
``ORBIT_LEN`` at 0, with the strobed bytes merged into the current value,
ends with PSLVERR and has no effect. ``LAT_CLEAR`` returns ``LATENCY`` to its reset value.
``CNT_CLEAR`` clears ``MARKER_ERRORS`` and every lane counter.

Shadow configuration
~~~~~~~~~~~~~~~~~~~~

=================== ================= ====== ======= ===========================================
Offset              Name              Access Reset   Fields
=================== ================= ====== ======= ===========================================
``0x0040``          ``NOISE_THR``     RW     0       9:0
``0x0044``          ``PU_CAP``        RW     0       9:0
``0x0048 + 4s``     ``SEED_THR[s]``   RW     10      9:0, s = 0 to 2
``0x0058 + 4s``     ``SUM_THR[s]``    RW     0       13:0
``0x0064``          ``WIN_HEIGHT``    RW     0x432   3:0 H of size 0 (2 to 6), 7:4 H of size 1
                                                     (3 to 6), 11:8 H of size 2 (4 to 6)
``0x0070 + 16s+4k`` ``CNT_THR[s][k]`` RW     0       13:0, k = 0 to 3
``0x00A0``          ``NOISE_EM``      RW     0       9:0
``0x00A4``          ``NOISE_HAD``     RW     0       9:0
``0x00A8``          ``ROI_THR``       RW     10      12:0
``0x00AC``          ``EG_THR``        RW     10      10:0
``0x00B0``          ``EG_HAD_VETO``   RW     0xFFF   11:0
``0x00B4``          ``EG_EM_ISO``     RW     0       13:0
``0x00B8``          ``EG_HAD_ISO``    RW     0       13:0
``0x00BC``          ``TAU_THR``       RW     10      12:0
``0x00C0``          ``TAU_EM_ISO``    RW     0       13:0
``0x0100 + 32s+4e`` ``ET_EDGE[s][e]`` RW     0x1FFFF 16:0, e = 0 to 6
``0x0200 + 4w``     ``MASK[w]``       RW     0       w = 0 to 34; bit b masks tower
                                                     32w+b = 28*row + column
``0x0300 + 4c``     ``MHT_COS[c]``    RW     0       11:0 two's complement, c = 0 to 15
``0x0340 + 4c``     ``MHT_SIN[c]``    RW     0       11:0 two's complement, c = 0 to 15
``0x0400 + 4i``     ``COEF[i]``       RW     0x400   11:0, i = 80s + 8*(η bin) + (ET bin)
=================== ================= ====== ======= ===========================================

The nine registers from ``0x00A0`` set the layer noise cuts and the cluster
thresholds of `Clusters`_. Their unused bits read zero and are ignored on
write. After reset no e/γ candidate is vetoed and only a candidate with an
empty ring is isolated. Offsets ``0x0100 + 32s + 28`` are not in the map. A missing-HT table
entry reads back its 12 bits in bits 11:0 with bits 31:12 zero, and bits
31:12 of a write are ignored.

``WIN_HEIGHT`` holds the half height H of each size (see `Windows`_), and
like the rest of the shadow set it is taken into use at the next swap. A
read returns the shadow value. Bits 31:12 read zero and are ignored on
write. A write is checked on the value that the register would hold after
it, with the strobed bytes merged into the current value. When any field of
that value is below the half width h of its size or above 6, the write
ends with PSLVERR and the register keeps its value, including the legal
fields of the same write. A write with no strobe set is checked on the
current value, which is always legal, so it completes without error and
changes nothing. A write while ``STATUS.SWAP_BUSY`` is high ends with
PSLVERR and has no effect, as for every shadow register.

Counters
~~~~~~~~

================== ================ ====== ======= ==============================
Offset             Name             Access Reset   Fields
================== ================ ====== ======= ==============================
``0x0800 + 4i``    ``MISS_CNT[i]``  RO     0       15:0, missing headers of lane i,
                                                   i = 0 to 55
``0x0900 + 4i``    ``MISM_CNT[i]``  RO     0       15:0, crossing mismatches
``0x0A00 + 4i``    ``CRC_CNT[i]``   RO     0       15:0, bad CRCs
================== ================ ====== ======= ==============================

Counters are 16 bits and stop at 65535. When an event and ``CNT_CLEAR``
meet in one clock, the counter becomes 1, so the event is not lost.

Spy
~~~

================== ================ ====== ======= ==============================================
Offset             Name             Access Reset   Fields
================== ================ ====== ======= ==============================================
``0x0C00``         ``SPY_CTRL``     RW     0       0 TRIG_XNUM_EN, 1 TRIG_ERR_EN,
                                                   6:4 count minus one, 27:16 trigger crossing
``0x0C04``         ``SPY_CMD``      WO     0       0 ARM, 1 STOP, 2 PLAY; reads 0
``0x0C08``         ``SPY_STATUS``   RO     0       1:0 state (0 idle, 1 armed, 2 triggered,
                                                   3 frozen), 2 PLAYING, 6:4 trigger slot,
                                                   11:8 valid slots, 27:16 trigger crossing
``0x0C0C``         ``SPY_PLAY``     RW     0       2:0 first slot, 6:4 count minus one,
                                                   27:16 start crossing
``0x0C10 + 4i``    ``SPY_TAG[i]``   RO     0       11:0 crossing of slot i, 16 input valid,
                                                   17 output valid
``0x2000 + ...``   input spy        RW     n/a     row 12i+k at ``0x2000 + 512*(12i+k)``,
                                                   words 0 to 83
``0xE000 + ...``   output spy       RW     n/a     row 12i+k at ``0xE000 + 64*(12i+k)``,
                                                   words 0 to 15
================== ================ ====== ======= ==============================================

The spy ring has 8 slots. Input row 12i+k of slot i holds aligned beat k of
the recorded crossing (header in row 0, trailer in row 11), and word w of a
row holds bits ``32w+31 : 32w`` of the 2,688-bit aligned beat of all 56
lanes. Output row 12i+k holds beat k of both output frames of that
crossing: word w (0 to 7) bits ``32w+31 : 32w`` of ``m_out_data`` and word
8+w bits ``32w+31 : 32w`` of ``m_clu_data``. The input rows of a lane that entered
no frame for the crossing hold zero.

``ARM`` and ``PLAY`` are accepted in idle or frozen while no playback runs,
and ``STOP`` while armed, triggered or playing. ``STOP`` during playback cancels a run that
is still waiting for its start crossing and ends a running one after the
crossing in progress. Each replayed crossing is committed in clock P+5 of
its slot, so a ``STOP`` whose write completes in P+5 or earlier keeps that
crossing from being replayed, and a later one lets it finish. ``ARM`` also clears the trigger slot and crossing in
``SPY_STATUS``. Bits 31:3 of a ``SPY_CMD`` write are ignored, and a write
without the strobe of byte 0 writes zero. A ``SPY_CMD`` write with more
than one of bits 2:0 set, or with a command that the state does not
accept, ends with PSLVERR and has no effect, and a write of zero does
nothing. Words 84 to 127 of an input row are not in the map.

``ARM`` clears every valid bit and starts recording:
each issued crossing goes to the next slot in turn, starting at slot 0,
tagged with its crossing number, and its output frame goes to the same
slot. The first crossing recorded is the one in progress when ``ARM`` acts
or the next one, and ``SPY_TAG[0]`` tells which. A trigger is the first
recorded crossing whose number equals the trigger crossing (with
TRIG_XNUM_EN) or that has any flag of its 56 lanes (with TRIG_ERR_EN). The spy then counts that crossing and the next ones, up to
count crossings in all, stops writing input after the last of them, keeps
writing output until the last of their frames has landed, and freezes.
Slots that were overwritten by a crossing after the trigger lose their old
content. Valid slots counts the slots whose input and output are both
valid. ``STOP`` freezes the ring at once; a frame still in flight is not
recorded.

The spy takes each of these events in one clock, counted from the phase 0
clock P of the crossing named in the table. ``SPY_STATUS`` and ``SPY_TAG``
show it to a read whose setup phase is in the next clock or later.

=============================================== =========== ==============
Event                                           Taken in    Read from
=============================================== =========== ==============
Crossing takes its slot, crossing-number        P+9         P+10
trigger (P of that crossing)
Lane-error trigger (P of the flagged crossing)  P+21        P+22
Ring freezes (P of the last counted crossing)   P+62        P+63
``PLAYING`` clears (P of the last replayed      P+19        P+20
crossing)
=============================================== =========== ==============

The ring freezes in the clock after the last counted crossing's output
frame has left (its beat 11 is on the pins in P+61). A ``STOP`` whose
write completes in the trigger clock or earlier freezes the ring without
that trigger.

``PLAY`` (from idle or frozen) waits for the issued crossing whose number
equals the start crossing and then, for count crossings, drives input rows
0 to 11 of slots first, first+1 and so on (modulo 8) in place of all 56
lanes, as if every lane had skew 0. A ``PLAY`` whose write completes in P+4
or earlier of the start crossing's slot replays that crossing, and a later
one waits for the next crossing with that number. Playback replaces the
lane words of the replayed crossings only, so a live frame of the crossing
before, still arriving at a skew above 0, is received whole. Replayed
frames go through the normal header, crossing and CRC checks. Nothing is recorded during playback.

Reset
-----

Reset is synchronous and every output leaves from a register.
``s_apb_pready`` is low in every clock in which ``rst_n`` is low. Let r be
the first clock in which ``rst_n`` is low. In clock r the other outputs
still show what the block computed before it. From clock r+1 until
``rst_n`` is high again, ``m_out_valid``, ``m_out_first``, ``m_clu_valid``
and ``m_clu_first`` are low and ``m_out_data`` and ``m_clu_data`` are zero, and while ``rst_n`` is low the block ignores lane
words and orbit markers. A frame whose beat j is on the pins in clock r is
cut after that beat, in both outputs alike: beats 0 to j leave in clocks r-j to r, and no later
beat of it is sent, so a reset first sampled in beat 11 leaves the whole
frame. No frame is sent for a crossing whose beat 0 would come after
clock r. An APB transfer that would complete in clock r or later has no
effect on any register. The spy memory is undefined after a reset, so a
memory write cut by it may or may not have written its row.

Its master keeps the access phase on the bus until ``s_apb_pready`` is
high, as APB requires, so the block answers it once the reset ends. Let f
be the first clock in which ``rst_n`` is high again. An access phase that
is on the bus in clock f, and whose setup phase came before f, completes
in clock f+1 with ``s_apb_pready`` and ``s_apb_pslverr`` high and
``s_apb_prdata`` zero, and has no effect. This holds for a register
access and a spy memory access alike, whatever clock of the transfer the
reset cut. A transfer whose setup phase is in clock f completes normally.

After reset the block is unlocked, every register holds its
reset value, the active configuration equals the shadow reset values, and
the spy is idle with no valid slot and undefined memory contents. A reset in mid-traffic drops every crossing in flight and cuts
a frame in progress. After reset the first frame sent is a whole frame of
a crossing issued after the lock.

Concurrent requests
-------------------

=============================================== =========================================
Requests that meet                              Outcome
=============================================== =========================================
Shadow write and swap busy                      PSLVERR, no effect
Shadow write before the swapping marker         Joins the swap
Counter event and ``CNT_CLEAR`` in one clock    Counter becomes 1
``LAT_CLEAR`` and a measurement in one clock    The measurement is kept as last, min and max
Spy memory access while armed, triggered or     PSLVERR, no effect, read returns 0
playing
``RESYNC`` with a swap pending                  The swap stays pending and happens at the
                                                relocking marker if ``swap_enable`` is high
``SWAP_REQ`` while a swap is pending            No further effect
``WIN_HEIGHT`` write with a field out of range  PSLVERR, no effect, a read returns the old
                                                value
Orbit marker during resync drain                Ignored, not counted
APB access phase held through a reset           PSLVERR in the clock after the first clock
                                                with ``rst_n`` high, no effect, read
                                                returns 0
=============================================== =========================================

Merger of four instances
------------------------

``sfj_merge`` is a companion block with its own top level. It takes the
jet and cluster frames of four instances and sends one frame of each kind
for the whole region of 64 core columns by 40 rows. The merged jet frame
carries the twelve leading jets of each size over the four cores, the
summed ET sums, counts and missing-HT vectors, rounded once, and the error
flags of every instance. The merged cluster frame carries the twelve
leading e/γ and the twelve leading τ candidates over the four cores, the
summed cluster counts and the lane flags of both layers. The merger runs on
the instances' clock, has no timing counter of its own, never applies
back-pressure and sends both merged frames of a slot in the same clocks, a
constant 16 clocks after the frames that it merges. This page describes
revision 2 of the merger.

The conventions of this page hold for the merger too: a clock is named by
the rising edge that ends it, the reset is synchronous and active low,
every output leaves from a register, and the APB port follows the rules of
`Registers`_.

Merger ports
~~~~~~~~~~~~

==================== ====== ===== ===============================================
Port                 Width  Dir   Description
==================== ====== ===== ===============================================
``clk``              1      in    480 MHz clock, shared with the instances
``rst_n``            1      in    Synchronous reset, active low
``s_in_data``        1024   in    Output beats of the four instances; port p at
                                  bits ``256*p+255 : 256*p``
``s_in_valid``       4      in    ``m_out_valid`` of instance p in bit p
``s_in_first``       4      in    ``m_out_first`` of instance p in bit p
``s_clu_data``       1024   in    Cluster frame beats of the four instances;
                                  port p at bits ``256*p+255 : 256*p``
``s_clu_valid``      4      in    ``m_clu_valid`` of instance p in bit p
``s_clu_first``      4      in    ``m_clu_first`` of instance p in bit p
``m_out_data``       256    out   Merged beat; lane l at bits ``64*l+63 : 64*l``
``m_out_valid``      1      out   High for the 12 beats of every merged frame
``m_out_first``      1      out   High on beat 0 of every merged frame
``m_clu_data``       256    out   Merged cluster beat; lane l at bits
                                  ``64*l+63 : 64*l``
``m_clu_valid``      1      out   High for the 12 beats of every merged
                                  cluster frame
``m_clu_first``      1      out   High on beat 0 of every merged cluster frame
``s_apb_psel``       1      in    APB4 select
``s_apb_penable``    1      in    APB4 enable
``s_apb_pwrite``     1      in    APB4 write
``s_apb_paddr``      16     in    APB4 byte address; bits 1:0 are ignored
``s_apb_pwdata``     32     in    APB4 write data
``s_apb_pstrb``      4      in    APB4 write strobes
``s_apb_pprot``      3      in    APB4 protection, ignored
``s_apb_pready``     1      out   APB4 ready
``s_apb_prdata``     32     out   APB4 read data
``s_apb_pslverr``    1      out   APB4 error
==================== ====== ===== ===============================================

Port p always stands for global columns 16p to 16p+15, which are the sector
columns 6 to 21 of the instance that drives it. Connect instance p's
``m_out_data``, ``m_out_valid`` and ``m_out_first`` to port p directly, and
its ``m_clu_data``, ``m_clu_valid`` and ``m_clu_first`` to the cluster
inputs of the same port.

Delayed streams
~~~~~~~~~~~~~~~

Each port has a ``DELAY`` register d (0 to 7, reset 0). The merger works on
the delayed stream of each port: the delayed word of port p in clock t is
the word (data, valid and first) that was on the port's pins in clock
t - d. The delayed cluster word of port p is taken from the cluster inputs
the same way, with the same d, so ``DELAY`` moves both frames of a port
together. A ``DELAY`` write that completes in clock c applies to the delayed
words of clock c and later, so a change in mid-traffic can repeat or skip up
to 7 words of that port. A word on the pins in a clock in which ``rst_n`` is
low, or before the last reset, delays to a word with valid and first low.

The instances share the clock and have the same constant latency, so when
they share one orbit marker their frames start in the same clock and every
``DELAY`` stays 0. When one instance's links are longer and its orbit marker
is delayed by k clocks, set the ``DELAY`` of the other three ports to k. The
``OFFSET`` registers report the value that a port lacks.

A port presents beat 0 in clock t when its delayed word of clock t has valid
and first high. It presents cluster beat 0 when its delayed cluster word of
clock t has valid and first high. Only a jet beat 0 starts a slot.

Slots
~~~~~

The merger is idle or inside a slot of 12 clocks. A slot starts in clock S
when at least one port presents beat 0 in S and the merger is idle in S or
S is exactly 12 clocks after the start of the current slot. When no port
presents beat 0 twelve clocks after a slot start, the merger is idle from
that clock on and starts the next slot in any later clock in which a port
presents beat 0. Slots, and so merged frames, are back to back when the
input frames are.

Within the slot that starts in S:

* A port that presents beat 0 in S is present. Every other port is absent
  for the whole slot, whatever it sends later in it.
* Beat b (0 to 11) of a present port is its delayed word of clock S+b. A
  word with valid low is taken as all zero.
* A port that presents beat 0 in S+j, j from 1 to 11, has that beat 0
  ignored, and j is kept as the port's offset (the last one, if there are
  several). For a present port the word is still taken as its beat j, and
  the first bit has no other effect.

Crossing vote
~~~~~~~~~~~~~

The crossing number of a present port is bits 11:0 of lane 0 of its beat 0.
The merged crossing number is the one carried by the most present ports. On
a tie it is the number carried by the lowest-numbered port among the tied
numbers. A present port that carries another number is excluded, and the
other present ports are included. A slot always has at least one included
port.

An absent or excluded port contributes nothing: its lists are empty, and
its sums, counts, vectors, saturated flags and lane flags are zero.

Frame check
~~~~~~~~~~~

For each included port the merger computes the CRC-32 of its beats 0 to
10, after the zeroing above, in the order of the instance frame (352 bytes,
beat by beat, lane 0 to 3 within a beat, least significant byte first). An
included port is bad when this CRC differs from bits 31:0 of lane 0 of its
beat 11, or when its valid is low in any of beats 1 to 11. A bad port's data
are still used, and every jet that it contributes to the merged lists is
flagged suspect.

An included port has a halo error when any of bits 0 to 5, 22 to 27, 32
to 37 and 54 to 59 of lanes 1, 2 or 3 of its beat 0 is set, that is a
flag of the EM or the hadronic lane of one of its halo columns.

Cluster frames of the ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The slots are those of the jet frames, and the crossing vote reads the jet
frames only. Within the slot that starts in S, port p's cluster frame is:

* present when the port presents cluster beat 0 in S, and absent otherwise,
  whatever it sends later in the slot,
* included when the port's jet frame is included, its cluster frame is
  present and bits 11:0 of lane 0 of its cluster beat 0 equal the merged
  crossing number,
* excluded when it is present and not included, so a cluster frame beside
  an absent or excluded jet frame is excluded, and an absent cluster frame
  is never excluded,
* bad when it is included and either the CRC-32 of its cluster beats 0 to
  10 differs from bits 31:0 of lane 0 of its cluster beat 11, or its
  cluster valid is low in any of beats 1 to 11. The CRC is taken as for a
  jet frame, after the zeroing below.

Cluster beat b (0 to 11) of a port is its delayed cluster word of clock
S+b, and a word with valid low is taken as all zero. A cluster beat 0 in
S+1 to S+11 is ignored. No offset is kept for it, and for a present cluster
frame the word is still taken as that beat. A cluster beat 0 in a clock in
which no slot starts or runs is ignored as well. A cluster frame that is
absent or excluded contributes nothing: its lists are empty and its counts
and lane flags are zero. A bad cluster frame's data are still used, and
every cluster that it contributes to the merged lists is flagged suspect.

Nothing of the cluster frames changes the merged jet frame or the jet
status, counters and offsets.

Merged lists
~~~~~~~~~~~~

The list of size s of port p is the twelve instance jet words of its beats
2+2s and 3+2s, placed as in `Output frame`_. Only the fields of the instance
jet word are read. Each entry is converted to a merged entry:

* An entry whose valid bit (27) is low is empty. Its key is 0 and its merged
  word is 0, whatever its other bits hold.
* Otherwise its global column is φg = 16p + ((φ - 6) mod 16), with φ the
  5-bit column of the entry, and its key is the 27-bit number
  {1, ET, 63 - η, 63 - φg}. A greater key is a better jet: higher ET, then
  lower row, then lower global column.

A list is out of order when the key of some entry k (0 to 10) is less than
the key of entry k+1. When any list of size s of an included port is out of
order, every valid jet of the merged list of size s is flagged suspect.

The merged list of size s is M = merge(merge(L0, L1), merge(L2, L3)), where
Lp is the converted list of port p and merge(a, b) takes two lists of 12
entries and gives 12:

1. Pad a and b to 16 entries with empty entries 12 to 15.
2. For k = 0 to 15, c[k] is a[k] when key(a[k]) is at least key(b[15-k]),
   and b[15-k] otherwise.
3. For distance 8, 4, 2 and 1 in turn, compare every pair of positions i and
   i + distance within each block of 2 x distance positions. When the key at
   i + distance is greater than the key at i, the two entries change places,
   and otherwise they stay.
4. The result is c[0] to c[11].

When the lists of the included ports are in order, M is exactly the first
twelve entries of all 48 entries sorted by key, greatest first. The steps
above fix the result for lists that are out of order too.

The merged jet word of a valid entry carries the instance's ET, η and
saturated bit, the global column φg, and the suspect bit set when the
instance's suspect bit is set, when the entry came from a bad port, or when
the size is flagged as above. An empty entry is zero.

====== ====================================================
Bits   Merged jet word field
====== ====================================================
13:0   Calibrated ET, 0.25 GeV steps
19:14  η, the centre row 0 to 39
25:20  φg, the global column 0 to 63
26     Saturated
27     Suspect
28     Valid
31:29  Zero
====== ====================================================

Merged cluster lists
~~~~~~~~~~~~~~~~~~~~

List l (0 for e/γ, 1 for τ) of port p is the twelve instance cluster words
of its cluster beats 2+2l and 3+2l, placed as in `Cluster frame`_. Each
entry is converted as a jet entry is:

* An entry whose valid bit (27) is low is empty. Its key is 0 and its
  merged word is 0, whatever its other bits hold.
* Otherwise its global column is φg = 16p + ((φ - 6) mod 16), with φ the
  5-bit anchor column of the entry, and its key is the 26-bit number
  {1, ET, 63 - η, 63 - φg}, with the 13-bit ET. A greater key is a better
  cluster: higher ET, then lower row, then lower global column.

A list is out of order when the key of some entry k (0 to 10) is less than
the key of entry k+1. When list l of an included cluster frame is out of
order, every valid entry of the merged list l is flagged suspect. The
merged list l is M = merge(merge(L0, L1), merge(L2, L3)), with merge(a, b)
as in `Merged lists`_, so it is exactly the first twelve of the 48 entries
sorted by key when the lists are in order.

The merged cluster word of a valid entry carries the instance's ET, η,
isolated and saturated bits, the global column φg, and the suspect bit set
when the instance's suspect bit is set, when the entry came from a bad
cluster frame, or when its list is flagged as above. An empty entry is
zero, and no flag is ever set on it.

====== ====================================================
Bits   Merged cluster word field
====== ====================================================
12:0   ET, 0.5 GeV steps
18:13  η, the anchor row 0 to 39
24:19  φg, the global anchor column 0 to 63
25     Isolated
26     Saturated
27     Suspect
28     Valid
31:29  Zero
====== ====================================================

Sums and vectors
~~~~~~~~~~~~~~~~

For each size s the merger adds the fields of the included ports:

* the ET sum, bits 20:0 of beat 1 lane s, into a 23-bit sum,
* each of the four counts, bits 8k+39 : 8k+32 of beat 1 lane s, into 10-bit
  counts,
* the missing-HT saturated flag, bit 63 of beat 8 lane s, as an OR,
* MHTx, bits 32:0 of beat 8 lane s, and MHTy, bits 32:0 of beat 9 lane s,
  each a 33-bit two's complement number with 10 fraction bits, into exact
  35-bit sums.

None of the sums can overflow. Each vector sum V is then rounded once to
0.25 GeV steps, to the nearest integer with ties to even: with q =
floor(V / 1024) and r = V - 1024 q, the result is q + 1 when r > 512 or when
r = 512 and q is odd, and q otherwise. The result is a 26-bit two's
complement number, which holds every possible sum, including four ports at
2^32 - 1 (2^24 after rounding) and four at -2^32 (-2^24).

Each of the four cluster counts, bits 8k+7 : 8k of lane 0 of cluster beat 1
(k = 0 for e/γ, 1 for isolated e/γ, 2 for τ, 3 for isolated τ), is added
over the included cluster frames into a 10-bit count, which cannot
overflow.

Merged frame
~~~~~~~~~~~~

The merged frame of the slot that starts in S leaves with beat 0 on the
pins in clock S+16 and beats 1 to 11 in the next clocks, whatever the ports
send. ``m_out_valid`` is high for the 12 beats and ``m_out_first`` on beat
0. ``m_out_valid`` and ``m_out_first`` are low, and ``m_out_data`` is zero,
whenever no merged frame is sent. Unused bits are zero.

====== ====== ========== ========================================================
Beat   Lane   Bits       Content
====== ====== ========== ========================================================
0      0      11:0       Merged crossing number
0      0      19:16      Present, bit 16+p for port p
0      0      23:20      Excluded
0      0      27:24      Bad
0      0      31:28      Halo error
0      1      63:0       Missing-header flags, bit 16p+c for lane 6+c of port p
0      2      63:0       Crossing-mismatch flags, placed the same way
0      3      63:0       Bad-CRC flags, placed the same way
1      s      22:0       ET sum of size s (s = 0, 1, 2)
1      s      33:24      Count at threshold 0 of size s
1      s      43:34      Count at threshold 1
1      s      53:44      Count at threshold 2
1      s      63:54      Count at threshold 3
2-7    all    all        Merged lists, entries placed as in an instance frame
8      s      25:0       Rounded MHTx of size s, two's complement
8      s      63         Missing-HT saturated flag of size s
9      s      25:0       Rounded MHTy of size s, two's complement
10     all    all        Zero
11     0      31:0       CRC-32
====== ====== ========== ========================================================

The lane flags of beat 0 come from lanes 1 to 3 of beat 0 of the included
ports. The flag of core column 6+c (c = 0 to 15) of each kind is the OR of
bits 6+c and 38+c, the EM and the hadronic lane of that column, so the
merged frame keeps one bit a column. Lane 3 of beats 1, 8 and 9 is zero. Entry i of size s
is in beat 2+2s+floor(i/8), lane floor((i mod 8)/2), bits 31:0 for even i
and 63:32 for odd i, and lanes 2 and 3 of beats 3, 5 and 7 are zero. The
CRC is zlib's CRC-32 over the 352 bytes of beats 0 to 10, in the order of
the instance frame.

Since a slot starts with the delayed beat 0 and a port with ``DELAY`` 0
presents its pins undelayed, a merged frame leaves 16 clocks after the
latest port's beat 0 is on its pins, and so at most 55 clocks after the
nominal trailer of the latest instance.

Merged cluster frame
~~~~~~~~~~~~~~~~~~~~

The merged cluster frame of the slot that starts in S is sent in the clocks
of the merged jet frame of that slot, beat 0 on the pins in clock S+16.
``m_clu_valid`` and ``m_clu_first`` equal ``m_out_valid`` and
``m_out_first`` in every clock, and ``m_clu_data`` is zero whenever no
merged cluster frame is sent. Unused bits are zero.

====== ====== ========== ========================================================
Beat   Lane   Bits       Content
====== ====== ========== ========================================================
0      0      11:0       Merged crossing number
0      0      19:16      Cluster present, bit 16+p for port p
0      0      23:20      Cluster excluded
0      0      27:24      Cluster bad
0      1      63:0       EM missing-header flags, bit 16p+c for lane 6+c of port p
0      2      63:0       EM crossing-mismatch flags, placed the same way
0      3      63:0       EM bad-CRC flags, placed the same way
1      0      9:0        Count of e/γ candidates
1      0      19:10      Count of isolated e/γ candidates
1      0      29:20      Count of τ candidates
1      0      39:30      Count of isolated τ candidates
2-3    all    all        Merged e/γ list
4-5    all    all        Merged τ list
6      1      63:0       Hadronic missing-header flags, bit 16p+c for lane
                         34+c of port p
6      2      63:0       Hadronic crossing-mismatch flags, placed the same way
6      3      63:0       Hadronic bad-CRC flags, placed the same way
7-10   all    all        Zero
11     0      31:0       CRC-32
====== ====== ========== ========================================================

The lane flags come from lanes 1 to 3 of cluster beat 0 of the included
cluster frames, bit 6+c for the EM lane of core column 6+c and bit 38+c for
its hadronic lane. Unlike the merged jet frame, the two layers are not
ORed. Entry i of list l is in beat 2+2l+floor(i/8), lane floor((i mod
8)/2), bits 31:0 for even i and 63:32 for odd i, and lanes 2 and 3 of beats
3 and 5 are zero. The CRC is zlib's CRC-32 over the 352 bytes of beats 0 to
10, in the order of the instance frame.

Merger registers
~~~~~~~~~~~~~~~~

Every access has one wait state, decided and completed as in `Registers`_:
the block copies the request in the setup clock, decides in the first clock
of the access phase and completes in the second. An address that is not in
the map, or a write to a read-only register, ends with PSLVERR and has no
effect, and such a read returns zero. A write updates only the bytes whose
strobe is set and takes effect in the clock in which it completes. A read
returns the value of the clock of its setup phase.

=================== ======================== ====== ============ ========================================
Offset              Name                     Access Reset        Fields
=================== ======================== ====== ============ ========================================
``0x0000``          ``ID``                   RO     0x53464D02   31:8 ``SFM`` in ASCII, 7:0 revision
``0x0004``          ``CTRL``                 WO     0            0 CNT_CLEAR; write 1 to act, reads 0
``0x0008``          ``STATUS``               RO     0            3:0 present, 7:4 excluded, 11:8 bad,
                                                                 15:12 halo error, bit 4g+p for port p;
                                                                 27:16 merged crossing; 31 a slot ran
``0x000C``          ``CLU_STATUS``           RO     0            3:0 cluster present, 7:4 cluster
                                                                 excluded, 11:8 cluster bad, bit 4g+p
                                                                 for port p; 31 a slot ran
``0x0010 + 4p``     ``DELAY[p]``             RW     0            2:0 delay of port p in clocks
``0x0020 + 4p``     ``OFFSET[p]``            RO     0            3:0 offset of the last ignored beat 0,
                                                                 1 to 11, or 0 for none
``0x0040 + 4p``     ``ABSENT_CNT[p]``        RO     0            15:0 slots with port p absent
``0x0050 + 4p``     ``EXCL_CNT[p]``          RO     0            15:0 slots with port p excluded
``0x0060 + 4p``     ``BAD_CNT[p]``           RO     0            15:0 slots with port p bad
``0x0070 + 4p``     ``CLU_ABSENT_CNT[p]``    RO     0            15:0 slots with port p's cluster frame
                                                                 absent
``0x0080 + 4p``     ``CLU_EXCL_CNT[p]``      RO     0            15:0 slots with port p's cluster frame
                                                                 excluded
``0x0090 + 4p``     ``CLU_BAD_CNT[p]``       RO     0            15:0 slots with port p's cluster frame
                                                                 bad
=================== ======================== ====== ============ ========================================

``ID`` holds the letters ``SFM`` in bits 31:8 and the revision of the merger's
register map and frames, 2, in bits 7:0. Revision 1 had no cluster
inputs, no merged cluster frame and no cluster registers. A read of ``CTRL`` returns zero
without error, and bits 31:3 of a ``DELAY`` write are ignored.

The slot that starts in S updates ``STATUS``, ``CLU_STATUS``, the counters
and the offsets together in clock S+16, so that a read whose setup phase is in clock S+17
or later sees the slot's values and one in S+16 or earlier the previous
ones. ``STATUS`` and ``CLU_STATUS`` take every field of the slot. Each counter
counts one for every slot in which its port, or its port's cluster frame
for the ``CLU_`` counters, was absent, excluded or bad, and stops at
65535. Only slots that the merger ran are counted. ``OFFSET[p]`` takes the offset of port p's last ignored beat 0 of the
slot, and keeps its value when the slot ignored no beat 0 of port p.

A ``CTRL.CNT_CLEAR`` write that completes in clock c clears every counter
and offset in clock c+1, so a read whose setup phase is in c+2 or later
sees zero. When a slot's update falls in that same clock c+1, a counter
that the slot counts becomes 1 and an offset that the slot sets takes the
new offset, so no event is lost. This holds for the cluster counters
alike. ``CNT_CLEAR`` leaves ``STATUS``, ``CLU_STATUS`` and the ``DELAY``
registers as they are.

Merger reset
~~~~~~~~~~~~

Let r be the first clock in which ``rst_n`` is low. In clock r the outputs
still show what the merger computed before it. From clock r+1 until a merged
frame of a slot that started after the reset, ``m_out_valid``,
``m_out_first``, ``m_clu_valid`` and ``m_clu_first`` are low and
``m_out_data`` and ``m_clu_data`` are zero, so the frames in progress are
cut after the beats that are on the pins in clock r. ``s_apb_pready`` is
low in every clock in which ``rst_n`` is low, and an APB transfer that would
complete in clock r or later has no effect. With f the first clock in which
``rst_n`` is high again, an access phase that is on the bus in clock f, and
whose setup phase came before f, completes in clock f+1 with
``s_apb_pready`` and ``s_apb_pslverr`` high and ``s_apb_prdata`` zero, and
has no effect, as in the instance (see `Reset`_).
A reset drops the slot in progress and every frame of both kinds inside the merger, and
returns every register to its reset value, the ``DELAY`` registers included.
After reset the merger is idle. Its first slot needs a beat 0 that was on
the pins with ``rst_n`` high, and an APB transfer whose setup phase is in
clock f completes normally.

An instance in reset sends no frame of either kind, so its port and its
cluster frame are absent in the slots of that time, and only the absent
counters count. An instance that is reset in the middle of a frame drops
valid, so that port and its cluster frame are bad in that slot and their
missing beats are taken as zero.

Merger requests that meet
~~~~~~~~~~~~~~~~~~~~~~~~~

=============================================== =========================================
Requests that meet                              Outcome
=============================================== =========================================
``DELAY`` write while frames arrive             Applies to the delayed words of the
                                                completion clock on; words may repeat or
                                                be skipped, and the slot rules decide
Counter increment and ``CNT_CLEAR``             Counter becomes 1
Offset update and ``CNT_CLEAR``                 Offset takes the new value
Beat 0 in the last clock of a slot (S+11)       Ignored, offset 11; a beat 0 in S+12
                                                starts the next slot
Beat 0 of a present port inside its slot        Ignored, offset kept, word taken as that
                                                beat
Equal crossing votes                            Lowest-numbered port's number wins
Cluster beat 0 inside a slot (S+1 to S+11)      Ignored, no offset kept, word taken as
                                                that beat of a present cluster frame
Cluster beat 0 outside any slot                 Ignored, starts no slot
Cluster frame present, jet frame absent         Cluster frame excluded
Cluster frame present, jet frame excluded       Cluster frame excluded
Jet frame included, cluster frame absent        Cluster frame absent, jet frame counts as
                                                included
Cluster counter increment and ``CNT_CLEAR``     Counter becomes 1
APB access phase held through a reset           PSLVERR in the clock after the first clock
                                                with ``rst_n`` high, no effect, read
                                                returns 0
=============================================== =========================================
