czf_regs
========

czf_regs is the APB4 slave of the block. It holds the register map, the job staging registers and
the four-entry job queue, the four-entry result FIFO, the descriptor table, the layout registers,
the four tone-map slots with their locks, the selection table, and the fault, counter and
interrupt registers. It talks to czf_jobctl through ``czf_jobq_if``, serves czf_unpack on
``czf_desc_if`` and czf_seq on ``czf_tmap_if``, exchanges controls and status with czf_seq on
``czf_seqctl_if``, and on ``czf_seltab_if`` gives czf_sel the shared fields of the selection table
and czf_jobctl a read port of it, one candidate at a time.

The unit is split into four modules.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - czf_regs
     - APB front end, address decode, response registers, CTRL commands, STATUS, IRQ, FAULT,
       settings, counters, the read mux and the lock masks
   * - czf_regs_jobs
     - staging registers, derived job fields, the job queue, the cycle counter, the result FIFO
   * - czf_regs_tables
     - layout registers, descriptor RAM, tone-map RAMs, port sharing, entry validation and the
       read pipeline of the tables
   * - czf_regs_sel
     - the selection table in flops, its decode, lock refusal and read multiplexer, the candidate
       read port of czf_jobctl and the job's last sample and table flag

APB access
----------

The request fields are stable from the setup phase on, so we register the word address every
cycle and decode the access phase from that copy. This keeps the decode off the path from the APB
inputs to ``pready``. An access presented in the first cycle out of reset completes normally,
because the copy is taken during reset as well.

A transfer is decided in its first access cycle (``access_start``), an access cycle with no read in
flight. The selects of the two submodules, and with them the locks, the queue refusal, the entry
check and every APB fault event, are qualified by ``access_start``. A read that waits is therefore
judged once and raises its fault once.

Writes complete in their first access cycle. The ``prdata`` and ``pslverr`` of a read come from
registers:

* A register read, a read of an unmapped address and a read of a locked tone-map slot are decided
  in the first access cycle. The data, or zero for a refused read, are loaded into ``read_data``,
  the refusal into ``read_error``, and ``read_ready`` gives ``pready`` in the next cycle.
* A table read registers its request in the first access cycle, and the RAM is read in the next.
  The data arrive in the third cycle, where they are loaded into ``read_data`` in the same way.

.. list-table::
   :header-rows: 1

   * - access
     - wait states
     - notes
   * - write
     - 0
     - a table RAM is written in the next cycle
   * - register read, unmapped read, locked tone-map read
     - 1
     - data and refusal registered in the first access cycle
   * - descriptor read, unlocked tone-map read
     - 3
     - request register, RAM, data registered, ``pready``

``prdata`` is ``read_data`` gated by the completion (``psel``, ``penable``, reset and
``read_ready``), so it is zero in every other cycle, reset included. The decode and the read
multiplexers end at ``read_data``, and only that register and one gate drive the port.

The table read pipeline advances only while the access phase lasts. A requester that drops
``psel`` or ``penable`` before ``pready`` leaves nothing in flight, and its next transfer starts
clean. Reset
clears the pipeline and ``read_ready``, so a transfer held through reset starts again in the first
cycle out of reset and no stale ``pready`` follows it. Reads have no side effects (``RESULT_POP``
is a write), so an abandoned read leaves only the fault bit it may have raised.

The decode follows the ``REG_*`` constants of the package. The limits of antennas 0 to 7 take
eight words from ``JOB_ANT_LIMIT`` (0x120), the user window covers ``NUSER`` blocks of 16 bytes
from ``USER_BASE``, and where a word of the user window has the address of a ``RESULT_*`` register,
the result register is decoded. The page from 0x240 to 0x27F is a second area of czf_regs_jobs,
selected with its ``upper`` input. It holds ``JOB_ANT_HI`` at 0x240 and the limits of antennas 8 to
15 at 0x260 to 0x27C, and every other word of it is unmapped. The two descriptor windows, 0x1000
to 0x17FF, are decoded as one area. czf_regs refuses to elaborate if the package places the upper
limits outside the page of ``JOB_ANT_HI`` or the second window outside that area.

Staging and doorbell
--------------------

The staging registers are reset to zero, except ``JOB_GAIN`` and the sixteen ``JOB_ANT_LIMIT``
words, which reset to 1.0. The job's 16-bit antenna mask is ``JOB_ANT_HI`` (7:0) above ``JOB_MODE``
(7:0), held as one field that each register writes half of. czf_regs_jobs derives the fields of
``job_t`` from them one cycle later: ``users``, ``nc`` of every user, ``nt`` as the popcount of the
16-bit mask (5 bits, 0 to 16), ``k`` as the sum of ``nc`` over the job's users, ``wide`` when ``nt``
is above 8, ``period = F k`` with the frame ``F`` of 16 when ``wide`` is set and 8 otherwise, and
``first_stream`` as the running sum of ``nc``. A sum above 15 is held at 15 so that the dispatch
check still sees it above eight. A doorbell comes at least two cycles after the last staging write
(setup and access), so it always sees settled values.

The doorbell writes the derived job, the TSF of the access cycle and the value of a free-running
32-bit cycle counter into the queue. czf_jobctl subtracts that stamp from the same counter to give
``RESULT_CYCLES_DOORBELL``.

Job queue
---------

The queue is a ring of four entries with read and write pointers. A pop moves the read pointer and
clears one valid bit, so the late take decision of czf_jobctl drives no payload. The head is the
entry at the read pointer.

* The doorbell is refused when the count at the start of the cycle is four, also when czf_jobctl
  pops in the same cycle.
* ``CTRL.FLUSH`` sets the flushed bit of every valid entry. A job popped in the cycle of the flush
  write has already left the queue and is not flushed.
* Each entry carries the layouts that it names and a one-hot copy of its tone-map slot for the
  locks. A selection job names the layouts of its candidates and no slot (section Selection
  jobs). The layouts of the head also leave on ``jobq.head_layouts``, from which czf_jobctl takes
  the lock of the job it runs.

Result FIFO
-----------

The result FIFO is a four-entry shift register with the head in entry 0. czf_jobctl pushes only
when ``result_space`` shows a free entry at the start of the cycle, so a pop and a push in one cycle
with four entries held give the push no room until the next cycle. ``RESULT_POP`` on an empty FIFO
is ignored, and every ``RESULT_*`` field reads zero while the FIFO is empty.

Both queues are flops. Their depth of four is set by the requirements. In the terms of the
queue-size rule in "System-on-Chip Architectures", chapter 11 (Systolic arrays), section 11.3.5
(Queues), the FIFO is the arc between czf_jobctl and the firmware, with ``Q = (t2 - t1 + τ) / α``.
The fastest push rate is one result every 7 cycles (failing jobs back to back, a take every
``CHECK_LAT + 1`` cycles) and every 2 cycles for flushed jobs. With ``Q = 4`` the firmware can
leave results unread for 28 cycles (8 for flushed jobs) before the engine holds a result. A held
result stalls the engine and loses nothing.

Descriptor table
----------------

The eight layouts of 128 entries are 512 words of 32 bits. Word ``64l + j`` holds pair ``j``,
entries ``2j`` (15:0) and ``2j + 1`` (31:16) of layout ``l``, so one read gives czf_unpack a pair.
The first APB window holds pairs 0 to 31 of each layout and the second window pairs 32 to 63, so the
word address is ``{paddr[9:7], paddr[10], paddr[6:2]}``: the layout, the window and the word in the
window. The table is held twice, in two ``czf_ram_1r1w`` written together, one read by czf_unpack
and one by APB, so an APB read never waits for the unpack port and keeps its three wait states while
a job runs.

.. list-table::
   :header-rows: 1

   * - cycle
     - czf_unpack read
     - APB read
   * - r
     - ``rd_en``, layout and pair presented
     - access phase of the read
   * - r + 1
     - request register drives the unpack copy
     - request register drives the APB copy
   * - r + 2
     - ``rd_data`` (``DESC_LAT`` = 2)
     - data loaded into ``read_data``
   * - r + 3
     -
     - ``prdata`` with ``pready``

A descriptor write checks both entries. The row is 4 bits, bit 3 of the entry above bits 9:7.
φ needs ``col <= row <= 14`` and a width of at most 9, ψ needs ``col < row`` and a width of at most
7, skip is valid at any width and type 3 is invalid. Every 4-bit row is at most 15, so the upper
bound of ψ needs no compare. A layout of release 1.x wrote bit 3 as 0 and keeps its meaning. The
reserved bits 2:0 are stored as written. A write with an invalid entry leaves the word unchanged and
raises ``BAD_ENTRY``. A write to a locked layout is refused with ``LOCKED_WRITE`` before the
entries are looked at.

Field bits
----------

czf_jobctl refuses a layout whose field widths add up to more than ``GROUP_BITS``. Reading 128
entries at dispatch would hold the descriptor port for 64 cycles, so we keep the sum ready
instead. Every accepted descriptor write also stores the two width codes in a register copy of
the widths (8 x 128 x 4 bits), and every accepted descriptor write or ``LAYOUT_CFG`` write starts a
sum of its layout:

.. list-table::
   :header-rows: 1

   * - cycle
     - work
   * - a
     - APB access, write accepted
   * - a + 1
     - request registered, descriptor RAM and width copy written
   * - a + 2
     - widths of the entries below the field count in sixteen partial sums of eight entries
   * - a + 3
     - the sixteen sums added in a tree of four levels, total stored in the layout's 12-bit
       field-bit register (at most 2,048)
   * - a + 4
     - ``layout_overlong`` shows ``field bits > GROUP_BITS``

The compare with ``GROUP_BITS`` is made on the stored sum, so a ``LAYOUT_GROUP_BITS`` write needs no
new sum. The field-bit registers reset to zero, which matches the reset field count of zero. The
width copy is not reset, like the RAM it shadows. A doorbell comes two cycles after the last
table write at the earliest, czf_jobctl samples the flag at take plus 2, and the layout is locked
from the doorbell on, so the check always sees the settled sum (take plus 2 is at least ``a + 5``).

MMSE bit and SNR fields
-----------------------

Release 1.2.0 adds the MMSE bit (14) to ``JOB_MODE`` and the SNR position (25:16) and SNR mode
(29:28) to ``LAYOUT_GROUP_BITS``. The MMSE bit is staged and queued like the SU and Frobenius bits
and reaches czf_jobctl as ``job_t.mmse``. The SNR fields are kept in ``layout_cfg_t`` beside
``GROUP_BITS``, so they reset to zero, read back, lock with the rest of the layout and reach the
units on ``czf_desc_if``. czf_regs stores them as written and leaves their check to the dispatch in
czf_jobctl. A ``LAYOUT_GROUP_BITS`` write still starts no field-bit sum, and the APB timing is that
of release 1.1.1.

Power limits
------------

Release 1.3.0 adds the limit bit (15) to ``JOB_MODE``, eight ``JOB_ANT_LIMIT`` words and
``RESULT_LIMITED``.

* The limit bit is staged and queued like the MMSE bit and reaches czf_jobctl as ``job_t.limit``.
* ``JOB_ANT_LIMIT(p)`` at 0x120 + 4p holds the 25-bit float of physical antenna ``p`` in bits 24:0
  and reads back with zeros above. The doorbell copies the eight words into ``job_t.ant_limit``.
  czf_regs stores any value, and the dispatch check in czf_jobctl refuses a limit that is not
  positive.
* The two limit fields lead ``job_t``, so every older field keeps its bit position. The staged job
  and each of the four queue entries grow by 201 bits, to 950 bits of job each.
* ``RESULT_LIMITED`` at 0x1D8 is read-only and shows the count of the head result in bits 10:0,
  zero with the FIFO empty. Each result entry grows by the 11 bits of that count.

The new words are ordinary registers with one wait state, and a write to ``RESULT_LIMITED`` is
ignored like a write to any other ``RESULT_*`` register.

Selection jobs
--------------

Release 1.4.0 adds the select bit (18) to ``JOB_MODE``, ``JOB_SEL`` at 0x11C, the selection table
from 0x400 to 0x644 and three result words. ``VERSION`` read 0x00010400 in that release.

* The select bit and ``JOB_SEL`` are staged and queued like the MMSE bit and reach czf_jobctl as
  ``job_t.sel`` and ``job_t.sel_job``, with the counts minus one as written. The two fields lead
  ``job_t``, so the older fields keep their bit positions, and the job grows by 17 bits to 967.
* czf_regs_sel keeps the table in flops: 32 candidates of four words laid out as the user
  registers, 16 sample groups and the two thresholds. ``SEL_ALPHA2`` resets to 0.5
  (``SEL_ALPHA2_RESET``) and every other word to zero. The streams of a candidate are stored minus
  one, as written, and ``czf_seltab_if`` carries the count. A word of the table reads like any
  register, with one wait state, and a word of the page that the map leaves out is unmapped.
* The table is locked while a selection job is queued or ``jobq.run_sel`` is high. The queue part
  is the OR of the valid entries' select bits, so the lock starts in the cycle after the doorbell
  access and passes to ``run_sel`` at the take without a gap. A write under the lock gets
  ``PSLVERR`` and ``LOCKED_WRITE``. Reads are never refused.
* The doorbell of a selection job queues the layouts of candidates 0 to ``C - 1`` in place of those
  of the user registers, and no tone-map slot. The mask is derived one cycle behind ``JOB_SEL`` and
  the candidates' ``SEL_CFG`` words, like the users' mask. A doorbell comes at least two cycles
  after the last write to either, and the table is locked from the cycle after it, so the mask
  stays that of the table the job reads.
* Each result entry gains the users and streams chosen (4 bits each) and the eight candidates in
  order of choice (5 bits each), pushed with the other fields. ``RESULT_SEL`` shows the counts in
  bits 3:0 and 11:8, and ``RESULT_SEL_ORDER0`` and ``RESULT_SEL_ORDER1`` show one candidate in bits
  4:0 of each byte, choices 0 to 3 and 4 to 7. All three read zero with the FIFO empty.

The table takes 2,290 flops (65 bits a candidate, 10 a sample group and 25 a threshold). Its read
multiplexer of 146 words ends at ``read_data`` like the other register multiplexers.

Selection table ports
---------------------

czf_sel and czf_jobctl read the table on ``czf_seltab_if`` in two ways. Release 1.4.0 gave both
units the whole table as one input. Since release 1.5.0 czf_jobctl reads it through a port, one
candidate at a time.

* ``entries`` carries what czf_sel reads in every cycle: the stream count of every candidate, the
  16 sample groups and the two thresholds, 306 bits.
* The candidate port takes ``rd_en`` and ``rd_cand`` from czf_jobctl. czf_regs_sel registers the
  candidate's address, length, layout and streams in the next cycle (``READ_LAT`` = 1) and holds
  them until the next read. czf_regs_sel refuses to elaborate for another latency.
* czf_jobctl gives the job's sample count minus one on ``last_index``. czf_regs_sel registers, in
  every cycle, the sample group at that index (``last_sample``) and ``table_bad``, which is set
  when samples 0 to ``last_index`` do not increase, ``SEL_ALPHA2`` is negative, zero or at least
  1.0, or ``SEL_MIN_METRIC`` is negative. Only the sign and exponent of the thresholds are looked
  at. Both values arrive one cycle after the index, in the cycle in which czf_jobctl has registered
  its own job-wide flags.

Reads come only from a selection job in the engine, while the table is locked, so a read always
sees the table that the job's doorbell found.

Sixteen transmit chains
-----------------------

Release 1.5.0 adds ``JOB_ANT_HI`` at 0x240, the limits of antennas 8 to 15 at
``0x260 + 4(p - 8)`` and the second descriptor window, and widens the field count of
``LAYOUT_CFG`` to bits 7:0 and the row of a descriptor entry to 4 bits. ``VERSION`` reads
0x00010500.

* ``JOB_ANT_HI`` holds antennas 8 to 15 of the mask in bits 7:0, resets to 0 and reads back.
  The limits of the upper antennas are staged, reset and read like those of the lower ones.
  Firmware of release 1.x writes neither and runs on antennas 0 to 7 as before.
* The doorbell copies the 16-bit mask, its count and the sixteen limits into the queue. The job
  grows by 209 bits (eight mask bits, eight limits of 25 bits and a fifth bit of ``nt``) to 1,176
  bits.
* A layout has up to 128 entries (section Descriptor table). The field count is stored in 8 bits,
  so a count above 128 is held as written and refused at dispatch.
* czf_regs does not judge the antenna count. A job of 9 to 16 antennas is staged with ``wide`` set
  and ``period = 16k``.

Tone-map slots
--------------

Each slot is a ``czf_ram_1p`` of 4,096 entries of 19 bits, and each entry is a ``tmap_entry_t``
(α, occupied, group). The wrapper picks fakeram7_2048x39 for this shape and tiles it as two rows
of one macro, so a slot takes two macros and the four slots take eight. Only 19 of the 39 bits of
each macro are used. The 12-bit entry of release 1.0 tiled the same way, so the wider entry costs
no macro area.

An APB write stores the group, occupied and α fields from their positions in ``PWDATA``
(``TMAP_GROUP_LSB``, ``TMAP_OCCUPIED_BIT`` and ``TMAP_ALPHA_LSB`` in ``czf_pkg``). Bit 10 and the
other reserved bits are dropped, and an APB read puts the three fields back in place with zeros
elsewhere. czf_seq receives the stored entry unchanged.

A czf_seq read is registered (slot, tone), the slot's RAM is read in the next cycle, and the data
are selected by the slot two cycles after ``rd_en`` (``TMAP_LAT`` = 2). APB reaches a slot only
when it is unlocked. Every slot that czf_seq reads for a tone in use is named by ``slot_ref`` and
therefore locked, so an APB request takes the slot's port whenever it asks and a czf_seq read of
that slot in the same cycle returns data that no tone uses.

Locks
-----

.. list-table::
   :header-rows: 1

   * - table
     - locked by
   * - layout registers and descriptor words of layout ``l``
     - a valid queue entry or the job in czf_jobctl whose users, or for a selection job its
       candidates 0 to ``C - 1``, name ``l``
   * - tone-map slot ``s``
     - a valid queue entry or the job in czf_jobctl naming ``s``, or ``tmap.slot_ref[s]``
   * - selection table
     - a valid queue entry with the select bit, or ``jobq.run_sel``

Flushed entries still lock until they leave the queue. The job in czf_jobctl locks from its take
until its result is pushed, and the slot of a job that ended ``OK`` stays locked two more cycles so
the reference passes to the ``READY`` bank without a gap. Locks are evaluated in the first access
cycle.

Faults, interrupt and counters
------------------------------

* A fault event and a write-one-to-clear of the same ``FAULT`` or ``IRQ_STATUS`` bit in one cycle
  leave the bit set.
* ``IRQ_STATUS.FAULT`` is set by every fault event, ``IRQ_STATUS.JOB_DONE`` by every result push.
* ``irq`` is a register of ``|(IRQ_STATUS & IRQ_ENABLE)``, so it rises two cycles after the push.
* ``JOB_ERROR`` is set at the push of any status other than ``OK``. ``WEIGHT_SAT``, ``SINGULAR``,
  ``SLOT_DELAY`` and ``AXI_ERROR`` are set one cycle after the event in czf_jobctl.
* A counter write clears the counter. An event in the same cycle still counts, so the counter then
  reads one. Counters stop at 0xFFFFFFFF.
* ``CTRL.ABORT`` reaches czf_jobctl in the write cycle, and ``FLUSH`` marks the queue at the
  write. ``CANCEL_COMMIT`` and ``RELEASEb`` leave as one-cycle pulses in the cycle after the write.
* ``STATUS`` results held (6:4) is the result FIFO count, and reads owed (16) is the inverse of
  ``rd.idle``. Engine busy (3) is ``jobq.busy`` (a job between its take and its push) or reads
  owed, so it stays high while an aborted job's beats drain.

Checker
-------

czf_regs_check is bound into czf_regs. It asserts:

* APB: no ``pready`` during reset or outside an access, ``pslverr`` only with ``pready``,
  ``prdata`` zero in every cycle without a successful read completing, a stable request while
  waiting, and the address copy equal to ``paddr`` in every access;
* APB timing: the checker finds the first access cycle and the class of a read from the bus and
  the lock inputs, and requires ``access_start`` in exactly that cycle, no wait state on writes,
  exactly one on register, unmapped and locked tone-map reads, exactly three on descriptor and
  unlocked tone-map reads, ``pready`` only where a transfer is owed one, and never in two cycles
  running;
* APB faults and data: the APB fault events only in a first access cycle, a read that raises
  ``LOCKED_WRITE`` or ``APB_DECODE`` ending one cycle later with ``pslverr`` and no other read
  ending with it, and ``STATUS`` returning the queue and result counts of the first access cycle;
* job queue: count bound, valid bits equal to the count, write pointer ahead of the read pointer by
  the count, doorbell accepted or refused by the count at the start of the cycle, pop only with a
  valid head, head held without a pop, doorbell order of the stamps, flush marking and a new entry
  unflushed;
* result FIFO: count bound and update, push only with space;
* locks: no RAM write to a slot locked in the cycle before, no descriptor or layout-register change
  under a lock, a locked tone-map write refused in its first access cycle and a locked tone-map
  read one cycle later;
* field bits: the stored sum of a layout with no sum in flight equals the sum of its width copy
  below the field count, no sum is in flight for a layout locked for two cycles, and
  ``layout_overlong`` is the compare of the stored sum with ``GROUP_BITS``;
* read ports: a czf_unpack request reaches the RAM in the next cycle, and a czf_seq request reaches
  its slot unless APB takes that slot;
* tone-map entries: the checker keeps a copy of every slot from the accepted APB writes, with the
  reserved bits cleared. Every APB read and every czf_seq read of an entry written since power-up
  must match it, except a czf_seq read in a cycle in which APB takes the slot, and a tone-map read
  returns zero in the reserved bits;
* register values: the checker keeps ``JOB_MODE``, the ``JOB_ANT_LIMIT`` words and every layout
  register from the accepted writes, masked to the fields of the register map. Reads of them
  return that copy, ``layout_cfg`` holds its fields, a queued job carries its SU, Frobenius, MMSE
  and limit bits and the sixteen limits of its doorbell cycle, and ``VERSION`` reads 0x00020001;
* upper antennas: the checker keeps ``JOB_ANT_HI`` and the limits of antennas 8 to 15 from the
  accepted writes, reads return them, every word of 0x240 to 0x27F other than these raises
  ``APB_DECODE``, and a queued job carries ``JOB_ANT_HI`` (7:0) above ``JOB_MODE`` (7:0) of its
  doorbell cycle as its mask, with ``nt`` its popcount;
* descriptor entries: the checker keeps every word of both windows from the accepted writes. A
  write to an unlocked layout is refused with ``BAD_ENTRY`` exactly when one of its entries breaks
  the rule of the register map with the 4-bit row, a write to a locked layout is refused with
  ``LOCKED_WRITE`` and not ``BAD_ENTRY``, a read of a written word returns it, czf_unpack reads only
  locked layouts, and its data ``DESC_LAT`` cycles later equal the copy;
* limited counts and selection results: the checker keeps the count and the selection fields of
  every pushed result in push order, and a read of ``RESULT_LIMITED``, ``RESULT_SEL`` or either
  order word returns the head in its first access cycle, or zero with the FIFO empty;
* faults and interrupt: each event sets its sticky bit and ``IRQ_STATUS.FAULT``, a push sets
  ``JOB_DONE``, and ``irq`` follows ``IRQ_STATUS & IRQ_ENABLE`` by one cycle.

czf_regs_sel_check is bound into czf_regs beside it. It keeps ``JOB_SEL``, the select bit and
every word of the selection table from the accepted writes, and asserts:

* ``JOB_SEL`` reads back that copy, and a queued job carries the select bit and the ``JOB_SEL``
  fields of its doorbell cycle;
* reads of the table, the table held in flops and the shared fields on ``seltab.entries`` match
  the copy, and a word of the page that the map leaves out raises ``APB_DECODE``;
* the lock is high exactly while a queued entry has the select bit or ``run_sel`` is high, the
  table does not change in the cycle after a locked one, a write under the lock is refused with
  ``LOCKED_WRITE``, and every other access of a mapped word is taken;
* a queued selection job carries the layouts of its candidates 0 to ``C - 1`` and no tone-map
  slot, every layout of a valid entry is locked, and so are the layouts of a selection job from
  its take to its push;
* a candidate read names a candidate of the table, comes only under the lock, returns the entry of
  the read cycle one cycle later and holds it until the next read, and ``last_sample`` and
  ``table_bad`` follow the index and the table one cycle later.
