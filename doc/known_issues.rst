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
       with ideal clocks and no buffering showed negative slack on czf_wprod (-366 ps) and czf_gj
       (-47 ps), both measured before czf_fmul was split into partial products and not measured
       since. czf_tone, czf_seq, czf_cmul and czf_cdot8 synthesized alone now meet with ideal
       clocks, with at least 134 ps to spare (``make synth-UNIT``). czf_cdot8 met with +379 ps
       after layout before that change, and none of these four has been laid out since. In the
       full ``czf_top`` (``make synth TOP=czf_top``, about 979,000 cells, 12 ps of estimated
       slack) the worst paths with ideal clocks are the second czf_fmul stage inside czf_wprod
       (-164 ps), czf_givens (-143 ps) and czf_gram (-119 ps), where synthesis trades the
       prepared roundings back for area because the estimate meets the clock.
   * - Accuracy margin
     - ``make accuracy`` meets -40 dB at the 99th percentile with ``JOB_GAIN`` = 1.25 (-42.1 dB
       i.i.d., -40.6 dB correlated), but misses it at the reset gain of 1.0 (-40.4 dB and
       -38.8 dB). The margin on the correlated set is under 1 dB. ``make accuracy-rtl`` ran the
       same 10,000 groups through the RTL at both gains, and the weights that came back through
       the tone path equal the model's, so its figures are the same and it fails on the correlated
       set at the reset gain.
   * - Surviving mutants
     - m025 (an overflow flag of czf_wprod that no buildable job can raise) and m032 (the column
       index of a czf_wprod store whose column read is tied off, so the index is never read) are
       neither killed nor proved equivalent, and are listed in ``dv/mutants/open.txt``. m009 (a
       reset value of czf_jobctl that no port can see) is proved equivalent by k-induction with a
       strengthening invariant and recorded in ``dv/mutants/equivalent.tsv``. The two waivers are
       used by m004 and m018. m017 and m022 left the table because their lines are gone, and m031
       and m032 were drawn in their places.
   * - Gate-level checks
     - Only ``job_u2s4_g1`` has run on the synthesized ``czf_top`` netlist (``make gate-top`` and
       ``make gate-top-x``, 3,166 checks each, all passing), besides ``make gate-reset``. The copy
       table of the czf_regs descriptor table is not reset, because the table must survive a
       reset. A netlist started from X therefore starts that table unknown, which
       ``job_u2s4_g1`` does not expose.
