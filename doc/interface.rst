Interface specification
=======================

Cleat-ZFBF precodes one tone per cycle for up to sixteen transmit chains. A job uses 1 to 16 of
them, with at most 8 streams over at most 8 users. A sounding job turns the
users' compressed beamforming reports into one weight word per feedback group and writes it into
the shadow weight bank. The tone path multiplies each tone by the weights of its group, taken from
the bank that its PPDU committed, and delivers it exactly ``L`` cycles later. This document
specifies everything that can be seen at the ports and registers. Constants in ``czf_pkg`` are
named in capitals.

Clock and reset
---------------

Every port is synchronous to ``clk`` (one clock, nominally 320 MHz). There is one reset domain.

``rst_n`` is synchronous and active low. It is registered once in the top level and once more in
every unit, so the internal reset is asserted in cycle ``c`` exactly when ``rst_n`` was low in
cycle ``c - 2``. If ``rst_n`` is low in cycle ``c`` and high from ``c + 1``, the internal reset is
asserted through ``c + 2``, and ``c + 3`` is the *first cycle out of reset*. While the internal
reset is asserted:

* ``PREADY`` is low and ``PSLVERR`` is low, so no APB transfer completes;
* ``ARVALID`` and ``RREADY`` are low;
* no TX-vector response is given, and a TX vector presented in that time is dropped;
* input tones are dropped and ``m_axis_tvalid`` is low. A tone is lost if any cycle from its input
  to its output falls in reset, so ``m_axis_tvalid`` stays low for ``L`` cycles after reset ends.

In the first cycle out of reset every port accepts a transfer: an APB access presented then
completes normally, a TX vector is checked, and a tone is precoded (it belongs to a PPDU whose start
was not seen, so it is muted). Reset returns every register, queue, table lock, bank state and
counter to its reset value. The weight banks, descriptor table and tone-map slots are RAM and keep
their contents, but every bank is ``EMPTY`` after reset, so old weights are never used. ``rst_n`` is also
the reset of the AXI4 read interface. The memory or interconnect must be reset with the block, or
no read may be outstanding when ``rst_n`` asserts (write ``CTRL.ABORT`` and wait for ``STATUS`` bit
16 to clear). Reads use one ID and beats are taken in order, so a beat owed from before a reset
would be taken as data of the next job.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

   * - port
     - dir
     - width
     - meaning
   * - ``clk``
     - in
     - 1
     - clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``paddr``
     - in
     - 18
     - APB4 byte address; bits 1:0 are ignored
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - write data
   * - ``pstrb``
     - in
     - 4
     - ignored, every write writes all 32 bits
   * - ``pprot``
     - in
     - 3
     - ignored
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB4 completion and error
   * - ``prdata``
     - out
     - 32
     - read data, zero when ``pslverr`` is set
   * - ``m_axi_ar*``
     - out
     - 
     - ``arid`` (4, always 0), ``araddr`` (40), ``arlen`` (8), ``arsize`` (3, always 4),
       ``arburst`` (2, always INCR), ``arcache`` (4, always 0011), ``arprot`` (3, always 000),
       ``arvalid``
   * - ``m_axi_arready``
     - in
     - 1
     - 
   * - ``m_axi_r*``
     - in
     - 
     - ``rid`` (4), ``rdata`` (128), ``rresp`` (2), ``rlast``, ``rvalid``
   * - ``m_axi_rready``
     - out
     - 1
     - high whenever a read is outstanding or a beat is owed
   * - ``s_axis_tvalid``, ``s_axis_tlast``
     - in
     - 1
     - tone input, no ``tready``; ``tlast`` marks the last tone of a symbol
   * - ``s_axis_tdata``
     - in
     - 256
     - input lane ``s`` at bits ``32s+31:32s``, I in the low 16 bits, two's complement
   * - ``s_axis_tuser``
     - in
     - 16
     - tone index (11:0), symbol start (12), PPDU start (13), 15:14 ignored
   * - ``m_axis_tvalid``, ``m_axis_tlast``
     - out
     - 1
     - tone output, the input's ``tvalid`` and ``tlast`` delayed by ``L``
   * - ``m_axis_tdata``
     - out
     - 512
     - antenna ``p`` at bits ``32p+31:32p``, I in the low 16 bits
   * - ``m_axis_tuser``
     - out
     - 16
     - the input's ``tuser`` delayed by ``L``
   * - ``txv_valid``
     - in
     - 1
     - one-cycle TX-vector strobe
   * - ``txv_bank``
     - in
     - 1
     - weight bank the PPDU will use
   * - ``txv_nfft``
     - in
     - 3
     - FFT size code (0 to 4 for 256 to 4,096)
   * - ``txv_ant_mask``
     - in
     - 16
     - antennas driven
   * - ``txv_users``
     - in
     - 4
     - PPDU users, 1 to 8
   * - ``txv_user``
     - in
     - 24
     - job user served by PPDU user ``j`` at bits ``3j+2:3j``
   * - ``txv_nss``
     - in
     - 24
     - streams of PPDU user ``j`` at bits ``3j+2:3j``
   * - ``txv_resp_valid``
     - out
     - 1
     - one-cycle response strobe, exactly ``TXV_LAT`` = 4 cycles after ``txv_valid``
   * - ``txv_resp_accept``, ``txv_resp_code``
     - out
     - 1, 3
     - accepted, and the reason code
   * - ``tsf``
     - in
     - 64
     - TSF timer, sampled only
   * - ``irq``
     - out
     - 1
     - level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``, registered

Outputs other than the valids are meaningful only while their valid is high.

Registers
---------

APB writes complete with ``PREADY`` in the first cycle of the access phase, with no wait state.
``PRDATA`` and the ``PSLVERR`` of a read come from registers, so every read takes one wait state
more than the selection of its data needs:

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - read
     - wait states
   * - a register (below ``0x1000``), an address that maps to nothing, or a locked tone-map
       slot
     - exactly 1
   * - an entry of the descriptor window, or of an unlocked tone-map slot
     - exactly 3

A read returns the value that its register or entry held in the first cycle of its access phase,
and its lock and decode are judged in that cycle. A read refused by a lock or by the decode raises
its fault bit in that cycle only, once for the transfer. ``PRDATA`` is zero in every cycle without
a successful read completing.

No transfer completes while the internal reset is asserted. A transfer that the requester holds in
its access phase through a reset starts its access phase again in the first cycle out of reset, and
its wait states, value, lock and decode are taken from there. A requester that lowers ``PSEL`` or
``PENABLE`` before ``PREADY``, which APB does not allow, abandons the read: it never completes, and
the next transfer is served as if it had not been made, except that a fault bit it raised stays
set.

Bits not listed read as zero and are ignored on write. ``PSLVERR`` is given for:

* an address that maps to nothing;
* a write to a locked descriptor layout, layout register, tone-map slot or selection table
  entry, and a read of a locked tone-map slot (fault bit ``LOCKED_WRITE``);
* a descriptor write with an invalid entry (fault bit ``BAD_ENTRY``), leaving the word unchanged;
* a doorbell when the job queue is full (fault bit ``DOORBELL_FULL``), which queues nothing.

A write to a read-only register is ignored without error. A counter or fault bit takes an event
seen at the tone or TX-vector ports one cycle after the event, except ``TONE_RANGE`` and
``COUNT_TONE_RANGE``, which take a tone's event three cycles after its input cycle.

.. list-table::
   :header-rows: 1
   :widths: 12 26 8 54

   * - offset
     - name
     - access
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x435A4642
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00020001 (release 2.0.1: major in 31:16, minor in 15:8, patch in 7:0)
   * - 0x008
     - ``CTRL``
     - WO
     - each bit a command when written as 1: ``ABORT`` (0), ``FLUSH`` (1), ``CANCEL_COMMIT`` (2),
       ``RELEASE0`` (3), ``RELEASE1`` (4)
   * - 0x00C
     - ``STATUS``
     - RO
     - jobs in the queue (2:0), engine busy (3), entries in the result FIFO (6:4), bank 0 state (9:8), bank 1 state
       (11:10), active bank (12), pending TX vectors (14:13), current PPDU muted (15), reads owed
       (16)
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - ``JOB_DONE`` (0), set on every result push; ``FAULT`` (1), set on every fault event
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - bits 1:0, reset 0
   * - 0x018
     - ``FAULT``
     - W1C
     - sticky fault bitmap, see below
   * - 0x01C
     - ``CSI_MAX_AGE``
     - RW
     - 32 bits, largest CSI age in TSF units, reset 0xFFFFFFFF
   * - 0x020
     - ``TONE_SHIFT``
     - RW
     - bits 3:0, tone output shift, reset 11
   * - 0x024 to 0x034
     - ``COUNT_MUTED``, ``COUNT_TONE_SAT``, ``COUNT_TONE_RANGE``, ``COUNT_SLOT_DELAY``,
       ``COUNT_TXV_REFUSED``
     - RW
     - 32-bit event counters, saturating, any write clears
   * - 0x100
     - ``JOB_MODE``
     - RW
     - antenna mask of antennas 0 to 7 (7:0), users minus one (10:8), SU (12), Frobenius (13),
       MMSE (14), limit
       (15), tone-map slot (17:16), select (18), FFT size code (22:20), grouping code (26:24, 0
       to 4 for Ng of 1 to 16)
   * - 0x104
     - ``JOB_GROUPS``
     - RW
     - Ngroups, 1 to 1,024 (10:0)
   * - 0x108
     - ``JOB_LAMBDA``
     - RW
     - λ, or the MMSE scale, as a float (24:0)
   * - 0x10C
     - ``JOB_THRESHOLD``
     - RW
     - pivot threshold as a float (24:0)
   * - 0x110
     - ``JOB_GAIN``
     - RW
     - output gain as a float (24:0), reset 1.0
   * - 0x114
     - ``JOB_ID``
     - RW
     - job tag (7:0)
   * - 0x118
     - ``DOORBELL``
     - WO
     - any write queues the staged job
   * - 0x11C
     - ``JOB_SEL``
     - RW
     - selection job (section Selection jobs): candidates minus one (4:0), sample groups minus
       one (11:8), ``U_LIMIT`` minus one (18:16), ``K_LIMIT`` minus one (22:20), SNR weighting
       (24)
   * - 0x120 + 4p
     - ``JOB_ANT_LIMIT``
     - RW
     - power limit of physical antenna ``p`` (0 to 7) as a float (24:0), reset 1.0
   * - 0x140 + 16u
     - ``USER_ADDR_LO``
     - RW
     - report address of user ``u``, bits 31:0
   * - 0x144 + 16u
     - ``USER_ADDR_HI``
     - RW
     - report address bits 39:32 (7:0)
   * - 0x148 + 16u
     - ``USER_LEN``
     - RW
     - report length in bytes (19:0)
   * - 0x14C + 16u
     - ``USER_CFG``
     - RW
     - descriptor layout (2:0), streams minus one (5:4)
   * - 0x1C0
     - ``RESULT_INFO``
     - RO
     - head of the result FIFO: job tag (7:0), status (11:8), bank (12, 0 for a job that never
       got a grant), valid (13), float overflow (14), singular groups (26:16)
   * - 0x1C4
     - ``RESULT_WEIGHT_SAT``
     - RO
     - saturated weight values in the job
   * - 0x1C8
     - ``RESULT_CYCLES_DOORBELL``
     - RO
     - cycles from the doorbell to ``irq``
   * - 0x1CC
     - ``RESULT_CYCLES_DISPATCH``
     - RO
     - cycles from the dispatch grant to ``irq``
   * - 0x1D0
     - ``RESULT_SLOT_DELAY``
     - RO
     - group slots skipped in the job
   * - 0x1D4
     - ``RESULT_POP``
     - WO
     - any write removes the head result
   * - 0x1D8
     - ``RESULT_LIMITED``
     - RO
     - groups whose weights the power limits scaled (10:0)
   * - 0x1DC
     - ``RESULT_SEL``
     - RO
     - users chosen (3:0) and streams chosen (11:8) by a selection job
   * - 0x1E0
     - ``RESULT_SEL_ORDER0``
     - RO
     - candidates chosen first to fourth, one a byte from bits 7:0 up (4:0 of each byte)
   * - 0x1E4
     - ``RESULT_SEL_ORDER1``
     - RO
     - candidates chosen fifth to eighth, as ``RESULT_SEL_ORDER0``
   * - 0x200 + 8l
     - ``LAYOUT_CFG``
     - RW, locked
     - fields of layout ``l`` (7:0, 1 to 128), header bits (26:16, 0 to 1,024)
   * - 0x204 + 8l
     - ``LAYOUT_GROUP_BITS``
     - RW, locked
     - bits of one group (10:0, 1 to 1,024), SNR position (25:16, 0 to 1,023), SNR mode (29:28)
   * - 0x240
     - ``JOB_ANT_HI``
     - RW
     - antenna mask of antennas 8 to 15 (7:0)
   * - 0x260 + 4(p - 8)
     - ``JOB_ANT_LIMIT``
     - RW
     - power limit of physical antenna ``p`` (8 to 15) as a float (24:0), reset 1.0
   * - 0x400 + 16c
     - ``SEL_ADDR_LO``
     - RW, locked
     - report address of candidate ``c`` (0 to 31), bits 31:0
   * - 0x404 + 16c
     - ``SEL_ADDR_HI``
     - RW, locked
     - report address bits 39:32 (7:0)
   * - 0x408 + 16c
     - ``SEL_LEN``
     - RW, locked
     - report length in bytes (19:0)
   * - 0x40C + 16c
     - ``SEL_CFG``
     - RW, locked
     - descriptor layout (2:0), streams minus one (5:4)
   * - 0x600 + 4i
     - ``SEL_SAMPLE``
     - RW, locked
     - sample group ``i`` (0 to 15) of a selection job (9:0)
   * - 0x640
     - ``SEL_ALPHA2``
     - RW, locked
     - drop fraction α² as a float (24:0), reset 0.5
   * - 0x644
     - ``SEL_MIN_METRIC``
     - RW, locked
     - smallest metric chosen, as a float (24:0)
   * - 0x1000 + 128l + 4j
     - descriptor window
     - RW, locked
     - entries ``2j`` (15:0) and ``2j+1`` (31:16) of layout ``l``, ``j`` 0 to 31
   * - 0x1400 + 128l + 4j
     - second descriptor window
     - RW, locked
     - entries ``64+2j`` (15:0) and ``65+2j`` (31:16) of layout ``l``, ``j`` 0 to 31
   * - 0x10000 + 0x4000s + 4t
     - tone-map window
     - RW, locked
     - entry of tone ``t`` in slot ``s``: group (9:0), occupied (11), α (23:16)

Every register without a stated reset value resets to 0. The staging registers (0x100 to 0x14C,
``JOB_ANT_HI`` and the limits at 0x260 to 0x27C) can be written at any time. The job's antenna
mask is ``JOB_ANT_HI`` (7:0) above ``JOB_MODE`` (7:0), so firmware that writes neither
``JOB_ANT_HI`` nor the upper limits runs on antennas 0 to 7 as before. The selection table (0x400 to 0x644) is locked against writes while
a selection job is queued or running, from the cycle after its doorbell access through the cycle
of its result push, and it can be read at any time. The doorbell copies them, with
the TSF of the doorbell's access cycle, into the job queue. Reading ``RESULT_*`` with the FIFO
empty returns zeros. ``CTRL``, ``DOORBELL`` and ``RESULT_POP`` read as zero, without error.

``STATUS`` engine busy (bit 3) is high in every cycle in which a job is in the engine, from the
cycle after its take through the cycle of its result push, and in every cycle in which reads owed
(bit 16) is high. A job is therefore counted in bits 2:0 or in bit 3 in every cycle from the
cycle after its doorbell access through its push, and bit 3 stays high after an error or an abort
until the last owed beat has been taken. Bits 2:0, 3 and 6:4 all zero mean that no job is queued
or in the engine, no result is held and no read is outstanding.

Fault bits, each set by its event and cleared by writing 1:

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - bit
     - name
     - event
   * - 0
     - ``DOORBELL_FULL``
     - doorbell refused
   * - 1
     - ``LOCKED_WRITE``
     - APB access refused by a table lock
   * - 2
     - ``APB_DECODE``
     - access to an unmapped address
   * - 3
     - ``ACTIVE_WRITE``
     - a weight write addressed the active bank and was dropped (never expected)
   * - 4
     - ``PPDU_MUTED``
     - a PPDU started with no pending TX vector
   * - 5
     - ``TONE_RANGE``
     - a tone index at or above the PPDU's FFT size
   * - 6
     - ``TONE_SAT``
     - an output tone saturated
   * - 7
     - ``WEIGHT_SAT``
     - a weight saturated in rounding
   * - 8
     - ``SLOT_DELAY``
     - a group slot was skipped for want of report data
   * - 9
     - ``TXV_REFUSED``
     - a TX vector was refused
   * - 10
     - ``AXI_ERROR``
     - SLVERR or DECERR on a beat of a running job; errors on beats discarded after the job ended
       raise nothing
   * - 11
     - ``JOB_ERROR``
     - a job ended with a status other than OK
   * - 12
     - ``SINGULAR``
     - a job flagged at least one group
   * - 13
     - ``BAD_ENTRY``
     - invalid descriptor entry written

Descriptor layouts
------------------

A layout describes the fields of one group of one user's report, in report order. A report is a
bit stream: bit ``b`` is bit ``b mod 8`` of the byte at ``address + b div 8``, and a field's first
bit is its least significant bit. The report starts with ``HEADER_BITS`` bits that are skipped.
Group ``g`` starts at bit ``HEADER_BITS + g * GROUP_BITS``, and its fields follow one another from
there, entry 0 first. Bits between the end of the last field and the next group are skipped.

A descriptor entry is 16 bits:

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - bits
     - field
     - meaning
   * - 15:14
     - type
     - 0 φ, 1 ψ, 2 skip; 3 is invalid
   * - 13:10
     - width − 1
     - field width, 1 to 16 bits
   * - 3, 9:7
     - row
     - ``k`` of φ\ :sub:`k,i` or ``l`` of ψ\ :sub:`l,i`, counted from 0; bit 3 is row bit 3
   * - 6:4
     - col
     - ``i``, counted from 0
   * - 2:0
     - reserved
     - written as 0

The row's bit 3 was reserved in release 1.x, whose layouts wrote it as 0, so they keep their
meaning. An entry is valid when its type is not 3 and, for φ, ``col <= row <= 14`` and the width
is at most 9, and for ψ, ``col < row <= 15`` and the width is at most 7. Skip entries are valid at any width. A
layout's entries beyond its field count are not read. The fields of a group must fit in it: the
widths of entries 0 to ``FIELDS - 1`` may add up to at most ``GROUP_BITS``, and a job whose layout
does not meet this is refused at dispatch (``BAD_LAYOUT``).

A job names the layouts of its users 0 to the user count minus one, and no other. A selection job
names the layouts of its candidates 0 to ``C - 1`` instead (section Selection jobs). A layout is
locked, for its entries and both layout registers, while a job names it: from the cycle after the
job's doorbell access through the cycle in which its result is pushed. This covers the time in the
queue, the dispatch checks, the wait for the grant and the run, and it holds for flushed and
failing jobs alike.

SNR codes
~~~~~~~~~

An 802.11 report carries the average SNR of each of its streams in the header, and an MMSE job
(section Regularization) reads it from there. A code is 8 bits of two's complement ``c``, for an
SNR of ``22 + c/4`` dB (-10 to 53.75 dB), and it is read from the report like a field: its first
bit is its least significant bit. A layout says where its codes are with two fields of
``LAYOUT_GROUP_BITS``:

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - bits
     - field
     - meaning
   * - 25:16
     - SNR position
     - header bit of the first code, counted from the report's first bit
   * - 29:28
     - SNR mode
     - 0 none, 1 one code for the user, 2 one code per stream, 3 invalid

In mode 1 the user has one code at the SNR position, applied to every one of its streams. In mode
2 it has ``Nc(u)`` consecutive codes, and stream ``n`` of the user takes the code at
``position + 8n``. The codes of a layout must lie inside its header, that is
``position + 8 * codes <= HEADER_BITS`` with ``codes`` of 1 in mode 1 and ``Nc(u)`` in mode 2.
The fields are stored, read back and locked with the rest of the layout, and a job that is not
MMSE never looks at them. The header is still skipped for angles.

Tone maps
---------

Four slots each hold 4,096 entries, one per tone index. An entry holds three fields:

.. list-table::
   :header-rows: 1
   :widths: 14 16 70

   * - bits
     - field
     - meaning
   * - 9:0
     - group
     - feedback group ``g`` of the tone
   * - 11
     - occupied
     - the tone carries data
   * - 23:16
     - α
     - interpolation fraction ``α/256`` towards group ``g + 1``, 0 to 255

Bit 10 and bits 31:24 and 15:12 are reserved. They are not stored and read as zero. A plain map,
in which every tone takes the word of its own group, writes 0 in bits 23:16, and this is how
release 1.0 maps must be written from now on. Firmware computes α from the tone positions, so DC
holes, band edges and uneven group spacing need nothing from the block. There is no enable bit.
Interpolation is a property of the map that a job names.

A slot is locked while a job names it (over the same span as a layout), while a
``READY`` or ``USED`` bank names it, while a pending TX vector or the current PPDU uses it, and
during the ``L`` cycles after a commit for the configuration that the commit replaced. A locked
slot refuses APB writes and reads.

Sounding jobs
-------------

Flow
~~~~

Firmware writes the staging registers and the doorbell. The job enters the four-entry queue.
The job at the head is taken when the engine is idle, no result is waiting for a free FIFO entry,
and no read beat is owed. It is then checked, in this order of priority:

1. ``BAD_MODE``: the antenna mask is zero, a user has more streams than Nt, the
   total K is above 8 or above Nt, Ngroups is 0 or above 1,024, a code is out of range, or SU is set with more than
   one user. A job with the limit bit set is also refused when the limit of an antenna in its mask
   is not a positive float, that is when its sign is set or its exponent is 0. Limits of antennas
   outside the mask are not looked at.
2. ``BAD_LAYOUT``: for some user, the layout's field count is 0, or its group bits are 0, or
   the widths of its entries 0 to ``FIELDS(u) - 1`` add up to more than ``GROUP_BITS(u)``
   (an entry's width is its ``width − 1`` field plus one, whatever its type), or the fields of
   all users do not fit the group period, that is ``sum over u of ceil(FIELDS(u) / 2) > P``.
   A job with the MMSE bit set and SU clear is also refused when, for some user, the layout's SNR
   mode is 0 or 3, or its codes do not lie inside its header
   (``SNR_POS(u) + 8 * codes(u) > HEADER_BITS(u)``, so always when ``HEADER_BITS(u)`` is 0).
3. ``SHORT_REPORT``: ``USER_LEN(u) < ceil((HEADER_BITS(u) + Ngroups * GROUP_BITS(u)) / 8)`` for
   some user.
4. ``STALE``: ``tsf - job TSF > CSI_MAX_AGE`` (unsigned 64-bit difference), with ``tsf`` and
   ``CSI_MAX_AGE`` of the cycle in which the job is taken.

Checks 1 to 3 look only at the job's users, 0 to the user count minus one, and their layouts.

A doorbell that finds the engine idle has its job taken in the next cycle. A job that fails ends
there, with its result pushed ``CHECK_LAT`` = 6 cycles after it was taken, so ``irq`` rises 9
cycles after the doorbell of a job that found the engine idle. A layout of more than 128 fields, or
of more than 1,024 header or group bits, fails ``BAD_LAYOUT``. No
read is issued and no bank changes. A job leaves the queue when it is taken, so ``STATUS`` no longer counts it. A job that passes requests a dispatch grant from the bank
table. The grant moves the shadow bank to ``WRITING`` and records it in the job. The grant is
given when the shadow bank is ``EMPTY`` or ``USED``, no pending TX vector and no TX-vector check
in flight names it, and no commit has swapped the banks in the last ``L`` cycles.

From the grant the job runs on a fixed schedule. Group ``g`` is started ``T0 + (g + d) * P``
cycles after the grant, where ``P = F K`` and ``d`` is the number of group slots skipped so far.
The frame ``F`` is 8 for a job of up to eight antennas and 16 for one of 9 to 16, so ``P`` is 8 to
64 at ``F = 8`` and 16 to 128 at ``F = 16``. ``T0`` also depends on the frame (section Job time).
A slot is skipped when some user's report does not yet hold every bit of the group, which only
happens when the memory is slower than its contract. A skipped slot shifts the whole grid by
exactly ``P``, so every unit keeps its fixed timing.

Before group 0 every job that passed its checks takes a header step, MMSE or not. It starts once
every user's report holds group 0, and so the whole header, and it reads the SNR codes of one
user a cycle, in user order, so it takes ``U`` cycles for ``U`` users. Group 0's slot is also
skipped when the header step has not finished at the slot's start. Under the memory contract the
header step always finishes in time, so this never happens there. With a slower memory the wait
delays group 0's slot in whole slots, and every slot it delays is counted as skipped.

Whether a slot is skipped is decided by the arrival of the beat that completes a group, that is
the last beat to arrive that group ``g`` of any user needs, counted in the cycle of its ``RVALID``
and ``RREADY`` handshake. A slot starting in cycle ``s`` takes group ``g > 0`` exactly when that
beat arrived in cycle ``s - T_HOLD`` or earlier, with ``T_HOLD`` = 4. Group 0 also waits for the
header step, so its slot takes it exactly when the beat arrived in cycle ``s - (T_HOLD + U +
T_HDR)`` or earlier, with ``T_HDR`` = 4. With eight users the beat must therefore arrive 16 cycles
before the slot, and with one user 9 cycles before it. Otherwise the slot is skipped and the next
slot, ``P`` cycles later, is judged by the same rule.

The job ends when the weight word of its last group is written, that is its second half-word
(section Weights). In the next cycle the result is
pushed, or held until the result FIFO has room, and the shadow bank becomes ``READY`` from the
cycle after that. ``JOB_DONE`` is set
in the cycle after the push, and ``irq`` follows one cycle later.

Results
~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 20 70

   * - code
     - status
     - meaning
   * - 0
     - ``OK``
     - weights written; singular groups, if any, got matched-filter weights
   * - 1
     - ``AXI_ERROR``
     - SLVERR or DECERR on a report beat
   * - 2
     - ``SHORT_REPORT``
     - a report is shorter than its layout needs
   * - 3
     - ``STALE``
     - CSI older than ``CSI_MAX_AGE`` at dispatch
   * - 4
     - ``BAD_LAYOUT``
     - layout empty, out of range, longer than its group, or does not fit the group period, or
       without valid SNR codes for an MMSE job
   * - 5
     - ``BAD_MODE``
     - mode out of range, or a power limit that is not positive
   * - 6
     - ``ABORTED``
     - aborted or flushed

``RESULT_LIMITED`` (section Power limits) counts the groups whose weights the power limits
scaled. For a job that ends other than ``OK``, the singular count and float-overflow bit of
``RESULT_INFO`` and ``RESULT_WEIGHT_SAT`` are not specified.

``RESULT_CYCLES_DOORBELL`` is the number of cycles from the doorbell's APB access cycle to the
first cycle in which ``irq`` is high (counted as if ``JOB_DONE`` were enabled).
``RESULT_CYCLES_DISPATCH`` counts from the grant cycle to the same cycle. A job that never got a
grant reports zero there.

Job time
~~~~~~~~

For a job whose doorbell finds the queue empty, the engine idle, no result held and the shadow bank
grantable, and for which no slot is skipped::

   T_job = T_GRANT + T0 + (Ngroups - 1) * P + T_PIPE + T_DONE

with ``P = F K`` and the constants below, which depend only on the frame. ``T_job`` depends on Nt
only through the frame, and not on the number of users, the SU flag, the MMSE bit, λ, the limit
bit or the limits. A skipped slot adds ``P``.

.. list-table::
   :header-rows: 1
   :widths: 16 16 16 52

   * - constant
     - ``F = 8``
     - ``F = 16``
     - span
   * - ``T_GRANT``
     - 7
     - 7
     - doorbell access cycle to grant
   * - ``T0``
     - 640
     - 896
     - grant to the start of group 0
   * - ``T_PIPE``
     - ``353 + 10P``
     - ``452 + 8P``
     - start of the last group to the write of its word
   * - ``T_DONE``
     - 3
     - 3
     - last word write to the first cycle of ``irq``

At 8 antennas, eight users with one stream each and 1,024 groups, the job must finish within
72,000 cycles. At 16 antennas the same users take ``7 + 896 + 1,023 * 128 + 1,476 + 3 = 133,326``
cycles, for which the requirements set no target.

The formula holds for every AXI read latency within the contract below, provided the layouts of
the job's users satisfy

* ``sum over u of GROUP_BITS(u) <= 24 * P``, so that the report-buffer shares fit (section AXI
  reads), and
* at ``F = 8``, ``HEADER_BITS(u) + 3 * GROUP_BITS(u) <= 2,048`` for each user, so that every
  user's first three groups need at most two bursts.

At ``F = 16`` the longer ``T0`` leaves one more memory round trip before the slot of group 1, in
which every user's third burst arrives. Three bursts hold the header and the first three groups of
any layout, so no condition on the first groups applies there. Layouts of the 802.11 compressed
beamforming report meet these conditions at up to 16 antennas: at 8 antennas a user has at most
352 bits a group, and at 16 antennas at most 896 bits with four streams and about 250 bits a
stream in every case, against ``24 * P`` of 192 and 384 bits a stream.

A job with layouts outside these conditions runs like any other. It ends ``OK`` and writes the
weights of every group exactly as section Weights defines them, but group slots may be skipped at
any point of the job, also with every read inside the memory contract. Each skipped slot is
counted in ``RESULT_SLOT_DELAY`` and ``COUNT_SLOT_DELAY`` and adds exactly ``P``, so both cycle
counts of such a job are those of the formula plus ``P * RESULT_SLOT_DELAY``.

AXI reads
~~~~~~~~~

Each user's report is read from ``USER_ADDR`` (any byte address) to the last byte that its
Ngroups groups need. The reader reads every 16-byte beat that contains such a byte, so
``ARADDR`` is always a multiple of 16, in address
order for each user, with INCR bursts of at most 16 beats that never cross a 4 KB boundary. All
reads use ``ARID`` 0, and at most eight are outstanding. A burst is issued only when buffer space
for all its beats is reserved, so ``RREADY`` is high whenever a read is outstanding.

The report buffer holds 512 beats, and every user of a job has a share of it for the whole job.
The share of user ``u`` is ``32 + 2 * ceil(Q * GROUP_BITS(u) / 256)`` beats, with
``Q = ceil((600 + P) / P)`` and ``P = F K``, so ``Q`` is 76 at ``P = 8``, 11 at ``P = 64`` and 6
at ``P = 128``. When the shares of the job's users add up to more than 512 beats, every user gets
an equal share instead: 512, 256, 128 or 64 beats for 1, 2, 3 to 4 and 5 to 8 users. This happens
only outside the job-time conditions. At ``F = 8`` it happens, for example, with one
single-stream user and ``GROUP_BITS`` of 809 or more, or with eight single-stream users whose
``GROUP_BITS`` are all 373 or more. At ``F = 16`` one user never reaches it, and eight
single-stream users reach it when their ``GROUP_BITS`` are all 683 or more. The smaller shares
hold fewer groups ahead of their slots, so such a job skips slots whenever the memory does not keep
up, as described in Job time.

The memory must meet this contract: ``ARREADY`` is high within 4 cycles of ``ARVALID``, beats of
one ID return in order, and the last beat of every burst arrives within 256 cycles of its address
handshake. The block never waits for a beat on an error path. ``RID`` is ignored.

Errors and abort
~~~~~~~~~~~~~~~~

A job is running from the cycle it is taken until its result is pushed. SLVERR or DECERR on any
beat of a running job ends it with ``AXI_ERROR``. ``CTRL.ABORT`` ends the running job with
``ABORTED``, also while it is in its checks or waits for its grant, in which case no bank
changes. In both cases the reader stops issuing, the sounding units drop their work, the shadow
bank becomes ``EMPTY`` and the result is pushed ``ERR_LAT`` = 3 cycles after the beat or the access
cycle of the APB write (or later, if the result FIFO is full). The shadow bank of a granted job is
``EMPTY`` from cycle ``b + 4`` after an error beat in cycle ``b``, one cycle after the push, and from
cycle ``a + 2`` after an abort written in cycle ``a``, so a TX vector answered before then may be
refused ``BUSY`` or ``EMPTY``. An abort while no job runs, or while a finished job waits to push its
result, does nothing. An abort in the cycle in which a job's result is pushed does nothing. Flushed
jobs also wait until no beat is owed before they are taken, and each pushes its result one cycle
after it is taken. The active bank is never touched. Beats still owed for reads that were
outstanding are taken with ``RREADY`` high and discarded, and the next job is taken only when no
beat is owed. A job that waits for owed beats is taken two cycles after the last of them.
``STATUS`` bit 16 shows that beats are owed.

``CTRL.FLUSH`` marks every queued job as flushed. Flushed jobs leave the queue in order and each
pushes an ``ABORTED`` result without a grant or a read. A doorbell written after the flush queues
behind them when there is room and runs normally. ``ABORT`` with ``FLUSH`` does both. Abort with
no job running does nothing. ``ABORT`` and ``FLUSH`` act in the access cycle of their APB write,
``CANCEL_COMMIT`` and ``RELEASE`` in the cycle after it. A job taken in the access cycle of
``ABORT`` or ``FLUSH`` is running: ``ABORT`` ends it, and ``FLUSH`` leaves it. This holds for a
selection job and for a flushed job too, so a job taken in the access cycle of ``ABORT`` always
ends ``ABORTED`` with its result pushed ``ERR_LAT`` cycles after that cycle.

Rules for requests that meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* APB accesses are taken one at a time, so two of them never meet. A table lock is evaluated in the
  access cycle of the APB transfer.
* An abort in the same cycle as the last word write of a job: the write completes, and the job
  ends ``ABORTED`` with the bank ``EMPTY``. An abort in the grant cycle ends the job ``ABORTED``
  and returns the bank to ``EMPTY``.
* A counter cleared in the same cycle as an event reads 1 afterwards. A fault or interrupt bit set
  and cleared in the same cycle stays set.
* An error beat and an abort: the earlier of the beat and the access cycle of the APB write
  decides the status, and the result is pushed ``ERR_LAT`` cycles after it. In the same cycle, the
  status is ``AXI_ERROR``. A beat after the abort's access cycle is discarded, and an abort after
  the error beat does nothing.
* A doorbell in the same cycle as a pop frees no entry for it: the queue count is taken at the
  start of the cycle.

Selection jobs
--------------

A selection job picks, from up to 32 candidate users whose reports are in memory, a set of users
whose channels are nearly orthogonal, by greedy semi-orthogonal user selection over up to 16
sample groups. It returns the chosen candidates in the order of choice. It writes no weights and
never changes a bank state. Firmware then queues an ordinary job for the chosen users, whose
reports are still in memory.

Job and table
~~~~~~~~~~~~~

A job with ``JOB_MODE`` select (18) set is a selection job. It takes its antenna mask from
``JOB_ANT_HI`` and ``JOB_MODE`` (7:0), its tag from ``JOB_ID`` and its TSF from the doorbell, like any job, and its
parameters from ``JOB_SEL``, which is staged and queued with it:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - symbol
     - meaning
   * - ``C``
     - candidates, 1 to 32, ``JOB_SEL`` (4:0) plus one
   * - ``S``
     - sample groups, 1 to 16, ``JOB_SEL`` (11:8) plus one
   * - ``U_LIMIT``
     - most users chosen, 1 to 8, ``JOB_SEL`` (18:16) plus one
   * - ``K_LIMIT``
     - most streams chosen, 1 to 8, ``JOB_SEL`` (22:20) plus one
   * - SNR weighting
     - ``JOB_SEL`` (24), weights each stream by its SNR code

The candidates, sample groups and thresholds are read from the selection table when the job runs,
not copied at the doorbell. Candidate ``c`` has the four words of a user (``SEL_ADDR_LO`` to
``SEL_CFG``), so ``Nc(c)`` is its streams minus one plus one. Sample group ``i`` is
``SEL_SAMPLE(i)``, and ``s_last`` is ``SEL_SAMPLE(S - 1)``. The table is locked while any
selection job is queued or running, and so are the layouts of candidates 0 to ``C - 1`` of each
such job, for their entries and both layout registers.

A selection job ignores the bank, the tone-map slot, users, Frobenius, MMSE, limit, FFT size and
grouping fields of ``JOB_MODE``, and ``JOB_GROUPS``, ``JOB_LAMBDA``, ``JOB_THRESHOLD``,
``JOB_GAIN``, ``JOB_ANT_LIMIT`` and the user registers. Its queue entry locks no tone-map slot and
no layout named by the user registers. It needs no dispatch grant, so it runs when it reaches the
head of the queue even while the shadow bank is ``READY``, and it never drives the start or end of
a job on the bank table, whether it ends ``OK``, with an error or by an abort.

Streams are numbered over the candidates in order: stream ``j`` of candidate ``c`` is global
stream ``gs(c, j) = j + sum over c' < c of Nc(c')``, and ``N`` is the total over ``c < C``.

Checks
~~~~~~

A selection job is checked in the same order of priority as a sounding job:

1. ``BAD_MODE``: SU is set, the antenna mask is zero, ``N > 32``, some candidate
   ``c < C`` has ``Nc(c) > Nt``, ``K_LIMIT > Nt``, the sample groups are not strictly increasing
   (``SEL_SAMPLE(i) >= SEL_SAMPLE(i + 1)`` for some ``i < S - 1``), ``SEL_ALPHA2`` is not a
   positive float below 1.0 (its sign is set, its exponent is 0, or its exponent is 127 or more),
   or ``SEL_MIN_METRIC`` is negative (sign set and exponent not 0). A count of no candidate, more
   than 32 candidates, no sample or more than 16 samples cannot be written.
2. ``BAD_LAYOUT``: the rule of a sounding job applied to every candidate ``c < C`` as to a user,
   with the SNR rule of an MMSE job when SNR weighting is set, or the fields of some pass
   (section Passes) do not fit its own period, that is
   ``sum over its candidates of ceil(FIELDS(c) / 2) > P``.
3. ``SHORT_REPORT``: ``SEL_LEN(c) < ceil((HEADER_BITS(c) + (s_last + 1) * GROUP_BITS(c)) / 8)``
   for some candidate, so a report needs only the groups up to the last sample group.
4. ``STALE``: as for a sounding job.

The candidates are checked one a cycle before any read is issued. A doorbell that finds the engine
idle has its job taken in the next cycle, and a job that fails pushes its result
``SEL_CHECK_LAT = 8 + C`` cycles after it was taken, so ``irq`` rises ``11 + C`` cycles after the
doorbell. A job that passes starts its first pass ``8 + C`` cycles after it was taken.

Passes
~~~~~~

The reports are reconstructed by the sounding units in passes. Pass 0 starts with candidate 0,
and each pass takes the next candidate in index order as long as its streams, with the next
candidate's, add up to at most 8, so it holds at most eight candidates. A pass closed before the
last candidate holds at least five streams, so 32 streams take at most 6 passes. A pass is run as
a sounding job of its own:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - field of the pass
     - value
   * - users
     - the pass's candidates in order, with their address, length, layout and streams
   * - ``K``, ``P``
     - the pass's streams, which may exceed Nt, and ``P = F K`` with the frame of the selection
       job's Nt
   * - antenna mask, TSF, tag
     - those of the selection job
   * - Ngroups
     - ``s_last + 1``
   * - MMSE
     - the SNR weighting bit, so the header step reads codes exactly when they are used
   * - SU, Frobenius, limit
     - clear

A pass runs the group-slot schedule of section Flow from its own start in place of the grant:
group ``g`` is started ``T0 + (g + d) * P`` cycles after the pass starts, with ``T0`` of the
job's frame and ``d`` the slots skipped so far in the pass, after the header step and under the
same skip rule. It reads each report up to the last byte that groups 0 to ``s_last`` need, so its
reads end with its last sample group. The rows of group ``s_last`` are stored by ``SEL_STORE``
cycles after the start of its slot, ``104 + 2P`` at ``F = 8`` and ``153 + 2P`` at ``F = 16``,
and the next pass, or the metric pass (section Time), starts then. No weight is
computed or written in a pass.

In every pass, the column of stream ``j`` of candidate ``c`` in sample group ``SEL_SAMPLE(s)`` is
stored as row ``r(c, j, s)``, its conjugate: entry ``a`` is ``conj(V[a][j])`` for ``a < Nt`` and
+0 for ``a >= Nt`` (the conjugate negates the imaginary part, and leaves +0 as +0). Groups that
are not sample groups are reconstructed and not used. With SNR weighting, each stream takes the
code that section SNR codes gives it, read in its pass's header step.

Rule
~~~~

All arithmetic is that of section Float format. ``n(x)`` of a row ``x`` is the sum over the
antennas ``a`` of ``add(mul(re, re), mul(im, im))`` of ``x[a]``, on the tree of the job's frame.
``T16(t_0, ..., t_15)`` is ``add(T8(t_0, ..., t_7), T8(t_8, ..., t_15))``, with ``T8`` the 8-term
tree and absent terms +0.
Comparisons are of values, and an encoding with exponent 0 is zero.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - quantity
     - definition
   * - ``w(c, j)``
     - 1.0, or with SNR weighting ``SNR_POW[code]`` of the stream's code. ``SNR_POW`` is a
       constant table of 256 entries, ``SNR_POW[k] = 10^((22 + k/4)/10)`` for ``k`` from -128 to
       127, each rounded to the float format to nearest with ties to even.
   * - ``g(c, j, s)``
     - the current row. It starts as ``r(c, j, s)`` and is changed only by projections.
   * - ``M(c, j)``
     - ``mul(w(c, j), T16(n(g(c, j, 0)), ..., n(g(c, j, S - 1))))``, formed by the metric pass and
       again by the last projection pass of each iteration
   * - ``E0(c, j)``
     - ``M(c, j)`` as the metric pass forms it
   * - ``M(c)``
     - ``add(add(M(c, 0), M(c, 1)), add(M(c, 2), M(c, 3)))``, streams ``j >= Nc(c)`` taken as +0
   * - ``cut(x)``
     - ``x`` with fraction bits 7:0 cleared
   * - active
     - a candidate ``c < C`` that is neither chosen nor dropped and for which ``Nc(c)`` plus the
       streams chosen so far is at most ``K_LIMIT``

The selection starts with no candidate chosen or dropped. Each iteration runs these steps:

1. *Argmax.* ``c*`` is the active candidate with the largest ``cut(M(c))``, the lowest index on a
   tie. The job stops if no candidate is active or if ``cut(M(c*)) <= SEL_MIN_METRIC``.
   Otherwise ``c*`` is chosen, the users chosen grow by one and the streams chosen by
   ``Nc(c*)``, and the job stops if ``U_LIMIT`` users are now chosen or no candidate is active.
2. *Projection.* For ``j`` from 0 to ``Nc(c*) - 1``, in order:

   a. *Normalization.* For each sample ``s < S``, ``x = g(c*, j, s)`` and ``n = n(x)``. If
      ``n < 2^-20`` (exponent below 107), ``q(s)`` is +0 in every entry. Otherwise ``y =
      rsqrt(n)`` and ``q(s)[a]`` is ``x[a]`` with each part multiplied by ``y``.
   b. *Pass.* Every row ``x = g(c, i, s)`` of an active candidate, and every row of ``c*`` with
      ``i > j``, becomes ``x'`` with ``d`` the sum over ``a`` of ``x[a] · conj(q(s)[a])`` and
      ``x'[a] = x[a] - d · q(s)[a]``, both products complex multiplies and the difference taken
      part by part as ``add(x, neg(p))``.

3. *Drop test.* The last pass of step 2 forms ``M_after(c, j)`` for every active candidate, and
   ``M_before(c, j)`` is its ``M(c, j)`` from before the iteration. Candidate ``c`` is dropped
   when, for any ``j < Nc(c)``,
   ``add(M_before(c, j), neg(M_after(c, j))) >= mul(SEL_ALPHA2, E0(c, j))`` or
   ``M_after(c, j) < mul(2^-20, E0(c, j))``. Every other active candidate keeps
   ``M(c, j) = M_after(c, j)``.

The test is per stream, so a candidate that repeats one chosen stream is dropped even when its
other streams are new. With single-stream candidates the first condition is the classical test
``|h g*^H| / (||h|| ||g*||) >= α``. It alone would keep a twin of the candidate just chosen when
earlier choices had already taken more than ``1 - α²`` of the twin's energy, and the twin would
then compete with the rounding noise of its residual. The second condition drops every stream
whose residual is that small, so an exact twin of a chosen candidate is always dropped. The truncation in the argmax makes candidates whose metrics
differ only by rounding tie, so that the lowest index wins them. A normalization whose residual is
below the floor leaves that stream's direction out of the projection, because such a row is the
rounding noise of a direction already in the span.

Results
~~~~~~~

A selection job that ends ``OK`` reports the users and streams chosen in ``RESULT_SEL`` and the
chosen candidates in order in ``RESULT_SEL_ORDER0`` and ``RESULT_SEL_ORDER1``, with the bytes past
the users chosen zero. It can end ``OK`` with no user chosen. A selection job that ends otherwise,
and every sounding job, reports zero in all three. ``RESULT_INFO`` gives bank 0 and no singular
group, ``RESULT_WEIGHT_SAT`` and ``RESULT_LIMITED`` are zero, ``RESULT_SLOT_DELAY`` counts the
slots skipped in every pass, and ``RESULT_CYCLES_DISPATCH`` counts from the start of pass 0, or is
zero for a job that fails its checks. The float-overflow bit is set by any overflow in the passes'
reconstruction and in the operations of the rule, which the metric pass applies to every stream
and the iterations to the rows of steps 2 and 3. None of them overflows on rows of reconstructed
reports.

Time
~~~~

After the last pass the metric pass reads every row once and forms ``E0`` and ``M`` of every
stream of every candidate. Each step below starts in the cycle after the previous one ends, and
takes these cycles:

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - step
     - ``F = 8``
     - ``F = 16``
   * - pass with period ``P``
     - ``T0 + (s_last + d) * P + SEL_STORE``, with ``d`` its skipped slots
     - the same, with the ``T0``, ``P`` and ``SEL_STORE`` of ``F = 16``
   * - metric pass
     - ``S * N + 64``
     - ``2 * S * N + 72``
   * - argmax
     - ``C + 8``
     - ``C + 8``
   * - normalization
     - ``S + 64``
     - ``2 * S + 64``
   * - projection pass
     - ``S * R + 64``, with ``R`` the streams of the active candidates plus ``Nc(c*) - 1 - j``
     - ``2 * S * R + 72``

At ``F = 16`` a row is two beats of eight antennas, so the steps that read rows take two cycles a
row, and the sums of both beats add eight cycles to the metric and projection passes. The drop
test of an iteration is part of its last projection pass. The job stops at the end of an argmax, and its result is pushed in the next cycle,
or held until the result FIFO has room. For a selection job whose doorbell finds the queue empty,
the engine idle and no result held::

   T_sel = 1 + (8 + C) + sum over passes of (T0 + (s_last + d) * P + SEL_STORE) + T_METRIC
           + A * (C + 8) + sum over the chosen streams j of projected candidates of
           (T_NORM + T_PROJ(R_j)) + 2

is the number of cycles from the doorbell's access cycle to the first cycle of ``irq``, with the
step times of the table for the job's frame (``T_METRIC``, ``T_NORM`` and ``T_PROJ(R)`` for the
metric pass, the normalization and the projection pass), where ``A`` is the number of argmax steps
and the last sum runs over the streams of each chosen candidate whose iteration did not stop after
its argmax. ``RESULT_CYCLES_DOORBELL`` equals ``T_sel`` and ``RESULT_CYCLES_DISPATCH`` equals
``T_sel - 9 - C``. With 32 single-stream candidates, ``s_last`` of 1,023, 16 samples and
``U_LIMIT = K_LIMIT = 8``, the four passes take about 265,000 cycles at ``F = 8`` and about
530,000 at ``F = 16``, and the iterations at most about 6,000 and 12,000.

Under the memory contract, and with the layout conditions of section Job time met by each pass, no
slot is skipped. Otherwise each skipped slot adds the ``P`` of its own pass.

Errors, aborts and reset
~~~~~~~~~~~~~~~~~~~~~~~~

An error beat in any pass ends the job with ``AXI_ERROR``, and ``CTRL.ABORT`` ends it with
``ABORTED`` in its checks, in a pass or in the iterations. The result is pushed ``ERR_LAT`` cycles
after the beat or the access cycle of the write, as for a sounding job, and owed beats are drained
the same way, but no bank changes. ``CTRL.FLUSH`` flushes a queued selection job like any other.
Nothing of a selection job survives into the next job, so a sounding job after it runs exactly as
it would after reset. The CSI age of a job counts from its own doorbell, also when a selection job
ran before it, so firmware that selects first can lower ``CSI_MAX_AGE`` by the selection time.

Numerics
--------

Float format
~~~~~~~~~~~~

Values are 25-bit floats: sign (24), exponent with bias 127 (23:16) and fraction (15:0), value
``(-1)^s * 2^(e-127) * (1 + f/2^16)``.

* Every encoding with ``e = 0`` is zero, whatever its other bits, and every zero produced is
  encoded as all zeros. There is no infinity and no NaN. ``e = 255`` is an ordinary exponent, and
  the largest magnitude ``FP_MAX`` is ``e = 255, f = 0xFFFF``.
* Add and multiply round the exact result to a 17-bit significand, to nearest with ties to even, with
  an unbounded exponent. A rounded exponent below 1 gives +0. One above 255 gives ``FP_MAX`` with
  the sign of the exact result and raises the operation's overflow flag. An exact zero result is +0.
* Negation flips the sign of a non-zero value and leaves zero as +0. ``a - b`` is
  ``add(a, neg(b))``.
* A complex value is two floats, real in bits 24:0, imaginary in bits 49:25.
* Complex multiply: ``re = add(mul(xr, yr), neg(mul(xi, yi)))`` and
  ``im = add(mul(xr, yi), mul(xi, yr))``. A conjugate negates the imaginary part of the operand
  before the multiply. Complex times real multiplies each part.
* Every sum of up to eight terms uses the tree ``T8 = ((t0 + t1) + (t2 + t3)) + ((t4 + t5) + (t6 +
  t7))`` with absent terms +0, on real and imaginary parts separately.
* A sum over the antennas of a job is ``T8`` over active antennas 0 to 7 when the job's frame is
  ``F = 8``, and ``T16 = add(T8(t0, ..., t7), T8(t8, ..., t15))`` over active antennas 0 to 15
  when ``F = 16`` (section Flow), with absent terms +0. This holds for the entries of ``G``, the
  products ``T`` of the residual, the column powers ``n_c`` and the selection's ``n(x)`` and
  ``d``. Sums over streams or columns (``W``, the correction ``W E``, the Frobenius sum and the
  row powers of the limit step) have at most eight terms and keep ``T8``.
* The reciprocal and the reciprocal square root follow the algorithms in :doc:`arith`. The
  reciprocal of zero, and the reciprocal square root of zero or a negative value, give ``FP_MAX``
  with the overflow flag.
* Any overflow in a job sets the result's float-overflow bit, except in the limit step, where
  only the operations listed in section Power limits count.

Angles
~~~~~~

A φ field of width ``b`` with code ``k`` is the angle ``π(2k + 1) / 2^b``. A ψ field is
``π(2k + 1) / 2^(b+2)``. Both are mapped to an index ``a`` in units of ``2π/1024``:
``a = (2k + 1) << (9 - b)`` for φ and ``a = (2k + 1) << (7 - b)`` for ψ.

A constant table holds ``S[i] = sin(2πi/1024)`` for ``i = 0..256``, each rounded to the float
format to nearest with ties to even. With ``q = a[9:8]`` and ``o = a[7:0]``:

.. list-table::
   :header-rows: 1

   * - q
     - sin
     - cos
   * - 0
     - ``S[o]``
     - ``S[256-o]``
   * - 1
     - ``S[256-o]``
     - ``neg(S[o])``
   * - 2
     - ``neg(S[o])``
     - ``neg(S[256-o])``
   * - 3
     - ``neg(S[256-o])``
     - ``S[o]``

Reconstruction of V
~~~~~~~~~~~~~~~~~~~

Each user ``u`` has ``Nc = Nc(u)`` streams over the job's ``Nt`` antennas. Antennas are counted by
their position among the set bits of the antenna mask (active index ``a``). ``V`` is ``Nt x Nc``
and starts as the first ``Nc`` columns of the identity. With ``m = min(Nc, Nt - 1)`` and indices
from 0, the steps are, for ``i`` from ``m - 1`` down to 0:

1. for ``l`` from ``Nt - 1`` down to ``i + 1``, with ``c = cos ψ_l,i`` and ``s = sin ψ_l,i``,
   rows ``i`` and ``l`` of every column become ``row_i' = c·row_i - s·row_l`` and
   ``row_l' = s·row_i + c·row_l``, each part computed as ``add(mul(c, x), neg(mul(s, y)))`` and
   ``add(mul(s, x), mul(c, y))``;
2. for ``k`` from ``i`` to ``Nt - 2``, row ``k`` is multiplied by ``cos φ_k,i + j sin φ_k,i``
   with the complex multiply above (the row value is ``x``, the phase is ``y``).

The steps of one ``i`` for ``l`` run in descending order, and the phase multiplies of step 2 are
independent of one another. The descriptor must name every angle of the user's ``(Nt, Nc)`` once,
and no angle outside that set (a row at or above ``Nt``, possible with the 4-bit row). If it does
not, that user's V, and with it every weight of the job, is undefined, but the job still ends on
time.

The reconstructed columns are orthonormal to within ``2^-10`` in every entry of ``V^H V - I``.

Weights
~~~~~~~

``H`` is ``K x Nt``: stream ``k`` is column ``n`` of user ``u``'s ``V``, where users are taken in
order and streams within a user in order, and row ``k`` of ``H`` is the conjugate of that column.

1. ``G[r][c]`` for ``r <= c`` is the dot product over ``a`` of ``H[r][a] · conj(H[c][a])``. On the
   diagonal, ``λ_r`` (section Regularization) is then added to the real part.
   ``G[c][r] = conj(G[r][c])``.
2. Gauss-Jordan in place on ``A = G``, for ``p`` from 0 to ``K - 1``: ``d = re(A[p][p])``,
   ``r = recip(d)``. The group is flagged if ``d`` is not above zero or is below the threshold.
   Then, with the values of the previous step on the right-hand side:
   ``A[p][j] = A[p][j] · r`` for ``j ≠ p``;
   ``A[i][j] = A[i][j] - A[i][p] · A'[p][j]`` for ``i ≠ p, j ≠ p``, where ``A'[p][j]`` is the
   scaled pivot row and the product is a complex multiply;
   ``A[i][p] = A[i][p] · neg(r)`` for ``i ≠ p``; ``A[p][p] = r + 0j``.
   ``X = A``. For a flagged group ``X = I``.

   An SU job bypasses steps 1 and 2. ``X = I`` for every group, no group is flagged, and nothing
   that those steps compute can raise the float-overflow bit.
3. ``W[a][k]`` is the dot product over ``m`` of ``conj(H[m][a]) · X[m][k]``.
4. Unless ``X = I``: ``T[k][c]`` is the dot product over ``a`` of ``H[k][a] · W[a][c]``,
   ``E[k][c] = δ(k,c) - (T[k][c] + X[k][c] · λ_k)``, and
   ``W[a][c] = W[a][c] + (dot product over k of W[a][k] · E[k][c])``.
5. ``n_c`` is the sum over ``a`` of ``add(mul(re, re), mul(im, im))`` of ``W[a][c]``. For
   per-stream normalization ``s_c = mul(rsqrt(n_c), gain)``. For Frobenius normalization
   ``s_c = mul(rsqrt(n_F), gain)`` for every column, where ``n_F`` is the 8-term sum of ``n_c``
   over ``c < K``.
6. The limit step (section Power limits) turns each ``s_c`` into ``s'_c``. It returns ``s_c``
   unchanged when the limit bit is clear.
7. Each part of ``W[a][c] · s'_c`` is converted to Q1.11: multiplied by 2^11, rounded to the nearest
   integer with ties to even, and saturated to -2,048..2,047. Each saturated part counts once in
   ``RESULT_WEIGHT_SAT``.

Dot products over ``a`` run over ``a < Nt`` and those over ``m`` or ``k`` over ``k < K``, with the
other terms +0.

The weight word of a group is 3,072 bits. The coefficient of physical antenna ``p`` (0 to 15)
and column ``c`` is at bits ``24(8p + c)`` upward, I in the low 12 bits, Q in the high 12. The
word is written as two half-words of 1,536 bits, antennas 0 to 7 and antennas 8 to 15, and both
are written for every group of every job, so no row of an earlier job survives in a word. Active antenna
``a`` is placed at the physical antenna of the ``a``-th set bit of the mask. Rows of antennas
outside the mask and columns ``c >= K`` are zero. Group ``g`` is written at address ``g`` of the
shadow bank.

Regularization
~~~~~~~~~~~~~~

Each row ``k`` of ``G`` has its own ``λ_k``. With the MMSE bit clear, every ``λ_k`` is
``JOB_LAMBDA``. With it set, ``JOB_LAMBDA`` is a scale, and

   ``λ_k = mul(JOB_LAMBDA, SNR_LIN[c_k])``

where ``c_k`` is the SNR code of stream ``k`` (section SNR codes: the user's one code in mode 1,
or the user's code ``n`` for its stream ``n`` in mode 2). ``SNR_LIN`` is a constant table of 256
entries, ``SNR_LIN[c] = 10^(-(22 + c/4)/10)`` for ``c`` from -128 to 127, each rounded to the
float format to nearest with ties to even. The multiply is the float multiply of section Float
format, so a ``λ_k`` above ``FP_MAX`` saturates and sets the job's float-overflow bit, and one
below the range is +0. Rows ``k >= K`` are not converted. An SU job ignores the MMSE bit, does no
conversion and takes no code from its report.

Power limits
~~~~~~~~~~~~

Each transmit chain has its own power rating. A job with the limit bit set scales the weights of
each group by one common factor, exactly enough that no active antenna passes the limit that
``JOB_ANT_LIMIT`` gives for its physical antenna. One factor for every column keeps ``HW``
diagonal, so the nulls of zero forcing are kept. A limit is a power in weight units: a row whose
only entry has magnitude 1.0 before the rounding of step 7 has power 1.0.

The step runs on each group after step 5, for the job's active rows ``a < Nt`` and columns
``c < K``. ``ant(a)`` is the physical antenna of active antenna ``a``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - quantity
     - definition
   * - ``e(a, c)``
     - ``add(mul(re, re), mul(im, im))`` of ``W[a][c]`` after step 4, the same power that ``n_c``
       sums in step 5
   * - ``q(c)``
     - ``mul(s_c, s_c)``, with ``s_c`` the scale of step 5, gain included. For Frobenius
       normalization every column has the same ``s_c`` and ``q(c)``.
   * - ``p(a)``
     - the 8-term sum of ``t_c = mul(e(a, c), q(c))`` for ``c < K`` and ``t_c = +0`` for
       ``c >= K``, on the tree of section Float format
   * - ``R(p)``
     - ``recip(JOB_ANT_LIMIT(p))``, formed once a job for each antenna ``p`` in the mask
   * - ``r(a)``
     - ``mul(p(a), R(ant(a)))``
   * - ``m``
     - the largest ``r(a)`` over ``a < Nt``. Every ``r(a)`` is +0 or positive.
   * - ``s'_c``
     - ``s_c`` when the limit bit is clear or ``m <= 1.0``, otherwise ``mul(s_c, rsqrt(m))``

A group with the limit bit set and ``m > 1.0`` is *limited*. With the limit bit clear, or with
limits that no group reaches, every word equals that of the same job without the bit, bit for bit.
SU jobs and groups with ``X = I`` are limited like any other, since a power amplifier does not
know why its row is large.

Only these operations of the step can set the float-overflow bit, and only in a job with the
limit bit set: ``R`` of the antennas in the mask, ``q(c)`` for ``c < K``, the products
``mul(e(a, c), q(c))`` for ``c < K``, the sum ``p(a)`` and ``r(a)`` of every row ``a < Nt``, and
``rsqrt(m)`` and ``s'_c`` only in a limited group. A job whose limits never bind therefore raises
nothing from the step, also with ``m = +0`` from huge limits or a zero gain. ``R`` never overflows
in a job that passed its checks, because its limits are positive, and ``rsqrt(m)`` and ``s'_c``
cannot overflow when ``m > 1.0``. ``r(a)`` overflows when ``p(a) R`` passes ``FP_MAX``, just below 2^129, which
for the smallest limit, 2^-126, takes ``p(a)`` of about 8 or more. A row that holds a whole
unit-norm column reaches that only with a gain of about 2.83 or more.

``RESULT_LIMITED`` counts the weight words of the job written for limited groups, at most 1,024.
It is zero in a job with the limit bit clear. A job that ends other than ``OK`` counts the limited
words written before it ended.

Bound on stored words
^^^^^^^^^^^^^^^^^^^^^

The step works on rounded floats, and the word is rounded to Q1.11 afterwards, so a row can end
slightly above its limit. Let ``P(a)`` be the power of row ``a`` of a stored word, the sum of
``(I^2 + Q^2) / 2^22`` over its ``K`` coefficients, and ``L`` the limit of ``ant(a)``. For every
word of a job with the limit bit set, if the job's float-overflow bit is clear and no value of
the step for that row (a power, product or partial sum) fell below the float range,

   ``sqrt(P(a)) <= sqrt(L (1 + ε)) + sqrt(2K) 2^-12``, with ``ε = 2^-12``.

In a limited group the row that gives ``m`` also keeps at least
``sqrt(P(a)) >= sqrt(L (1 - ε)) - sqrt(2K) 2^-12``, under the same conditions and when none of its
parts saturated.

The derivation uses ``u = 2^-17`` for the relative error of add and multiply, and ``2^-16`` for
``recip`` and ``rsqrt``, whose largest errors are 0.522 and 0.517 ulp (:doc:`arith`). Every term
of the step is +0 or positive, so each operation moves it by at most its own factor:

* ``e(a, c) >= (1 - u)^2 |W[a][c]|^2``, ``q(c) >= (1 - u) s_c^2``, and one product and three adds
  give ``p(a) >= (1 - u)^7 S(a)`` with ``S(a)`` the exact sum of ``|W[a][c]|^2 s_c^2``.
* ``r(a) >= (1 - u)(1 - 2^-16) p(a) / L``, and ``m >= r(a)``, so
  ``S(a) <= m L / ((1 - u)^8 (1 - 2^-16))``.
* In a limited group ``s'_c <= s_c m^-1/2 (1 + 2^-16)(1 + u)``, and the scaling of step 7 adds
  ``(1 + u)`` to each part. The scaled row before rounding therefore has a power of at most
  ``L (1 + u)^4 (1 + 2^-16)^2 / ((1 - u)^8 (1 - 2^-16))``, which is below ``L (1 + 2^-12)``.
  With ``m <= 1.0`` the same steps without the root give less.
* Rounding moves each of the ``2K`` parts by at most half an LSB, ``2^-12``, and saturation only
  reduces a part. The row's error vector has a norm of at most ``sqrt(2K) 2^-12``, which the
  triangle inequality adds to the norm of the row.

The lower bound follows from the same steps with the factors taken the other way.

An interpolated tone (section Tone maps) of a bank written by a limited job takes a convex
combination of two words of the job, whose row norm is at most the larger of the two, and the
interpolation rounds each part once more by at most half an LSB. Its weights therefore satisfy
the looser bound

   ``sqrt(P(a)) <= sqrt(L (1 + ε)) + sqrt(2K) 2^-11``

for every tone whose two groups meet the conditions above. ``w0 = (100, 99)`` and
``w1 = (99, 100)`` at ``α = 128`` give ``(100, 100)``, above the power of both words, so the bound
on stored words alone does not cover the tones.

Weight banks and TX vectors
---------------------------

Bank states
~~~~~~~~~~~

Two banks each hold 1,024 weight words and a record of the job that wrote them (job tag, TSF,
users, streams of each user, K, antenna mask, FFT size, grouping, Ngroups, tone-map slot, SU).
After reset both are ``EMPTY``, bank 0 is active and bank 1 is the shadow.

.. list-table::
   :header-rows: 1
   :widths: 12 40 24 24

   * - state
     - meaning
     - TX vector naming it
     - dispatch onto it
   * - ``EMPTY``
     - no valid weights
     - refused ``EMPTY``
     - when it is the shadow
   * - ``WRITING``
     - a job is writing it
     - refused ``BUSY``
     - no
   * - ``READY``
     - complete, never active
     - checked
     - no
   * - ``USED``
     - complete, has been active
     - checked
     - when it is the shadow

A job moves the shadow to ``WRITING`` at its grant, to ``READY`` when it completes and to ``EMPTY``
on error or abort. A bank becomes ``USED`` when a commit makes it active. ``CTRL.RELEASEb`` moves
bank ``b`` to ``EMPTY`` unless it is active, ``WRITING``, or named by a pending TX vector or a check
in flight, in which case it is ignored. A queued job waits while the shadow is ``READY``.

TX-vector check
~~~~~~~~~~~~~~~

The response to a TX vector at cycle ``t`` comes at ``t + 4``. One vector can be presented every
cycle. The first failing check in this order gives the code:

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - code
     - name
     - refused when
   * - 5
     - ``MALFORMED``
     - users is 0 or above 8, some ``nss`` is 0 or above 4, the ``nss`` sum is above 8, the FFT
       code is above 4, or the antenna mask is zero
   * - 1
     - ``BUSY``
     - the bank is ``WRITING``
   * - 2
     - ``EMPTY``
     - the bank is ``EMPTY``
   * - 3
     - ``STALE``
     - ``tsf - bank TSF > CSI_MAX_AGE`` (unsigned 64-bit)
   * - 4
     - ``MODE``
     - the FFT size or any of the 16 bits of the antenna mask differs from the bank's, a PPDU user names a job user at or
       above the bank's user count, two PPDU users name one job user, or ``nss`` differs from that
       job user's streams
   * - 6
     - ``FULL``
     - two accepted vectors are already pending
   * - 0
     - ``OK``
     - accepted

Bank state and the pending count are taken at the start of the response cycle. A vector whose job
finishes in the response cycle is therefore refused ``BUSY``. The ``STALE`` check uses ``tsf`` and
``CSI_MAX_AGE`` as they were in the ``txv_valid`` cycle. A vector is *in flight* from its
``txv_valid`` cycle through its response cycle.

Pending vectors and commit
~~~~~~~~~~~~~~~~~~~~~~~~~~

Accepted vectors wait in order in a two-entry pending queue. A refused vector leaves the queue as
it is. ``CTRL.CANCEL_COMMIT`` empties it.

The tone that carries PPDU start takes the head of the queue as it stood at the start of that
cycle, and that vector becomes the current configuration. Its bank becomes active if it was the
shadow, and the other bank becomes the shadow. A vector accepted in the cycle of a PPDU start does
not serve that PPDU. If the queue is empty, the PPDU is muted: its tones leave on time with zero
data, ``COUNT_MUTED`` counts it and ``PPDU_MUTED`` is set. Until the first PPDU start after reset
the current configuration is muted.

Every tone carries its configuration, bank and slot through the pipeline, so tones of the previous
PPDU still in flight read the old bank. A PPDU never mixes banks.

When several of these meet in one cycle, the pending queue is updated in this order: the PPDU start
takes the head, ``CANCEL_COMMIT`` empties what is left, then an accepted vector is appended. A
PPDU-start marker on a cycle with ``s_axis_tvalid`` low is ignored. A commit that names the bank
already active is not a swap. After a swap no grant is given for ``L`` cycles, and the tone-map
slot of the replaced configuration stays locked for the same ``L`` cycles. A grant and a release of
the shadow in the same cycle: the grant is given and the release is ignored. A weight write that
meets a tone read of the same bank is dropped and flagged as ``ACTIVE_WRITE`` (the grant rules
prevent it).

Tone path
---------

Each input tone, valid or not, leaves exactly ``L = 16`` cycles later with its ``tuser`` and
``tlast``. There is no other path from input to output timing, so a gap at the input is the same
gap at the output.

For a valid tone with index ``t`` in a PPDU that is not muted:

* ``t`` at or above the FFT size mutes the tone, counts it in ``COUNT_TONE_RANGE`` and sets
  ``TONE_RANGE``;
* the tone-map entry of ``t`` in the configuration's slot gives occupancy, group ``g`` and α; an
  unoccupied tone, or a group at or above the bank's Ngroups, gives zero data;
* otherwise the tone's weights come from the configuration's bank, as below.

The weight of the tone is formed from ``w0``, the word of group ``g``, and ``w1``, the word of
group ``g + 1``, part by part. For each of the 256 real parts (I and Q of every antenna and
column), with ``w0`` and ``w1`` taken as 12-bit two's complement:

``w = w0 + ((α · (w1 - w0) + 128) >>> 8)``

where ``>>>`` is an arithmetic shift (the floor of the division by 256). The result always lies
between ``w0`` and ``w1``, both included, so it needs no saturation. α is taken as 0 when
``g + 1`` is at or above the bank's Ngroups (compared in 11 bits, so that ``g`` = 1,023 does not
wrap), and nothing is flagged. With α = 0 the weight is exactly ``w0``, and the word of group
``g + 1`` is never used, whether or not a job wrote it. Every tone, interpolated or not, leaves
``L`` cycles after it enters.

PPDU user ``j`` takes ``nss_j`` consecutive input lanes, starting at the sum of the ``nss`` of
the users before it. Stream ``q`` of PPDU user ``j`` feeds column ``first(u_j) + q``, where
``first(u)`` is the number of streams of job users before ``u``. Lanes past the ``nss`` sum are
unused.

The output of antenna ``p`` in the mask is ``y_p = sum over used lanes s of x_s · w(p, column(s))``
with exact integer arithmetic (``re = xr·wr - xi·wi``, ``im = xr·wi + xi·wr``), where ``w`` is
the tone's weight formed above. Each part is then
rounded and shifted by ``TONE_SHIFT``: ``(y + 2^(shift-1)) >>> shift`` (no rounding term when the
shift is 0), and saturated to -32,768..32,767. A tone with a saturated part counts once in
``COUNT_TONE_SAT`` and sets ``TONE_SAT``. Only antennas in the mask of a tone that is not zeroed
can saturate. ``COUNT_TONE_RANGE`` counts only valid tones of PPDUs that are not muted. Antennas
outside the mask give zero. The shift in force
is the value of ``TONE_SHIFT`` at the PPDU's commit.
