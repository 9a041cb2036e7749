Known issues
============

Every item is a missed target, a check that is not run, a failing test or a weakness found by
review. Each has its reason and its best figure where there is one.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason and status
   * - Layout of units with RAM macros
     - ``make pnr-czf_rdma`` leaves about 720 router DRC violations, nearly all on M4 at the pins
       of two of its eight ``fakeregfile_128x64`` macros, and the flow stops at extraction.
       Re-oriented macros, 30% utilisation and a 4 um halo only moved them. Every unit that
       tiles macros is expected to hit the same problem. Units without macros route clean with
       positive setup and hold slack at both corners and pass the equivalence check
       (czf_fmul, czf_cdot8, czf_unpack, czf_jobctl). The other units have not been taken
       through layout.
   * - Reduced-depth weight memory for layout
     - Layout runs unit by unit, and czf_wmem is meant to run at a reduced depth because a full
       bank is 24 macros. czf_wmem has no depth parameter yet, so no reduced-depth layout has been
       configured or run.
   * - Timing with ideal clocks
     - Synthesis meets 3,125 ps on every unit with its layout estimate, but ``report_checks``
       with ideal clocks and no buffering shows negative slack on czf_wprod (-366 ps), czf_cdot8
       (-316 ps), czf_tone (-146 ps), czf_cmul (-102 ps), czf_gj (-47 ps) and czf_seq (-22 ps).
       czf_cdot8 met with +379 ps after layout. The others are unconfirmed until they are laid
       out. The full ``czf_top`` synthesizes to about 905,000 cells with 6 ps of estimated slack.
   * - Accuracy margin
     - ``make accuracy`` meets -40 dB at the 99th percentile with ``JOB_GAIN`` = 1.25 (-42.1 dB
       i.i.d., -40.6 dB correlated), but misses it at the reset gain of 1.0 (-40.4 dB and
       -38.8 dB). The margin on the correlated set is under 1 dB. The figure is measured on the
       bit-true model. The RTL matches the model bit for bit in every tested case, but the
       10,000 groups have not been run through the RTL.
   * - Open cover point
     - ``c_abort_with_error`` is reached only by ``cover_abort_error_sweep``, which fails (see the
       last item), and ``make coverage`` leaves out the data of a failed run. It is listed in
       ``dv/cov/open_points.txt`` until the case passes.
   * - Surviving mutants
     - m025 (an overflow flag of czf_wprod that no buildable job can raise) is neither killed
       nor proved equivalent and is listed in ``dv/mutants/open.txt``. m009 (a reset value of
       czf_jobctl that no port can see) is proved equivalent by k-induction with a strengthening
       invariant and recorded in ``dv/mutants/equivalent.tsv``. The two waivers are used by m004
       and m018. m017 left the table because its line is gone, and m031 was drawn in its place.
   * - Gate-level checks
     - The synthesized netlist has not run a top-level test, and the check that it leaves reset
       with every control output known, starting from X, has not been run.
   * - Error beat and abort in one cycle
     - ``cover_abort_error_sweep`` fails. When the SLVERR beat and the ``ABORT`` write meet in one
       cycle, the job ends ``ABORTED`` instead of ``AXI_ERROR``. An abort one cycle after the beat
       also ends it ``ABORTED``, with its result pushed 4 cycles after the beat instead of 3. An
       abort two cycles after the beat is ignored as specified.
