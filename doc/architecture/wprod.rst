czf_wprod
=========

czf_wprod turns X from czf_gj and H from czf_gram into the weight word of each group, following
the specification's section "Weights", steps 3 to 6: ``W = H^H X``, one residual correction
``E[k][c] = δ(k,c) - (T[k][c] + X[k][c] λ_k)`` with ``T = HW``, ``W <- W + WE`` (skipped when
X = I), column norms, reciprocal square root,
per-stream or Frobenius normalization with the output gain, the limit step of section "Power
limits", rounding to Q1.11 and the 3,072-bit word in physical-antenna rows, written as two
half-words. Three stages of eight complex MACs (czf_cdot8), a norm stage, the limit step and the
scaling each take one group per P cycles and work on consecutive groups at the same time.

The stages work on ``NLANE`` = 8 lanes. W has one row for each of the job's active antennas
``a < Nt`` in mask order, up to 16, and the 16 physical antennas appear only in the limits and in
the word. czf_wprod_ctl places row ``a`` at the ``a``-th set bit of the 16-bit mask. A vector over
the antennas is one beat of eight lanes at ``F = 8`` and two beats at ``F = 16`` (section "Flow"
of the specification, ``cfg.job.wide``), active antennas 0 to 7 first. The sums over antennas, the
products ``T`` of the residual and the column powers ``n_c``, are then
``add(T8(beat 0), T8(beat 1))`` as section "Float format" defines them. Sums over streams or
columns keep one tree of eight terms.

Parts
-----

czf_wprod holds only the instances of its parts and their connections to its ports, so every gate
of the unit is laid out with one of the parts (see Synthesis and layout, section Units).

.. list-table::
   :header-rows: 1

   * - part
     - instances
     - contents
   * - czf_wprod_ctl
     - 1
     - job registers, the H reads of both beats and the two-cycle delay of X rows, the write
       counters of the input rings, group records and stage starts, the two half-word writes and
       the limited flag, overflow flag
   * - czf_wprod_transpose
     - 3
     - column stores of X, of H beat 0 and of H beat 1
   * - czf_wprod_store
     - 4
     - row rings of X and H, column rings of W and E (and inside czf_wprod_transpose and
       czf_wprod_wrows)
   * - czf_wprod_collect
     - 2
     - lane register and write counter of the W and E column rings
   * - czf_wprod_wrows
     - 1
     - W row ring
   * - czf_wprod_w, czf_wprod_resid, czf_wprod_fix
     - 1 each
     - the three stages of complex MACs
   * - czf_wprod_norm
     - 1
     - powers, column norms, reciprocal square root and gain
   * - czf_wprod_limit
     - 1
     - limit reciprocals R, rings of e, s and q, row dots, maximum, root and the scales s'
   * - czf_wprod_out
     - 1
     - W' delay line, scaling, rounding, the word register and the half-word select

Stages
------

Times are in cycles after ``u``, the cycle in which row 0 of the group's X and H is written into
the input stores. X rows arrive on czf_ginv_if at ``u - 2 + i``, and beat 0 of the H row with the
same index is read from czf_gram in that cycle, so both are written together two cycles later. At
``F = 16`` beat 1 of H rows 0 to K-1 is read in the K cycles after the group's last X row, at
``u - 2 + K + j``, and written at ``u + K + j``. Where the frames differ, the table gives the time
at ``F = 16`` second.

.. list-table::
   :header-rows: 1

   * - stage
     - entries, order
     - reads start
     - result
   * - W = H^H X
     - ``Nt x K``, columns k outer
     - ``u + 8``
     - ``W[a][k]`` 16 cycles after its read
   * - E = I - HW - diag(λ) X
     - ``K x K``, columns c outer, two reads an entry at ``F = 16``
     - ``u + 24 + P``
     - ``E[k][c]`` 22 cycles after its read, or 25 after its beat-1 read
   * - W + WE
     - ``Nt x K``, columns c outer
     - ``u + 46 + 2P``
     - ``W'[a][c]`` 19 cycles after its read
   * - norms
     - one a column
     - as W' leaves
     - all norms held at ``u + 80 + 3P``, ``u + 83 + 3P``
   * - scales
     - K roots, or one for Frobenius
     - ``u + 81 + 3P``, ``u + 84 + 3P``
     - ``s_c`` leaves the gain multiply at ``u + 100 + 3P + j``, ``u + 103 + 3P + j``
   * - row dots
     - Nt rows
     - ``u + 112 + 3P``, ``u + 115 + 3P``
     - ``r(a)`` at ``u + 125 + 3P + a``, ``u + 128 + 3P + a``, ``m`` held from ``u + 134 + 3P``,
       ``u + 145 + 3P``
   * - limit root and ``s'``
     - one root, K scales
     - ``u + 137 + 3P``, ``u + 148 + 3P``
     - held from ``u + 157 + 3P``, ``u + 168 + 3P``, for one period
   * - scaling and rounding
     - ``Nt x K``
     - ``u + 157 + 3P``, ``u + 168 + 3P``
     - half-words written at ``u + 159 + 4P`` and ``u + 160 + 4P``, at ``u + 170 + 4P`` and
       ``u + 171 + 4P``

At ``F = 16`` everything from the norms on is 3 cycles later, for the add of the two beats of each
column norm, and everything from the maximum of the limit step on is 8 cycles later again, for the
limit step's rows 8 to 15. The stages of complex MACs keep their start times.

Each stage issues at most P reads, ``Nt K`` for the first stage and the correction and ``K^2``
or ``2K^2`` for the residual, so one start every P cycles never overlaps the previous group. The
residual starts only when the group's rows of X and H and columns of W are all stored. The first
stage and the correction start earlier and read each column after it is written, the first stage
as section Stores gives. Column c of E is written at ``u + 45 + P + K(c + 1)``, or
``u + 48 + P + 2K(c + 1)`` at ``F = 16``, at least 8 cycles before the correction first reads it
at ``u + 46 + 2P + c Nt``. At ``F = 16`` and K = 8 the last column is written after the correction
has started. The start times are ``A + B P``, so a slot skipped by czf_jobctl shifts a group's
events and keeps its latency.

* The residual computes ``T = H W`` on one czf_cdot8 and ``X[k][c] λ_k`` on a complex-by-real
  multiply. X is read a second time twelve cycles after H, so the product meets T without a long
  delay line. Then ``T + Xλ`` and ``δ - (T + Xλ)`` on two complex adders. ``λ_k`` is selected by
  the entry's row from czf_gram's register on czf_lambda_if and registered with ``X[k][c]``. It is
  read at every entry and never kept from the job's start, because at the start the register still
  holds the previous job's values.
* At ``F = 16`` the residual reads beat 0 and then beat 1 of H row k and of W column c for each
  entry. The two trees leave czf_cdot8 on consecutive cycles, the first is held in a register, and
  one complex add gives ``T``. X is read 15 cycles after the beat-1 read, so the product again
  meets ``T`` without a delay line, and everything after ``T`` comes three cycles later than at
  ``F = 8``. Lanes are masked by the active antennas of their beat.
* The correction adds ``W[a][c]`` to the dot product of row a of W with column c of E. For a group
  with X = I the operands of the dot product are zero, so it gives +0, which returns W unchanged,
  and none of the correction's overflows count.
* The power ``re² + im²`` of each W' entry is collected by column and summed on czf_fsum8 in the
  cycle after the column's last entry. At ``F = 16`` the rows of a column are collected and summed
  a beat at a time, rows 0 to 7 and rows 8 to Nt-1, and the sum of beat 0 waits in a register for
  that of beat 1 and one adder. When all norms are in, a second czf_fsum8 either sums them
  (Frobenius, one issue) or passes each through with seven +0 terms (per stream, K issues). Both
  modes then take czf_frsqrt and the gain multiply and share one timing.
* The limit step is described below. It runs in every job and adds ``LIMIT_LAT`` = 48 cycles at
  ``F = 8`` and ``LIMIT_LAT + 8`` = 56 at ``F = 16``, whether or not the limit bit is set.
* W' waits for its scale in a RAM delay line of ``92 + P`` cycles, or ``103 + P`` at ``F = 16``,
  read two cycles early. The entry and its scale are registered in between, and the scale is
  picked from the set that is loaded at the start of the group's window when the two meet. Each
  part is scaled, converted with ``fp_to_q11`` and placed at bits ``24(8p + c)`` of the 3,072-bit
  word register, ``p`` (0 to 15) being the physical antenna of row ``a``. The word is masked to the
  job's antennas and K columns and leaves as two half-words (section Half-word writes), the second
  in the last cycle before the next group's first entry replaces a coefficient.

Limit step
----------

czf_wprod_limit takes the power ``e(a, c)`` of every W' entry as czf_wprod_norm forms it for the
column norm, and each scale ``s_c`` as it leaves the gain multiply. Its events are timed from the
group's norm take at ``u + 80 + 3P`` (``u + 83 + 3P`` at ``F = 16``) by a shift register, so every
group of every mode has the same timing at each frame.

* ``q = mul(s, s)`` follows each scale two cycles later, K issues or one for Frobenius. Both ``s``
  and ``q`` are written into 16-entry rings in the order they come. A Frobenius group writes one
  entry, which every lane reads.
* The powers go into a ring of 256 entries in flops, written at a counter. Lane c of row a reads
  entry ``c Nt + a`` after the group's base, through eight 256-to-1 selects whose entry numbers are
  registers that count up by one a row. The base moves on by ``Nt K`` a group, in step with the
  writes.
* The selected powers, and the q of the group taken once with row 0, are registered, then masked to
  +0 at and above K into the operand registers. Eight multipliers and one czf_fsum8 give ``p(a)``,
  one row a cycle for Nt cycles, up to 16, from 32 cycles after the norm take.
* ``r(a) = mul(p(a), R(ant(a)))`` takes R from the reciprocal register, read for each row. The
  running maximum is taken over the rows as they come and held for one period, and the root is
  issued from the held ``m`` three cycles later. Whether the group is limited (limit bit set and
  ``m > 1.0``) travels with the root.
* ``s'_c = mul(s_c, rsqrt(m))`` is issued K times from ``u + 146 + 3P`` (``u + 157 + 3P`` at
  ``F = 16``), with ``s_c`` read again from its ring. The set register takes ``s'_c`` for a
  limited group and ``s_c`` otherwise, and czf_wprod_out loads it, with the limited flag, at
  ``u + 156 + 3P`` (``u + 167 + 3P``). At ``F = 8`` and K = 1 the next group first writes the set
  at the end of that cycle.
* The sixteen reciprocals ``R(p) = recip(JOB_ANT_LIMIT(p))`` are formed on one czf_frecip, one a
  cycle from the cycle after ``cfg.start``, and the register is valid 24 cycles after the start,
  long before group 0's first row dot. It is written only then, so it holds the job's values until
  its last word. The sounding path runs one job at a time, so the next job's load never meets a
  group of the previous job.

The step takes 45 cycles at ``F = 8`` from the cycle in which czf_wprod_norm's scales used to be
complete to the cycle in which its set is: 2 for q and its ring, one each for the select and
operand registers, 13 for the row dot and ``r``, 8 for the rows, one to hold ``m``, 8 for the
root, one to hold it, 2 for ``s'`` and 8 for its issues. At ``F = 16`` the rows take 16 cycles,
and the step 53. Two of these cycles, the select register and the held ``m``, are there for
timing. The remaining three of ``LIMIT_LAT`` are spent between the held ``m`` and the root, where
``m`` is held for a period anyway, so they cost no register and do not lengthen the e and q rings.

Half-word writes
----------------

czf_wwrite_if carries one half-word of 1,536 bits a beat, with the antenna half above the group in
its address (``{half, group}``, half 1 holding antennas 8 to 15). Every group is written as two
beats in consecutive cycles, one for each half, in every job. A half without an antenna of the
mask is written as zeros, so no row of an earlier job on other antennas survives in a word.

The half that holds the group's last scaled entry goes second. Entries come in antenna order
within a column, so the last entry is that of row ``Nt - 1`` in column ``K - 1``, which is the
job's highest masked antenna. The second half is therefore half 1 when the mask has an antenna
from 8 to 15, and half 0 otherwise. It is written at ``u + 160 + 4P`` at ``F = 8``, the cycle of
release 1.4.0's word write, and at ``u + 171 + 4P`` at ``F = 16``, with the ``last`` flag of the
job's last group, the saturation count and the limited flag of the group. The other half is
complete a cycle earlier and is sent from the same register a cycle before, so no copy of the word
is kept. The group's word event fires a cycle earlier than in release 1.4.0 and reads the group's
record for both beats.

A job on antennas 0 to 7 therefore writes its last word in the same cycle as in release 1.4.0 and
keeps the job time of the formula. With the halves in a fixed order the all-zero upper half of such
a job would carry ``last`` one cycle later (:doc:`../design_review`, finding 43).

Stores
------

Each store is a czf_wprod_store, a single czf_ram_1r1w whose word holds a row of eight complex
entries (400 bits), so it tiles onto macros. The transposers and the W row ring have one inside.
The macros have no write mask, and every write is a whole word. Read data is used in the cycle after
the read, in which the stage masks it and registers it as the operands of its dot product (the
second of its two operand cycles).

* The row stores of X and H are rings of rows, each written at its own counter. Row ``r`` of a
  group goes to the base plus ``r``. At ``F = 16`` beat 1 of the group's H rows follows, row ``r``
  at the base plus ``K + r``. The base moves on by K per group in the X ring, and by K or 2K in
  the H ring. The residual keeps its read addresses in registers beside its row and column counts.
* The column stores of X and H are transposers. The K rows of a group are held in eight row
  registers. Column 0 is written together with the last row, which is taken from the input, and
  columns 1 to 7 follow on the next seven cycles. Column ``j`` of a group in slot ``s`` is at
  address ``8s + j``, and the first stage reads column k of X and column a of H there, or column
  ``a - 8`` of the beat-1 store for ``a`` of 8 and above. Column ``j`` is written at
  ``u + K - 1 + j``, which is before its first read at ``u + 8 + j`` for every K. In the beat-1
  store it is written at ``u + 2K - 1 + j``, before its first read at ``u + 16 + j``.
* The W and E column stores collect the lanes of a row, which arrive one a cycle, in a register of
  seven lanes, and write the whole row with its last lane at a write counter beside the register.
  The last lane is antenna ``Nt - 1`` of W at ``F = 8``, and antenna 7 or ``Nt - 1`` at ``F = 16``,
  where a column of W is two rows of the ring, beat b of column c at the group's base plus
  ``2c + b``. For E it is row ``K - 1``. Lanes at and above Nt or K carry whatever the register
  held, and the readers mask them.
* The W row ring holds ``W[a][k]`` for ``k < 7`` in a 16 x 7 register array. Row a is complete
  when ``W[a][K-1]`` leaves the first stage, and it is written in that cycle at a write counter.
  The correction reads row a of a group at its base plus a, and the base moves on by Nt a group.

Depths follow ``Q = (t2 - t1 + τ) / α`` from "System-on-Chip Architectures", chapter 11,
section 11.3.5 (Queues), with ``α = P`` and ``τ = 1`` for the read. ``t1`` is the first write of
a group and ``t2`` its last read. The rings count rows, K or 2K a group, and the slotted stores
count groups. The W row ring is written at most one row a cycle, so for it ``t2 - t1`` is the life
of one row and ``α`` is one cycle. The rings of the limit step count entries (see below). Where the
frames differ, the table gives ``F = 16`` second.

.. list-table::
   :header-rows: 1

   * - store
     - words
     - read by
     - ``t2 - t1``
     - needed
   * - X by row
     - 64 rows, ring
     - the residual, by row
     - ``35 + P + K^2``, ``38 + P + 2K^2``
     - 24 rows (K = 8) at both frames
   * - H by row
     - 64 rows, ring
     - the residual, by row
     - ``23 + P + K^2``, ``23 + P + 2K^2``
     - 24 rows (K = 8), 48 rows (K = 8)
   * - X and H by column
     - 4 slots of 8 columns each
     - the first stage, by column
     - ``P + 8 - K``, and ``P + 8 - 2K`` for the beat-1 store
     - 2 slots
   * - W by column
     - 64 rows, ring (one a column k, or a column and beat)
     - the residual
     - below ``2P``
     - 16 rows (K = 8), 32 rows (K = 8)
   * - W by row
     - 64 rows, ring
     - the correction, by row
     - ``22 + 2P`` for each row
     - 39 rows (K = 1), 55 rows (K = 1, Nt = 16)
   * - E by column
     - 64 rows, ring (one a column c)
     - the correction
     - below ``2P``
     - 16 rows (K = 8) at both frames
   * - powers ``e``
     - 256 entries, ring (flops)
     - the row dots, by row
     - ``47 + P``, ``58 + P``
     - 112 entries, 187 entries (K = 8, Nt = 16)
   * - scales ``s``
     - 16 entries, ring (flops)
     - the ``s'`` issues
     - ``44 + K``, ``52 + K``
     - 12 entries (K = 6), 8 entries (K = 8)
   * - squares ``q``
     - 16 entries, ring (flops)
     - row 0 of the row dots
     - 8
     - 8 entries (K = 8)
   * - W' delay line
     - 256 x 58 bits
     - the scaling
     - ``90 + P``, ``101 + P``
     - 154 entries, 229 entries (K = 8)
   * - group records
     - 32 entries (registers)
     - the stage starts and the half-word writes
     - ``159 + 4P``, ``170 + 4P``
     - 25 groups (K = 1), 15 groups (K = 1)

The X ring is read last by the residual's second read of X, and the H ring by its last beat. At
``F = 8`` the group's first W column is written at ``u + 23 + Nt`` and the residual reads the last
one at ``u + 23 + P + K^2``, and at ``F = 16`` these are ``u + 31`` and ``u + 23 + P + 2K^2``. The
E columns are written from ``u + 45 + P + K`` (``u + 48 + P + 2K``) and read until
``u + 45 + 2P + Nt K``. In both rings a group's rows are dead before the group two places later
writes its first one, so two groups of rows suffice.

A row of W lives from its write at ``u + 24 + (K - 1) Nt + a`` to its last read by the correction
at ``u + 46 + 2P + (K - 1) Nt + a``. Rows are written one a cycle at the most, which happens at
K = 1 with Nt = 8 at ``F = 8`` and with Nt = 16 at ``F = 16``, so the ring needs ``23 + 2P`` rows
then.

The wrapper keeps every two-port array in two one-port copies (see the RAM notes). A store of up
to 64 words is 16 columns of fakeram7_64x25 in each copy, so a 64-word ring costs no more than a
16-word one, and the column stores keep 4 slots where 2 would do. The eight stores take 256
fakeram7_64x25 and the delay line 4 fakeram7_128x64 (two rows a copy), 260 macros in all.

The rings of the limit step count entries. A power is written at most once a cycle, so an entry
lives at least 256 cycles before the ring comes back to it. A group's first power is written at
``u + 70 + 2P``, and its last row is read at ``u + 117 + 3P`` at the latest at ``F = 8`` and
``u + 128 + 3P`` at ``F = 16``. That is 111 cycles later at K = 8 and 55 at K = 1 for ``F = 8``,
and 186 and 74 for ``F = 16``, so every read falls inside the entry's life. At 16 antennas and
K = 8 a power is written in every cycle, which sets the ring's size (:doc:`../design_review`,
finding 42). The powers cannot go to a RAM, because they are written one entry a cycle in column
order, read a row of eight at a time, and the macros have no write mask. The s entries of a group
are written from ``u + 100 + 3P`` and read until ``u + 145 + 3P + K - 1``, or from
``u + 103 + 3P`` until ``u + 156 + 3P + K - 1`` at ``F = 16``, and the q entries are read once, 8
cycles after the first is written. The needed entries follow the formula above, in groups times K.

Timing
------

Every multiplier and adder of the unit starts from flops. The job's fields are registered once at
the unit's input, the stages mask their operands before the operand registers, and the norm stage
registers its issue terms a cycle ahead. Every RAM address comes from a register. The ring stores
write at counters, and the readers keep their addresses beside their row and column counts. The
limit step registers the outputs of its 256-to-1 and 16-to-1 selects before its operand registers,
and its entry numbers are registers.

Latency
-------

.. list-table::
   :header-rows: 1

   * - quantity
     - ``F = 8``
     - ``F = 16``
     - derivation
   * - first X row to the second half-word
     - ``162 + 4P``
     - ``173 + 4P``
     - 2 to the stores, then the stage starts above. The first half-word comes a cycle earlier
   * - last G entry to word write (czf_gj and czf_wprod)
     - ``194 + 8P``
     - ``205 + 6P``
     - ``32 + 32K`` in czf_gj (``4P`` or ``2P``) plus the line above
   * - H kept by czf_gram after the last G entry
     - ``32 + 4P + K - 1``
     - ``31 + 2P + 2K``
     - the H rows are read once, with the X rows, and beat 1 in the K cycles after them

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - use
   * - czf_ginv_if
     - K rows a group on consecutive cycles, ``identity`` for X = I; a row in a flush cycle is
       dropped
   * - czf_hrow_if
     - one read of beat 0 a row, in the cycle the X row arrives, and at ``F = 16`` one read of beat
       1 a row in the K cycles after the group's last X row
   * - czf_lambda_if
     - ``λ_k`` of each row, valid from the header step to the job's last word
   * - czf_wwrite_if
     - two half-words a group in consecutive cycles, to ``cfg.job.bank`` at ``{half, group}``,
       ``last`` with the second half-word of the job's last group
   * - cfg
     - ``weight_sat_valid`` with the second half-word of every group, ``weight_sat`` the saturated
       parts of the whole word (9 bits, at most ``2 Nt K``, which is 256 at 16 antennas and 8
       streams) and ``weight_limited`` high when the limits scaled its group. ``wprod_overflow`` sticky, cleared
       by ``cfg.start``. ``job.limit`` and ``job.ant_limit`` are read by the limit step.

Overflow counts exactly the operations of the specification: the W products for ``a < Nt``,
``k < K``; the residual and correction only when X is not I; the powers and norms of the used
columns; one root and gain multiply per column (once for Frobenius); the limit step's operations
listed in section Power limits, only in a job with the limit bit set; and the scaling of every used
entry. At ``F = 16`` the trees of both beats and the add that joins them count for ``T`` and for
each ``n_c``.

The second half-word is written, and ``weight_sat_valid`` pulses, at ``u + 160 + 4P``
(``u + 171 + 4P`` at ``F = 16``). Both come from the same flop, so ``cfg.weight_sat_valid`` is high
in the single cycle of the second beat, and ``weight_sat`` in that cycle counts the saturated parts
of the whole word. The first beat, a cycle earlier, carries no pulse. ``weight_limited`` is high in
the cycle of the second beat only, for a word whose group was limited.

Each operation raises its overflow in the cycle its result leaves its unit, and the sticky
``wprod_overflow`` is registered from it, so the flag is first high in the cycle after. The table
gives that cycle for entry ``i`` of a group, numbered in the order of the stage (``i = k Nt + a``
for the first stage, ``i = c K + k`` for the residual, ``i = c Nt + a`` for the correction, the
powers and the scaling), for beat ``b`` of a residual entry at ``F = 16``, for root issue ``j``
(``j < K``, or ``j = 0`` for Frobenius) and for row ``a < Nt`` of the limit step. ``S`` is the
cycle of ``cfg.start``. The limit step's sources count only in a job with the limit bit set.

.. list-table::
   :header-rows: 1

   * - source
     - issued at ``F = 8``
     - first high at ``F = 8``
     - first high at ``F = 16``
   * - W product (dot product of the first stage)
     - read at ``u + 8 + i``
     - ``u + 25 + i``
     - ``u + 25 + i``
   * - residual, ``T = H W`` (the tree of beat ``b`` at ``F = 16``)
     - read at ``u + 24 + P + i``
     - ``u + 41 + P + i``
     - ``u + 41 + P + 2i + b``
   * - residual, ``X λ``
     - read at ``u + 24 + P + i``
     - ``u + 41 + P + i``
     - ``u + 45 + P + 2i``
   * - residual, the add of the two beats of ``T``
     -
     -
     - ``u + 45 + P + 2i``
   * - residual, ``T + X λ``
     - read at ``u + 24 + P + i``
     - ``u + 44 + P + i``
     - ``u + 48 + P + 2i``
   * - residual, ``δ - (T + X λ)``
     - read at ``u + 24 + P + i``
     - ``u + 47 + P + i``
     - ``u + 51 + P + 2i``
   * - correction, ``W E``
     - read at ``u + 46 + 2P + i``
     - ``u + 63 + 2P + i``
     - ``u + 63 + 2P + i``
   * - correction, ``W + W E``
     - read at ``u + 46 + 2P + i``
     - ``u + 66 + 2P + i``
     - ``u + 66 + 2P + i``
   * - power of W' entry i
     - W' leaves at ``u + 65 + 2P + i``
     - ``u + 71 + 2P + i``
     - ``u + 71 + 2P + i``
   * - norm of column c (the tree of beat 1 at ``F = 16``)
     - last entry leaves at ``u + 64 + 2P + (c + 1) Nt``
     - ``u + 80 + 2P + (c + 1) Nt``
     - ``u + 80 + 2P + (c + 1) Nt``
   * - tree of beat 0 of column c
     -
     -
     - ``u + 88 + 2P + c Nt``
   * - add of the two beats of column c
     -
     -
     - ``u + 83 + 2P + (c + 1) Nt``
   * - sum of the norms (both modes)
     - issued at ``u + 81 + 3P + j``
     - ``u + 91 + 3P + j``
     - ``u + 94 + 3P + j``
   * - reciprocal square root
     - issued at ``u + 81 + 3P + j``
     - ``u + 99 + 3P + j``
     - ``u + 102 + 3P + j``
   * - gain multiply
     - issued at ``u + 81 + 3P + j``
     - ``u + 101 + 3P + j``
     - ``u + 104 + 3P + j``
   * - limit reciprocal of antenna p (in the mask)
     - issued at ``S + 2 + p``
     - ``S + 9 + p``
     - ``S + 9 + p``
   * - ``q`` of issue j
     - issued at ``u + 100 + 3P + j``
     - ``u + 103 + 3P + j``
     - ``u + 106 + 3P + j``
   * - row dot products of row a (``c < K``)
     - operands at ``u + 112 + 3P + a``
     - ``u + 115 + 3P + a``
     - ``u + 118 + 3P + a``
   * - row sum ``p(a)``
     - operands at ``u + 112 + 3P + a``
     - ``u + 124 + 3P + a``
     - ``u + 127 + 3P + a``
   * - ``r(a)``
     - operands at ``u + 112 + 3P + a``
     - ``u + 126 + 3P + a``
     - ``u + 129 + 3P + a``
   * - limit root (limited group)
     - issued at ``u + 137 + 3P``
     - ``u + 146 + 3P``
     - ``u + 157 + 3P``
   * - ``s'`` of issue j (limited group)
     - issued at ``u + 146 + 3P + j``
     - ``u + 149 + 3P + j``
     - ``u + 160 + 3P + j``
   * - scaling of entry i
     - operands at ``u + 157 + 3P + i``
     - ``u + 160 + 3P + i``
     - ``u + 171 + 3P + i``

At ``F = 16`` the residual's beat-``b`` read of entry ``i`` is at ``u + 24 + P + 2i + b``, and the
other sources are issued 3 cycles (from the norms to the row dots) or 11 cycles (from the limit
root on) later than at ``F = 8``.

For a group with X = I the residual and the ``W E`` product never set the flag. The ``W + W E``
add is not masked, but its operand is +0 and the sum is exact, so it cannot overflow either.

The flag is cleared only by reset and by ``cfg.start``, and is low from the cycle after the start.
A start takes priority, so an overflow reported in the start cycle itself is lost. Both start and
flush clear the valid bits of every stage, so an operation that has not reached its overflow cycle
by then never sets the flag.

Checker
-------

czf_wprod_check asserts that X rows are in range and consecutive, that beat 0 of H is read only with
an X row, that beat 1 is read only at ``F = 16``, between X rows, for rows 0 to K-1 in order in the
K cycles right after the group's last X row, that no group record is overwritten and no stage
restarts while busy, that the X, H, W column and E rings never hold more than 64 rows (counting K
rows a group, or 2K in the H and W column rings at ``F = 16``), that the W row ring never holds more
than 64 live rows, that the column stores never hold more than 4 groups, that every second half-word
is written exactly ``162 + 4P`` cycles (``173 + 4P`` at ``F = 16``) after its group's first X row
and the first one cycle before, at that group's address and to the job's bank, that the saturation
pulse comes with the second half-word and counts at most ``2 Nt K`` parts, that the overflow flag
is clear after a start, and that czf_gram's λ register is valid at every residual entry. Every group's two
half-words come in consecutive cycles, to one bank and group, one for each half, with the half of
the job's highest masked antenna second and ``last`` only on a second beat, and the frame is 16
exactly when the mask has more than ``NLANE`` antennas. In every half-word the rows of antennas
outside the mask and the columns at and above K are zero, and row ``a`` is placed at the ``a``-th
set bit of the mask, for all 16 rows.

No property is judged in a reset cycle, and a property is dropped when any of its cycles has a
start or a flush (``clear``). The checker reads ``clear`` through ``$sampled``, because a disable
condition is otherwise read at its current value, which at the clock edge already belongs to the
next cycle. A first half-word written in the cycle of a flush therefore owes no second one.

For the limit step it asserts that each of the sixteen reciprocals is formed from its own antenna's
limit and written once, that the register counts as valid only with all sixteen written, that every
row takes the reciprocal of its row's physical antenna, that the register is valid at every row and
valid and unchanged from its load to the job's last word, that the power ring never holds more than
256 live entries and the s and q rings more than 16, an entry being live from its write to its
group's last read, that every group's rows are read from the entry of its first power, and that
``weight_limited`` is high only with a word of a job with the limit bit set.
