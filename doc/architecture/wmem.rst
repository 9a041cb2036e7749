czf_wmem
========

czf_wmem holds the two weight banks. Each bank is one ``czf_ram_1p`` of 1,024 words of 1,536
bits, which the wrapper tiles as 4 rows by 6 columns of fakeram7_256x256 (24 macros a bank). A
bank has one port, so a cycle either reads it for a tone or writes it for compute.

The parameter ``WORDS`` sets the words a bank (default 1,024, ``WMEM_DEPTH``). The bank address
is the low ``$clog2(WORDS)`` bits of the group. Simulation and the synthesis of czf_top use the
default.

czf_wmem does not know the bank states. czf_seq sends the bank and group of every tone that needs
weights, and the active bank for the write guard, on czf_wread_if.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - signal
     - from
     - meaning
   * - ``rd_en``
     - czf_seq
     - read the weight word of this tone
   * - ``rd_bank``, ``rd_addr``
     - czf_seq
     - bank of the tone's PPDU and its group
   * - ``active_bank``
     - czf_seq
     - current active bank
   * - ``write_dropped``
     - czf_wmem
     - one-cycle pulse, a weight write was refused

Read path
---------

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - cycle
     - work
   * - x
     - request on czf_wread_if (tone stage 7)
   * - x + 1
     - request register, bank port select, macro enable and address
   * - x + 2
     - macro read data, row select in the wrapper, bank select, weight register
   * - x + 3
     - weight word on czf_tone_if (``WREAD_LAT`` = 3)

The request register places the address fan-out to the 48 macros next to them. The read word
crosses from the macros to czf_tone through one register after the bank select.

Write path and guard
--------------------

A write from czf_wwrite_if goes straight to the bank port in its own cycle. It is dropped when it
names the active bank, or when the same bank is being read for a tone in that cycle (read and
write share the port, and the read wins). Neither case is expected: the active bank is never
granted to a job, and no job is granted within ``L`` cycles of a swap, while the last tones of the
previous PPDU still read the old bank. A dropped write gives ``write_dropped`` one cycle later,
which czf_seq turns into the ``active_write`` event (fault bit ``ACTIVE_WRITE``).

No buffer is needed. Every word is read in the cycle it is requested, one a cycle, and the write
port takes one word a group.

Reduced depth for layout
------------------------

A full bank is 24 macros, so the unit is laid out at a reduced depth. czf_wmem_layout is
czf_wmem with ``WORDS`` = 64, and ``make pnr-czf_wmem_layout`` runs it. The bank keeps its full
width, the fakeram7_256x256 shape and the 6 columns across the word (``TILE_DEPTH`` of the wrapper
stays at 1,024), so the macro shape, its pins and the columns are those of the full memory. With
one row of macros a bank in place of four, each address and data bit drives a quarter of the
macros that it drives at full depth, and the row select that four rows add after the macros is
left out, so the reduced layout does not time those two parts of the full memory.

The write word goes from the ports straight to the macro data pins. The port side arrives 2% of
the period after the ideal edge, while the clock reaches the macros through about 240 ps of tree
(WC), so each of the 4,200 data pins needs a hold buffer, more than the flow's default repair
adds. Layout repairs hold once more without that cap (a setting of this unit, given with its
reason in the layout notes), and ``make pnr-czf_wmem`` then meets hold with +10.5 ps (WC) and
+38.1 ps (BC).

Checker
-------

czf_wmem_check is bound into czf_wmem and asserts that every write names the shadow bank, that no
write meets a read of its bank, that ``last`` comes only with a write, that every dropped write is
reported and every report has a write behind it, and that every read request reaches the bank.
The first two fire on exactly the writes that the guard drops. With ``WORDS`` below 1,024 it also
asserts that every write and every registered read address is below ``WORDS``.
