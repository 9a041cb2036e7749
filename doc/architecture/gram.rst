czf_gram
========

czf_gram turns the columns of V that czf_givens sends into the rows of H, forms the upper triangle
of ``G = HH^H + diag(λ_k)`` for each group as the specification's section "Weights", step 1, says,
and keeps H for czf_wprod. It also holds the job's per-row λ, which czf_wprod reads as well. Row ``k`` of H is the conjugate of stream ``k``'s column, streams in user
order, with antennas at and above Nt set to zero. G takes one dot product of length 8 a cycle on
czf_cdot8 (eight complex MACs), ``K(K+1)/2`` entries a group, sent on czf_gmat_if in row-major
order of the upper triangle.

A row of H has ``NLANE`` = 8 lanes, the job's active antennas in mask order. The physical antenna
of a lane matters only where czf_wprod places the coefficients in the weight word. czf_jobctl
refuses a job of more than eight antennas, so the unit keeps the widths of release 1.4.0, and only
the compare of a lane with Nt takes the 5-bit count of the 16-bit mask.

Column input
------------

czf_vcol_if carries one column a beat with its group, user and stream tags and first and last
flags. Columns of a group come in stream order, and two beats are always at least eight cycles
apart (czf_givens sends one column every eight cycles). Each column is conjugated, masked to Nt
antennas and registered, then written in the same cycle into the H skew buffer and into a small
RAM of the current group's rows.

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
     - one column in this cycle
   * - ``grp``, ``grp_first``, ``grp_last``
     - 10, 1, 1
     - group, and the job's first and last group
   * - ``user``
     - 3
     - user whose V the column belongs to
   * - ``stream``
     - 3
     - stream index ``k``, the row of H
   * - ``first``, ``last``
     - 1, 1
     - stream 0 and stream ``K-1`` of the group
   * - ``data``
     - 8 x 50
     - rows of the column for active antennas 0 to Nt-1, zero above, real part in the low half

Entries
-------

When the group's last column is in, the entries are issued one a cycle in row-major order. Each
issue reads row ``c`` from the current-group RAM. On a diagonal entry the same read also loads row
``r`` into a register, which serves the rest of row ``r`` of G, so one read a cycle is enough. The
dot product is ``H[r] · conj(H[c])``, and ``λ_r`` of the entry's row is then added to the real part
by one adder. Off the diagonal the adder adds +0, which returns the dot product unchanged, so every
entry has the same path.

Row ``c`` is conjugated before the operand register and czf_cdot8 runs with ``conj_b`` clear. The
negation is the same ``fp_neg`` that czf_cmul would apply, so the bits are those of ``conj_b`` set,
but the multipliers see both operands straight from registers.

The next group's row ``c`` can only arrive eight cycles after its stream ``c-1``, which is after
the last read of the current group's row ``c`` in every K, so the current-group RAM needs only
eight rows.

Output delay ring
-----------------

Entries leave through a 64-entry ring that is written every cycle and read a fixed distance
behind, ``37 - K(K+1)/2`` cycles (36 at K = 1, 1 at K = 8). This puts the last entry of every
group at the same distance from the last column, whatever K is, so the job time stays linear in
P. After a reset or a flush the ring output is held off for 64 cycles, until every entry has been
rewritten.

.. list-table:: Pipeline, last column in cycle t, entry e of E = K(K+1)/2
   :header-rows: 1
   :widths: 22 78

   * - cycle
     - work
   * - t + 1
     - conjugated row written to the skew buffer and the current-group RAM
   * - t + 2 + e
     - row ``c`` read, row ``r`` register loaded on the diagonal
   * - t + 4 + e
     - operands into czf_cdot8 (row ``c`` conjugated), and ``λ_r`` or +0 into the adder's delay
   * - t + 18 + e
     - dot product into the λ adder
   * - t + 21 + e
     - entry written into the ring
   * - t + 60 - E + e
     - entry on czf_gmat_if

Latency and rate
----------------

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - span
     - cycles
     - derivation
   * - last column to last G entry
     - 59
     - 21 to the ring + (E - 1) + (37 - E) in the ring + 2 (read and output register)
   * - last column to first G entry
     - ``60 - K(K+1)/2``
     - the entries of a group leave on consecutive cycles
   * - group's first angle beat to last G entry
     - ``2P + 149``
     - ``2P + 90`` in czf_givens, then 59

A group needs ``K(K+1)/2`` cycles of the dot product (36 at K = 8), never more than its period
``P = 8K``, so the unit keeps up with one group every P cycles in every mode.

H skew buffer
-------------

H stays in a 1R1W RAM of 16 group slots of eight 400-bit rows (128 x 400 bits). Slot
``grp mod 16`` row ``k`` holds row ``k`` of the group. czf_wprod reads a row by group and row on
czf_hrow_if and gets it ``HROW_LAT = 2`` cycles later (RAM read and output register). Rows at and
above Nt antennas read as zero.

A group's H must stay readable from its last G entry until 8 group periods later. Following
"System-on-Chip Architectures, 11 Systolic arrays", section 11.3.5 (Queues), the slot count is
``Q = (t2 - t1 + τ) / α`` with ``t1`` the write of the group's first row, 8(K-1) - 1 cycles
before the last column, ``t2`` the last G entry plus 8P, ``τ = HROW_LAT = 2`` and ``α = P``:

``Q = (8(K-1) - 1 + 59 + 8P + 2) / P = (9P + 52) / P``

That is 10 slots at K = 8 and 16 at K = 1 (15.5), so 16 slots cover every mode. In time, a
group's rows stay for ``15P - 50`` cycles after its last G entry when groups come back to back,
which is 910 cycles at K = 8 and 70 at K = 1, against 8P = 512 and 64.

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

The overflow of czf_cdot8 and of the λ adder, for valid entries only, sets ``cfg.gram_overflow``,
which is cleared at ``cfg.start``. In an MMSE job that is not SU, the overflow of a row's
conversion sets it too.

Checker
-------

czf_gram_check is bound into the unit and asserts:

* columns come at least eight cycles apart, in stream order from 0, with the last flag on stream
  ``K-1``, and a group's rows are complete only when the previous group has finished issuing;
* entries leave in row-major order of the upper triangle on consecutive cycles of one group, with
  the last flag on ``(K-1, K-1)``;
* the last entry leaves exactly 59 cycles after the group's last column, and never without one,
  outside the passes of a selection job;
* in a selection pass, no column is taken, no G entry leaves and no λ is converted or valid;
* every czf_hrow_if read names a group whose rows are still in their slot (the checker keeps the
  group written into each slot), and a row below K;
* each header-step item has 1 to 4 streams and starts at the row after the previous item's last,
  the last item ends at row K-1, and no item follows it in the job;
* each row below K is converted once a job, in row order, with the last flag on row K-1;
* the λ register is never written while valid and does not change while valid, its valid flag
  rises only after the write of row K-1 and falls only at a start, a flush or the job's last word,
  and it is valid at every diagonal entry;
* the overflow flag is clear after ``cfg.start``.

Verification
------------

czf_gram has no unit testbench of its own. It is covered by the top-level tests. During design a
scratch bench drove czf_givens and czf_gram together from the reference model (60 jobs of random
Nt from 1 to 8, mixed users, λ zero or a power of two, up to 23 groups back to back) and compared
every G entry with the model, the cycle of every last entry, and every H row read 8P after the
group's last entry.
