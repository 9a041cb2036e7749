czf_wmem
========

czf_wmem holds the two weight banks. A weight word is 3,072 bits, 16 antenna rows of eight
coefficients. Each bank is split by group parity into an even and an odd part, and each part by
antenna half into two arrays, one for antennas 0 to 7 (word bits 1,535 to 0) and one for antennas
8 to 15. Group ``g`` is stored in parity ``g[0]`` at address ``g >> 1``, its lower half-word in
one array and its upper half-word in the other. An array is one ``czf_ram_1p`` of 512 words of
1,536 bits (``TILE_DEPTH`` = ``WMEM_HALF_DEPTH``), which the wrapper tiles as 2 rows by 6 columns
of fakeram7_256x256. That is 12 macros an array, 24 a parity, 48 a bank and 96 in the unit, twice
the memory of release 1.4.0.

Two consecutive groups always lie in different parities, so a tone can read the word of its group
and the word of the next group in the same cycle, each parity with its own ports. The two arrays
of a parity share the address and the read enable, and each has its own write enable. czf_winterp
blends the two words.

The parameter ``WORDS`` sets the words a bank (default 1,024, ``WMEM_DEPTH``), and each parity
holds ``WORDS / 2``. It must be even. Simulation and the synthesis of czf_top use the default.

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
     - one-cycle pulse, a half-word write was refused
   * - ``w0``, ``w1`` (czf_wpair_if)
     - czf_wmem
     - word of group ``g``, and word of ``g + 1`` or of ``g`` again, 3,072 bits each, aligned with
       ``valid`` and ``alpha`` from czf_seq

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
     - request register (bank, parity ``g[0]``, blend and the two parity addresses), macro enables
       and addresses
   * - x + 2
     - 9
     - macro read data, row select in the wrapper, bank and parity selects registered in one copy
       for each antenna half
   * - x + 3
     - 10
     - ``w0`` and ``w1`` registered on czf_wpair_if (``WREAD_LAT`` = 3)

The request register places the address fan-out next to the macros. The addresses of the two
parities are formed before it:

.. list-table::
   :header-rows: 1

   * - group
     - ``w0``
     - ``w1`` with blend
   * - ``g`` even
     - even parity at ``g >> 1``
     - odd parity at ``g >> 1``
   * - ``g`` odd
     - odd parity at ``g >> 1``
     - even parity at ``(g + 1) >> 1``

So the odd parity is always addressed at ``g >> 1`` and the even parity at ``(g + 1) >> 1``. For
the last group of a bank (``g`` = 1,023) the even address would be 512, one past the array. We
hold it at 511 instead. czf_seq forces α to 0 there, so that tone never blends and the even arrays
are not read for it.

Every read takes both antenna halves. With blend, all four arrays of the tone's bank are read,
6,144 bits in one cycle. Without blend, only the two arrays that hold the word of ``g`` are
enabled, which saves the read power of the other parity on every tone of a plain map.

After the macros, the bank select picks the tone's bank. ``w0`` then takes parity ``g[0]`` and
``w1`` parity ``g[0] ^ blend``, each half-word from the array of its antenna half. The selects are
registered in one copy for each antenna half, so that a select bit drives the multiplexers of one
half-word pair, as many as the whole pair of release 1.4.0. The copies carry ``keep``, because
synthesis may otherwise join equal registers. Without blend both outputs take the same parity and
so the same word, and the other parity never reaches ``w1``. This matters because the other
parity was not read in that cycle and may hold a word that no job wrote, which the event simulator
shows as unknown. With α = 0 the result of czf_winterp is exactly ``w0``, whatever the word of
``g + 1``.

Write path and guard
--------------------

czf_wwrite_if carries one half-word a beat, with the antenna half above the group in its address,
and czf_wprod writes both half-words of every group in consecutive cycles. A beat goes straight to
the array of its bank, parity ``g[0]`` and antenna half, at address ``g >> 1``, in its own cycle.
It is dropped when it names the active bank, or when the same bank is being read for a tone in that
cycle (the read holds the ports, and wins). Both rules take the whole bank, whichever arrays the
read enables, and each beat is judged on its own, so the guard behaves exactly as in release 1.0.
Neither case is expected. The active bank is never granted to a job, and no job is granted within
``L`` cycles of a swap, while the last tones of the previous PPDU still read the old bank. A
dropped beat gives ``write_dropped`` one cycle later, which czf_seq turns into the
``active_write`` event (fault bit ``ACTIVE_WRITE``).

No buffer is needed. Every pair is read in the cycle it is requested, one a cycle, and the write
ports take two half-words a group.

Synthesis
---------

A synthesis of the release 1.4.0 memory alone (``make synth-czf_wmem``) at the slow corner gave
15,662 cells, of which 3,102 were registers, and 134,317 um2 with its 48 macros. It met 3,125 ps
with 1,476 ps to spare by the synthesis estimate. The memory of sixteen chains has twice the arrays
and twice the read registers, and these figures are not repeated for it here.

Reduced depth for layout
------------------------

A full bank is 48 macros, so the unit is laid out at a reduced depth. czf_wmem_layout is czf_wmem
with ``WORDS`` = 64, 32 words a parity, and ``make pnr-czf_wmem_layout`` runs it. Each array keeps
its full width of 1,536 bits, the fakeram7_256x256 shape and the 6 columns across the half-word
(``TILE_DEPTH`` stays at 512), so the copy holds one row of 6 macros an array, 48 in all, half of
the full unit. The macro shape, its pins and the columns are those of the full memory. Each address
bit of a parity drives half the macros that it drives at full depth, and the row select that the
second row adds after the macros is left out, so the reduced layout does not time those two parts
of the full memory.

The write half-word goes from the ports straight to the data pins of all eight arrays. The port
side arrives 2% of the period after the ideal edge, while the clock reaches the macros through the
clock tree, so each data pin needs a hold buffer, more than the flow's default repair adds.
Layout repairs hold once more without that cap, a setting of this unit that the layout notes give
with its reason.

Checker
-------

czf_wmem_check is bound into czf_wmem. ``a_write_shadow`` and ``a_write_no_read`` fire on exactly
the half-word writes that the guard drops. The range checks apply only when ``WORDS`` is below
1,024.

The pair and job-order rules need the flush of the running job, which czf_wmem has no port for.
czf_wmem_flush_feed, bound into czf_top, writes the job's flush into the checker. In any other
holder, such as czf_wmem_layout, the flush stays low, so a cut pair always fires there.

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
   * - ``a_pair_second``, ``a_pair_same_word``
     - every first half-word is followed in the next cycle by the other half of the same bank and
       group, except one written in the cycle of its job's flush (an abort or an error), which ends
       the job before its second half
   * - ``a_last_second``
     - ``last`` comes only on a second half-word
   * - ``a_group_order``
     - a job writes its groups from 0 upward, a pair a group, and a pair for a group above 0 follows
       the previous group of an open run on the same bank; the last flag, a flush or a reset
       closes the run
   * - ``a_array_write``
     - a beat that passes the guard writes exactly the array of its bank, parity and half, and a
       dropped beat writes none
   * - ``a_read_arrays``, ``a_read_blend_all``
     - a tone reads both halves of its group's parity, and with blend all four arrays of its bank,
       and no other array
   * - ``a_read_write_apart``
     - no array is read and written in one cycle
   * - ``a_read_registered``
     - every request reaches the request register with its bank, parity and blend flag
   * - ``a_blend_successor``
     - no blend is requested for the last group of a bank
   * - ``a_odd_address``, ``a_even_address``
     - the parity addresses are ``g >> 1`` and ``(g + 1) >> 1``, the latter held on the last word
       for the last group
   * - ``a_half_range``
     - both registered parity addresses are below ``WORDS / 2``
   * - ``a_pair_plain``
     - ``w1`` equals ``w0``, unknown bits included, two cycles after a registered request
       without blend
   * - ``a_write_range``, ``a_read_range``
     - every write and read names a group below ``WORDS``

The checker does not assert that ``w0`` and ``w1`` are known after a read, because a tone may
name a group that no job wrote.
