czf_wprod
=========

czf_wprod turns X from czf_gj and H from czf_gram into the weight word of each group, following
the specification's section "Weights", steps 3 to 6: ``W = H^H X``, one residual correction
``E[k][c] = δ(k,c) - (T[k][c] + X[k][c] λ_k)`` with ``T = HW``, ``W <- W + WE`` (skipped when
X = I), column norms, reciprocal square root,
per-stream or Frobenius normalization with the output gain, rounding to Q1.11 and the word in
physical-antenna rows. Three stages of eight complex MACs (czf_cdot8) and a norm and scaling stage
each take one group per P cycles and work on consecutive groups at the same time.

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
     - job registers, the H reads and the two-cycle delay of X rows, the write counter of the input
       rings, group records and stage starts, word write, overflow flag
   * - czf_wprod_transpose
     - 2
     - column stores of X and H
   * - czf_wprod_store
     - 4
     - row rings of X and H, column rings of W and E (and inside czf_wprod_transpose and
       czf_wprod_wrows)
   * - czf_wprod_collect
     - 2
     - lane register and write counter of the W and E column rings
   * - czf_wprod_wrows
     - 1
     - W row store
   * - czf_wprod_w, czf_wprod_resid, czf_wprod_fix
     - 1 each
     - the three stages of complex MACs
   * - czf_wprod_norm
     - 1
     - powers, column norms, reciprocal square root and gain
   * - czf_wprod_out
     - 1
     - W' delay line, scaling, rounding and the word register

Stages
------

Times are in cycles after ``u``, the cycle in which row 0 of the group's X and H is written into
the input stores. X rows arrive on czf_ginv_if at ``u - 2 + i``, and the H row with the same index
is read from czf_gram in that cycle, so both are written together two cycles later.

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
     - ``K x K``, columns c outer
     - ``u + 24 + P``
     - ``E[k][c]`` 22 cycles after its read
   * - W + WE
     - ``Nt x K``, columns c outer
     - ``u + 46 + 2P``
     - ``W'[a][c]`` 19 cycles after its read
   * - norms
     - one a column
     - as W' leaves
     - all norms held at ``u + 80 + 3P``
   * - scales
     - K roots, or one for Frobenius
     - ``u + 81 + 3P``
     - held from ``u + 109 + 3P`` for one period
   * - scaling and rounding
     - ``Nt x K``
     - ``u + 109 + 3P``
     - word written at ``u + 112 + 4P``

Each stage starts only when its inputs of the whole group are stored, and it issues at most
``8K = P`` entries, so one start every P cycles never overlaps the previous group. The start times
are ``A + B P``, so a slot skipped by czf_jobctl shifts a group's events and keeps its latency.

* The residual computes ``T = H W`` on one czf_cdot8 and ``X[k][c] λ_k`` on a complex-by-real
  multiply. X is read a second time twelve cycles after H, so the product meets T without a long
  delay line. Then ``T + Xλ`` and ``δ - (T + Xλ)`` on two complex adders. ``λ_k`` is selected by
  the entry's row from czf_gram's register on czf_lambda_if and registered with ``X[k][c]``. It is
  read at every entry and never kept from the job's start, because at the start the register still
  holds the previous job's values.
* The correction adds ``W[a][c]`` to the dot product of row a of W with column c of E. For a group
  with X = I the operands of the dot product are zero, so it gives +0, which returns W unchanged,
  and none of the correction's overflows count.
* The power ``re² + im²`` of each W' entry is collected by column and summed on czf_fsum8 in the
  cycle after the column's last entry. When all norms are in, a second czf_fsum8 either sums them
  (Frobenius, one issue) or passes each through with seven +0 terms (per stream, K issues). Both
  modes then take czf_frsqrt and the gain multiply and share one timing.
* W' waits for its scale in a RAM delay line of ``44 + P`` cycles, read two cycles early. The entry
  and its scale are registered in between, and the scale is picked from the set that is loaded at
  the start of the group's window when the two meet. Each part is scaled, converted
  with ``fp_to_q11`` and placed at bits ``24(8p + c)`` of the word register, ``p`` being the
  physical antenna of active antenna ``a``. The word is masked to the job's antennas and K columns
  and written in the last cycle before the next group's first entry replaces a coefficient.

Stores
------

Each store is a czf_wprod_store, a single czf_ram_1r1w whose word holds a row of eight complex
entries (400 bits), so it tiles onto macros. The transposers and the W row store have one inside.
The macros have no write mask, and every write is a whole word. Read data is used in the cycle after
the read, in which the stage masks it and registers it as the operands of its dot product (the
second of its two operand cycles).

* The row stores of X and H are rings of rows. Row ``r`` of a group goes to the base plus ``r``,
  and the base moves on by K per group. Rows are written in order, so the write address is a
  counter. The residual keeps its read addresses in registers beside its row and column counts.
* The column stores of X and H are transposers. The K rows of a group are held in eight row
  registers. Column 0 is written together with the last row, which is taken from the input, and
  columns 1 to 7 follow on the next seven cycles. Column ``j`` of a group in slot ``s`` is at
  address ``8s + j``, and the first stage reads column k of X and column a of H there. Column ``j``
  is written at ``u + K - 1 + j``, which is before its first read at ``u + 8 + j`` for every K.
* The W and E column stores collect the lanes of a row, which arrive one a cycle, in a register of
  seven lanes, and write the whole row with its last lane (antenna ``Nt - 1`` of W, row ``K - 1`` of
  E) at a write counter beside the register. Lanes at and above Nt or K carry whatever the register
  held, and the readers mask them.
* The W row store holds ``W[a][k]`` for ``k < 7`` in an 8 x 7 register array. Row a is complete
  when ``W[a][K-1]`` leaves the first stage, and it is written in that cycle at address ``8s + a``
  of the group's slot ``s``.

Depths follow ``Q = (t2 - t1 + τ) / α`` from "System-on-Chip Architectures", chapter 11,
section 11.3.5 (Queues), with ``α = P`` and ``τ = 1`` for the read. ``t1`` is the first write of
a group and ``t2`` its last read. The rings count rows, K a group, and the slotted stores count
groups.

.. list-table::
   :header-rows: 1

   * - store
     - words
     - read by
     - ``t2 - t1``
     - needed
   * - X and H by row
     - 32 rows each, ring
     - the residual, by row
     - ``35 + 2P``
     - 24 rows (K = 8)
   * - X and H by column
     - 4 slots of 8 columns each
     - the first stage, by column
     - ``P + 8 - K``
     - 2 slots
   * - W by column
     - 32 rows, ring (one a column k)
     - the residual
     - ``2P``
     - 16 rows (K = 8)
   * - W by row
     - 8 slots of 8 rows
     - the correction, by row
     - ``21 + 2P + Nt``
     - 6 slots (K = 1)
   * - E by column
     - 32 rows, ring (one a column c)
     - the correction
     - ``2P``
     - 16 rows (K = 8)
   * - W' delay line
     - 128 x 57 bits
     - the scaling
     - ``42 + P``
     - 106 entries
   * - group records
     - 32 entries (registers)
     - the stage starts and the word write
     - ``112 + 4P``
     - 18 groups (K = 1)

The wrapper keeps every two-port array in two one-port copies (see the RAM notes). A store of up
to 64 words is 16 columns of fakeram7_64x25 in each copy, so a 32-word store costs no more than a
16-word one, and the column stores keep 4 slots where 2 would do. The seven stores take 224
fakeram7_64x25 and the delay line 2 fakeram7_128x64, 226 macros in all (``make synth-czf_wprod``).

Timing
------

Every multiplier and adder of the unit starts from flops. The job's fields are registered once at
the unit's input, the stages mask their operands before the operand registers, and the norm stage
registers its issue terms a cycle ahead. Every RAM address comes from a register. The ring stores
write at counters, and the readers keep their addresses beside their row and column counts.

Latency
-------

.. list-table::
   :header-rows: 1

   * - quantity
     - value
     - derivation
   * - first X row to word write
     - ``114 + 4P``
     - 2 to the stores, then the stage starts above
   * - last G entry to word write (czf_gj and czf_wprod)
     - ``146 + 8P``
     - ``32 + 4P`` in czf_gj plus ``114 + 4P``
   * - H kept by czf_gram after the last G entry
     - ``32 + 4P + K - 1``
     - the H rows are read once, with the X rows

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
     - one read a row, in the cycle the X row arrives
   * - czf_lambda_if
     - ``λ_k`` of each row, valid from the header step to the job's last word
   * - czf_wwrite_if
     - one word a group, to ``cfg.job.bank`` at the group's address, ``last`` on the job's last
       group
   * - cfg
     - ``weight_sat_valid`` with every word and ``weight_sat`` its saturated parts (at most 128);
       ``wprod_overflow`` sticky, cleared by ``cfg.start``

Overflow counts exactly the operations of the specification: the W products for ``a < Nt``,
``k < K``; the residual and correction only when X is not I; the powers and norms of the used
columns; one root and gain multiply per column (once for Frobenius); and the scaling of every used
entry.

The word is written, and ``weight_sat_valid`` pulses, at ``u + 112 + 4P``. Both come from the same
flop, so ``cfg.weight_sat_valid`` and ``wwrite.valid`` are high in the same single cycle, and
``weight_sat`` in that cycle counts the saturated parts of that word.

Each operation raises its overflow in the cycle its result leaves its unit, and the sticky
``wprod_overflow`` is registered from it, so the flag is first high in the cycle after. The table
gives that cycle for entry ``i`` of a group, numbered in the order of the stage (``i = k Nt + a``
for the first stage, ``i = c K + k`` for the residual, ``i = c Nt + a`` for the correction, the
powers and the scaling), and for root issue ``j`` (``j < K``, or ``j = 0`` for Frobenius).

.. list-table::
   :header-rows: 1

   * - source
     - issued
     - ``wprod_overflow`` first high
   * - W product (dot product of the first stage)
     - read at ``u + 8 + i``
     - ``u + 25 + i``
   * - residual, ``T = H W`` or ``X λ``
     - read at ``u + 24 + P + i``
     - ``u + 41 + P + i``
   * - residual, ``T + X λ``
     - read at ``u + 24 + P + i``
     - ``u + 44 + P + i``
   * - residual, ``δ - (T + X λ)``
     - read at ``u + 24 + P + i``
     - ``u + 47 + P + i``
   * - correction, ``W E``
     - read at ``u + 46 + 2P + i``
     - ``u + 63 + 2P + i``
   * - correction, ``W + W E``
     - read at ``u + 46 + 2P + i``
     - ``u + 66 + 2P + i``
   * - power of W' entry i
     - W' leaves at ``u + 65 + 2P + i``
     - ``u + 71 + 2P + i``
   * - norm of column c
     - last entry leaves at ``u + 64 + 2P + (c + 1) Nt``
     - ``u + 80 + 2P + (c + 1) Nt``
   * - sum of the norms (both modes)
     - issued at ``u + 81 + 3P + j``
     - ``u + 91 + 3P + j``
   * - reciprocal square root
     - issued at ``u + 81 + 3P + j``
     - ``u + 99 + 3P + j``
   * - gain multiply
     - issued at ``u + 81 + 3P + j``
     - ``u + 101 + 3P + j``
   * - scaling of entry i
     - operands at ``u + 109 + 3P + i``
     - ``u + 112 + 3P + i``

For a group with X = I the residual and the ``W E`` product never set the flag. The ``W + W E``
add is not masked, but its operand is +0 and the sum is exact, so it cannot overflow either.

The flag is cleared only by reset and by ``cfg.start``, and is low from the cycle after the start.
A start takes priority, so an overflow reported in the start cycle itself is lost. Both start and
flush clear the valid bits of every stage, so an operation that has not reached its overflow cycle
by then never sets the flag.

Checker
-------

czf_wprod_check asserts that X rows are in range and consecutive, that H is read only with an X
row, that no group record is overwritten and no stage restarts while busy, that the input, W and E
rings never hold more than 32 rows, that the column stores never hold more than 4 groups and the
W row store more than 8, that every word is written exactly ``114 + 4P`` cycles after
its group's first X row at that group's address and to the job's bank, that the saturation pulse
comes with the word and counts at most 128, that the overflow flag is clear after a start, and
that czf_gram's λ register is valid at every residual entry.
