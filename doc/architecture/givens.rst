czf_givens
==========

czf_givens rebuilds the ``Nt x Nc`` matrix V of every user and group from its ψ and φ angles, in
the operation order of the specification (section "Reconstruction of V"), and sends the columns to
czf_gram on czf_vcol_if. It is a linear systolic array of four stages, one for each angle column
``i`` (0 to 3), with a column of V as the unit of work. A new column enters the array once a
frame, every ``F`` cycles, so the K columns of a group take exactly ``P = F K`` cycles in every
mode. The frame is 8 for a job of up to eight antennas and 16 for one of 9 to 16 (section "Flow"
of the specification), and ``cfg.job.wide`` selects it.

A column has one row for each of the job's active antennas in mask order, up to 16. The array
works on one row at a time, so only the collector sees lanes: it sends a column as one beat of
``NLANE`` = 8 rows at ``F = 8``, and as two beats in consecutive cycles at ``F = 16``, rows 0 to 7
first. A job on any Nt of the sixteen antennas runs here exactly as one on antennas 0 to Nt-1.

Array
-----

Stage ``i`` holds row ``i`` of the column in a register and sees the other rows stream past, row
``Nt-1`` first. For each incoming row ``l`` it applies ψ\ :sub:`l,i` to the held row and row
``l``, then φ\ :sub:`l,i` to row ``l``, and passes row ``l`` down to stage ``i-1``. After the
last incoming row it applies φ\ :sub:`i,i` to its own row and passes that down too. Stage ``i-1``
therefore receives rows ``Nt-1`` down to ``i`` in the order in which it needs them, and stage 0
delivers the finished rows ``Nt-1`` down to 0.

Each row sees the same float operations in the same order as in the specification. A φ on row
``l`` is applied right after ψ\ :sub:`l,i` instead of after the last ψ of step ``i``, which
changes nothing, because no other operation of step ``i`` touches row ``l`` in between. The phase
multiply of a row value ``(re, im)`` has the operation order of a rotation of that pair, so every
stage is built from one kind of datapath, the rotor ``(c·x - s·y, s·x + c·y)`` of four multiplies
and two adds:

* two rotors for ψ, on the real parts and on the imaginary parts of the two rows;
* one rotor for φ, on the real and imaginary part of the outgoing row.

A stage at or above ``min(Nc, Nt-1)``, and an angle that does not exist (φ with ``l = Nt-1``),
uses angle index 0. Its cosine is exactly 1 and its sine +0, so the rows pass through unchanged
and bit-exact, and no stage needs a bypass path. Rows 4 to 15 of the starting identity are zero,
so stage 3 takes +0 as its incoming row.

In every stage, the op on the stage's own row (ψ with ``l = i``) turns by a quarter instead, angle
index 256 with cosine +0 and sine exactly 1, and takes the held row as ``x``. Its rotated row
``s·x + c·y`` is then the held row bit for bit, whatever arrives as ``y``, so the incoming row
goes to the multipliers straight from the stage above with no multiplexer. The other result of
that op is never read.

Schedule
--------

A column runs ops ``n = 0, 1, ..., F-1`` in each stage, with row ``l = Nt-1-n``. Op ``n`` of the
column launched ``j`` frames ago runs at cycle ``F j + 7n`` of the stage. Seven is its own inverse
modulo 8 and modulo 16 (``49 = 6 x 8 + 1 = 3 x 16 + 1``), so phase ``p`` of a frame serves op
``7p mod F`` of the column launched ``(7n - p) / F`` frames ago, one column a phase. No two ops of
different columns meet in a cycle, and the stage does exactly one op a cycle when columns are
launched back to back. A constant table gives the op and the age of each phase for both frames.
The age stays below seven, so the launch history keeps the seven last columns. Op ``n`` of a stage
depends on op ``n-1`` of the same stage through the held row (a rotor and two registers, 7 cycles)
and on op ``n`` of the stage above through the streamed row (two rotors, 10 cycles), so stage
``i-1`` runs the schedule of stage ``i`` delayed by 10 cycles and no buffer sits between stages.
Ops ``n > Nt-1-i`` are empty.

The held row is not addressed at all. It leaves the ψ rotors five cycles after the op and comes
back through two registers exactly at the column's next op, seven cycles later. For op 0 the
second register loads the starting identity value instead (1 where ``i`` is the column index
within the user, else 0).

Each op travels as a token four cycles ahead of its data, so the stage can read the angle pair
and look up sine and cosine in time. The token carries the column (valid, frame, op index, Nt,
number of angle stages, column index, angle set, launch number) and is passed from stage to stage
with the same 10-cycle delay as the rows.

.. list-table:: Stage pipeline, op in cycle t
   :header-rows: 1
   :widths: 14 86

   * - cycle
     - work
   * - t - 4
     - token decode, the slots of row ``l`` decoded, angle bank read of the half of row ``l``
   * - t - 3
     - ψ and φ index of row ``l`` picked from the bank word by an AND-OR of the decoded slots
   * - t - 2, t - 1
     - ψ sine and cosine from the quarter-wave table and the quadrant, into one register for
       each of the four multipliers that read it
   * - t - 1
     - held register loaded with the looped row, or with the identity value for op 0
   * - t
     - held row and incoming row into the ψ rotors
   * - t + 5
     - ψ results; held row into its two loop registers; outgoing row into the φ rotor
   * - t + 3, t + 4
     - φ sine and cosine (the φ index waits five cycles), one register for each multiplier
   * - t + 10
     - outgoing row at the next stage, or at the collector after stage 0

Angle store
-----------

Angle beats of one user land in a flop store of 108 angle indices addressed by (type, row, col).
It is laid out as two 160-bit words for each angle column ``i``, one for rows 0 to 7 and one for
rows 8 to 15, with φ\ :sub:`k,i` at slot ``k mod 8`` and ψ\ :sub:`l,i` at slot ``8 + l mod 8``,
for ``k = i..14`` and ``l = i+1..15``. Slots for which a stage has no angle are zero. Each stage
has an angle bank of 64 words, the two words of each of 32 angle sets, and an op reads only the
word of its row's half, addressed by the set and bit 3 of the row.

On the user's ``user_last`` beat the words of rows 0 to 7 are written, in the next cycle, into the
banks of the four stages at the user's angle set, so a new user can start in the cycle after. At
``F = 16`` the words of rows 8 to 15 follow one cycle later from a copy taken in that cycle,
because the next user may already be changing the store. Angle sets are handed out in turn from a
ring of 32, and the sets of a group are consecutive, so a column finds its user's set as the
group's first set plus the user number. Angles with a column index of 4 or more have no place in
the store and are dropped. Entries that the descriptor never names keep older values, which the
specification allows.

A user whose last beat comes in the cycle after the previous user's has a single beat, which holds
too few angles for any user at ``F = 16``. Its write of rows 0 to 7 meets the previous user's write
of rows 8 to 15, and we drop it. Only the weights of the user with the short report suffer, and the
specification leaves them undefined.

Group window and launch
-----------------------

The dispatch check guarantees that all beats of a group arrive within ``P`` cycles of its first
beat. We launch the group exactly ``P + 1`` cycles after its first beat, whatever the layouts, so
the columns keep a fixed distance from the group token. A launch on the last beat would move with
the number of fields and users, and the job time of the specification would then depend on the
layouts. Column ``k`` of the group is launched ``F k`` cycles later, streams in user order.

Column collector
----------------

Stage 0 delivers the rows of a column over about 50 cycles at ``F = 8`` and 106 at ``F = 16``,
interleaved with other columns. Each row is written into one of eight row RAMs (row ``l`` into RAM
``l mod 8``) at the column's slot and the beat of the row (bit 3 of ``l``). The column is read out
one cycle after its op ``F-1`` slot has passed, which is the same time for every Nt, beat 0 first
and at ``F = 16`` beat 1 in the next cycle. Columns leave a frame apart, so beat 1 of one never
meets beat 0 of the next. Rows at and above Nt are sent as zero. The column's tags (group, first
and last group flags, user, stream, first and last column flags) are written into a tag RAM at
launch and read with each beat, the first flag going out on beat 0 and the last flag on the last
beat.

Latency and rate
----------------

Cycle numbers count from the cycle of the group's first angle beat.

.. list-table::
   :header-rows: 1
   :widths: 30 18 18 34

   * - event
     - ``F = 8``
     - ``F = 16``
     - derivation
   * - launch of stream ``k``
     - ``P + 1 + 8k``
     - ``P + 1 + 16k``
     - end of the group window, then one frame a column
   * - stream ``k`` on czf_vcol_if (beat 0)
     - ``P + 98 + 8k``
     - ``P + 154 + 16k``
     - 5 (token, lookahead) + 3 x 10 (stages 3 to 1) + ``7(F-1)`` (op ``F-1`` in stage 0) + 10
       (rotors) + 3 (collector read and output register), 97 or 153 after launch
   * - last beat of the last stream (``k = K-1``)
     - ``2P + 90``
     - ``2P + 139``
     - beat 0 of stream ``K-1``, plus the cycle of beat 1 at ``F = 16``

From the group's last angle beat, which unpack sends somewhere in the window, stream 0 follows
after at least 99 cycles and at most ``P + 98`` at ``F = 8``, and after at least 155 and at most
``P + 154`` at ``F = 16``.

The array takes one column a frame, so a group of K streams takes P cycles and the next group can
start in the same cycle. A stage does one op a cycle with ψ and φ in it, that is two angles a cycle
for one column. The densest modes need:

* eight users with one stream at Nt = 8 (K = 8), or one such user alone (K = 1): 14 angles of a
  user in 8 cycles, 1.75 angles a cycle, all in stage 0, which is busy 8 cycles of 8;
* users with four streams at Nt = 8: 44 angles applied to each of 4 columns in 32 cycles, 5.5
  column-angles a cycle against 8 for the four stages;
* at Nt = 16 the same modes need 30 angles of a user in 16 cycles (1.875 a cycle, stage 0 busy 16
  cycles of 16), and 108 angles applied to each of 4 columns in 64 cycles (6.75 column-angles a
  cycle).

Buffer sizing
-------------

Buffers are sized by ``Q = (t2 - t1 + τ) / α`` from "System-on-Chip Architectures, 11 Systolic
arrays", section 11.3.5 (Queues), with ``α`` the period at which the buffer takes new entries.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - buffer
     - size
     - Q
   * - angle banks
     - 32 sets, 4 RAMs of 64 x 160 bits (two words a set)
     - a set is written no earlier than ``t1 = 1`` and read last by stage 0 for the last column at
       ``t2 = 2P + 73`` (``2P + 121`` at ``F = 16``), ``τ = 1``, ``α = P``. At ``F = 8``
       ``Q = 2 + 73/P`` groups, at most 4 groups of 8 users (K = 8), 4 of 7, 4 of 6, 4 of 5, 5 of
       4, 6 of 3, 7 of 2 and 12 of 1, so 32 sets. At ``F = 16`` ``Q = 2 + 121/P``, at most 28 sets
       (4 groups of 7 users)
   * - collector
     - 8 slots of 8 rows of 2 beats of 50 bits
     - the first row is written at ``t1 = 40`` after the column's first op in stage 3 and the column
       is read at ``t2 = 90``, ``τ = 1``, ``α = 8``: ``Q = 51/8``, so 7 slots, rounded to 8. At
       ``F = 16`` beat 1 is read at ``t2 = 147`` and ``α = 16``: ``Q = 108/16``, again 7 slots
   * - column tags
     - 16 slots of 20 bits
     - written at launch, read 95 cycles later, ``α = 8``: ``Q = 96/8 = 12``, rounded to 16. At
       ``F = 16`` read 151 and 152 cycles later, ``α = 16``: ``Q = 153/16``, 10 slots
   * - angle store
     - one user, 108 x 10 bits, and a copy of the words of rows 8 to 15
     - emptied into the banks in the two cycles after the user's last beat

Overflow
--------

Every rotor reports the overflow of its multiplies and adds with its result. The flags of ops that
hold a column are ORed into ``cfg.givens_overflow``, which is cleared at ``cfg.start`` and held
until the next start.

Flush and reset
---------------

``cfg.flush`` and reset clear the group window, the launch, the op tokens in every stage, the
collector's write and read stages and ``vcol.valid``. Nothing else needs to be cleared: every
write into a RAM and every output is qualified by a token. The angle-set ring restarts at 0 on
``cfg.start`` and ``cfg.flush``.

Checker
-------

czf_givens_check is bound into the unit and asserts:

* angle lanes are valid only inside a beat, every beat names a user of the job, users come in
  order, and every group starts with user 0;
* every beat belongs to a job of 1 to 16 antennas whose frame is 16 exactly when Nt is above 8, and
  ``P = F K``;
* φ rows are at most 14 with the column at most the row, and ψ columns lie below the row;
* groups end at least P cycles apart, every group is complete at the end of its window, no group
  starts inside the previous window, and no launch starts while the previous one is running;
* no more than 32 users' angle sets are live (taken at the user's last beat, given back for the
  whole group when its last column leaves);
* at most one column has an op due in any cycle, each op comes exactly when due, in turn and with
  its column's frame, and a launch slot is reused only after all its ops have run;
* stream 0 leaves exactly 97 cycles (``F = 8``) or 153 cycles (``F = 16``) after its launch and
  never without one, and beat 0 of stream ``k + 1`` of the same group follows that of stream ``k``
  exactly one frame later;
* no beat 1 comes at ``F = 8``, and at ``F = 16`` every beat 0 is followed in the next cycle by
  beat 1 of the same stream, group and user, which comes only then;
* the first flag is on beat 0 of stream 0 and the last flag on the last beat of stream K-1, and rows
  at and above Nt are zero;
* the overflow flag is clear after ``cfg.start``.

No property is judged in a reset cycle. The properties of the window, the launch, the ops and the
column timing are dropped when any of their cycles has ``cfg.start`` or ``cfg.flush``, read through
``$sampled`` because a disable condition is otherwise read at its current value, which at the clock
edge already belongs to the next cycle. A stream 0 launched in the cycle of a flush therefore owes
no column.

Verification
------------

The unit testbench (dv/unit/givens) drives czf_jobcfg_if and czf_angle_if and compares every
entry of every column with V from the reference model, together with the tags and the exact
cycle of each column. Jobs are built from the model's cases with one Nt each and up to eight
users of mixed Nc, with beats packed two or one a beat, idle cycles, separate ``user_last`` beats
and skipped group slots. It also runs eight users of one stream at Nt = 8, two users of four
streams, one user of one stream (K = 1), and a job flushed while a group is in the array, after
which the next jobs must be exact. The same kinds of run follow at ``F = 16``: a flush, the
densest modes at Nt = 16 (also one user of four streams), jobs of every Nt from 9 to 16, cases that
bring φ\ :sub:`14,3` and ψ\ :sub:`15,3` in one beat, and three one-stream users at 16 antennas
whose middle user has a single beat, around which the other users must still be exact. A job at
``F = 8`` follows the wide ones.
