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

Sounding schedule
-----------------

Every sounding unit has a fixed latency and takes one group every ``P = 8K`` cycles. czf_jobctl
issues group ``g`` at ``T0 + g * P`` cycles after the grant, and nothing downstream of czf_unpack
stalls. When the memory is slower than its contract, czf_jobctl skips a whole slot, so the grid
moves by ``P`` and every unit keeps its timing. The units follow the mapping rules of System-on-Chip
Architectures, 11 Systolic arrays (sections 11.3.1 and 11.3.5): the short matrix dimension
(antennas and streams, at most eight) is unrolled across eight complex MACs, the long one (groups,
tones) streams through, values between iterations stay in registers, the schedule follows from
one group every ``P`` cycles, and every skew and interleave buffer is sized by
``Q = (t2 - t1 + τ) / α`` with ``α = P``. Each unit note gives its figure.

.. list-table::
   :header-rows: 1

   * - span
     - cycles
   * - grant to group 0 token (``T0``)
     - 640
   * - token to first angle beat (czf_unpack)
     - 10
   * - first angle beat to last G entry (czf_givens, czf_gram)
     - ``2P + 149``
   * - last G entry to word write (czf_gj ``4P + 32``, czf_wprod ``4P + 162``)
     - ``8P + 194``
   * - token of the last group to its word write (``T_PIPE``)
     - ``10P + 353``

The worst job (eight antennas, eight one-stream users, 1,024 groups) takes
``7 + 640 + 1,023 * 64 + 993 + 3 = 67,115`` cycles from the doorbell to ``irq``.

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
