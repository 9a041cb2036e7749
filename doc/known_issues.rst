Known issues
============

This is the list of release 2.0.1. Every item is a missed target, a check that is not run, a
failing test or a weakness found by review. Each has its reason and its best figure where there is
one. None of them is a data corruption, a hang or a missing feature.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - reason and status
   * - 16-antenna accuracy sets hold no ill-conditioned group
     - ``make accuracy`` and ``make accuracy-rtl`` run 16-antenna sets beside the 8-antenna ones:
       10,000 groups of eight single-stream users on 16 antennas, 5,000 i.i.d. and 5,000 with
       transmit correlation 0.7, as the 8-antenna sets split their 10,000. Eight streams on 16
       antennas are well conditioned, and the worst condition number in the sets is 7.0 i.i.d. and
       13.8 correlated, so they say nothing of groups near the condition number of 100 that the
       plan names. The measured leakage is far inside the target (-60.7 dB and -56.5 dB at the
       99th percentile at ``JOB_GAIN`` 1.25).
   * - Upper rows of a rewritten bank seen only through the mask
     - ``wide_bank_rewrite`` writes a bank with a job on antennas 8 to 15 and then with a job on 0
       to 7, and reads it. At the ports the upper antennas of the second job are masked, so a
       half-word that the second job failed to write would not show in its tones. The bound
       checker of czf_wmem asserts the two half-word writes of every group, and that is what holds
       this case.
   * - Descriptor entries 122 to 127 are reached by no job
     - A weight job of up to 8 antennas reads at most 84 entries of a layout (``wide_layout_tail``
       reads entry 83), and a selection pass at most 122 (the same case reads entry 113). The
       ``f16_`` cases use 802.11 layouts, whose highest entry was not counted. Entries beyond
       those are tested by APB writes, reads and locks only.
   * - Accuracy at the reset gain
     - ``make accuracy`` meets -40 dB at the 99th percentile with ``JOB_GAIN`` = 1.25 (-42.1 dB
       i.i.d. with 70 saturated parts, -40.6 dB correlated with 25), but misses it on 8 antennas at
       the reset gain of 1.0 (-40.4 dB and -38.8 dB). The margin on the correlated set is under
       1 dB. ``make accuracy-rtl`` runs the same 10,000 groups through the RTL at both gains, and
       the weights that come back through the tone path equal the model's, so its figures are the
       same and it fails on the correlated 8-antenna set at the reset gain. The 16-antenna sets
       meet the target at both gains.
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
     - czf_sel synthesizes to 244,598 cells inside the block (``make synth``), about 72% of
       czf_wprod, where the plan expected a third. Most of it is the row pipeline of czf_sel_dot and
       czf_sel_update, which holds the q rows of both beats and a 23-row delay in flops beside its
       complex multipliers (22,000 bits of flops in all, which the selection unit's designer found
       smaller than the 96 macros that two-port RAMs of the same rows would take), and the row
       store takes 16 macros because czf_ram_1r1w keeps two copies. czf_sel is past the layout
       limit of 150,000 cells and is laid out by its seven parts.
   * - Pins of czf_jobctl, czf_unpack and czf_winterp_half
     - czf_jobctl reads the selection table through a registered port of czf_regs, one candidate a
       cycle. It still takes the job word in and gives it out, 3,498 pins with the 16-bit mask, the
       frame bit and the sixteen limits, more than the 3,104 places on the edge of a die at 40%, so
       it is laid out at 30% utilization. czf_unpack, with 2,666 pins for 2,648 places, is laid out
       at 30% as well. czf_winterp_half fits at 40% with 4,617 pins for 4,664 places, a margin of
       47.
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
   * - Equivalence harnesses follow the units by hand
     - The proofs of m038, m048 and m063 run on harnesses that mirror the ports of czf_regs_jobs
       and of czf_wprod_ctl with czf_wprod_limit, and the invariants of m038 name bit offsets of
       the job word. The frame of 16 changed both, and the proofs failed (m048, m063) or were
       undecided (m038) in the six-core run of revision 4ca8d8a until the harnesses were brought
       to the new ports and offsets. A harness that misses a new input of its unit still
       elaborates, so the next such change will again show as a failed or undecided proof rather
       than as an error that names the port.
   * - czf_gram has no unit testbench
     - The two-beat entries of czf_gram at ``F = 16`` are checked at the top level by the ``f16_``
       cases and its checker, and were compared with the model over about 120,000 entries on a
       bench outside the project, which is not kept. An overflow of the add of the two beats' trees
       alone, without an overflow in either tree, is raised by no test.
   * - Overflow of the two-beat sums of czf_wprod
     - The model gives one overflow flag for each residual entry and column power, covering both
       trees and their add, while czf_wprod raises them in different cycles. The ``F = 16`` jobs of
       the czf_wprod unit testbench therefore hold no overflow of those two sums, and the
       generator refuses a group that would have one.
   * - Groups of a 16-antenna job before the first three bursts
     - At ``F = 16`` the job-time conditions drop the 8-antenna rule that a user's header and first
       three groups fit two bursts (an 802.11 four-stream user on 16 antennas has 864 bits a
       group), and ``T0`` grows to 896 so that a third round of reads lands before group 1's slot.
       That the formula then holds for every layout under the conditions rests on that reasoning
       and on runs with 256-cycle reads (``f16_job_u8s1_g1024``, and 12 jobs with four-stream
       users, 1,024-bit headers and group bits at the limit, run outside the project while the
       timing was designed), not on a proof over all layouts.
   * - A malformed single-beat user at F = 16
     - czf_givens writes rows 8 to 15 of a user's angle bank one cycle after rows 0 to 7. A user
       whose report gives a single beat of angles, too few for any user on more than 8 antennas,
       that ends right after the previous user, has its rows 0 to 7 write dropped so that the
       previous user keeps its rows 8 to 15. Only that user's V, which the specification leaves
       undefined, is affected. The unit testbench tests it, no top-level case does.
   * - F does not change a value of a job of up to 8 antennas
     - ``T16`` over an all-zero second beat equals ``T8`` bit for bit, so the frame never changes a
       word of a job of up to 8 antennas, and the 8-antenna cases cannot tell a wrong frame from a
       right one by value. The ``f16_`` cases, the unit testbenches at ``F = 16`` and the model's
       tests against a scalar reimplementation of ``T16`` are what check the frame.
   * - Hold repair at its cap
     - In the layouts of czf_sel_dot, czf_sel_rows, czf_jobctl, czf_rdma, czf_wprod_ctl and
       czf_wprod_store the hold repair after clock tree synthesis stopped at its buffer cap. The
       repair after global routing closed hold in each, with the smallest margins at the fast
       corner in czf_wprod_limit (+17.5 ps) and czf_wprod_ctl (+22.1 ps). czf_regs, whose repair
       did not reach its cap, has the thinnest hold margin of all layouts, +8.8 ps at the fast
       corner on an address pin of a tone-map RAM.
   * - CI time on two cores
     - ``.ci/run`` on a fresh clone of revision ebbee51 with an empty ``HOME``, pinned to two cores
       of the development machine with nothing else running, passed in 91.0 minutes (test 76.1,
       mutants 66.5, coverage 3.4), 180,575 passed and 0 failed. The limit is 90 minutes. Release
       1.5.0 took 53.3 minutes there, and most of the growth is the top-level cases of jobs of 9 to
       16 antennas, which run in the build with coverage counters and in the event simulator. The
       eight-core time of release 2.0.1 was not measured. Release 2.0.0 took 21.6 minutes on eight
       cores.
   * - Mutant m061 is caught by a checker only
     - m061 swaps an add in the field-bit sum of czf_regs_tables. Its test ``err_bad_layout``
       fails through a bound checker of czf_regs, not at the ports: no case writes a layout of more
       than 16 fields whose widths exceed its group bits by one.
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
     - In the synthesized block (``make synth``) paths inside the multipliers show negative slack
       with ideal clocks and no buffering: -51.5 ps in czf_wprod, -51.1 ps in czf_givens and
       -17.3 ps in czf_gj. The figures move from one synthesis to the next (-75 ps in czf_givens,
       -154 ps in czf_gram, -217 ps in czf_wprod and -65 ps in czf_sel in release 1.5.0). Every unit
       meets both corners after layout (``make pnr-UNIT``), so the figure is the pessimism of the
       ideal model on wide nets. No timing exception is set.
   * - Whole-block margin rests on the synthesis aim
     - ``make synth`` meets 3,125 ps by 59.9 ps by its estimate of the layout. Synthesis sizes the
       gates for 98.5% of the period (tool notes, section Synthesis and layout). With the RTL of
       release 1.2.0 and the whole period as the aim, the estimate was +3 ps, and the same path,
       from the column register of czf_seq into the products of czf_tone, came out between +3 and
       +32 ps from run to run, because synthesis trades spare time on that path for area. A copy
       of the column register for each antenna of czf_tone was tried and gave +4 ps, so it was not
       kept. One copy is kept for each antenna half of czf_tone, so that a column bit drives the
       products of eight antennas, and the worst path is still this one. The layouts of units
       whose RTL did not change were synthesized before the aim was set.
   * - Layout of czf_wmem
     - The weight memory is laid out as ``czf_wmem_layout`` with 64-word banks, 48 macros of the 96
       at full depth (one row of six in each of the eight arrays, by bank, group parity and antenna
       half), so its address and data bits drive half the macros that they drive at full depth and
       the row select after the macros is not timed. The full czf_wmem has not been laid out. The
       copy routes only with a macro halo of 10 um and at 30% utilization (``syn/README.rst``), and
       about 50,500 of its 91,648 cells are hold buffers on the macro data pins. czf_wprod is laid
       out by its eleven parts, and czf_wprod itself holds only their instances. czf_tone and
       czf_winterp are laid out by one of their two equal antenna halves, and the marker delay line
       and saturation OR of czf_tone are in no layout.
   * - Netlist runs
     - The netlist of ``make synth`` runs one top-level case (``interp_ng1`` by default) from a
       random and from an unknown start, and the reset check. For release 2.0.0 it ran
       ``f16_interp`` (interpolated tones of a 16-antenna job) from both starts, for release 1.5.0
       ``wide_interp_spread``, for release 1.4.0 ``sel_banks`` and ``sel_alternate``, for release
       1.3.0 ``limit_alternate_banks``, and earlier netlists ran ``mmse_alternate_banks``,
       ``apb_read_timing``, ``interp_unwritten_next`` and ``job_u2s4_g1``. No other case has run
       on a netlist, and no routed netlist has run a test. The two copies of the descriptor table
       keep their copy tables across reset by design, so a netlist started from unknown values
       reads unknown descriptor words until firmware writes them. These cases write the entries of
       the layouts they use before their jobs.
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
   * - No check that a finished job writes its last flag
     - czf_wmem_check fires on a last flag that comes on a first half-word, but no property fails
       when a job that ends without a flush never writes the flag. With ``write_last`` tied low in
       the bind of a copy of the checkers, the ten ``cut_`` cases and five ``take_abort`` cases
       passed in both simulators.
   * - An error flush on a first half-word is not exercised
     - The pair rule of czf_wmem_check accepts a pair cut by the job's flush. With the flush held
       low in a copy of czf_wmem_flush_feed, only ``cut_abort_last_write``,
       ``cut_abort_half_words`` and ``cut_sweep_abort`` fired ``a_pair_second``, so the cases cut a
       pair by an abort but in no case by an error flush.
