czf_rdma
========

czf_rdma reads every user's report over the AXI4 master into the shared report buffer, ahead of
czf_unpack. Each user owns a slice of the buffer for the whole job. A burst is chosen only when its
slice has room for all of its beats, so ``RREADY`` stays high and the R channel never waits.
czf_unpack reads the buffer through czf_report_if and hands back the words it no longer needs.

The unit is split into three modules:

* czf_rdma_plan works out the read extent and the slice of each user after ``cfg.start``;
* czf_rdma_issue chooses bursts and drives the address channel;
* czf_rdma takes the beats, writes the buffer, keeps the fill level of each user and reports errors.

Reads
-----

A report is read from the 16-byte beat that holds ``USER_ADDR`` up to the beat that holds the last
byte of group ``Ngroups - 1``. We count words (16-byte beats) of a report from that first beat, and
bits from bit 0 of the first beat, so a report that starts at byte offset ``o`` has its bit ``b``
at stream bit ``8o + b``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - value
     - definition
   * - first word of group 0
     - ``(8o + HEADER_BITS) >> 7``
   * - words of the report
     - ``((8o + HEADER_BITS + Ngroups * GROUP_BITS - 1) >> 7) + 1``
   * - words up to the end of group 0
     - ``((8o + HEADER_BITS + GROUP_BITS - 1) >> 7) + 1``, at most 17

A burst starts at the user's next unrequested word and is cut at 16 beats, at the end of the 4 KB
page and at the end of the report. ``ARID`` is 0, ``ARSIZE`` 16 bytes, ``ARBURST`` INCR,
``ARCACHE`` 0011 and ``ARPROT`` 000. Beats are counted against ``ARLEN``, so ``RID`` and ``RLAST``
are not used by the logic (the checker compares ``RLAST`` with the count).

Report buffer
-------------

The buffer holds 512 words of 128 bits in two 1R1W RAMs of 256 rows, one for even and one for odd
words. czf_unpack needs a word and the next one in the same cycle, and the two always sit in
different banks. Each RAM goes through czf_ram_1r1w, which builds it from two copies of four
fakeram7_128x64 macros, 16 macros for the buffer.

Each user's slice is a ring of an even number of words, so a word keeps its bank when the ring
wraps. Word ``w`` of user ``u`` sits in bank ``w mod 2``, row ``base(u) + (w mod S(u)) / 2``.

We size the slices with ``Q = (t2 - t1 + τ) / α`` from "System-on-Chip Architectures, 11 Systolic
arrays", section 11.3.5 (Queues). A token on this queue is one group of one user's report. Space
for it is reserved at ``t1``, when czf_unpack has released enough words, it is needed whole at the
group's token ``t2``, and it stays in the buffer for ``τ = P`` cycles while it is extracted. One
group is put and one taken every ``α = P`` cycles. The lead ``t2 - t1`` must cover two round trips
at the contract limit, one waiting for an outstanding slot and one for the burst itself:

.. list-table::
   :header-rows: 1
   :widths: 60 15

   * - step
     - cycles
   * - release seen, two eligibility stages and the hold after the last pick
     - 5
   * - every outstanding burst ends, and its slot is seen free
     - 258
   * - up to seven bursts of users with earlier deadlines on the address channel
     - 35
   * - pick, request and address handshake with ``ARREADY`` after 4 cycles
     - 7
   * - last beat of the burst
     - 256
   * - word written and counted, ready flag in czf_unpack
     - 4
   * - total, taken as ``t2 - t1 = 600``
     - 565

This gives ``Q(P) = ceil((600 + P) / P)`` groups with ``P = F K``. That is 76, 39, 26, 20, 16, 14,
12 and 11 groups for K = 1 to 8 at ``F = 8``, and 39, 20, 14, 11, 9, 8, 7 and 6 at ``F = 16``. A
user gets

``S(u) = H(u) + 2 * ceil(Q(P) * GROUP_BITS(u) / 256)`` words,

where ``H(u)`` is the larger of 32 words (two full bursts, enough for group 0 in any layout the
specification allows) and group 0's words plus 16. Bursts keep a slice filled to within 15 words of
full, so any group of up to ``S - 15`` words is always reached and the reader never stalls on a
slice.

Under the job-time conditions of the specification (``sum of GROUP_BITS <= 24 P``) the slices
need at most ``8 * 34 + 11 * 1536 / 128 = 404`` words at ``F = 8`` and
``8 * 34 + 6 * 3072 / 128 = 416`` at ``F = 16``, at K = 8 with eight users. We build 512.
Layouts outside those conditions may need more. The plan then falls back to equal slices of 512,
256, 128 or 64 words for 1, 2, 3 to 4 and 5 to 8 users, which still hold group 0 and a burst. Such
a job stays exact and may skip group slots.

The fallback is reached by jobs that pass every dispatch check. Group 0 never needs more than 17
words and the plan halves ``group 0 words + 16`` into rows rounding down, so the head part is
always 16 rows (32 words), and the fallback is taken exactly when the sum over users
of ``32 + 2 * ceil(Q(P) * GROUP_BITS(u) / 256)`` is above 512. At ``F = 8`` one single-stream user
with ``GROUP_BITS`` of 809 or more reaches it (a group of mostly skipped bits is a legal layout),
and so do eight single-stream users with ``GROUP_BITS`` of 373 or more each. At ``F = 16`` one user
never reaches it, and eight single-stream users do with ``GROUP_BITS`` of 683 or more each. The
specification gives this rule, and that such a job ends ``OK`` with a job time of the formula plus
``P`` for each skipped slot.

Plan
----

czf_rdma_plan walks the eight users one a cycle from the cycle after ``cfg.start`` and computes
the extents above, the lead product ``Q(P) * GROUP_BITS`` and the slice sizes in a three-stage
pipeline. ``Q(P)`` comes from a constant table indexed by ``P / 8``, which covers both frames. The slice bases are a running sum. The fit check follows the last user, and
``report.part_valid`` rises 12 cycles after ``cfg.start``.

Burst choice
------------

czf_rdma_issue keeps, for each user, the words requested so far (``resv``) and the number of
groups whose words are all requested (``covered``). A user is eligible when it still has words to
read and its slice has room for the next burst: ``resv - freed + len <= S``. The choice runs as a
pipeline:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - stage
     - work
   * - E1
     - next burst length of each user (16 beats, page end, report end), words in use, wanted
   * - E2
     - eligible flag and deadline (``covered``) of each user
   * - G1
     - pick of the eligible user with the fewest covered groups, ties to the lower user, by a
       three-level tree
   * - G2
     - request register with the beat address ``first beat + resv``, ``resv`` advanced
   * - AR
     - address register, ``ARVALID`` held until ``ARREADY``

Every group of every user has its token on the same grid, so the user with the fewest covered
groups has the earliest deadline. Until every user has requested its words up to the end of group 0,
only those words are wanted, so the bursts for group 0 of all users go out before any other
prefetch. A new pick waits three cycles after the last one, until E2 has seen the moved ``resv``,
and three cycles after ``enable`` rises. One burst can wait in the request register while the
address register waits for ``ARREADY``, so with ``ARREADY`` after 4 cycles the bursts go out every
5 cycles.

At most eight bursts are outstanding, counting the ones chosen and not yet accepted.

Read data
---------

Beats are registered once. A FIFO of eight entries holds the user, length and a discard flag of
every accepted burst in address-handshake order, which is also beat order because all reads share
one ID. A beat of a live burst is written at the user's write slot, and the user's ``level`` (words
written) counts up in the same edge. czf_unpack reads only words below ``level``, so a read never
meets the write of the same row.

Timing
------

Cycle numbers count from ``cfg.start`` at cycle 0, with the memory at the contract limit.

.. list-table::
   :header-rows: 1
   :widths: 36 12 52

   * - event
     - cycle
     - derivation
   * - ``report.part_valid``
     - 12
     - walk 1 to 8, two more stages, fit check at 11
   * - first ``ARVALID``
     - 18
     - hold until 14, pick at 15, request register at 17
   * - bursts 1 to 8 accepted
     - 22 to 57
     - every 5 cycles
   * - bursts 9 to 16 accepted
     - 287 to 322
     - a slot is seen free 258 cycles after an acceptance, then 3 cycles to ``ARVALID`` and 4 to
       ``ARREADY``
   * - group 0 of every user in the buffer
     - 580
     - last beat of burst 16 at 578, written at 579
   * - ``cfg.grp_data_ready`` for group 0
     - 582
     - two stages in czf_unpack, against the token at 639 (``T0 = 640`` after the grant)

When every user needs two bursts for group 0, the sixteen bursts are two rounds of eight, so group
0 is ready 57 cycles before its slot. A beat that arrives in cycle ``b`` is readable from cycle
``b + 2``, and an error beat in cycle ``b`` gives ``rd.error`` in cycle ``b + 2``.

Errors, abort and reset
-----------------------

An SLVERR or DECERR beat of a live burst gives a one-cycle ``rd.error`` with its ``RRESP`` and
stops the job. ``cfg.flush`` stops it the same way without ``rd.error``. Both mark every FIFO entry
and the address still waiting for ``ARREADY`` as discard, drop the request and pick stages, and
issue nothing more. The remaining beats are taken with ``RREADY`` high and dropped. ``rd.idle`` is
high only with an empty FIFO and nothing chosen, requested or on the address channel.
``cfg.start`` clears the fill levels and write slots and starts a new plan. Reset clears the FIFO,
the counters and the address and read valid flags. ``RREADY`` is low in reset and high from the
second cycle out of reset, when nothing can be outstanding.

Known limit
-----------

Group 0 is always on time, but the first groups after it can be late in one corner, which lies
outside the job-time conditions. Eight users (K = 8) all need two bursts for group 0, user 0 has
``HEADER_BITS = GROUP_BITS = 1024`` and starts 4 bytes below a 4 KB boundary, and users 1 to 7
have ``HEADER_BITS = 1024``, ``GROUP_BITS = 73`` and also start below a boundary. User 0's
``HEADER_BITS + 3 * GROUP_BITS`` is 4,096, against the limit of 2,048 at ``F = 8``. The sixteen
bursts for group 0 hold all eight slots until about cycle 543, so user 0's third burst, which group
1 needs, lands near cycle 812 against the slot at 703. Slots 1 and 2 are skipped at the contract
limit (one in our simulation, whose memory returns some beats early). The job-time condition that
every user's header and first three groups fit in two bursts excludes this corner.

Checker
-------

czf_rdma_check is bound into czf_rdma and asserts:

* ``ARVALID`` holds its address and length until ``ARREADY``, addresses are 16-byte aligned, bursts
  have at most 16 beats and never cross 4 KB, and nothing new is issued after a stop;
* at most eight bursts are outstanding, the FIFO never overflows, every beat is owed, ``RLAST``
  matches the beat count, ``RREADY`` is high while beats are owed, and ``rd.idle`` implies nothing
  owed and no address on the bus;
* ``rd.error`` lasts one cycle and ``cfg.start`` finds the reader idle;
* for every user of a running job, requested words in use never exceed the slice, written words
  never exceed requested words, and released words never exceed written words;
* slices are even, at least 32 words, in order without overlap, and fit the 512 words, and every
  write lands inside its slice;
* each user's slice is ``32 + 2 * ceil(Q(P) * GROUP_BITS(u) / 256)`` words, with ``Q(P)`` worked
  out by the checker from the job's ``P``, or the equal slice when those sizes do not fit.
