RAM wrappers
============

Every memory of the block sits behind one of two wrappers, so that the mapping to the PDK macros
is made in one place. Both have a registered read and no reset, and they keep no state besides
the array. An array of at most 4,096 bits is built from flops. A larger one is tiled from PDK
macros, which the wrapper chooses at elaboration from its ``DEPTH`` and ``WIDTH``.

Ports
-----

.. list-table::
   :header-rows: 1

   * - module
     - ports
   * - czf_ram_1p #(DEPTH, WIDTH)
     - clk, en, we, addr, wdata, rdata
   * - czf_ram_1r1w #(DEPTH, WIDTH)
     - clk, re, raddr, rdata, we, waddr, wdata

The address width is ``$clog2(DEPTH)``, and at least 1. On czf_ram_1p, ``en`` with ``we`` writes
and ``en`` without ``we`` reads. Read data is valid in the cycle after the read and holds until
the next read on the flop mapping. Callers must use it only in the cycle after a read, because
the macro models drive unknown read data after a write.

Rules
-----

* A read and a write of the same address in one cycle of czf_ram_1r1w are not allowed. The flops
  would return the old word and the macros give no defined value, so a design that relied on
  either would change with its size.
* Every enabled access has a known address below ``DEPTH``.

The checker modules czf_ram_1p_check and czf_ram_1r1w_check hold these rules as concurrent
assertions, and a bind file attaches them to every wrapper in simulation.

Tiling
------

czf_ram_1p tiles from the one-port fakeram7 macros and czf_ram_1r1w from the fakeregfile macros,
whose write mask is tied to all ones. For each candidate the wrapper counts the tiles, rows of
``ceil(DEPTH / depth)`` by columns of ``ceil(WIDTH / width)``, and takes the macro with the least
total area with a 2 um halo on each side. Fewer tiles break a tie. The read row is registered with
the read, and the row outputs are multiplexed after the macros.

.. list-table::
   :header-rows: 1

   * - array
     - wrapper
     - macros
   * - weight bank, 1,024 x 1,536
     - czf_ram_1p
     - 24 fakeram7_256x256 (4 rows, 6 columns)
   * - tone-map slot, 4,096 x 12
     - czf_ram_1p
     - 2 fakeram7_2048x39
   * - descriptor table, 512 x 16
     - czf_ram_1r1w
     - 4 fakeregfile_128x64
   * - 40 x 400 buffer
     - czf_ram_1r1w
     - 7 fakeregfile_64x64

Simulation models
-----------------

Each macro has a behavioral model with the module name and pins of its LEF and Liberty views.
The models are for simulation only and are listed apart from the synthesis files. A one-port
model drives unknown read data after a write, and a register file model reads unknown when the
word being read is written in the same cycle.
