czf_gram
========

czf_gram turns the columns of V that czf_givens sends into the rows of H, forms the upper triangle
of ``G = HH^H + diag(λ_k)`` for each group as the specification's section "Weights", step 1, says,
and keeps H for czf_wprod. It also holds the job's per-row λ, which czf_wprod reads as well. Row
``k`` of H is the conjugate of stream ``k``'s column, streams in user order, with antennas at and
above Nt set to zero. G takes one dot product of length 8 a cycle on czf_cdot8 (eight complex
MACs), ``K(K+1)/2`` entries a group, sent on czf_gmat_if in row-major order of the upper triangle.

The datapath has ``NLANE`` = 8 lanes. A job's frame ``F`` (section "Flow" of the specification) is
8 for up to eight antennas and 16 for 9 to 16, and ``cfg.job.wide`` selects it. At ``F = 8`` a row
of H is one beat of eight lanes, the job's active antennas in mask order. At ``F = 16`` it is two
beats, compact antennas 0 to 7 in beat 0 and 8 to 15 in beat 1. The physical antenna of a lane
matters only where czf_wprod places the coefficients in the weight word.

Column input
------------

czf_vcol_if carries one beat of a column a cycle with its group, user, stream and beat tags and
first and last flags. Columns of a group come in stream order. At ``F = 8`` two columns are always
at least eight cycles apart. At ``F = 16`` a column is beat 0 followed by beat 1 in the next
cycle, and the beats 0 of two columns are at least 16 cycles apart. Each beat is conjugated, its
lane ``a`` is zeroed when ``8 beat + a`` is at or above Nt, and it is registered, then written in
the same cycle into the H skew buffer and into the current group's rows of its beat.

While ``cfg.job.sel`` is set, in the passes of a selection job, the unit ignores every column and
every SNR item. The same beats reach czf_sel, which stores the sample groups. No row is written,
so no G entry, no λ and nothing further down the weight path follows, and no weight word is
written. The job word of a pass stays in place from its start to the start of the next job, so
the gate covers every beat of the pass.

.. list-table:: czf_vcol_if
   :header-rows: 1
   :widths: 18 10 72

   * - signal
     - width
     - meaning
   * - ``valid``
     - 1
     - one beat of a column in this cycle
   * - ``grp``, ``grp_first``, ``grp_last``
     - 10, 1, 1
     - group, and the job's first and last group
   * - ``user``
     - 3
     - user whose V the column belongs to
   * - ``stream``
     - 3
     - stream index ``k``, the row of H
   * - ``beat``
     - 1
     - compact antennas 8 to 15, only at ``F = 16``
   * - ``first``, ``last``
     - 1, 1
     - beat 0 of stream 0, and the last beat of stream ``K-1`` of the group
   * - ``data``
     - 8 x 50
     - the beat's active antennas in mask order, zero from Nt, real part in the low half

Entries
-------

When the group's last beat is in, the entries are issued in row-major order, one a cycle at
``F = 8`` and one every two cycles at ``F = 16``. An entry reads row ``c`` of the current group,
beat 0 and then beat 1 in the next cycle at ``F = 16``. On a diagonal entry the same reads also
load row ``r`` into the pivot register, which has one 400-bit half a beat and serves the rest of
row ``r`` of G, so one read a cycle is enough. The dot product is ``H[r] · conj(H[c])``, and
``λ_r`` of the entry's row is then added to the real part by one adder. Off the diagonal the adder
adds +0, which returns the dot product unchanged, so every entry has the same path.

At ``F = 16`` czf_cdot8 computes the tree of beat 0 and then that of beat 1 on consecutive
cycles. The first is held in a register, and one complex add forms
``T16 = add(T8(beat 0), T8(beat 1))`` before the λ adder, as the specification's section "Float
format" defines the sums over antennas. Both trees and the beat add count for the overflow flag.

Row ``c`` is conjugated before the operand register and czf_cdot8 runs with ``conj_b`` clear. The
negation is the same ``fp_neg`` that czf_cmul would apply, so the bits are those of ``conj_b`` set,
but the multipliers see both operands straight from registers.

The current group's rows are kept in two arrays of 8 x 400 bits, one a beat, which the RAM wrapper
builds from flops. A single array of 16 rows would exceed the flop limit and go to macros. The next
group's row ``c`` can only arrive ``F`` cycles after its stream ``c-1``, which is after the last
read of the current group's row ``c`` in every K, so each array needs only eight rows.

Output delay ring
-----------------

Entries leave through a 128-entry ring that is written every cycle and read a fixed distance
behind. The distance is ``37 - K(K+1)/2`` at ``F = 8`` (36 at K = 1, 1 at K = 8) and
``2(37 - K(K+1)/2) - 1`` at ``F = 16`` (71 at K = 1, 1 at K = 8), which puts the last entry of
every group at the same distance from the last column, whatever K is, so the job time stays
linear in P. The largest distance, 71, sets the depth. After a reset or a flush the ring output is
held off until all 128 entries have been rewritten.

.. list-table:: Pipeline, last beat in cycle t, entry e of E = K(K+1)/2
   :header-rows: 1
   :widths: 22 22 56

   * - ``F = 8``
     - ``F = 16``
     - work
   * - t + 1
     - t + 1
     - conjugated row written to the skew buffer and the current group's rows
   * - t + 2 + e
     - t + 2 + 2e + b
     - row ``c`` (beat ``b``) read, pivot register loaded on the diagonal
   * - t + 4 + e
     - t + 4 + 2e + b
     - operands into czf_cdot8 (row ``c`` conjugated), and ``λ_r`` or +0 into the adder's delay
   * - t + 18 + e
     - t + 18 + 2e + b
     - tree out of czf_cdot8, into the λ adder at ``F = 8``, beat 0 into its hold register at
       ``F = 16``
   * -
     - t + 19 + 2e
     - held beat 0 and beat 1 into the beat adder
   * -
     - t + 22 + 2e
     - beat sum into the λ adder
   * - t + 21 + e
     - t + 25 + 2e
     - entry written into the ring
   * - t + 60 - E + e
     - t + 100 - 2E + 2e
     - entry on czf_gmat_if

Latency and rate
----------------

.. list-table::
   :header-rows: 1
   :widths: 34 16 16 34

   * - span
     - ``F = 8``
     - ``F = 16``
     - derivation
   * - last beat to last G entry
     - 59
     - 98
     - to the ring, ``E - 1`` or ``2(E - 1)`` for the entries, the ring distance, then 2 (read and
       output register)
   * - last beat to first G entry
     - ``60 - K(K+1)/2``
     - ``100 - K(K+1)``
     - entries leave on consecutive cycles, or every other cycle at ``F = 16``
   * - group's first angle beat to last G entry
     - ``2P + 149``
     - ``2P + 237``
     - ``2P + 90`` or ``2P + 139`` in czf_givens, then 59 or 98

A group needs ``K(K+1)/2`` cycles of the dot product at ``F = 8`` and ``K(K+1)`` at ``F = 16``
(36 and 72 at K = 8), never more than its period ``P = F K``, so the unit keeps up with one group
every P cycles in every mode.

H skew buffer
-------------

H stays in a 1R1W RAM of 16 group slots of eight rows of two beats (256 x 400 bits). Slot
``grp mod 16``, row ``k``, beat ``b`` holds that beat of row ``k`` of the group, and a job at
``F = 8`` uses beat 0 only. czf_wprod reads a beat by group, row and beat (``rd_beat``, 0 at
``F = 8``) on czf_hrow_if and gets it ``HROW_LAT = 2`` cycles later (RAM read and output
register). Lanes at and above Nt antennas read as zero.

A group's H must stay readable from its last G entry until 8 group periods later, at both frames.
Following "System-on-Chip Architectures, 11 Systolic arrays", section 11.3.5 (Queues), the slot
count is ``Q = (t2 - t1 + τ) / α`` with ``t1`` the write of the group's row 0 (beat 0), ``t2`` the
last G entry plus 8P, ``τ = HROW_LAT = 2`` and ``α = P``. Row 0 is written ``F(K-1) - 1`` cycles
before the last beat at ``F = 8`` and ``F(K-1)`` at ``F = 16``, so

* at ``F = 8``, ``Q = (P - 9 + 59 + 8P + 2) / P = (9P + 52) / P``, 10 slots at K = 8 and 16 at
  K = 1 (15.5), and
* at ``F = 16``, ``Q = (P - 16 + 98 + 8P + 2) / P = (9P + 84) / P``, 10 slots at K = 8 and 15 at
  K = 1 (14.25),

so 16 slots cover every mode. In time, when groups come back to back, a group's row 0 is
overwritten ``15P - 50`` cycles after its last G entry at ``F = 8`` and ``15P - 82`` at
``F = 16``. That is 910 and 70 cycles at K = 8 and K = 1 for ``F = 8``, against 8P = 512 and 64,
and 1,838 and 158 for ``F = 16``, against 1,024 and 128. Beat ``b`` of row ``r`` is written, and
overwritten, ``F r + b`` cycles after row 0, so it stays that much longer.

Row lambda
----------

Each row ``k`` of G has its own ``λ_k``, as the specification's section "Regularization" says.
czf_gram_lambda keeps the eight values in a register that drives czf_lambda_if, from which the
diagonal adder and czf_wprod's residual both read them. The register is loaded in the header step,
which every job that passed its checks takes before group 0, MMSE or not.

In the header step czf_unpack sends one item a user on czf_snr_if, in user order, with the row of
the user's first stream, its stream count and a code for each stream. Each row of an eight-row code
register takes its code from the item that covers it, picked by the row's offset from the item's
first row, and sets its held bit. A row counter then walks rows 0 to K-1 and issues a row in the
first cycle its code is held. Items of one stream are followed as they come, and items of up to
four streams are caught up with one row a cycle.

The issued row's code selects its entry of the SNR_LIN table (czf_snr_rom), and the entry is
registered and multiplied by ``JOB_LAMBDA`` on one czf_fmul. In a job that is not MMSE, or is SU,
the row takes ``JOB_LAMBDA`` itself in place of the product after the same cycles, so both modes
load the register at the same time and a fixed-mode job gives the bits of release 1.1.

.. list-table:: Row lambda, row issued in cycle t
   :header-rows: 1
   :widths: 22 78

   * - cycle
     - work
   * - t
     - code of the row selected, table entry registered
   * - t + 1
     - table entry and ``JOB_LAMBDA`` into czf_fmul
   * - t + 3
     - product or ``JOB_LAMBDA`` written into the row, and valid set with row K-1

The valid flag is set with the write of row K-1 and cleared by ``cfg.start``, ``cfg.flush`` and
the job's last word write (``valid`` and ``last`` on czf_wwrite_if, taken from its monitor
modport). Nothing is written between, because the walk stops at row K-1 and restarts only at the
next start. A row is held from the cycle after its item, so the register is valid at most
``K + 4`` cycles after the header step's first item, long before group 0's first diagonal entry.
Rows at and above K are not converted and keep old values, and nothing reads them.

Note that czf_wprod reads the register at every residual entry. At a job's start the register
still holds the previous job's values, so a copy taken at the start would be wrong.

Overflow
--------

The overflow of czf_cdot8 (each beat's tree), of the beat add and of the λ adder, for valid entries
of a job that is not SU, sets ``cfg.gram_overflow``, which is cleared at ``cfg.start``. In an MMSE
job that is not SU, the overflow of a row's conversion sets it too.

Checker
-------

czf_gram_check is bound into the unit and asserts:

* columns come in stream order from 0, with the last flag on the last beat of stream ``K-1``, and
  a group's rows are complete only when the previous group has finished issuing;
* at ``F = 8`` no beat 1 comes and columns are at least eight cycles apart, and at ``F = 16``
  every beat 0 is followed in the next cycle by beat 1 of the same stream and group, beat 1 comes
  only then, and the beats 0 of two columns are at least 16 cycles apart;
* an entry reads its row in one cycle at ``F = 8``, and beats 0 and 1 on consecutive cycles at
  ``F = 16``;
* entries leave in row-major order of the upper triangle, on consecutive cycles of one group at
  ``F = 8`` and every other cycle at ``F = 16``, with the last flag on ``(K-1, K-1)``;
* the last entry leaves exactly 59 cycles (``F = 8``) or 98 cycles (``F = 16``) after the group's
  last beat, and never without one, outside the passes of a selection job;
* in a selection pass, no column is taken, no G entry leaves and no λ is converted or valid;
* every czf_hrow_if read names a group whose rows are still in their slot (the checker keeps the
  group written into each slot), a row below K, and beat 0 at ``F = 8``;
* each header-step item has 1 to 4 streams and starts at the row after the previous item's last,
  the last item ends at row K-1, and no item follows it in the job;
* each row below K is converted once a job, in row order, with the last flag on row K-1;
* the λ register is never written while valid and does not change while valid, its valid flag
  rises only after the write of row K-1 and falls only at a start, a flush or the job's last word,
  and it is valid at every diagonal entry;
* the overflow flag is clear after ``cfg.start``.

No property is judged in a reset cycle. The properties of the column order, the entry order and
timing, the items and the λ rows are dropped when any of their cycles has ``cfg.start`` or
``cfg.flush``, read through ``$sampled`` because a disable condition is otherwise read at its
current value, which at the clock edge already belongs to the next cycle. A group whose last column
comes in the cycle of a flush therefore owes no last entry.

Verification
------------

czf_gram has no unit testbench of its own. It is covered by the top-level tests. During design a
scratch bench drove czf_givens and czf_gram together from the reference model (60 jobs of random
Nt from 1 to 8, mixed users, λ zero or a power of two, up to 23 groups back to back) and compared
every G entry with the model, the cycle of every last entry, and every H row read 8P after the
group's last entry.
