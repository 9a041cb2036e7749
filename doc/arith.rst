Float arithmetic
================

czf_arith is the library of 25-bit float units that the sounding path is built from. Every unit is
a pure datapath pipeline with no valid, no reset and no control state. It accepts new operands
every cycle, and an operand set applied in cycle ``n`` gives its result in cycle ``n + LAT``,
where ``LAT`` is the number of register stages between the inputs and the outputs. The overflow
output always belongs to the ``y`` that it is shown with.

The format, the rounding of add and multiply, the complex products and the summation tree are
given in the interface specification (section "Numerics"). This note adds the reciprocal and
reciprocal square root algorithms, the overflow of the compound units and the helper functions.

Units
-----

.. list-table::
   :header-rows: 1

   * - module
     - ports
     - latency
     - result
   * - czf_fadd
     - clk, a, b, y, overflow
     - FADD_LAT = 3
     - ``add(a, b)``
   * - czf_fmul
     - clk, a, b, y, overflow
     - FMUL_LAT = 2
     - ``mul(a, b)``
   * - czf_frecip
     - clk, a, y, overflow
     - FRECIP_LAT = 6
     - ``recip(a)``
   * - czf_frsqrt
     - clk, a, y, overflow
     - FRSQRT_LAT = 8
     - ``rsqrt(a)``
   * - czf_cmul
     - clk, a, b, conj_b, y, overflow
     - CMUL_LAT = 5
     - ``a * b``, or ``a * conj(b)`` when conj_b is set
   * - czf_cscale
     - clk, a, r, y, overflow
     - FMUL_LAT = 2
     - ``(mul(ar, r), mul(ai, r))``
   * - czf_cadd
     - clk, a, b, subtract, y, overflow
     - FADD_LAT = 3
     - ``a + b``, or ``a - b`` when subtract is set
   * - czf_fsum8
     - clk, x[8], y, overflow
     - 3 * FADD_LAT = 9
     - the 8-term tree over ``x``
   * - czf_cdot8
     - clk, a[8], b[8], conj_b, y, overflow
     - DOT8_LAT = 14
     - the 8-term tree over ``a[k] * b[k]`` (or ``a[k] * conj(b[k])``)

``a`` and ``b`` are fp_t for the real units and cfp_t for the complex ones, and ``r`` is fp_t.
A compound unit asserts overflow when any of the float operations that formed its ``y`` overflowed.
For czf_cmul these are the four multiplies and two adds, for czf_cdot8 the 32 multiplies, 16
product adds and 14 tree adds. The negation of the conjugate and of ``xi * yi`` never overflows.

Rounding and flush rules
------------------------

.. list-table::
   :header-rows: 1

   * - case
     - result
     - overflow
   * - any input with ``e = 0``
     - treated as an exact zero
     - no
   * - exact zero result of add or multiply
     - +0 (all zeros)
     - no
   * - rounded exponent below 1
     - +0
     - no
   * - rounded exponent above 255
     - ``FP_MAX`` with the sign of the exact result
     - yes
   * - ``recip(0)``
     - ``+FP_MAX``
     - yes
   * - ``rsqrt(x)`` with ``x`` zero or negative
     - ``+FP_MAX``
     - yes

Add and multiply round to nearest with ties to even. The reciprocal and the reciprocal square
root round their own approximation as described below, and they never overflow on a non-zero
positive input.

Adder
-----

czf_fadd is a classic three-stage adder. We treat a zero operand as a zero significand, so it
needs no bypass.

#. The operands are ordered by magnitude (the 24-bit exponent and fraction compared as an
   unsigned number). The smaller significand is shifted right by the exponent difference into a
   20-bit field (17 bits, guard, round and sticky), with every bit shifted past the field ORed
   into the sticky bit.
#. The aligned significands are added or subtracted, and the leading zeros of the 21-bit sum are
   counted.
#. The sum is normalized, rounded to 17 bits with ties to even and repacked. A carry out of the
   rounding moves the exponent up by one, and the flush and saturation rules are applied last.

Multiplier
----------

czf_fmul cuts the significand of ``b`` into slices of 6, 6 and 5 bits. Its first stage forms the
three partial products with the 17-bit significand of ``a``, the exponent sum ``ea + eb - 127``,
and the flush and saturation flags of the three exponents that rounding can reach (the sum plus 0,
1 or 2). We cut the product because the first stage sits behind the caller's wires, and short
partial products keep long carry chains out of it.

The second stage adds the partial products into the 34-bit product. While the sum settles, both
candidate significands (the top 17 bits for a leading one at bit 33, else the 17 bits below) are
incremented and the three exponents are formed. The leading bit and the round decision (ties to
even) then only select. A zero operand forces +0.

czf_cmul feeds ``b.im`` to its multipliers unchanged. The conjugate flips the sign bits of the two
products of ``b.im`` on their way to the adders, together with the negation of ``ai * bi``. This
gives the same result bit for bit, because rounding is symmetric about zero and the adder ignores
the sign of a zero.

Reciprocal
----------

For ``a`` with sign ``s``, exponent ``e`` and fraction ``f`` we write ``M = 2^16 + f`` (17 bits),
so the significand is ``m = M / 2^16``. All quantities below are integers, ``>>`` is a shift
towards minus infinity (an arithmetic shift for signed values) and products are exact.

Seed table
~~~~~~~~~~

The table has 128 entries of 10 bits, indexed by ``i = f[15:9]``:

``R[i] = floor(2^10 / c_i + 1/2)``, with ``c_i = 1 + (2i + 1) / 256``

which is ``1/c_i`` rounded half up to 10 fraction bits, ``c_i`` being the middle of the interval
of ``m`` that shares the index. In integers, ``R[i] = ((2^19 // (257 + 2i)) + 1) >> 1``. Every
entry lies between 513 and 1,020.

Newton step
~~~~~~~~~~~

We use the second-order step ``y = y0 (1 + ε + ε^2)`` with ``ε = 1 - m y0``, which leaves an
error near ``ε^3``.

.. list-table::
   :header-rows: 1

   * - quantity
     - definition
     - width
   * - ``R``
     - ``R[f[15:9]]``
     - 10 bits unsigned
   * - ``P``
     - ``M * R``
     - 27 bits unsigned
   * - ``E``
     - ``(2^26 - P) >> 2``
     - 18 bits signed
   * - ``Es``
     - ``E >> 8``
     - 10 bits signed
   * - ``E2``
     - ``(Es * Es) >> 8``
     - 9 bits unsigned
   * - ``D``
     - ``2^24 + E + E2``
     - 25 bits unsigned
   * - ``Y``
     - ``R * D``
     - 34 bits unsigned
   * - ``Z``
     - ``(Y + 2^16) >> 17``
     - 17 bits unsigned

``E`` is ``ε`` with 24 fraction bits and ``D`` is ``1 + ε + ε^2`` with 24 fraction bits. ``Y``
approximates ``2^34 / m`` and always lies in ``[2^33, 2^34)``, and ``Z`` always lies in
``[2^16, 2^17)``, so no normalization and no rounding carry is needed. Both facts hold for all
``2^16`` fractions. The script that writes the seed tables checks them, and the error figures
below, when it is run with ``--check``.

Result
~~~~~~

* ``e = 0`` gives ``+FP_MAX`` with overflow set.
* ``f = 0`` gives the exact power of two: exponent ``254 - e`` and fraction 0.
* Otherwise the exponent is ``253 - e`` and the fraction is ``Z[15:0]``.
* The sign is ``s``. An exponent below 1 (``e >= 254``, or ``e = 253`` with ``f != 0``) gives +0.

The largest error over all inputs is 0.522 ulp, and 257 of the 65,535 non-zero fractions are not
rounded to the nearest value.

Reciprocal square root
----------------------

We write the input as ``t * 2^(2k)`` with ``t`` in ``[1, 4)``. With ``p = 1`` when ``e`` is even
and ``p = 0`` when it is odd, ``t = m * 2^p`` and its significand is ``T = M << p`` (18 bits,
16 fraction bits).

Seed table
~~~~~~~~~~

The table has 256 entries of 10 bits, indexed by ``j = {p, f[15:9]}``, that is ``j = 128p + i``:

``Q[j] = floor(2^10 / sqrt(c_j) + 1/2)``, with ``c_j = 2^p (1 + (2i + 1) / 256)``

computed exactly in integers: ``Q[j]`` is the largest ``q`` for which
``(2q - 1)^2 * 2^p * (256 + 2i + 1) <= 2^30``. Every entry lies between 513 and 1,022.

Newton step
~~~~~~~~~~~

We use ``y = y0 (1 + ε/2 + 3ε^2/8)`` with ``ε = 1 - t y0^2``.

.. list-table::
   :header-rows: 1

   * - quantity
     - definition
     - width
   * - ``R``
     - ``Q[{p, f[15:9]}]``
     - 10 bits unsigned
   * - ``S``
     - ``R * R``
     - 20 bits unsigned
   * - ``P``
     - ``T * S``
     - 38 bits unsigned
   * - ``E``
     - ``(2^36 - P) >> 12``
     - 18 bits signed
   * - ``Es``
     - ``E >> 8``
     - 10 bits signed
   * - ``E2``
     - ``(Es * Es) >> 8``
     - 9 bits unsigned
   * - ``D``
     - ``2^24 + (E >> 1) + ((3 * E2) >> 3)``
     - 25 bits unsigned
   * - ``Y``
     - ``R * D``
     - 34 bits unsigned
   * - ``Z``
     - ``(Y + 2^16) >> 17``
     - 17 bits unsigned

As for the reciprocal, ``Y`` always lies in ``[2^33, 2^34)`` and ``Z`` in ``[2^16, 2^17)``.

Result
~~~~~~

* ``e = 0`` or ``s = 1`` gives ``+FP_MAX`` with overflow set.
* ``f = 0`` with ``e`` odd gives the exact power of two: exponent ``((380 - e) >> 1) + 1`` and
  fraction 0.
* Otherwise the exponent is ``(380 - e) >> 1`` and the fraction is ``Z[15:0]``.
* The sign is 0. The exponent always lies between 62 and 190, so there is no flush.

The largest error over all inputs is 0.517 ulp, and 773 of the 131,071 significands are not
rounded to the nearest value.

Helper functions
----------------

czf_fp_pkg holds the combinational helpers that other units call.

.. list-table::
   :header-rows: 1

   * - function
     - returns
   * - ``fp_is_zero(a)``
     - 1 when ``e = 0``
   * - ``fp_neg(a)``
     - ``a`` with its sign flipped, or +0 for a zero
   * - ``fp_less(a, b)``
     - 1 when ``a < b`` as real numbers, all zeros being equal
   * - ``fp_to_q11(a)``
     - a q11_t with the Q1.11 ``value`` and the flag ``saturated``

fp_to_q11 multiplies by 2^11, rounds to the nearest integer with ties to even and saturates to
-2,048..2,047. The flag is set only when the rounded value was outside that range, so -2,048
itself is not a saturation.

Timing
------

Each stage holds about one 17-bit multiply or one wide add, against 3,125 ps at the slow corner.

.. list-table::
   :header-rows: 1

   * - unit
     - stage contents
   * - czf_fadd
     - compare and align, add and count leading zeros, normalize and round
   * - czf_fmul
     - partial products and exponent cases, add, round both ways and select
   * - czf_frecip
     - seed and ``P``, ``E``, ``E2``, ``D``, ``Y``, round and pack
   * - czf_frsqrt
     - seed and ``S``, ``P``, ``E``, ``E2``, ``D``, ``Y``, ``Z``, pack

We synthesized each unit alone (``make synth-UNIT``) against the slow-corner RVT libraries with a
3,125 ps clock and 625 ps of input delay. The table gives the worst slack by the synthesis
estimate of the layout and with ideal clocks and unbuffered nets. These figures come before
placement and routing.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - estimate (ps)
     - ideal clocks (ps)
   * - czf_fadd
     - 658
     - 541
     - 443
   * - czf_fmul
     - 936
     - 611
     - 590
   * - czf_frecip
     - 1,339
     - 510
     - 544
   * - czf_frsqrt
     - 2,489
     - 303
     - 291
   * - czf_cmul
     - 5,020
     - 325
     - 134
   * - czf_cdot8
     - 49,647
     - 559
     - 255

The tightest path in czf_cmul and czf_cdot8 is a partial product of the first multiplier stage,
fed straight from the inputs, where each input drives two multipliers. The input delay stands for
a register in the calling unit and some logic behind it, so a caller should feed these inputs from
registers.

Testbench
---------

The unit testbench drives every unit with a new operand set every cycle and compares ``y`` and
overflow bit for bit with the vector files of the reference model, one file per operation
(``fadd``, ``fmul``, ``frecip``, ``frsqrt``, ``cmul`` and ``cdot8``). Each line holds the
operands in port order, then ``y`` and overflow, in hexadecimal.

* czf_cadd, czf_cscale and czf_fsum8 use their own files (``cadd``, ``cscale``, ``fsum8``) when
  the model writes them.
* Without them, czf_cadd takes its real and imaginary parts from two adder lines, and a subtract
  line gets ``b`` with its sign bit flipped, which has the same exact sum. czf_cscale repeats one
  multiplier line in both parts. czf_fsum8 is then covered only inside czf_cdot8.
* A missing or malformed model file is a failure, and the run ends with the line
  ``N passed, N failed``.
