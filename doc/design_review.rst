Design review
=============

Before design work the architecture plan was checked against concrete
cases, worked step by step: ordinary operation, limits, errors and mode
changes, and the timing budget. Every fault below was shown with a failing
case, and the plan and :doc:`interface` carry each fix. The last column
names the test or run that covers the case. Tests are those of
:doc:`verification`.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - A lone tower of 1023 at row 20, column 12, all else zero, seed
       threshold 10. Every 5x5 window within two towers holds it, so the
       sums form a plateau. Its first position (18,10) fails the seed and
       (20,12) loses to the equal earlier (19,12), so no jet is found at any
       size. A 3x3 jet in a 9x9 window is lost the same way.
     - high
     - The local maximum compares the key {window sum, central ET} under the
       asymmetric raster order. Candidate spacing and the bound of 12 per
       row group still hold.
     - ``lone_tower``, ``compact_jet``, ``plateau``, ``review_lone_tower``
   * - ``RESYNC`` in slot 4 of crossing 100 stops the tokens in mid-crossing.
       Groups 5 to 9 never reach the window sums and the list never
       completes. A marker 8 clocks later starts crossing 0, whose frame
       overlaps that of crossing 100 by 4 beats, and a swap tied to the
       truncated crossing keeps the busy flag set for ever.
     - high
     - Resync acts at the end of a crossing. Markers are ignored until the
       pipeline has drained, a receiver drops a frame in progress at relock,
       a pending swap waits for the relocking marker, and the busy window
       has a fixed length.
     - ``resync`` (every phase, with and without a pending swap),
       ``review_resync``
   * - One instance misses the header of its halo copy of column 15 and
       zeroes it, while its neighbour receives it intact. The neighbour
       reports a jet at 15, and the first instance, whose neighbour sums
       dropped, reports one at 18. The same deposit is reported twice and
       neither jet is flagged.
     - medium
     - A jet is suspect when any column of its reach (x-h-2 to x+h+2) was
       zeroed or had a bad CRC. Exactly-once reporting is specified for
       identical halo data only.
     - ``chip_halo_missing``, ``chip_halo_badcrc`` (two instances, a halo
       copy zeroed or failing its CRC in one of them), ``lane_errors``
   * - A bad CRC on lane 14 whose data arrived as zero. The true jet at
       column 12 loses to column 11, whose window (9 to 13) misses lane 14,
       so a clean-looking jet replaces a suspect one.
     - medium
     - The same reach rule applies to bad-CRC columns. Bad-channel towers
       stay flagged by window, because their data is still used.
     - ``review_badcrc_reach``, ``lane_errors``
   * - The aligned header leaves the receivers one clock before the token
       of group 0. A spy slot keyed on the token puts crossing n's header in
       crossing n-1's slot, and playback then starts without a header and
       zeroes its first crossing.
     - medium
     - Input spy rows follow the aligned frame (header in row 0), and
       playback drives the header in the aligned header's clock.
     - ``spy_roundtrip`` (capture, then playback with idle lanes)
   * - The sort key {valid, ET, η, φ} is 26 bits. Two compare-exchange levels
       per clock need about 2.4 ns against a 2.083 ns period, and a one-clock
       merge loop at 26 bits is marginal.
     - high
     - The in-group key is {valid, ET, inverted slot} (19 bits), the merge
       compares {valid, ET} (15 bits) and the older entry wins ties. Every
       bitonic level has a clock of its own, except levels 2 and 3, which
       share one because their comparisons are made beside level 1 and
       synthesis shows the move fits. The latency was recomputed, with beat
       0 at 37 clocks after the nominal trailer (39 since the compactor's
       slot select and the pileup subtraction each take one more clock).
     - ``make synth`` (the sort unit at 480 MHz at the slow corner),
       ``full_occupancy``, ``unit_sort``
   * - A 5x5 window with sum 85 whose exact pileup is 45.000509 gives an
       exact subtracted ET of 39.9995 but 40.0003 in fixed point. With an ET
       bin edge at 40 the two select different coefficients and differ by 8
       LSB.
     - high
     - The ET bin is selected from the raw window sum, which is exact on
       both sides. The fixed-point path is specified bit for bit.
     - ``accuracy`` (bin edges on integer sums where the subtracted ET
       straddles an integer)
   * - After the window and local-maximum stages, group j rides in slot j+1
       or j+2. A unit that takes the group from the slot gives a row 1 jet
       η bin 2 and treats groups 8 and 9 as flush slots.
     - low
     - The token carries a group field, rewritten by the look-ahead stages.
     - Assertions on the group field at each unit, ``eta_edge``
       (calibration of rows 0 to 3 and 36 to 39)
   * - A spy trigger with count 8. The output of the last counted crossing
       lands about 3 crossings after its input, and recording the next
       crossings overwrites the first 3 slots, so only 5 complete crossings
       remain.
     - medium
     - Input writes stop after the counted crossings, output writes go on
       until the last frame has landed, and uncounted crossings write no
       output.
     - ``spy_trigger_xnum``, ``spy_trigger_err`` (count 8)
   * - With pileup, a jet at the η edge is never found. Near an edge the
       clipped window is always contained in the next one inward, so with
       any pileup the inner position, even without a seed, always has the
       larger sum.
     - high
     - Only neighbours that pass the seed compete in the local maximum.
     - ``eta_edge``, ``review_eta_edge``
   * - One misplaced orbit marker restarts the crossing counter when the
       counter restarts only at markers. Every lane then carries a crossing
       number that no longer matches and is zeroed until the next orbit.
     - high
     - The crossing counter wraps by itself at ``ORBIT_LEN``. While locked,
       a marker that is not in phase 0 of crossing 0 is counted and
       otherwise ignored.
     - ``marker_errors``, ``orbit_wrap``
   * - Adjacent instances swap their configuration at different orbit
       markers, so for up to an orbit they use different thresholds, and a
       jet on the shared columns can be lost or reported twice.
     - medium
     - A swap happens only at a marker while ``swap_enable`` is high, and
       one source drives ``swap_enable`` of every instance.
     - ``swap_enable``, ``chip_swap``
   * - A stuck tower whose word reads ``8'hA5`` in the marker byte holds a
       searching receiver on a false header, and the real header that
       follows is taken as data.
     - medium
     - A receiver enters a frame only on the header marker together with
       the expected crossing number, in phases 0 to 6.
     - ``stuck_tower``
   * - A ``RESYNC`` in the slot of crossing n (phase 0 in clock P) and an
       orbit marker in P+60. The block ignores that marker, because P+60
       carries the last beat of the frame at a latency of 38. The reference
       model still times frames for a latency of 37 (beat 0 at P+48, last
       beat at P+59, drain to P+59), so it relocks on that marker and
       expects crossings that the block never issues. The same constants
       make it expect ``LATENCY`` 37, cut a frame under reset one beat early
       and write the output spy rows one clock early. The chip checker
       keeps beat 0 at P+48 as well.
     - high
     - The model and the chip checker take beat 0 at P+49, the last beat
       and the end of the drain at P+60 (first relocking marker in P+61).
       The model derives them from the latency in one place, so they moved
       to P+50 and P+61 with the latency of 39.
     - ``resync`` (a marker in the last clock of the drain in every other
       episode, the relock in the first slot after the drain),
       ``reset_frame`` (``LATENCY`` reads, frames cut in each beat),
       ``chip_clean``

Missing HT
----------

The missing-HT addition was checked in the same way against the whole
design, before its RTL was written. Each fix is in :doc:`interface` and
:doc:`microarchitecture`.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - The first swap after reset loads ``MHT_COS`` = 1.0 in every column.
       Crossing 3563 has one jet of ET 400 in column 21, which the
       multipliers read last. The tokens of crossing 0 reach the unit 3
       clocks after the last group of crossing 3563, while its products
       are still being formed, so they use the new table and the block
       sends -400 where the model gives 0. Every swap would mix two table
       sets in one crossing.
     - high
     - ``sfj_mht`` loads its active tables in the clock that crossing 0's
       column sums are copied for the vector sums, from the copied
       token's swap bit. The swap busy window is still open in that
       clock (M+42 against M+2 to M+49).
     - ``mht_swap`` (jets in every column of the last crossing of the
       orbit and of crossing 0), ``a_mht_load_while_busy``,
       ``a_tables_at_swap``
   * - With two multipliers per size the 32 products of a crossing take
       16 clocks, so the copy of crossing n+1 overwrites columns 12 to 15
       of crossing n before they are read, and the lag grows by 4 clocks
       a crossing. Even with enough multipliers, beat 8 read from the
       accumulators or the copy carries crossing n+1 by the time tx sends
       it.
     - high
     - Four multipliers per size read two columns a clock and finish in 8
       clocks. The sums and flags go to a result register that holds them
       until tx has read beats 8 and 9.
     - ``full_occupancy`` (a jet in every core column of every crossing,
       10,000 crossings), ``a_copy_read_out``, ``a_result_held``,
       ``a_mht_crossing``
   * - Column sums reach 229,362, so bit 17 is a value bit. Towers of 1023
       at rows 3k in columns 20 to 22 with ``PU_CAP`` 0 and a calibration
       of 2.0 give column 20 a sum of 171,864, which a signed 18 x 12
       multiply reads as -90,280, so the block would send +90,280 instead
       of -171,864.
     - medium
     - Column sums are zero-extended to 19 bits before the signed product.
     - ``mht_colsum`` (coefficients -2.0 and 2047/1024), the model's
       independent NumPy check
   * - The saturated flag in beat 8 is set from reset with the tables at
       zero, so every frame with a saturated jet differs from revision 1,
       and "reads zero until loaded" holds only for MHTx and MHTy.
     - low
     - The specification states that the flag is sent from reset, and
       the expected frames are generated again.
     - ``core_halo``, ``calib_bins``, ``compact_jet`` and ``lone_tower``
       with the tables at their reset values, ``mht_threshold``
   * - Four instances each hold an exact MHTx of -0.5 LSB. Each rounds to
       0, so their sum is 0, while one rounding of the exact total gives
       -2. Four rounded parts differ from one rounding by up to 2 LSB.
     - low
     - Each instance sends its exact sums with 10 fraction bits in 33-bit
       fields, and the later merge of the instances rounds once.
     - ``chip_mht`` (the two instances' vectors, with fraction bits, add
       up exactly to the sum over both cores), the model's independent
       NumPy check

Merger of four instances
------------------------

The merger was checked in the same way against the whole design, before
its RTL was written. Each fix is in the merger part of :doc:`interface` and
in :doc:`microarchitecture`.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Instance 2 is reset during beat 5, so port 2's valid is low from
       beat 5 on while its data hold beat 4. Its size-1 list then repeats
       its first entries, so one entry wins two places in the 2-way merge
       with port 3, appears twice in the merged list and pushes out a good
       jet of port 3 without a flag. The held word also enters the missing
       HT of every size.
     - high
     - A beat that arrives with valid low is taken as zero, and the port
       is bad. A zeroed tail is an empty tail, so the lists stay sorted
       and the network stays exact.
     - ``merge_valid_fall`` (valid falling in each of beats 1 to 11 on
       each port, data held or random after the fall), ``chip4_reset``
   * - Bit 13 of entry 11 of port 1's size-0 list flips, so an ET of 20
       becomes 8,212. Port 1 fails its CRC and is bad, but the first 2-way
       merge takes the greater of a[0] and b[11] and drops port 0's leading
       jet of ET 200. Only the corrupt entry is flagged, and nothing from
       port 0 is.
     - medium
     - Each included list is checked for order by 11 neighbour comparisons
       beside the first network level. When any list of a size is out of
       order, every jet of that size's merged list is flagged suspect. The
       network's steps are specified, so the merged list is defined for
       unsorted lists too.
     - ``merge_unsorted`` (an unsorted list in each size, every jet of that
       size suspect and the other sizes unchanged)
   * - Instance 3's links are 3 clocks longer, so its orbit marker is
       delayed by 3 to keep its lanes inside the header window. Its frames
       then start 3 clocks after the others, its beat 0 always falls inside
       a slot, and port 3 is absent in every slot, losing 16 columns for
       good. If one instance is early instead, it wins the first beat 0
       after a gap and the other three become absent.
     - high
     - Each port passes a delay line of 0 to 7 clocks set by its ``DELAY``
       register before the slot logic, and the offset of a port's ignored
       beat 0 is kept in its ``OFFSET`` register. The latency is counted
       from the delayed beat 0, the latest port's pin clock.
     - ``merge_offset`` (offsets of 1 to 7 clocks with the delays unset,
       then set, then a ``DELAY`` write in mid-traffic),
       ``merge_beat0_inside``, ``chip4_delay``
   * - All four ports send MHTx = 2^32 - 1. The exact 35-bit sum divided by
       1024 rounds to 2^24, which a 25-bit two's complement field wraps to
       -2^24, so the vector flips direction.
     - low
     - The rounded MHTx and MHTy are 26 bits (bits 25:0 of beats 8 and 9).
     - ``merge_extremes`` (every port at 2^32 - 1 and at -2^32, sums
       ending in exactly half an LSB with q even and odd), the model's
       independent check with Python integers

η-elongated windows
-------------------

The programmable window height of revision 3 was checked in the same way
against the whole design. The two rows below are findings 19 and 20 of
that review, and each fix is in :doc:`interface` and
:doc:`microarchitecture`.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Size 0 at H = 6, every tower at ET 2 over a noise threshold of 1,
       seed threshold 20, and one tower of ET 100 at row 2, column 10. The
       window at row 2 covers rows 0 to 8 (sum 188) and the one at row 3
       covers rows 0 to 9 (sum 198), so the jet loses to its later
       neighbour and the first position of the plateau fails the seed. A
       clipped window lies inside the window of the next row inward, so
       rows 0 to H-1 and 40-H to 39 report a jet only when the rows beyond
       its window are empty.
     - medium
     - None in the logic, because the requirements define the seed on
       clipped window sums. :doc:`interface` states the band for every
       height, and the known-issues list names it as a limitation. Under
       the rule of this block a neighbour that fails the seed imposes
       nothing, so the case exactly as given reports its jet, and a jet in
       the band is lost only to an inward neighbour that passes the seed.
     - ``tall_eta_edge`` (every height of every size, the case as given,
       a jet reported with an empty row beyond its window and lost to a
       seed-passing inward neighbour with one row of energy)
   * - An lmax that receives window group j (centre rows 4j+2 to 4j+5) in
       slot j+2 takes it as group j+1, compares every centre with
       neighbours two rows off and reports wrong candidates. The timing
       budget of win and the storage of lbuf in the plan were out of date.
     - medium (document)
     - The units that change are listed: lbuf, win, lmax, the group field
       of the token, pu and csr. Window group 9 leaves win in slot 11
       (P+29), and lmax still sends row group 9 at P+31, as in revision 2.
       lbuf selects from 17 rows of each table, about 15 kbit.
     - ``full_occupancy_tall`` (latency 39 on every frame at H = 6,
       frames matched), ``tall_random``, and the window-group sequence
       assertions of the lbuf and lmax checkers

e/γ and τ clustering
--------------------

The clustering of revision 4 was checked the same way against the whole
design. The rows below are findings 21 to 25 of that review, and each fix
is in :doc:`interface` and :doc:`microarchitecture`.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Conditioning masks each layer, cuts it against its noise threshold,
       adds the layers, limits the sum at 1023 and then compares the three
       seeds. Three carry chains in a row exceed one clock, so cond takes a
       second clock and beat 0 moves to 40 clocks after the nominal
       trailer, while the model and the tests expect 39.
     - medium
     - cond keeps one clock and the latency stays 39. The jet tower is the
       limited sum of the raw layers, and the limit, the jet noise cut and
       the seed comparisons all read the unlimited sum side by side, which
       gives the same result because every threshold is at most 1023. The
       layer noise cuts of the cluster path run beside the addition.
     - ``clu_full_occupancy`` (latency 39 on both frames of every
       crossing), ``make synth`` of the whole instance with cond at one
       clock
   * - Noise thresholds of 4 on each layer and a tower of 6 split 3 + 3:
       both layers are cut and the jet tower becomes 0 instead of 6. A
       missing header on the EM lane of column 10 alone leaves its
       hadronic half, so split scenarios would not keep their jet results.
     - medium
     - ``NOISE_THR`` applies to the summed tower, so the jet path keeps its
       rule, and ``NOISE_EM`` and ``NOISE_HAD`` apply to the cluster path
       only. Existing scenarios keep their jet results when the layers sum
       to the old tower and every lane error is applied to both lanes of
       its column, and every expected frame is generated again.
     - every scenario of revision 3 on split towers, ``clu_layer_errors``
       (one layer's lane zeroed or failing its CRC, the other good),
       ``clu_thresholds``
   * - Reading "the 8 anchors at (r ± 1, x ± 1)" as the four diagonals, a
       lone tower gives two RoIs, side-by-side RoIs are legal and a group
       can exceed 16 candidates.
     - low (document)
     - The neighbours are the anchors of rows r-1 to r+1 and columns x-1
       to x+1 other than the anchor itself.
     - ``clu_lone_tower`` (a lone tower at each position of a 2 by 2, one
       RoI), ``clu_dense`` (16 RoIs in one group, the densest legal
       pattern), the RoI spacing proof ``clu_spacing`` and its concurrent
       assertion in the cluster checker
   * - The compactor asserts at most 12 candidates a group, so the cluster
       lists' legal 16 would fire it.
     - low
     - The bound is a parameter of the compactor: 12 for a jet size and 16
       for a cluster list.
     - ``clu_dense`` with the compactor's bound at 16, the compactor proof
       at its bound of 16
   * - The plan said 28 lanes carry 480 bits of towers a crossing, which is
       one lane's data words.
     - low (document)
     - 28 lanes carry 13,440 bits a crossing, and two layers need 26,880,
       so the lane count doubles.
     - None needed

Merge of the cluster lists
--------------------------

Revision 2 of the merger, which merges the four instances' cluster lists,
was checked the same way against the whole design. No serious fault was
found. The rows below are findings 26 to 28 of that review, and each fix
is in :doc:`interface`.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 22

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - Four good ports send frames 12 clocks apart. The words "idle or in
       the last beat of its current slot" start no slot at T+12, because
       the last beat was T+11, or, read the other way, let a beat 0 at
       T+11 start a slot of 11 clocks.
     - low (document)
     - The cluster frames follow the slot rule of the specification word
       for word. A slot starts on a jet beat 0 while the merger is idle or
       exactly 12 clocks after the start of the current slot, and a
       cluster beat 0 never starts one.
     - ``merge_clu_random`` (back-to-back frames of both kinds over a long
       run, every merged cluster frame matched, none lost),
       ``merge_clu_beat0`` (a cluster beat 0 in clock 11 of a slot is
       ignored)
   * - Instance 1 is in reset for a slot. Its jet frame is absent, but a
       rule that calls every cluster frame that is not included excluded
       would mark its cluster frame excluded, and both the absent and the
       excluded cluster counters would count.
     - low
     - An excluded cluster frame is present and not included. An absent
       cluster frame is only absent.
     - ``merge_clu_absent`` (one instance in reset for a slot: cluster
       status absent, only ``CLU_ABSENT_CNT`` counts),
       ``merge_clu_xnum`` (another crossing number: excluded, only
       ``CLU_EXCL_CNT`` counts)
   * - Each port sends 2 e/γ entries. The empty entries of port 0 would
       convert to φg = 10 and 63 - η = 63 and could leave in merged places
       8 to 11 with φg 10, and the suspect flag of an unsorted list would
       set bit 27 on empty entries, so the frame would differ from the
       all-zero convention.
     - low
     - An empty entry converts to an all-zero key and payload, and the
       suspect flag of a bad frame or an unsorted list is set on valid
       entries only.
     - ``merge_clu_unsorted`` and ``merge_clu_badcrc`` (lists shorter than
       12 from every port with an unsorted list and a bad frame, empty
       merged entries all zero and matched bit for bit), and the
       all-zero assertion on empty merged entries in the merger's checker
