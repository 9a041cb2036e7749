czf_winterp
===========

czf_winterp forms the weights of each tone from two words of the PPDU's bank. czf_wmem gives
``w0``, the word of the tone's group ``g``, and ``w1``, the word of group ``g + 1``, on
czf_wpair_if, and czf_seq gives the tone's fraction ``alpha`` there one cycle ahead of them. For
each of the 256 real parts of the word, czf_winterp forms the interpolated weight of the interface
specification (section Tone path) and registers it onto czf_tone_if. It takes one tone every cycle
and has no state apart from the copies of the fraction and the weight register.

The unit is two instances of czf_winterp_half, one for antennas 0 to 7 (word bits 1,535 to 0) and
one for antennas 8 to 15, and holds nothing else. A half takes the fraction and its half-word of
both words, and has its own fraction copies and 1,536-bit weight register. It is the czf_winterp of
release 1.4.0 with its ports renamed, 128 parts, eight copies and the same arithmetic.

.. list-table::
   :header-rows: 1
   :widths: 22 22 56

   * - port
     - interface
     - meaning
   * - ``clk``
     -
     - clock
   * - ``rst_n``
     -
     - unit reset, used only by the bound checker
   * - ``pair.alpha``
     - czf_wpair_if (czf_seq)
     - the fraction of the tone whose words come one cycle later (``ALPHA_LEAD`` = 1), 0 when group
       ``g + 1`` is not in the bank or the tone is zeroed
   * - ``pair.valid``
     - czf_wpair_if (czf_seq)
     - a tone is in the stage of the words
   * - ``pair.w0``, ``pair.w1``
     - czf_wpair_if (czf_wmem)
     - the words of groups ``g`` and ``g + 1``, or ``w0`` on both when ``alpha`` is 0
   * - ``tone.weights``
     - czf_tone_if
     - the tone's weights, one cycle later

The part of coefficient (antenna ``p``, column ``c``) is at bit ``24(8p + c)`` for I and
``24(8p + c) + 12`` for Q. Both words and the result use this layout, so czf_winterp treats the
word as 256 independent 12-bit parts, and each half as 128.

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - stage
     - work
   * - 9
     - fraction on czf_wpair_if
   * - 10
     - word pair on czf_wpair_if, fraction registered in sixteen copies, eight a half
   * - 11
     - 256 folded products and the weight registers, weights on czf_tone_if (``INTERP_LAT`` = 1)

The weight register and the copies are not reset and have no enable. They load every cycle, and
czf_tone ignores the weights of a tone that is not valid or is zeroed.

Fraction copies
---------------

Each bit of the fraction selects a row in every one of the 256 parts, 3,072 muxes in all. In release
1.1.0 a single register in czf_seq drove the 1,536 muxes of eight antennas, and its path was the
second latest of the synthesized block by the layout estimate (``make synth``, +17 ps), so we
register the fraction once per antenna row to cut that fan-out. Copy ``m`` drives only the 16 parts
of antenna ``m`` (bits ``192m`` to ``192m + 191`` of the word), 192 muxes a bit, so the sixteen
antennas of this release leave the load of a copy as it was. With the copies, no path from the
fraction is among the latest paths that ``make synth`` reports.

czf_seq presents the fraction one stage early to make room for the copies, so ``INTERP_LAT`` and
``L`` are unchanged. The block that writes the copies carries the ``keep`` attribute, because
synthesis may join equal registers into one. With the attribute on the block, the copies stay apart
and their output nets can still be buffered. On the variable it held each output net as written,
which cost 268 ps of slack by the layout estimate (``make synth-czf_winterp``).

Folded product
--------------

We write the weight as

``w = (w0 · (256 - alpha) + w1 · alpha + 128) >>> 8``

which equals the specified form, because ``256 · w0`` is a multiple of 256 and passes through the
shift unchanged. Since ``256 - alpha = (255 - alpha) + 1``, and ``255 - alpha`` is ``alpha`` with
its bits inverted, the sum is built from rows that each pick one word:

* row ``j`` (``j`` = 0 to 7) is ``w1`` where bit ``j`` of ``alpha`` is 1 and ``w0`` where it is
  0, shifted left by ``j``, so the eight rows add up to ``w1 · alpha + w0 · (255 - alpha)``;
* one more row is ``w0``;
* the constant 128 is added with the rows.

Every row is sign-extended to 20 bits and the weight is bits 19:8 of the sum. Synthesis builds
the rows as 2-input muxes and adds nine rows and the constant in one carry-save tree with a
single carry-propagate adder at the end. No subtractor sits in front of the tree, and the
difference ``w1 - w0`` is never formed.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - value
     - bits
     - range
   * - row ``j``
     - 12 + ``j``
     - a 12-bit word times ``2^j``
   * - sum of the rows and 128
     - 20
     - ``-2^19`` to ``2047 · 256 + 128``, so it never wraps
   * - weight (bits 19:8)
     - 12
     - between ``w0`` and ``w1``

Each bit of ``alpha`` selects in 3,072 muxes (12 bits of 256 parts), split over the sixteen copies
of the fraction (Fraction copies).

Why there is no saturation
--------------------------

Let ``d = w1 - w0``, so ``w = w0 + floor((alpha · d + 128) / 256)`` with ``alpha`` from 0 to 255.

* If ``d >= 0``, the numerator lies between 128 and ``255d + 128``. The floor is therefore at
  least 0, and it is at most ``d`` because ``255d + 128 < 256(d + 1)``.
* If ``d < 0``, the numerator is at most 128, so the floor is at most 0. It is at least ``d``
  because ``255d + 128 >= 256d`` holds for every ``d <= 128``.

The weight therefore lies between ``w0`` and ``w1``, both included, and both are 12-bit values, so
bits 19:8 hold it exactly and no clamp is needed.

With ``alpha`` = 0 every row is ``w0`` and the sum is ``256 · w0 + 128``, so the weight is
exactly ``w0``. The row muxes then never select ``w1``, so an unknown ``w1`` could not reach the
weight in simulation either. czf_wmem gives ``w0`` on both outputs in that case anyway.

Synthesis
---------

The figures below are those of the czf_winterp of release 1.4.0, which had the parts, copies and
register of one half of this release. Its synthesis alone (``make synth-czf_winterp``) at the slow
corner gave 36,751 cells, of which 1,600 were registers (the weight register and the 64 bits of the
copies), and 4,791 um2. It met 3,125 ps with 962 ps to spare by the layout estimate, on a path from
a copy of the fraction through the row muxes and the tree into the weight register, and with 1,000
ps with ideal clocks, from ``pair.w0``. Before the copies the unit had 34,438 cells and 543 ps by
the estimate, on a path from ``pair.alpha``.

The layout takes czf_winterp by its part: both halves are czf_winterp_half with the same
parameters, so one layout of czf_winterp_half stands for both. Each half has three 1,536-bit word
ports, the pins of the release 1.4.0 unit.

We synthesized two other ways of writing the same arithmetic in the same setup. Forming
``w1 - w0`` first and multiplying it by ``alpha`` with the multiply operator gave 29,853 cells and
met the clock by only 1 ps by the layout estimate (399 ps with ideal clocks). Sixteen AND rows,
eight of ``w1`` added and eight of ``w0`` subtracted, with ``256 · w0`` and the constant, gave
60,129 cells and 391 ps. The mux rows give the most slack for about 15% more cells than the
multiply operator.

Checker
-------

czf_winterp_check is bound into czf_winterp. In every cycle it asserts that every fraction copy,
in either half, holds the fraction of the cycle before. For every part, one cycle after a valid
tone on czf_wpair_if, it judges the weight with its own copy of that fraction, so a wrong copy in
the unit shows in the weights too:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - assertion
     - property
   * - ``a_alpha_copy``
     - each of the sixteen copies equals ``pair.alpha`` of the cycle before, unknown bits included
   * - ``a_exact``
     - the weight equals ``w0 + ((α(w1 - w0) + 128) >>> 8)``, formed in the checker with the
       difference and the multiply that the unit never forms
   * - ``a_between``
     - the weight lies between ``w0`` and ``w1`` of the part, both included
   * - ``a_alpha_zero``
     - with ``alpha`` at 0 the weight equals ``w0``
   * - ``a_known``
     - the weight is known when ``alpha``, ``w0`` and ``w1`` of the part were known

A zeroed tone is valid on czf_wpair_if but may come with words that were never read, so
``a_exact``, ``a_between`` and ``a_known`` apply only when the inputs of the part were known, and
``a_alpha_zero`` only when ``w0`` was. The checker starts judging from the start flags of
czf_check_reset, one cycle after the reset has been seen.

The copy checks use ``===``, because the copies load in every cycle and an unknown fraction between
tones is copied as it is. In the event simulator on ``interp_ng1``, a copy of row 7 left unloaded
fired the copy check of release 1.4.0, and the fraction given at the pair stage instead of a stage
early fired ``a_pair_alpha`` of czf_seq_check. The testbench's IFFT sink failed both runs too.
