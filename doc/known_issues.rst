Known issues
============

This is the list of release 1.4.0. Every item is a missed target, a check that is not run, a
failing test or a weakness found by review. Each has its reason and its best figure where there is
one. None of them is a data corruption, a hang or a missing feature.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason and status
   * - Accuracy at the reset gain
     - ``make accuracy`` meets -40 dB at the 99th percentile with ``JOB_GAIN`` = 1.25 (-42.1 dB
       i.i.d. with 70 saturated parts, -40.6 dB correlated with 25), but misses it at the reset
       gain of 1.0 (-40.4 dB and -38.8 dB). The margin on the correlated set is under 1 dB.
       ``make accuracy-rtl`` runs the same 10,000 groups through the RTL at both gains, and the
       weights that come back through the tone path equal the model's, so its figures are the same
       and it fails on the correlated set at the reset gain.
   * - Selection with unit weights rarely matches float64
     - The requirements set no target for user selection. ``make accuracy`` runs the bit-true
       selection and a float64 selection on the same reconstructed V over 100 sets of each setting
       and prints how often they agree. With SNR weighting they choose the same users in 99% to
       100% of the sets, but with unit weights only in 47%, 49% and 38% (antenna correlation 0,
       0.7 and 0.9). Unit-norm rows give every single-stream candidate a metric of about S, the
       argmax compares metrics with the low 8 fraction bits cleared, and so the first choice is a
       tie that the lowest index wins, where float64 picks by reconstruction noise. This is the rule
       as specified (interface specification, section Selection jobs, step 1), not a fault.
   * - Size of czf_sel
     - czf_sel synthesizes to 208,621 cells inside the block (``make synth``), about 73% of
       czf_wprod, where the plan expected a third. Most of it is the row pipeline of czf_sel_dot and
       czf_sel_update, which holds the 16 q rows and a 19-row delay in flops beside its complex
       multipliers, and the row store takes eight macros because czf_ram_1r1w keeps two copies.
       czf_sel is past the layout limit of 150,000 cells and is laid out by its seven parts.
   * - czf_jobctl takes the whole selection table
     - czf_jobctl reads the selection table as a 2,290-bit input, one candidate a cycle, so the unit
       has 5,286 ports and is laid out at 13% utilization, sized for its pins.
   * - Selection cases rest on drawn channels and on the read order
     - The tie, floor, drop and stop cases of the selection draw channels until one meets the
       case's condition, up to 40 times, and the generator fails when none does, so another case
       seed can fail to generate. ``sel_slow_slots`` and the error beat of ``sel_banks`` hold report
       beats until known cycles and assume that each report is read in one burst with the
       candidates in index order, as the header-step sweeps do.
   * - Stop reason when two stop conditions meet
     - When the choice that reaches ``U_LIMIT`` also leaves no candidate active, czf_sel reports the
       stop as ``U_LIMIT``, and so does the model. The specification does not rank the two, and only
       the ``stop_reason`` cover point reads it.
   * - Waived mutants m004 and m018
     - Two rows of the mutant table are waived, each with its reason in ``dv/mutants/waivers.txt``:
       m004 changes which of the rotor's product overflow flags reach its output, and none of them
       can be raised by a V built from rotations and unit phases, and m018 changes a reset value that
       only enables a read whose data nothing takes. Neither is killed by a test or proved equivalent.
   * - Two-core CI not measured since the runs were shared
     - ``.ci/run`` on revision aee7f1f took 87.5 minutes on two cores, against a limit of 90, and
       31.9 minutes on eight. Since then every top-level case runs once, in the build with
       coverage counters, where it ran twice (plain in ``make test-top`` and counted in ``make
       coverage``), and the mutant rows start longest first by ``dv/mutants/times.tsv``. On this
       revision's parent e225fce, which has the shared runs but not yet the row times, ``.ci/run``
       took 16.6 minutes on eight cores with other work running on the machine, 171,140 passed and
       0 failed. It has not been run on two cores since the change. On 15ba230, before it, two
       pinned cores of the same machine took 54.1 minutes, so the machine of these figures is
       faster than that of aee7f1f, and the 87.5 minutes remain the only two-core figure near the
       limit. The counters make each top-level run about 2.3 times as slow as the plain build
       (294 processor-seconds for all 128 cases plain, 670 counted), so ``make test`` itself is
       slower than before and the saving is the plain run that no longer happens.
   * - Coverage reuses the runs of test
     - ``make coverage`` takes the data of the top-level runs from ``build/cases`` when its
       ``results.txt`` is newer than the testbench and the cases, and ``make ci`` orders coverage
       after test for that reason. Two separate makes of ``test`` and ``coverage`` started at the
       same time would run the cases twice into the same folders. After a failed ``make
       test-top`` a later ``make coverage`` merges the passed cases only, and ``results.txt`` does
       not record the seed, so a different ``TOP_SEED`` is not seen by the freshness check.
   * - Overflow sources of czf_wprod not driven alone
     - The czf_wprod unit testbench raises the residual's overflow only through ``X λ`` and the
       correction's only through ``W E``. The ``H W`` product, the residual's two adds and the
       correction's add are not made to overflow on their own, because no input was found that
       raises one of them alone. An overflow in the cycle of a start, which the unit note says is
       lost, is not tested. Of the limit step's sources, ``R`` cannot overflow in a job that passed
       its checks, and ``rsqrt(m)`` and ``s'_c`` cannot overflow when ``m > 1.0``, so none of the
       three is raised by any test. The unit testbench raises ``q(c)``, a row product, ``p(a)`` and
       ``r(a)`` each on its own.
   * - Ideal-clock slack of the float multiplier
     - In the synthesized block (``make synth``) the second stage of czf_fmul shows negative slack
       with ideal clocks and no buffering: -146 ps in czf_givens, -119 ps in czf_gram, -161 ps in
       czf_wprod (in czf_wprod_resid), -139 ps in czf_gj and -157 ps in czf_sel (in
       czf_sel_update). None
       of the first four multipliers changed in release 1.4.0, and the figures move from one
       synthesis to the next (-93, -147, -287 and -104 ps in release 1.3.0). Every one of them meets both corners after layout (``make pnr-UNIT``), so the figure
       is the pessimism of the ideal model on wide nets. No timing exception is set.
   * - Whole-block margin rests on the synthesis aim
     - ``make synth`` meets 3,125 ps by 75 ps by its estimate of the layout. Synthesis sizes the
       gates for 98.5% of the period (tool notes, section Synthesis and layout). With the RTL of
       release 1.2.0 and the whole period as the aim, the estimate was +3 ps, and the same path,
       from the column register of czf_seq into the products of czf_tone, came out between +3 and
       +32 ps from run to run, because synthesis trades spare time on that path for area. A copy
       of the column register for each antenna of czf_tone was tried and gave +4 ps, so it was not
       kept. The layouts of units whose RTL did not change were synthesized before the aim was
       set.
   * - Layout of czf_wmem
     - The weight memory is laid out as ``czf_wmem_layout`` with 64-word banks, 24 macros of the 48
       at full depth (one row of six in each parity half of each bank), so its address and data
       bits drive half the macros that they drive at full depth and the row select after the
       macros is not timed. The full czf_wmem has not
       been laid out. czf_wprod is laid out by its eleven parts, and czf_wprod itself holds only their
       instances.
   * - Netlist runs
     - The netlist of ``make synth`` runs one top-level case (``interp_ng1`` by default) from a
       random and from an unknown start, and the reset check. For release 1.3.0 the netlist also
       ran ``limit_alternate_banks`` from both starts, for release 1.4.0 it ran ``sel_banks`` and
       ``sel_alternate``, and earlier netlists ran ``mmse_alternate_banks``,
       ``apb_read_timing``, ``interp_unwritten_next`` and ``job_u2s4_g1``. No other case has run
       on a netlist, and no routed netlist has run a test. The two copies of the descriptor table keep their copy
       tables across reset by design, so a netlist started from unknown values reads unknown
       descriptor words until firmware writes them. These cases write the entries of the layouts
       they use before their jobs.
   * - One-cycle reset at power-up
     - The reset copies in czf_top start random in the random-start runs, so a unit whose copy is
       low in cycle 0 and high in cycle 1 is judged by its checker in cycle 1, before the reset has
       reached its neighbours. No assertion fired there in the random-start runs.
   * - Random start finds unreset state by chance
     - The random-start runs use two fixed seeds. A register left without reset is found only
       where a seed draws a value that matters. A planted unreset result count failed from one of
       the two starts and passed from the other.
   * - Past values of loop nets in Verilator
     - While the interpolation checker was written, ``$past`` of a net declared inside a generate
       loop returned the value of the first iteration in every iteration under Verilator 5.052.
       czf_winterp_check takes ``$past`` of slices of its ports instead, and was shown to fire on
       planted faults. A text search of the bound checkers, the cover module and the proof
       harnesses found no other ``$past`` of a net declared in a generate loop, but nothing stops a
       later assertion of that form from judging the wrong value without failing.
   * - Leakage of limited groups
     - The requirements set no target for jobs under power limits. ``make accuracy`` runs the same
       10,000 groups with limits of 8, 8, 6, 6, 4, 4, 3 and 3 on antennas 0 to 7 at ``JOB_GAIN``
       1.25 and prints the figures as measured: the 99th percentile of the leakage over all groups
       is -41.6 dB i.i.d. and -40.3 dB correlated, but over the limited groups alone (21.6% and
       16.8% of them) it is -39.6 dB and -38.4 dB, because the scaled-down weights lose more to the
       12-bit rounding. The limited groups give up 0.85 dB and 0.79 dB of power on average.
   * - No accuracy target for MMSE weights
     - The requirements set no accuracy target for MMSE jobs. ``make accuracy`` prints the 99th
       percentile of the relative error of the weights against float64 MMSE weights on the same
       reconstructed V, λ values and normalization (``JOB_LAMBDA`` = 8, codes drawn uniformly over
       0 to 40 dB) and fails only when the figure cannot be computed. The leakage target at λ = 0
       and its figures are unchanged.
   * - Header-step sweeps rest on the read order
     - ``mmse_header_abort`` and ``mmse_header_error`` place an abort or an error beat on each
       cycle of the header step by holding report beats until known cycles. They assume that each
       two-beat report is read in one burst and that the first bursts are issued in user order,
       which the specification does not require. A reader that orders its bursts otherwise makes
       the memory model fail the run, so the cases would fail rather than pass without testing the
       header step.
