Known issues
============

Every item is a missed target, a check that is not run, a failing test or a weakness found by
review. Each has its reason and its best figure where there is one.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason and status
   * - Accuracy margin
     - ``make accuracy`` meets -40 dB at the 99th percentile with ``JOB_GAIN`` = 1.25 (-42.1 dB
       i.i.d., -40.6 dB correlated), but misses it at the reset gain of 1.0 (-40.4 dB and
       -38.8 dB). The margin on the correlated set is under 1 dB. ``make accuracy-rtl`` runs the
       same 10,000 groups through the RTL at both gains, and the weights that come back through
       the tone path equal the model's, so its figures are the same and it fails on the correlated
       set at the reset gain.
   * - Surviving mutant m025
     - m025 moves the overflow flag of a squared weight entry in czf_wprod_norm by one stage. No
       job that the specification allows was found that raises that flag alone, because an entry
       square overflows only above 2^64, and a proof is not practical because the specification
       bounds X only through G. It is neither killed nor proved equivalent, and it is listed in
       ``dv/mutants/open.txt``. Both waivers are used (m004 and m018), and m009 is proved
       equivalent.
   * - Ideal-clock slack of the float multiplier
     - In the synthesized block (``make synth``) the second stage of czf_fmul shows negative slack
       with ideal clocks and no buffering: -158 ps in czf_wprod, -107 ps in czf_gram, -104 ps in
       czf_givens and -26 ps in czf_gj. The block meets 3,125 ps by the layout estimate (+22 ps),
       and every one of these units meets both corners after layout (``make pnr-UNIT``), so the
       figure is the pessimism of the ideal model on wide nets. No timing exception is set.
   * - Layout of czf_wprod and czf_wmem
     - czf_wprod synthesizes to 235,000 cells, past the 150,000 that one layout takes, so its nine
       parts are laid out and its own glue logic (group records, delays and address counters) is
       not. The weight memory is laid out as ``czf_wmem_layout`` with 64-word banks, 12 macros of
       the 48 at full depth, so its address and data bits drive a quarter of the macros that they
       drive at full depth and the row select after the macros is not timed. Neither the full
       czf_wprod nor the full czf_wmem has been laid out.
   * - Netlist runs
     - The netlist of ``make synth`` ran one top-level case (``job_u2s4_g1``) from a random and from
       an unknown start, and the reset check. No other case has run on a netlist, and no routed
       netlist has run a test. The two copies of the descriptor table keep their copy tables
       across reset by design, so a netlist started from unknown values reads unknown descriptor
       words until firmware writes them. That case writes the entries of the layouts it uses
       before its job.
   * - Checkers at power-up
     - With random initial values (Verilator ``+verilator+rand+reset+2``) the bound checkers fire in
       the first two cycles, before the registered reset copies of the units go low, because the
       random start leaves those copies high. The design is not at fault and no checker fires
       later, but such runs need a raised error limit. The tests of ``make test`` start from zero.
   * - Abort inside the X rows of czf_wprod
     - Every ring counter and read base of czf_wprod clears on a start and on a flush, but no case
       aborts a job while czf_wprod is taking the X rows of a group and then checks the next job.
   * - Layouts of users beyond the user count
     - A job locks only the layouts of its users 0 to the user count minus one. No case writes a
       layout that an unused ``USER_CFG`` of a queued job names.
