Unit tests
==========

Three units have a testbench of their own: the lane receivers (``sfj_rx``),
the local maxima (``sfj_lmax``) and the sort (``sfj_sort_compact`` and
``sfj_sort_merge``). Each testbench drives its unit at the unit timing of
:doc:`microarchitecture`, with the token beside the data, and compares every
output clock with a reference written in the testbench from :doc:`interface`.
The references are plain behavioural code and share nothing with the RTL.

Every testbench draws its stimulus from a generator of its own, seeded by
``+seed``, so that Verilator and the four-state simulator see the same
stimulus. It prints its progress every 100 crossings (1,200 clocks for the
receivers), prints counts of the stimulus and of each kind of error at the
end, and ends with ``TEST PASSED <name>`` only when no check failed and at
least the stated number of crossings and comparisons were made. Otherwise
it ends with ``$error``. The first few differences of each kind are printed
as ``ERROR:`` lines. A cycle watchdog ends a run that passes ``+max_clocks``
(a default above the run length) with ``$error``.

.. list-table::
   :header-rows: 1

   * - Testbench
     - Unit
     - Crossings
     - Needed to pass
   * - ``dv/unit/rx/tb_rx.sv``
     - ``sfj_rx``
     - 400
     - 300 crossings, 200,000 comparisons
   * - ``dv/unit/lmax/tb_lmax.sv``
     - ``sfj_lmax``
     - 600
     - 400 crossings, 1,000,000 comparisons
   * - ``dv/unit/sort/tb_sort.sv``
     - ``sfj_sort_compact``, ``sfj_sort_merge``
     - 800
     - 400 crossings, 200,000 comparisons

Lane receivers
--------------

The testbench builds the whole run at the pins first: a lock, crossings
back to back with a short orbit so that the crossing number wraps, and a few
resyncs whose relock comes 60 to 90 clocks after the last issued slot. Each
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
  missing-header, crossing-mismatch and bad-CRC flags of all 28 lanes;
* the spy tap at P+9+k (``m_spy_valid``, ``m_spy_beat`` = k and the raw word
  of every lane that entered a frame), and no spy beat outside a crossing.

The testbench drives the TTC side as :doc:`microarchitecture` describes
under "Timing control to receivers". Lane words go in as they are at the
pins. ``s_phase``, ``s_xnum``, ``s_search`` and ``s_flush`` describe the pin
word of the clock before. ``s_search`` is high through all 12 slots of every
issued crossing, the phase and crossing number run on for 60 clocks after
the last issued slot began and then rest at zero until the next lock, and
``s_flush`` is high for the clock of each locking marker. A header marker in
phases 0 to 6 counts toward crossing mismatch even inside an earlier frame.
Playback is not driven by this testbench: ``s_play_valid`` stays low and
``s_play_data`` zero. The top-level spy tests replay captured crossings
through the receivers.

Local maxima
------------

The testbench sends whole crossings of window sums, flags, central ET and
seed bits, group j in slot j+1 with the token, and expects group j in slot
j+2 two clocks later. Beside a token without ``gvalid`` it sends random data
in about half of the crossings, so a unit that reads it as rows 40 to 43 or
as rows of the previous crossing fails. Crossings come back to back or with
a few idle clocks. The kinds of crossing are:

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

Window sums of the kinds built from towers are computed in the testbench
with rows clipped at the η edges. The reference checks every core position
of the crossing against its 24 neighbours by brute force: only neighbours
in rows 0 to 39 that pass the seed count, the key is {W, central ET}, and a
candidate must be strictly greater than every earlier neighbour and at
least equal to every later one in raster order. Every candidate bit,
``m_sum``, ``m_hsat``, ``m_hbad`` and the token are compared. On the unit's
own output the testbench also checks that no two candidates of one size lie
within 2 rows and 2 columns and that no group holds more than 12.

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

Use ``tb_rx`` and ``tb_sort`` with their own lists in the same way. The
testbenches take these plusargs:

====================== =================================================
Plusarg                Meaning
====================== =================================================
``+seed=N``            Seed of the stimulus (default 1)
``+test_name=NAME``    Name printed in the closing line (default
                       ``unit_rx``, ``unit_lmax`` or ``unit_sort``)
``+crossings=N``       Crossings to run (the defaults are in the table
                       above)
``+max_clocks=N``      Watchdog limit in clocks
====================== =================================================

To run them with ``make test``, list them in ``dv/tests/tests.txt`` as
``unit_rx``, ``unit_lmax`` and ``unit_sort`` with their file lists.
