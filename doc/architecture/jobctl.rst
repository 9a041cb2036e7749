czf_jobctl
==========

czf_jobctl runs one job at a time. It takes the head of the job queue, checks it in a fixed number
of cycles, asks czf_seq for the shadow bank, starts the header step, issues the group tokens on the
slot grid, ends the job on its last weight write, on an error beat or on an abort, and pushes the
result into the FIFO in czf_regs. A selection job runs the same schedule once for each of its
passes, without a bank, and ends when czf_sel has made its choice. Its checks, passes and job words
sit in the part czf_jobctl_sel (section Selection jobs).

States
------

.. list-table::
   :header-rows: 1

   * - state
     - what happens
     - leaves when
   * - IDLE
     - job registers follow a valid queue head
     - the head is valid and ``rd.idle`` is high (take)
   * - CHECK
     - dispatch check pipeline
     - the status is decided (``CHECK_LAT`` after the take) or an abort arrives
   * - GRANT
     - ``bank.disp_req`` high, or the first pass of a selection job
     - ``bank.disp_grant``, after one cycle for a selection job, or an abort
   * - RUN
     - ``cfg.start``, header token, slot grid, statistics, and the passes and iterations of a
       selection job
     - last weight write, ``sel.done``, ``rd.error`` or an abort
   * - END
     - result offered to the FIFO
     - the push

A flushed head goes from IDLE straight to END with ``ABORTED`` and pushes in the next cycle. A
result that finds the FIFO full stays in END, so the engine stays busy and takes nothing else.

A head taken in the cycle of an abort write is a running job, and the abort ends it. It goes from
IDLE straight to END with ``ABORTED`` and the push held as for any abort, so the result comes
``ERR_LAT`` after the write. This holds for a sounding job, a selection job and a flushed head
alike. Such a job is not checked, requests no grant, issues no read, changes no bank and gets no
``cfg.start`` or ``cfg.flush``, and a selection job starts no walk of the table. ``jobq.busy``,
its layout locks and, for a sounding job, its tone-map slot are held until the push as for any job
in the engine. A flush in the take cycle marks only the entries left in the queue, so the head
taken in that cycle runs normally.

The job registers, the TSF sample and the cycle-count start are loaded in every IDLE cycle rather
than on the take. The take depends on ``rd.idle`` late in the cycle, and this keeps it off the load
enables of several hundred flops. The job registers are reset to zero and load only while the head
is valid, which comes early from the queue count. The slot at the head of an empty queue may never
have been written, and the units read ``cfg.job`` between jobs (czf_gram sets its ring delay from
``k`` in every cycle), so the registers hold the last job instead.

Dispatch checks
---------------

Every stage is recomputed each cycle from the held job and the layout registers, which are locked
while the job is in the engine, so the values settle one stage a cycle and the decision is read at
a fixed count.

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - t
     - take, job registers and TSF sampled
   * - t + 1
     - layout lookup for every user, mode checks with the limits of a limited job, low half of
       ``tsf - job TSF``
   * - t + 2
     - ``Ngroups * GROUP_BITS`` for every user (11 x 11 bits), field pairs, layout limits, the
       field-bit flag of czf_regs and the SNR fields, high half of the age
   * - t + 3
     - ``HEADER_BITS + product``, partial pair sums, age against ``CSI_MAX_AGE``
   * - t + 4
     - ``8 * USER_LEN < bits`` for every user, pair total
   * - t + 5
     - status in priority order (``BAD_MODE``, ``BAD_LAYOUT``, ``SHORT_REPORT``, ``STALE``)
   * - t + 6
     - result push of a failing job, or first cycle of ``disp_req``

``SHORT_REPORT`` uses ``USER_LEN < ceil(bits / 8)``, which equals ``8 * USER_LEN < bits`` and needs
no rounding. The sum of the field widths of each layout is kept by czf_regs, which shows on
``jobq.layout_overlong`` the layouts whose fields add up to more than their group bits. ``STALE`` takes the TSF of the take cycle. Only the job's users are checked.

In a job with the MMSE bit set and SU clear, each user's layout also fails when its SNR mode is 0
or 3 or when ``SNR_POS + 8 * codes`` is above its header bits, with one code in mode 1 and
``Nc(u)`` in mode 2. The sum is 12 bits wide, so it never wraps. It is taken in the same stage as
the other layout limits, so ``CHECK_LAT`` stays 6.

In a job with the limit bit set, an antenna of the mask whose ``JOB_ANT_LIMIT`` has the sign set
or a zero exponent fails ``BAD_MODE``. The sixteen tests read the sign and exponent bits of the
held job and are ORed into the mode flag of the first stage, so ``BAD_MODE`` keeps its priority and
``CHECK_LAT`` stays 6. Limits of antennas outside the mask are not looked at, and a job with the
bit clear is never refused for its limits.

The mode checks take the whole 16-bit mask and its count ``nt`` (0 to 16), and the ``K > Nt`` and
``Nc(u) > Nt`` tests compare in 5 bits. The count is also compared with ``SOUND_ANT_MAX`` in the
first stage with the other mode tests. ``SOUND_ANT_MAX`` is 16, so every mask of 1 to 16 antennas
passes. czf_regs stages the job's frame with its word: ``wide`` (``F = 16``) is set when Nt is
above 8, and the period is ``P = F K``. The field pairs of the job's users are compared with that
``P``.

Where the specification is silent we chose the following.

* A layout also fails ``BAD_LAYOUT`` when its field count is above 128 or its header or group
  bits are above 1,024. The registers are wide enough to hold such values.
* The take waits for ``rd.idle`` for flushed jobs too, as for every other job.
* An abort acts in the cycle of the APB write on the job taken in that cycle and on a job in
  CHECK, GRANT or RUN. An abort in IDLE with no take, or in END, does nothing, and the status of
  a job waiting in END to push is not changed.
* An abort during CHECK or GRANT ends the job with ``ABORTED`` without a bank change. If the grant
  comes in the cycle of the abort, the bank has already gone to ``WRITING``, so the job ends through
  ``job_end`` with ``job_ok`` low and a flush pulse.
* The last weight write is recognised on ``wwrite.last`` for the job's bank, after the last token.
  czf_wprod gives the flag with the second half-word of the last group.

Header token
------------

``cfg.hdr_valid`` is a one-cycle pulse, given once for every job that reaches RUN, in the first
cycle after ``cfg.start`` in which ``cfg.grp_data_ready`` is high. The flag then shows group 0 of
every user. In the start cycle the flag still belongs to the previous job, because czf_unpack
clears it at the start, so that cycle is never taken. The owed token is set at the grant and
cleared when it issues or the job leaves RUN, so an error or abort in the header step leaves
nothing for the next job. czf_unpack then reads one user a cycle and raises ``cfg.hdr_done``
``U + 4`` cycles after the token.

Group slots
-----------

The slot timer is loaded at the grant so that the first slot falls ``T0`` cycles after the grant
cycle, and every following slot ``P = F K`` cycles after the previous one. ``T0`` is 640 at
``F = 8`` and ``T0_WIDE`` = 896 at ``F = 16``. The longer wait is one more memory round trip, so
that every user's third burst is in before the slot of group 1 whatever its group bits. In a slot
cycle the token issues if ``cfg.grp_data_ready`` is high in that cycle, and for group 0 only if
``cfg.hdr_done`` is high as well. Otherwise the slot is skipped, counted in the job and pulsed to
czf_regs. ``grp_first`` and ``grp_last`` come from the group counter and ``Ngroups - 1``, and no
token issues after the last group.

End of a job
------------

.. list-table::
   :header-rows: 1

   * - cause
     - cycle of the cause
     - next cycle
   * - last weight write
     - ``wwrite.valid`` and ``wwrite.last``
     - ``job_end`` with ``job_ok``, result push
   * - ``rd.error``
     - error pulse in RUN
     - ``job_end`` without ``job_ok``, ``cfg.flush``, push of ``AXI_ERROR``
   * - abort
     - APB write of ``CTRL.ABORT`` in RUN
     - as for ``rd.error``, status ``ABORTED``, push held two more cycles
   * - abort at the take
     - APB write of ``CTRL.ABORT`` in the take cycle
     - END with ``ABORTED``, push held two more cycles, no ``job_end`` and no flush

An error and an abort in one cycle give ``AXI_ERROR``. An abort in the cycle of the last write
gives ``ABORTED`` with the bank ``EMPTY``. A push comes later than this only when the FIFO is
full, and ``job_end`` is never delayed by it.

The result carries the tag, the status, the granted bank (0 without a grant), the number of
``cfg.singular`` pulses, the sum of ``cfg.weight_sat`` over the written words, the number of
written words with ``cfg.weight_limited`` high, the skipped slots and the OR of the four overflow
flags sampled from the cycle after ``cfg.start`` to the end. The counts are cleared while the
engine is idle and run only in RUN, so a job that ends on an error or an abort reports the words
written up to and including the cycle of the error pulse or the abort write. The two
cycle counts run so that at any cycle they hold the value for a push in that cycle, counted to the
cycle in which ``irq`` first rises (push plus 2). The dispatch count is zero for a job that was
never granted.

Timing constants
----------------

.. list-table::
   :header-rows: 1

   * - constant
     - value
     - derivation
   * - ``CHECK_LAT``
     - 6
     - take to push of a failing job, or to the first ``disp_req`` (table above)
   * - ``T_GRANT``
     - 7
     - doorbell access ``d``, head valid and take at ``d + 1``, ``disp_req`` at ``d + 7``, and
       czf_seq grants in the first cycle of the request
   * - ``T_DONE``
     - 3
     - last write ``w``, push at ``w + 1``, ``IRQ_STATUS`` set at ``w + 2``, ``irq`` at ``w + 3``
   * - ``ERR_LAT``
     - 3
     - error beat ``b``, registered in czf_rdma at ``b + 1``, ``rd.error`` at ``b + 2``, push at
       ``b + 3``. Abort write ``a``, ``job_end`` and flush at ``a + 1``, push held to ``a + 3``

A failing job that finds the engine idle is pushed ``1 + CHECK_LAT = 7`` cycles after its doorbell
and reports ``RESULT_CYCLES_DOORBELL = 9``. A flushed job is pushed one cycle after its take,
unless it is taken in the cycle of an abort write.

A selection job that fails its checks is pushed ``SEL_CHECK_LAT = 8 + C`` cycles after its take,
and one that passes starts its first pass then, in GRANT.

The hold of an abort's push is the number of cycles that czf_rdma takes from a beat to
``rd.error`` (``ABORT_HOLD`` = 2), so both causes give one ``ERR_LAT``. czf_jobctl relies on
czf_seq giving ``disp_grant`` only in a cycle in which ``disp_req`` is high, because an abort can
lower ``disp_req`` at any time.

Selection jobs
--------------

A selection job (``job.sel``, with its parameters in ``job.sel_job``) is taken like any other job,
but it needs no grant and writes no weights. It never raises ``bank.disp_req``, ``bank.job_end`` or
a weight write, whatever its ending, and it locks no tone-map slot. ``jobq.run_layouts`` holds the
layouts of candidates 0 to ``C - 1`` and ``jobq.run_sel`` is high through its push. Both follow the
queue head while the engine is idle, so they are set from the cycle after the take at the latest.
The layouts come from ``jobq.head_layouts``, which the queue keeps for every entry, for a weight
job and a selection job alike, so czf_jobctl needs no copy of the table for its locks.

The part czf_jobctl_sel reads the table through the read port of czf_regs on czf_seltab_if, which
czf_regs holds still while the job is queued or running. A walk puts its index ``i`` on
``tab.rd_cand`` with ``tab.rd_en``, and candidate ``i`` comes back registered in the next cycle,
where the candidate register of release 1.4.0 stood, so the timing of the checks is unchanged. A
walk reads one candidate a cycle. The checks make one walk over all candidates, and after each
pass starts a second walk fills the job word of the next pass. A walk stops when the job reaches
END, because the table is unlocked after the push.

Checks
~~~~~~

Each candidate passes through a five-stage pipeline behind the walk, and the flags of every stage
are sticky from the take. The job-wide values are recomputed every cycle from the held job and
the table, as in the sounding checks.

.. list-table:: Candidate ``c`` read by the walk in cycle ``t + 1 + c``
   :header-rows: 1

   * - cycle
     - work
   * - t
     - take
   * - t + 1
     - walk reads candidate 0, job-wide mode flags registered (SU, mask zero,
       ``Nt > SOUND_ANT_MAX``, ``K_LIMIT > Nt``), and czf_regs registers ``s_last`` and its table
       flag (samples not increasing, ``SEL_ALPHA2`` and ``SEL_MIN_METRIC``) from the job's sample
       count
   * - t + 2 + c
     - candidate registered, pass packing, stream count, ``Nc(c) > Nt``
   * - t + 3 + c
     - layout registers looked up
   * - t + 4 + c
     - ``(s_last + 1) * GROUP_BITS``, layout limits, field-bit flag, SNR rule, field pairs added
       to the pass, and the pass before compared with its ``P`` when this candidate opens a new one
   * - t + 5 + c
     - ``HEADER_BITS + product``, and the last pass compared with its ``P``
   * - t + 6 + c
     - ``8 * SEL_LEN < bits``
   * - t + 7 + C
     - status in priority order, with ``N > 32`` and ``STALE`` from the sounding pipeline
   * - t + 8 + C
     - result push of a failing job, or pass 0 starts (GRANT)

``STALE`` uses the age compare of the sounding checks, which is settled by then. The SNR rule is
that of an MMSE job and applies when SNR weighting is set.

Passes
~~~~~~

A walk packs candidates in index order. A candidate opens a new pass when it is the walk's first
or when its streams would take the pass above eight, so a pass holds at most eight candidates.
With ``N <= 32`` there are at most six passes.

A walk fills the users of one pass into a staging word, from its first candidate up to the one
that opens the next pass, where it records the index and global stream for the next walk. The
checks' walk fills pass 0. When a pass starts and is not the last, a walk from the recorded index
fills the next one, at least ``T0`` cycles before it is needed.

.. list-table:: Job word of a pass
   :header-rows: 1

   * - field
     - value
   * - ``users``, ``addr``, ``len``, ``layout``, ``nc``, ``first_stream``
     - the pass's candidates in order, streams counted from 0 in the pass
   * - ``k``, ``period``
     - the pass's streams and ``P = F K``, with the frame of the selection job
   * - ``ngroups``
     - ``s_last + 1``
   * - ``mmse``
     - the SNR weighting bit
   * - ``su``, ``frobenius``, ``limit``, ``bank``
     - clear
   * - ``sel``, ``sel_job``, ``ant_mask``, ``nt``, ``wide``, ``tsf``, ``id``
     - those of the selection job

The word is loaded into the job registers in the pass's first cycle, which plays the role of a
grant. In that cycle the slot timer is loaded with ``T0 - 1``, with the ``T0`` of the job's frame,
and the header token is owed, and
``cfg.start`` follows in the next cycle, exactly as after a grant. Pass 0 starts in GRANT, with
``sel.start``, and every later pass in RUN in the cycle after ``sel.pass_stored``. Each pass start
gives ``sel.pass_start`` with the pass's first candidate, candidate count and first global stream.
The last pass's ``sel.pass_stored`` is followed by ``sel.iterate``, and ``sel.done`` in the
iterations ends the job ``OK`` with the push in the next cycle. Between the last token of a pass
and the next start the slot grid is idle, since ``tokens_done`` is set.

Results and errors
~~~~~~~~~~~~~~~~~~

A selection job that ends ``OK`` reports ``sel.chosen_users``, ``sel.chosen_streams`` and
``sel.order``, and every other job zero. The bank is 0, and the singular, saturation and limited
counts stay zero because no G entry reaches czf_gj. The skipped slots of every pass are counted,
and the dispatch count runs from the start of pass 0. The overflow flag also takes
``sel.overflow``.

An error beat or an abort in a pass or in the iterations ends the job as for a sounding job, with
``cfg.flush`` (which czf_sel also takes as ``sel.flush``) and the push ``ERR_LAT`` after the cause,
but without ``job_end``. An abort in the cycle in which pass 0 starts ends the job the same way,
because czf_sel has already seen ``sel.start``. An abort in the checks ends it with no flush, as
for a sounding job.

Checker
-------

czf_jobctl_check is bound into czf_jobctl. It asserts:

* a pop only with a valid head, ``rd.idle`` and no job in the engine, one push for every take, a
  push only with space, busy until the push and idle after it;
* a flushed job pushes ``ABORTED`` in the next cycle and never requests a grant, and a job without
  a grant reports a dispatch count of zero and bank 0;
* a job taken in the cycle of an abort write, flushed or not, goes to END with ``ABORTED`` and
  pushes three cycles after the write, with no request, start, flush, ``job_end``, table read,
  pass, header token or group token;
* the job in the engine locks every layout of its users and its tone-map slot, and a selection
  job every layout of the candidates that its walk has read;
* a job one of whose users names a layout with ``layout_overlong`` ends ``BAD_LAYOUT`` unless it
  fails ``BAD_MODE``;
* a job with a zero mask or more than ``SOUND_ANT_MAX`` antennas ends ``BAD_MODE``, and so does one
  whose K, the streams of one of its users, or for a selection job ``K_LIMIT``, pass the count of
  all 16 mask bits, and ``nt`` of every job in the engine that was not flushed is that count;
* no ``disp_req`` and no push before ``CHECK_LAT``, and at ``CHECK_LAT`` exactly one of them (or a
  full FIFO), unless an abort comes first;
* a grant only with a request, the request held until grant or abort and dropped after the grant,
  ``start`` exactly one cycle after a grant, the granted bank in ``cfg.job`` and the job stable
  while the bank is owned;
* an SNR layout that an MMSE job which is not SU cannot use gives ``BAD_LAYOUT`` unless the job
  fails ``BAD_MODE``;
* a limited job with a limit in its mask whose sign is set or whose exponent is zero ends
  ``BAD_MODE`` and never requests the bank, starts or owns it;
* ``RESULT_LIMITED`` equals the number of words written with ``cfg.weight_limited`` high while the
  job owns its bank, up to the cycle before ``job_end``, and no such word comes in a job with the
  limit bit clear;
* the header token once for each grant, never in the start cycle or after the job's end, only with
  group 0 ready, in the first such cycle, and before group 0's token, and a job ending well has had
  it;
* every job in the engine that was not flushed has ``wide`` set exactly when more than eight
  antennas are masked and, with K of at most 8, ``P = F K``;
* a job whose field pairs exceed its ``P`` ends ``BAD_LAYOUT`` unless it fails ``BAD_MODE``, and
  the pairs of every job that starts fit in its ``P``;
* the first slot ``T0`` of the job's frame after the grant and each later slot ``P`` after the
  previous one, a token
  exactly in a slot with data ready (and for group 0 the header step done), groups in order with
  correct first and last flags, and no token outside a running job. The grid is judged up to the
  cycle of an abort or error beat, because the engine has left RUN in the cycle after it;
* a slot without a token is counted as skipped in the next cycle, and no other cycle is;
* ``job_end`` once for each grant and on the granted bank, ``cfg.flush`` only with a failed end
  or in a selection job, the last write at address ``Ngroups - 1`` and only after every token,
  ``job_end`` with ``job_ok`` one cycle after the last write of a job that no abort or error beat
  has ended, ``job_end``, flush and push one cycle after ``rd.error`` with ``AXI_ERROR``,
  ``job_end`` and flush one cycle after an abort with ``ABORTED``, and the push of an aborted job
  exactly three cycles after the abort unless the FIFO is full;
* for a selection job, flushed or not: no ``job_end``, no ``disp_req``, no weight write and no
  tone-map slot of its own while it is in the engine, ``run_sel`` high exactly then, and its
  candidates' layouts locked. One that is checked gives no push and no ``sel.start`` before
  ``8 + C`` cycles after the take and one of them then (unless aborted);
* table reads only by a selection job in the engine and only of its own candidates, every one of
  them read by the start of pass 0, the sample index equal to the job's sample count from the
  second cycle after the take, and a job whose table flag is set ends ``BAD_MODE``. The checker
  keeps the candidates as they are read, and the checker of czf_regs compares every read with the
  table;
* passes in order, each on an idle reader, at most six, each with the first candidate,
  candidate count and first stream that the checker's own packing of the table gives, and a job
  word at ``cfg.start`` with those users, ``K``, ``P = F K``, ``Ngroups = s_last + 1``, MMSE equal
  to SNR weighting and SU, Frobenius and limit clear;
* ``sel.pass_stored`` exactly ``SEL_STORE - 1`` cycles (``103 + 2P`` at ``F = 8``, ``152 + 2P`` at
  ``F = 16``) after the slot of the pass's last group, and each later pass, or ``sel.iterate`` after
  the last, one cycle after it, the job word stable between pass starts, the push with ``OK`` one
  cycle after ``sel.done``, and ``cfg.flush`` with ``sel.flush`` one cycle after an error beat or an
  abort in a pass or in the iterations;
* the choice of ``sel`` in the result of a selection job that ends ``OK``, and zero in every other
  result.
