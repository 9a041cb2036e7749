czf_gj
======

czf_gj inverts the Hermitian matrix G of every group by in-place Gauss-Jordan elimination, in
exactly the operation order of the specification's section "Weights", step 2, and hands X to
czf_wprod on czf_ginv_if. Eight complex PEs update one row of up to eight entries a cycle. Four
groups are interleaved so that the dependency between two pivot steps of one group, about 20
cycles, is hidden behind the steps of the other three.

Rolling schedule
----------------

Time is cut into 32-cycle frames of four 8-cycle slices. The group in grid position ``n`` of the
job takes interleave slot ``n mod 4`` and runs one pivot step in slice ``n mod 4`` of each of K
consecutive frames, so its steps are 32 cycles apart and its K steps take ``32K`` cycles. The
schedule does not depend on the job's frame ``F`` (section "Flow" of the specification). At
``F = 8`` the K steps take ``4P`` cycles, and the group four positions later enters the same slot
exactly when the earlier one has finished. At ``F = 16`` they take ``2P`` cycles, and each slot is
idle for half of the time.

The grid is anchored when the job's first group arrives. Later groups must arrive a whole number of
periods after it; a slot that czf_jobctl skips is simply an empty slot, carries no token and
flags nothing. Groups arrive ``P = F K`` cycles apart, which lands on slice n mod 4 only when
``P/8 mod 4 = 1``, so a group waits ``w = 8 * ((n(1 - P/8)) mod 4)`` cycles (0, 8, 16 or 24) for
its slice. The drain buffer evens this out, so every group leaves at the same latency.

In step ``p`` the slot's rows are issued at slice cycles 0 to K-1 in the order ``p+1, ..., K-1, 0,
..., p``. Row ``p+1`` comes first because it becomes the next pivot row, and row ``p`` comes last
because it needs no read: its final values are the scaled pivot row computed in the previous step.

.. list-table:: Step pipeline (cycles after the issue of a row)
   :header-rows: 1

   * - cycle
     - row update
     - pivot path (first row of a step only)
   * - 0
     - read the run store, or the load buffer in step 0
     -
   * - 1
     - select operands, register
     -
   * - 2 to 6
     - complex multiply ``A[i][p] A'[p][j]``
     -
   * - 7 to 9
     - complex subtract from ``A[i][j]``
     -
   * - 10
     - write the run store, or the drain buffer in step K-1
     - capture the row and ``d = re(A[p+1][p+1])``
   * - 11
     -
     - pivot test, reciprocal starts
   * - 17
     -
     - ``r`` copied into one register for each lane
   * - 18
     -
     - scale the row by ``r``
   * - 20
     -
     - scaled pivot row and ``r`` stored for the slot

The next step of the slot uses the scaled row from cycle 33, which leaves 12 cycles of margin. The
lane copies of ``r`` cost one of those cycles, and they are needed because one reciprocal register
cannot drive the sixteen multipliers of the scaling in a cycle.

Every PE computes ``y = a - b c``. An eliminated row uses ``a = A[i][j]``, ``b = A[i][p]`` and
``c = A'[p][j]``. Lane ``p`` of an eliminated row uses ``a = 0``, ``c = r + 0j``, which gives
``A[i][p] neg(r)`` bit for bit. The pivot row uses ``b = 0``, so ``a - 0`` passes the scaled row
and ``r`` through unchanged. The multiply and add with zero never overflow and never round.

The first pivot of a group has no previous step. Its row 0 is read from the load buffer in the
last cycle of the slot's slice one frame before the group's first step, a cycle in which no step
reads the load buffer, and is delayed three cycles to enter the pivot path in the same frame
position as a normal pivot row. The slot's previous group is then in its last step, which has no
next pivot, so the two never meet.

Buffers
-------

Buffer depths follow ``Q = (t2 - t1 + τ) / α`` from "System-on-Chip Architectures", chapter 11,
section 11.3.5 (Queues), with ``α = P``. A group's work takes the same cycles at both frames, and
its period doubles at ``F = 16``, so ``F = 8`` sets every depth.

.. list-table::
   :header-rows: 1

   * - buffer
     - shape
     - sizing
   * - load buffer
     - 8 banks (one a column) of 32 x 50 bits, ring of rows
     - ``t1`` is the group's first entry, at most P before its last, ``t2`` the last read of step
       0, 57 cycles after the last entry, ``τ = 1``. ``Q = (57 + P) / P`` groups of K rows, at most
       21 rows (K = 7).
   * - run store
     - 32 x 400 bits, one 8-row region a slot
     - a group stays ``32K`` cycles, one region for each of the four slots
   * - drain buffer
     - 16 x 400 bits, ring of rows
     - a row stays at most 25 cycles, at most 8 rows in flight (one group at K = 8)
   * - release queue
     - 16 entries
     - ``(L - 3) / P + 1``, at most 9 groups (K = 1, ``F = 8``) and 5 at ``F = 16``

G arrives in row-major order of the upper triangle. Entry ``(r, c)`` is written into bank ``c`` at
row ``r`` and its conjugate into bank ``r`` at row ``c``, so each bank takes at most one write a
cycle and a full row of G is one read of all eight banks. The run store is read by the slot in
its slice and written ten cycles later in the next slice, so its one read and one write a cycle
never collide and are never shared with loading or draining.

Latency and release
-------------------

.. list-table::
   :header-rows: 1

   * - quantity
     - value
     - derivation
   * - last G entry to first X row
     - ``32 + 32K`` (``GINV_LAT_CYCLES + GINV_LAT_PERIODS * 8K``), ``32 + 4P`` at ``F = 8`` and
       ``32 + 2P`` at ``F = 16``
     - arrival register 1, row 0 read at the earliest 1 later, first step 25 after that plus the
       slice wait (at most 24), last step ``32(K-1)`` later, its last row written 10 later; the
       release reads each row one cycle after its write at the largest wait
   * - pivot step dependency
     - 21 cycles of 32
     - PE 10, capture 1, reciprocal 6, lane copies 1, scaling 2, register 1
   * - rows of a group on czf_ginv_if
     - K consecutive cycles
     -

A group is released from the drain buffer at a fixed time after its arrival, independent of its
wait. The release delay is computed from K, not from the job's P, because the pivot steps take
``32K`` cycles at both frames. Columns at and above K are sent as +0.

Special cases
-------------

* A group is flagged when any pivot is zero, negative or below the job threshold. It then leaves
  as X = I with ``identity`` set, and ``cfg.singular`` pulses once with its first row.
* An SU job runs the same schedule and the same pivot tests and sends X = I for every group, as the
  reference model does. Its float overflows count like those of any other job.
* ``cfg.flush`` clears every slot, pipeline valid and queue entry at once. A row on czf_ginv_if in
  the flush cycle belongs to the dropped work.
* ``cfg.gj_overflow`` is sticky and cleared by ``cfg.start``. It counts the reciprocal of every
  pivot, the pivot-row scaling of lanes ``j < K, j ≠ p`` and the PE lanes ``j < K`` of eliminated
  rows, which are exactly the operations of the specification.

Checker
-------

czf_gj_check asserts:

* G entries are upper-triangle entries of the job's K, one group at a time, with the last entry at
  ``(K-1, K-1)``;
* every group after the anchor arrives on the slot grid, into a slot that is free;
* row 0 of a group is read only while the slot is empty or in its last step, and never in the same
  cycle as a step-0 row read;
* the run store and the drain buffer never read and write one address in one cycle, every drained
  row is written once before it is read, and the load ring never holds more than 32 rows;
* every step finds the scaled pivot row of its slot stored in an earlier cycle, after the slot's
  previous step began;
* the release queue neither overflows nor underflows;
* X rows of a group are consecutive, in order, start at row 0 and end at row K-1, and the singular
  pulse comes only with a first row;
* the overflow flag is clear after a start.

No property is judged in a reset cycle, and a property is dropped when any of its cycles has a
start or a flush (``clear``). The checker reads ``clear`` through ``$sampled``, because a disable
condition is otherwise read at its current value, which at the clock edge already belongs to the
next cycle.

Unit test
---------

The testbench in ``dv/unit/gj`` reads vectors of the reference model
(``gen_unit_vectors.py --unit gj``), groups the cases that share K, SU and threshold into jobs of
up to 48 groups, and runs each job once at each frame (``P = 8K`` and ``P = 16K``). It sends the
groups at the full group rate with random entry gaps and random empty slots. It checks every entry
of X, the identity flag, the singular pulse, the group tags and the latency of every group, and
now and then runs a job that is flushed part way before running it again. ``make test-gj`` runs it
in Verilator (``make test-gj-verilator``) and in the event simulator (``make test-gj-sim``).
