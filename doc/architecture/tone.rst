czf_tone
========

czf_tone multiplies each tone by its weights, which czf_winterp forms from the words of the tone's
group and the next (see :doc:`winterp`). It takes the tone with its lanes already moved to the W
columns that they feed (czf_seq does this), forms the 16x8 complex
matrix-vector product with exact integer sums, rounds and shifts each part by the PPDU's
``TONE_SHIFT``, saturates to 16 bits, and zeroes antennas outside the 16-bit mask and tones that
czf_seq marked ``zero`` (muted PPDU, index out of range, unoccupied tone, group at or above
Ngroups). It takes one tone every cycle and never stalls, and drives 512 bits of ``m_axis_tdata``,
antenna ``p`` in bits ``32p + 31`` to ``32p``.

Antenna halves
--------------

The product is built as two instances of czf_tone_half, one for antennas 0 to 7 and one for
antennas 8 to 15. Half ``a`` takes half-word ``a`` of the weights, its own copy of the columns
from czf_seq, bits ``8a + 7`` to ``8a`` of the mask, ``zero`` and the shift, and drives bits
``256a + 255`` to ``256a`` of the output. Each half is the 8x8 product of release 1.4.0 with its
own control pipeline, so the shift, the mask and ``zero`` drive the outputs of eight antennas, and
a column bit from its copy drives the product rows of eight antennas, as before. czf_tone keeps
only the delay line of ``tvalid``, ``tuser`` and ``tlast`` and the OR of the two saturation
pulses.

Tone path
---------

The path from ``s_axis`` to ``m_axis`` is 16 register stages (``L = TONE_LAT``) in every mode.
Stage ``k`` holds a tone ``k`` cycles after it was on the input port, and ``m_axis`` is driven by
stage 16. ``tvalid``, ``tuser`` and ``tlast`` travel beside the data, so the output markers are
the input's delayed by ``L``.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - stage
     - unit
     - work
   * - 1
     - czf_seq
     - input register, commit and configuration select
   * - 2
     - czf_seq
     - tone range check
   * - 3
     - czf_seq
     - tone-map request
   * - 4, 5
     - czf_regs
     - tone-map RAM read (``TMAP_LAT`` = 2)
   * - 6
     - czf_seq
     - tone-map entry register
   * - 7
     - czf_seq
     - occupancy and group check, forced fraction, weight request with ``rd_blend``
   * - 8
     - czf_wmem
     - request register, addresses of the two parities: even parity at ``(g + 1) >> 1`` (held in
       range at ``g`` = 1,023), odd parity at ``g >> 1``
   * - 9
     - czf_wmem, czf_seq
     - both antenna halves of group ``g`` read, and those of the other parity of the same bank when
       the tone blends (czf_wmem), ``alpha`` on czf_wpair_if (czf_seq)
   * - 10
     - czf_wmem, czf_winterp, czf_seq
     - bank and parity select into ``w0`` and ``w1``, registered (czf_wmem), ``alpha`` registered
       in one copy per antenna row (czf_winterp), ``valid`` (czf_seq), czf_wpair_if
   * - 11
     - czf_winterp, czf_seq
     - 256 folded products into the weight registers (czf_winterp), lane select into two copies of
       the columns (czf_seq), czf_tone_if
   * - 12
     - czf_tone
     - 512 products of 16 by 12 bits, 256 in each half
   * - 13
     - czf_tone
     - complex terms (``rr - ii``, ``ri + ir``) and first adder level
   * - 14
     - czf_tone
     - second adder level
   * - 15
     - czf_tone
     - last adder level with the rounding term
   * - 16
     - czf_tone
     - arithmetic shift, saturation, antenna mask and zeroing, output register

The registers on both sides of the tone-map read in czf_regs (stages 3 and 6) keep logic off both
sides of that unit boundary in any one cycle. The fraction leaves czf_seq a stage before the word
pair, because each bit of it selects in 3,072 muxes of czf_winterp and is copied there once per
antenna row to share out that fan-out. Interpolation takes stage 11. czf_tone gives that
stage back by adding the rounding term in its last adder level, because the term
``2^(shift-1)`` is a constant for the PPDU and needs no stage of its own, so ``L`` stays 16.

Arithmetic
----------

.. list-table::
   :header-rows: 1
   :widths: 24 12 64

   * - value
     - bits
     - range
   * - product of a tone part and a weight part
     - 28
     - at most ``2^26`` in magnitude
   * - part of one complex product
     - 29
     - at most ``2^27``
   * - pair and quad sums over the eight columns
     - 30, 31
     - the quad sum is at most ``2^29``
   * - rounded sum (both quads and the rounding term)
     - 32
     - the full sum is at most ``2^30`` and the rounding term at most ``2^14``, so no overflow

Each part is ``(y + 2^(shift-1)) >>> shift`` (no rounding term at shift 0) and is then saturated
to -32,768..32,767.

Each product is written out as twelve rows of the sign-extended column, one for each weight bit,
with the row of the weight's sign bit subtracted. Synthesis builds these as AND gates and a tree
of adders. Its own multiplier recodes the weight through a chain of nets that each drive a whole
row, and that chain does not fit behind the 625 ps input delay of the unit when fan-out is not
buffered.

The ``sat`` pulse goes back to czf_seq on czf_tone_if, in the cycle the tone leaves, when any part
of an antenna in the mask saturated on a tone that was not zeroed. Each half registers its own
pulse, and czf_tone gives their OR, so the tone counts once whichever halves saturated.

The czf_tone of release 1.4.0 had the products of one half. Its synthesis alone
(``make synth-czf_tone``) with the slow-corner ASAP7 library at 3,125 ps gave 142,190 cells, of
which 10,991 were registers, and met the clock with 291 ps to spare by the synthesis estimate and
373 ps with ideal clocks. The latest path ran from a column input through its rows into a product.
The rows take more area than the multiplier that synthesis builds, but that multiplier misses the
clock with ideal clocks. The unit of sixteen chains is laid out by its part: both halves are
czf_tone_half with the same parameters, so one layout of czf_tone_half stands for both.

czf_tone_if
-----------

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - signal
     - from
     - meaning
   * - ``valid``, ``columns``, ``user``, ``last``
     - czf_seq
     - the input beat, 11 cycles after the port, in two equal copies of the columns, one a half,
       with column ``c`` in bits ``32c`` to ``32c + 31`` of each
   * - ``zero``
     - czf_seq
     - no weight word was read, the output is zero
   * - ``ant_mask``, ``shift``
     - czf_seq
     - the PPDU's configuration
   * - ``weights``
     - czf_winterp
     - the tone's interpolated weights, 3,072 bits, aligned with the beat
   * - ``sat``
     - czf_tone
     - one-cycle pulse, the leaving tone saturated

``PRODUCT_LAT`` (5) in czf_tone_if is the latency from ``valid`` to ``m_axis_tvalid``, and
``PARTS`` (2) the number of halves, one copy of the columns each.

Checker
-------

czf_tone_check is bound into czf_tone and asserts that every tone leaves exactly
``PRODUCT_LAT`` cycles after it arrives and no tone leaves otherwise, that ``tuser`` and ``tlast``
pass unchanged, that a zeroed tone and every antenna outside the mask leave as zero, and that
``sat`` comes only with a multiplied tone. The mask check runs over all 16 antennas.
