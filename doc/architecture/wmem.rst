czf_wmem
========

czf_wmem holds the two weight banks. Each bank is split by group parity into an even half and an
odd half, and group ``g`` is stored in half ``g[0]`` at address ``g >> 1``. A half is one
``czf_ram_1p`` of 512 words of 1,536 bits (``TILE_DEPTH`` = ``WMEM_HALF_DEPTH``), which the wrapper
tiles as 2 rows by 6 columns of fakeram7_256x256. That is 12 macros a half, 24 a bank and 48 in
the unit, as in release 1.0.

Two consecutive groups always lie in different halves, so a tone can read the word of its group
and the word of the next group in the same cycle, each half with its own port. czf_winterp
blends the two words.

The parameter ``WORDS`` sets the words a bank (default 1,024, ``WMEM_DEPTH``), and each half holds
``WORDS / 2``. It must be even. Simulation and the synthesis of czf_top use the default.

czf_wmem does not know the bank states. czf_seq sends the bank, group and blend flag of every tone
that needs weights, and the active bank for the write guard, on czf_wread_if.

.. list-table::
   :header-rows: 1
   :widths: 22 12 66

   * - signal
     - from
     - meaning
   * - ``rd_en``
     - czf_seq
     - read the weights of this tone
   * - ``rd_bank``, ``rd_addr``
     - czf_seq
     - bank of the tone's PPDU and its group ``g``
   * - ``rd_blend``
     - czf_seq
     - α is nonzero after forcing, so ``w1`` is the word of group ``g + 1``
   * - ``active_bank``
     - czf_seq
     - current active bank
   * - ``write_dropped``
     - czf_wmem
     - one-cycle pulse, a weight write was refused
   * - ``w0``, ``w1`` (czf_wpair_if)
     - czf_wmem
     - word of group ``g``, and word of ``g + 1`` or of ``g`` again, aligned with ``valid`` and
       ``alpha`` from czf_seq

Read path
---------

.. list-table::
   :header-rows: 1
   :widths: 12 10 78

   * - cycle
     - stage
     - work
   * - x
     - 7
     - request on czf_wread_if
   * - x + 1
     - 8
     - request register (bank, parity ``g[0]``, blend and the two half addresses), macro enables
       and addresses
   * - x + 2
     - 9
     - macro read data, row select in the wrapper, bank select, parity select
   * - x + 3
     - 10
     - ``w0`` and ``w1`` registered on czf_wpair_if (``WREAD_LAT`` = 3)

The request register places the address fan-out next to the macros. The addresses of the two
halves are formed before it:

.. list-table::
   :header-rows: 1

   * - group
     - ``w0``
     - ``w1`` with blend
   * - ``g`` even
     - even half at ``g >> 1``
     - odd half at ``g >> 1``
   * - ``g`` odd
     - odd half at ``g >> 1``
     - even half at ``(g + 1) >> 1``

So the odd half is always addressed at ``g >> 1`` and the even half at ``(g + 1) >> 1``. For the
last group of a bank (``g`` = 1,023) the even address would be 512, one past the half. We hold it
at 511 instead. czf_seq forces α to 0 there, so that tone never blends and the even half is not
read for it.

With blend, both halves of the tone's bank are read. Without blend, only the half that holds the
word of ``g`` is enabled, which saves the read power of the other half on every tone of a plain
map.

After the macros, the bank select picks the tone's bank for both halves. ``w0`` then takes the
half ``g[0]`` and ``w1`` the half ``g[0] ^ blend``. Without blend both outputs take the same half
and so the same word, and the other half never reaches ``w1``. This matters because the other
half was not read in that cycle and may hold a word that no job wrote, which the event simulator
shows as unknown. With α = 0 the result of czf_winterp is exactly ``w0``, whatever the word of
``g + 1``.

Write path and guard
--------------------

A write from czf_wwrite_if goes straight to the port of half ``g[0]`` of its bank, at address
``g >> 1``, in its own cycle. It is dropped when it names the active bank, or when the same bank
is being read for a tone in that cycle (the read holds the port, and wins). Both rules take the
whole bank, whichever halves the read enables, so the guard behaves exactly as in release 1.0.
Neither case is expected. The active bank is never granted to a job, and no job is granted within
``L`` cycles of a swap, while the last tones of the previous PPDU still read the old bank. A
dropped write gives ``write_dropped`` one cycle later, which czf_seq turns into the
``active_write`` event (fault bit ``ACTIVE_WRITE``).

No buffer is needed. Every pair is read in the cycle it is requested, one a cycle, and the write
port takes one word a group.

Synthesis
---------

A synthesis of czf_wmem alone (``make synth-czf_wmem``) at the slow corner gives 15,662 cells, of
which 3,102 are registers, and 134,317 um2 with the 48 macros. It meets 3,125 ps with 1,476 ps to
spare by the synthesis estimate. The second output register (``w1``) adds 1,536 flops and the
parity select to release 1.0.

Reduced depth for layout
------------------------

A full bank is 24 macros, so the unit is laid out at a reduced depth. czf_wmem_layout is czf_wmem
with ``WORDS`` = 64, 32 words a half, and ``make pnr-czf_wmem_layout`` runs it. Each half keeps
its full width, the fakeram7_256x256 shape and the 6 columns across the word (``TILE_DEPTH`` stays
at 512), so the copy holds one row of 6 macros a half, 24 in all, half of the full unit. The
macro shape, its pins and the columns are those of the full memory. Each address bit of a half
drives half the macros that it drives at full depth, and the row select that the second row adds
after the macros is left out, so the reduced layout does not time those two parts of the full
memory.

The write word goes from the ports straight to the data pins of all four halves. The port side
arrives 2% of the period after the ideal edge, while the clock reaches the macros through the
clock tree, so each data pin needs a hold buffer, more than the flow's default repair adds.
Layout repairs hold once more without that cap, a setting of this unit that the layout notes give
with its reason.

Checker
-------

czf_wmem_check is bound into czf_wmem. ``a_write_shadow`` and ``a_write_no_read`` fire on exactly
the writes that the guard drops. The range checks apply only when ``WORDS`` is below 1,024.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - assertion
     - holds that
   * - ``a_write_shadow``
     - every write names the shadow bank
   * - ``a_write_no_read``
     - no write meets a read of its bank
   * - ``a_last_known``
     - ``last`` is known on every write
   * - ``a_drop_flagged``, ``a_drop_reason``
     - every dropped write is reported, and every report has a write behind it
   * - ``a_read_registered``
     - every request reaches the request register with its bank, parity and blend flag
   * - ``a_blend_successor``
     - no blend is requested for the last group of a bank
   * - ``a_odd_address``, ``a_even_address``
     - the half addresses are ``g >> 1`` and ``(g + 1) >> 1``, the latter held on the last word
       for the last group
   * - ``a_half_range``
     - both registered half addresses are below ``WORDS / 2``
   * - ``a_pair_plain``
     - ``w1`` equals ``w0``, unknown bits included, two cycles after a registered request
       without blend
   * - ``a_write_range``, ``a_read_range``
     - every write and read names a group below ``WORDS``

The checker does not assert that ``w0`` and ``w1`` are known after a read, because a tone may
name a group that no job wrote.
