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
   * - Report start-up corner
     - A layout outside ``HEADER_BITS + 3 * GROUP_BITS <= 2,048`` (for example a 1,024-bit header
       and 1,024-bit groups, with every report just below a 4 KB boundary and every read at the
       contract limit) can make group slots 1 and 2 skip, so the job time exceeds the formula by
       ``P`` for each. Weights stay exact. The specification states the condition.
   * - Open cover points
     - ``c_doorbell_at_take`` and ``c_abort_with_error`` are not reached. The specification fixes
       neither the cycle in which a job queued behind a running one is taken nor the cycles of the
       report reads, so no case can place the stimulus. ``make coverage`` lists them from
       ``dv/cov/open_points.txt``.
   * - Equal report slices
     - The fallback of czf_rdma that gives every user an equal slice is reached by legal jobs
       outside the job-time conditions (for example one single-stream user with ``GROUP_BITS`` of
       809 or more), and the specification states what such a job does. No test runs it yet
       (``czf_rdma_plan``, three lines).
   * - Surviving mutants
     - m025 (an overflow flag of czf_wprod that no buildable job can raise) and m032 (the column
       index of a czf_wprod store whose column read is tied off, so the index is never read) are
       neither killed nor proved equivalent, and are listed in ``dv/mutants/open.txt``. m009 (a
       reset value of czf_jobctl that no port can see) is proved equivalent by k-induction with a
       strengthening invariant and recorded in ``dv/mutants/equivalent.tsv``. The two waivers are
       used by m004 and m018. m017 and m022 left the table because their lines are gone, and m031
       and m032 were drawn in their places.
   * - Gate-level checks
     - The synthesized netlist has not run a top-level test, and the check that it leaves reset
       with every control output known, starting from X, has not been run.
   * - Status details still masked
     - The specification now fixes the ``RESULT_INFO`` bank bit of a job that never got a grant
       (0), the locks of a job waiting for its grant (held from the doorbell to the push) and
       ``STATUS`` engine busy while beats are owed (high). The top-level cases do not check these
       values yet.
   * - Over-long layouts
     - Dispatch refuses a layout whose field widths add up to more than its group bits with
       ``BAD_LAYOUT``. No top-level case runs such a layout yet.
