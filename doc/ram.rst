RAM wrappers
============

Every memory of the block sits behind one of two wrappers, so that the mapping to the PDK macros
is made in one place. Both have a registered read, and their arrays have no reset. An array of at
most 4,096 bits is built from flops. A larger one is tiled from the one-port fakeram7 macros, which the wrapper
chooses at elaboration from its ``DEPTH`` and ``WIDTH``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - module
     - parameters
     - ports
   * - czf_ram_1p
     - ``DEPTH``, ``WIDTH``, ``TILE_DEPTH``
     - clk, en, we, addr, wdata, rdata
   * - czf_ram_1r1w
     - ``DEPTH``, ``WIDTH``
     - clk, rst_n, re, raddr, rdata, we, waddr, wdata

The address width is ``$clog2(DEPTH)``, and at least 1. On czf_ram_1p, ``en`` with ``we`` writes
and ``en`` without ``we`` reads. czf_ram_1r1w takes one read and one write in every cycle, at any
two different addresses. Read data is valid in the cycle after the read. Callers must use it only
in that cycle, because a macro drives unknown read data after a write.

``TILE_DEPTH`` (default ``DEPTH``) is the depth that the macro is chosen for. A caller that builds
a reduced copy of an array for layout sets it to the full depth, so that the reduced array keeps
the macro shape and the columns of the full one and only has fewer rows.

Rules
-----

* A read and a write of the same address in one cycle of czf_ram_1r1w are not allowed. The flops
  would return the old word and the macro mapping an unknown one, so a design that relied on
  either would change with its size.
* Every enabled access has a known address below ``DEPTH``.

The checker modules czf_ram_1p_check and czf_ram_1r1w_check hold these rules as concurrent
assertions, and a bind file attaches them to every wrapper in simulation.

Tiling
------

For each fakeram7 shape the wrapper counts the tiles, rows of ``ceil(DEPTH / depth)`` by columns
of ``ceil(WIDTH / width)``, and takes the shape with the least total area with a 2 um halo on each
side. Fewer tiles break a tie. The row of a read is registered with the read, and the row outputs
are multiplexed after the macros.

czf_ram_1r1w holds its array twice, in two czf_ram_1p copies of the full depth, and keeps a table
of one flop a word that names the copy with the latest value of that word. A read goes to the
copy that the table names, and the write of the same cycle goes to the other copy and updates
the table. Neither copy sees two accesses in one cycle, so both ports are served in every cycle
with no stall. The copy of a read is registered with it and selects the read data.

The steering is right from any start value, because every write records the copy it went to, but
a netlist started from unknown values never clears an unknown table bit. Its write copy is
computed from the unknown read copy, so a ring that is read a fixed distance behind its write,
such as the Gram ring of czf_gram, stays unknown for good. The table is therefore reset by the
wrapper's ``rst_n``. Reset sends every word to copy 0 and so loses the array, and the descriptor
table of czf_regs must be kept across a reset. Its two wrappers leave ``rst_n`` open, which
defaults to high, and their tables start from whatever value they hold.

We do not use the fakeregfile two-port macros. Their views leave M4 open between the ends of the
signal pins and the obstruction, where the supply straps start, and the router fills that gap
with the metal that a pin needs for minimum area. ``make pnr-czf_rdma`` on eight
fakeregfile_128x64 macros left 566 router DRC violations on M4 at the pins of two of them. An
8 um halo on the pin edge left 337, and a routing blockage over the gap raised the count above
1,600 before the route was stopped. The fakeram7 views block M4 up to the macro edge, and the
same unit routes clean on them.

.. list-table::
   :header-rows: 1

   * - array
     - unit
     - wrapper
     - macros
   * - weight bank array (even or odd groups, antennas 0 to 7 or 8 to 15), 512 x 1,536, eight
     - czf_wmem
     - czf_ram_1p
     - 12 fakeram7_256x256 each (2 rows, 6 columns)
   * - weight bank array for layout, 32 x 1,536, eight
     - czf_wmem_layout
     - czf_ram_1p
     - 6 fakeram7_256x256 each (1 row, 6 columns)
   * - tone-map slot, 4,096 x 19, four
     - czf_regs
     - czf_ram_1p
     - 2 fakeram7_2048x39 each (2 rows)
   * - descriptor table, 512 x 32, two
     - czf_regs
     - czf_ram_1r1w
     - 4 fakeram7_256x32 each (2 rows, two copies)
   * - report buffer bank, 256 x 128, two
     - czf_rdma
     - czf_ram_1r1w
     - 8 fakeram7_128x64 each (2 rows, 2 columns, two copies)
   * - H-row buffer, 256 x 400
     - czf_gram
     - czf_ram_1r1w
     - 4 fakeram7_256x256 (2 columns, two copies)
   * - Gram ring, 128 x 70
     - czf_gram
     - czf_ram_1r1w
     - 12 fakeram7_64x25 (2 rows, 3 columns, two copies)
   * - angle bank, 64 x 160, four
     - czf_givens
     - czf_ram_1r1w
     - 12 fakeram7_64x28 each (6 columns, two copies)
   * - run store, 32 x 400
     - czf_gj
     - czf_ram_1r1w
     - 32 fakeram7_64x25 (16 columns, two copies)
   * - drain buffer, 16 x 400
     - czf_gj
     - czf_ram_1r1w
     - 32 fakeram7_64x25 (16 columns, two copies)
   * - row and column stores, five of 64 x 400 and three of 32 x 400
     - czf_wprod
     - czf_ram_1r1w
     - 32 fakeram7_64x25 each (16 columns, two copies)
   * - output delay, 256 x 58
     - czf_wprod
     - czf_ram_1r1w
     - 4 fakeram7_128x64 (2 rows, two copies)

A weight array takes fakeram7_256x256, whose 12 tiles cover 39,336 um2 with their halos, ahead of
fakeram7_128x64 (96 tiles, 50,921 um2). A tone-map slot of 19 bits still takes two
fakeram7_2048x39 (8,301 um2), each with 20 of its 39 bits unused, ahead of 16 fakeram7_256x32
(9,097 um2).

The copies double the macro area of every two-port array. czf_rdma grows from 3,572 to 7,252
in synthesis area (``make synth-czf_rdma``, macros included).

Layout
------

Every unit with macros routes with no DRC violation on the fakeram7 mapping, meets setup and hold
at both corners and is proved equal to the RTL (``make pnr-UNIT``). The figures are in the layout
notes (Synthesis and layout, section Results).

Simulation models
-----------------

Each macro has a behavioral model with the module name and pins of its LEF and Liberty views.
The models are for simulation only and are listed apart from the synthesis files. A model drives
unknown read data after a write.
