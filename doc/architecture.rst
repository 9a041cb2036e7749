Architecture notes
==================

The block has two paths that meet only in the weight memory. The sounding path reads each user's
compressed beamforming report, rebuilds the users' V matrices, inverts the regularized Gram matrix
and writes one weight word per feedback group into the shadow bank. The tone path looks up the
group and fraction of every tone in its PPDU's tone map, reads the words of that group and the next
from the PPDU's bank, interpolates between them and multiplies the tone by the result, exactly
``L`` = 16 cycles after the tone entered. The ports, registers and arithmetic are specified in
:doc:`interface`.

::

   APB ──► czf_regs ──► czf_jobctl ──────────────────────────────┐ group tokens, flush
             │  ▲           │ grant, job end                      ▼
   tables ◄──┘  │           ▼                 AXI ◄── czf_rdma ─► czf_unpack ─► czf_givens
             irq│       czf_seq ◄── TX vector                                       │ V columns
                │        │  │                                                     czf_gram
   s_axis ──────┼──────► │  └─► czf_wmem ◄── czf_wprod ◄── czf_gj ◄── G ────────────┤
                │        ▼        ▼ w0, w1       ▲ H rows                           │
   m_axis ◄──── czf_tone ◄─── czf_winterp        └──────────────────────────────────┘

The units talk through SystemVerilog interfaces. Only ``czf_top`` has flat ports. It registers
``rst_n`` once and gives each unit its own registered copy, so every unit leaves reset on the same
cycle.

Sixteen transmit chains
-----------------------

The block drives sixteen transmit chains, and a job uses any 1 to 16 of them. The tone path and
the weight memory are built for sixteen. A weight word is 3,072 bits, eight columns for
each of the 16 physical antennas, and ``m_axis_tdata`` is 512 bits, antenna ``p`` in bits
``32p + 31`` to ``32p``. ``L`` stays 16.

The sounding units carry ``NLANE`` = 8 lanes. A job's frame ``F`` is 8 when it uses up to eight
antennas and 16 when it uses 9 to 16, and its group period is ``P = F K``. A column of V, a row of
H or W and a selection row are the job's active antennas in mask order, one beat of eight lanes at
``F = 8`` and two beats in consecutive cycles at ``F = 16``. A sum over the antennas at ``F = 16``
adds the trees of the two beats, as the specification's section "Float format" defines it. The
physical antennas appear only in the limits and where czf_wprod places the coefficients in the
word. A job on up to eight antennas runs as a job of release 1.5.0 did, with the same ``P``,
schedule and job time, and its word is the same once its rows are placed.

.. list-table::
   :header-rows: 1

   * - unit
     - at sixteen chains
   * - czf_regs
     - ``JOB_ANT_HI`` and the limits of antennas 8 to 15, layouts of 128 entries with a second
       descriptor window, the 4-bit row of an entry, a read port of the selection table for
       czf_jobctl, and the job's frame and ``P`` staged with the job word
   * - czf_jobctl
     - the 16-bit mask and its count in the checks, the frame's ``T0`` (640 or 896) and ``P``, the
       selection table read through czf_regs
   * - czf_rdma
     - slice leads ``Q(P)`` for ``P`` of 8 to 128
   * - czf_unpack
     - up to 64 pairs a layout, the 4-bit row of an entry on czf_angle_if
   * - czf_givens
     - frames of 8 or 16 cycles, angle banks of two words a set, columns of two beats at
       ``F = 16``
   * - czf_gram
     - rows of two beats, one entry every two cycles at ``F = 16``, an H buffer of 16 groups of
       two-beat rows, a 128-entry output ring
   * - czf_sel
     - sample rows as two half-rows at ``F = 16``, with the sums of the two beats for ``d`` and
       ``n(x)``
   * - czf_gj
     - the same schedule at both frames, its release timed from K
   * - czf_wprod
     - rows of W for 16 antennas, two-beat sums of ``T`` and ``n_c``, a limit step of up to 16
       rows, sixteen limit reciprocals, the word written as two half-words, the half that holds the
       group's last entry second
   * - czf_wmem
     - eight arrays of 512 x 1,536 bits, 96 macros, read four at a time
   * - czf_seq
     - the 16-bit mask in the bank records, the pending vectors and the configuration of every
       tone, and two copies of the column register
   * - czf_winterp, czf_tone
     - two antenna halves each, 128 parts and 8x8 products a half

Sounding schedule
-----------------

Every sounding unit has a fixed latency and takes one group every ``P = F K`` cycles. czf_jobctl
issues group ``g`` at ``T0 + g * P`` cycles after the grant, and nothing downstream of czf_unpack
stalls. When the memory is slower than its contract, czf_jobctl skips a whole slot, so the grid
moves by ``P`` and every unit keeps its timing. The units follow the mapping rules of System-on-Chip
Architectures, 11 Systolic arrays (sections 11.3.1 and 11.3.5): the short matrix dimension
(antennas and streams, at most eight, or sixteen antennas in two beats) is unrolled across eight
complex MACs, the long one (groups,
tones) streams through, values between iterations stay in registers, the schedule follows from
one group every ``P`` cycles, and every skew and interleave buffer is sized by
``Q = (t2 - t1 + τ) / α`` with ``α = P``. Each unit note gives its figure.

.. list-table::
   :header-rows: 1

   * - span
     - ``F = 8``
     - ``F = 16``
   * - grant to group 0 token (``T0``)
     - 640
     - 896
   * - token to first angle beat (czf_unpack)
     - 10
     - 10
   * - first angle beat to last G entry (czf_givens, czf_gram)
     - ``2P + 149``
     - ``2P + 237``
   * - last G entry to first X row (czf_gj)
     - ``4P + 32``
     - ``2P + 32``
   * - first X row to word write (czf_wprod)
     - ``4P + 162``
     - ``4P + 173``
   * - token of the last group to its word write (``T_PIPE``)
     - ``10P + 353``
     - ``8P + 452``

The worst job at eight antennas (eight one-stream users, 1,024 groups) takes
``7 + 640 + 1,023 * 64 + 993 + 3 = 67,115`` cycles from the doorbell to ``irq``, and the same job
at sixteen antennas ``7 + 896 + 1,023 * 128 + 1,476 + 3 = 133,326``.

Unit notes
----------

.. toctree::
   :maxdepth: 1

   architecture/regs
   architecture/jobctl
   architecture/rdma
   architecture/unpack
   architecture/givens
   architecture/gram
   architecture/sel
   architecture/gj
   architecture/wprod
   architecture/wmem
   architecture/seq
   architecture/winterp
   architecture/tone
   arith
   ram
