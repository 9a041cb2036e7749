Verification plan
=================

Cleat-ZFBF is verified against one transaction-level reference model, the bit-true Python model
in ``dv/model``, written from the interface specification. The model generates every top-level
case: the memory image of the reports, the firmware program, the tones and TX vectors of the MAC,
and the expected output of every tone. The SystemVerilog testbench in ``dv/tb`` runs a case
against ``czf_top`` and checks each output tone on its exact cycle, each TX-vector response, each
APB transfer, each interrupt and each job time. Bound checkers in ``rtl/check`` hold the
assertions of every unit and run in every test.

The hardest units also have testbenches of their own, each fed with vectors from the same model:

* the float units of czf_arith (``make test-arith``);
* czf_givens, the reconstruction of V (``make test-givens``);
* czf_gj, the interleaved Gauss-Jordan array (``make test-gj``);
* czf_wprod, the weight product, correction, normalization and word assembly
  (``make test-wprod``);
* czf_sel, the selection rule with its step times, results and events (``make test-sel``).

SymbiYosys proves the properties that random simulation reaches least often: bank-commit
atomicity, the TX-vector response and the order and bounds of the job queue and the result FIFO
(``make formal``, described in Formal proofs). The accuracy target is measured on the
bit-true model (``make accuracy``) and again on the weights that the RTL returns through its tone
path (``make accuracy-rtl``, see Accuracy below).

Test plan
---------

The table lists the features and rules of the interface specification and the use cases,
invariants and corner cases of the requirements. Each row names the tests that cover it and the
cover point that shows it was reached. Top-level cases are named as ``make_case.py --list`` gives
them. Cover points are defined in ``dv/tb/czf_tb_cover.sv``. A name with a dot, such as
``cg_txv.code``, is a covergroup point whose every bin must be hit, and a name without one, such as
``c_ppdu_muted``, is a cover property. Where a row says "line and branch", the files named are
measured by code coverage only. A row whose test is "none yet" has no test, and its cover point
stays unhit until one is written.

.. list-table::
   :header-rows: 1
   :widths: 12 36 28 24

   * - area
     - feature or rule
     - tests
     - cover point
   * - reset
     - An access, a TX vector and a tone in the first cycle out of reset are taken, and a read
       there takes its wait states like any other
     - ``reset_first_cycle``, ``reset_mid_job_ppdu``, ``reset_first_tables``
     - ``c_first_cycle_apb``, ``c_first_cycle_read``, ``c_first_cycle_txv``, ``c_first_cycle_tone``
   * - reset
     - No port accepts a transfer in reset, so ``PREADY`` stays low and tones are dropped
     - ``reset_first_cycle``, ``reset_mid_job_ppdu`` (port checker)
     - ``c_apb_in_reset``, ``c_tone_in_reset``
   * - reset
     - A TX vector presented in reset is dropped without a response
     - ``cover_cancel_reset``
     - ``c_txv_in_reset``
   * - reset
     - Reset in mid-job and mid-PPDU, with reads outstanding, then the next job exact
     - ``reset_mid_job_ppdu``
     - ``c_reset_mid_job``, ``c_reset_mid_ppdu``, ``c_reset_reads_owed``
   * - reset
     - From random initial values, the first reset returns every unit to its reset state, and
       every case then runs as from zero (see Random start below)
     - ``make test-top-random`` and ``make test-top-random-sim``: ``ppdu_random_200``,
       ``ppdu_random_alpha_200``, ``job_u4s2_g1024``, ``ppdu_mode_switch``,
       ``reset_mid_job_ppdu``, ``reset_first_cycle``, ``err_slverr_mid_job``, ``err_abort_slow``,
       ``interp_unwritten_next``, ``mmse_random_16``, ``limit_random_16`` and ``sel_random_16``,
       each from two random starts
     - none (cover points are sampled in the runs from zero)
   * - registers
     - Register map, reset values, read-only and write-one-to-clear registers, ``STATUS``
     - every case (preamble and result reads), ``apb_read_timing`` (every register of each class,
       the write-only ones included)
     - line and branch of czf_regs and czf_regs_jobs
   * - registers
     - ``STATUS`` engine busy while a job is in the engine, waiting for its grant or holding its
       result, and while beats are owed after an abort
     - ``err_abort_slow``, ``err_flush_queue``, ``err_stale_burst``, ``lock_slots``
     - ``c_take_waits_for_beats``
   * - registers
     - ``PSLVERR`` on an unmapped address, in the register space and past both windows
     - ``lock_slots``, ``apb_read_timing``
     - ``c_apb_decode_error``, ``c_apb_read_error_after_wait``
   * - registers
     - ``PSLVERR`` on a locked layout register, descriptor word and tone-map slot, write and read
     - ``lock_slots``, ``lock_load_ppdu``, ``lock_swap_cycle``, ``apb_read_timing``
     - ``c_apb_locked_layout``, ``c_apb_locked_descriptor``, ``c_apb_locked_map_write``,
       ``c_apb_locked_map_read``, ``c_apb_read_map_locked``
   * - registers
     - A layout that only the ``USER_CFG`` of users beyond the user count of a queued job names is
       not locked, and the job runs without reading it
     - ``cover_layout_unused_user``, with writes while the job is queued, waits for its grant and
       runs, and refused writes to the layouts of its own users at the same time
     - ``c_layout_write_unused_user``
   * - registers
     - ``PSLVERR`` and ``BAD_ENTRY`` on an invalid descriptor entry, word unchanged
     - ``cover_registers``
     - ``c_apb_bad_entry``
   * - registers
     - Doorbell refused with the queue full, ``DOORBELL_FULL``
     - ``err_flush_queue``
     - ``c_doorbell_refused``
   * - registers
     - A doorbell in the cycle of a take still finds the queue full, and one in the next cycle is
       queued
     - ``cover_doorbell_at_take``, with the doorbell swept from 3 cycles before to 3 cycles after
       the take of a queued job, one offset a round
     - ``c_doorbell_at_take``
   * - registers
     - Every APB transfer takes exactly the wait states of its class: none on a write, one on a
       read of a register, an unmapped address or a locked tone-map slot, and three on a read of a
       descriptor entry or an unlocked slot, also while a job runs
     - every case (firmware and port checker), ``apb_read_timing``, ``lock_slots``,
       ``cover_table_read_busy`` (descriptor reads during an eight-user job)
     - ``c_apb_read_register``, ``c_apb_read_unmapped``, ``c_apb_read_map_locked``,
       ``c_apb_read_descriptor``, ``c_apb_read_map``, ``c_table_read_wait``,
       ``c_table_read_during_job``, ``c_apb_read_map_during_job``
   * - registers
     - A read returns the value of the first cycle of its access phase, where its lock is also
       judged: ``COUNT_MUTED`` and ``PPDU_MUTED`` read while a muted PPDU starts in every cycle,
       ``STATUS`` read with its first access cycle one cycle before, in and one cycle after the
       result push of a failing job, ``RESULT_INFO`` and ``IRQ_STATUS`` in the push cycle, and the
       job's tone-map slot in the push cycle, still locked, and in the cycle after it
     - ``apb_read_timing``
     - ``c_apb_read_count_in_wait``, ``c_apb_read_push_in_wait``
   * - registers
     - Reads back to back and a write right after a read, ``PRDATA`` zero in every cycle without a
       read that completes without ``PSLVERR``, ``PSLVERR`` only with ``PREADY``, and the request
       held until ``PREADY``
     - ``apb_read_timing``, every case (port checker)
     - ``c_apb_read_back_to_back``, ``c_apb_write_after_read``
   * - registers
     - A counter cleared in the cycle of an event reads 1, and a fault bit set and cleared in
       one cycle stays set
     - ``cover_registers``, with writes in the cycle after a muted PPDU start and after the
       response of a refused vector
     - ``c_counter_clear_at_event``, ``c_fault_clear_at_event``
   * - registers
     - Counter saturation at 2^32 - 1
     - none yet (it takes 2^32 events in simulation)
     - line and branch of czf_regs
   * - registers
     - ``irq`` is the registered OR of ``IRQ_STATUS`` and ``IRQ_ENABLE``
     - every case (``wait_irq``)
     - ``c_irq_raised``
   * - jobs
     - Four-entry job queue in order, flush marks, four-entry result FIFO in order
     - ``err_flush_queue``, ``err_stale_burst``; proofs ``czf_regs_job_order``,
       ``czf_regs_job_full``, ``czf_regs_job_bound``, ``czf_regs_result_order``,
       ``czf_regs_result_bound``
     - ``cg_queue.jobs``, ``cg_queue.results``
   * - jobs
     - A result waits for a free FIFO entry, and a take waits for owed beats
     - ``err_stale_burst``, ``err_flush_queue``, ``err_abort_slow``
     - ``c_result_after_full``, ``c_take_waits_for_beats``
   * - jobs
     - Dispatch checks in priority order: ``BAD_MODE``, ``BAD_LAYOUT`` (including field widths
       above ``GROUP_BITS`` and header or group bits above 1,024), ``SHORT_REPORT``, ``STALE``, each
       pushed ``CHECK_LAT`` after the take
     - ``err_bad_mode``, ``err_bad_layout``, ``err_short_report``, ``err_stale_job``,
       ``err_stale_burst``
     - ``cg_result.status``
   * - jobs
     - Grant only onto an ``EMPTY`` or ``USED`` shadow that no vector names, and not within
       ``L`` cycles of a swap
     - ``jobs_back_to_back``, ``txv_race_before8`` to ``txv_race_after8``; proof
       ``czf_seq_grant``
     - ``c_grant_wait_ready``, ``c_grant_wait_named``, ``c_grant_wait_swap``
   * - jobs
     - Job time equals the formula for AXI latencies up to 256 cycles (use case 2, invariant)
     - ``job_u8s1_g1``, ``job_u8s1_g5``, ``job_u8s1_g1024``, ``job_u2s4_g1``, ``job_u2s4_g5``,
       ``job_u2s4_g1024``, ``job_u4s2_g1``, ``job_u4s2_g2``, ``job_u4s2_g3``, ``job_u4s2_g5``,
       ``job_u4s2_g1023``, ``job_u4s2_g1024``, ``job_u1s1_g64``, ``job_su_g100``,
       ``report_4k_boundary``
     - ``cg_job.groups``
   * - jobs
     - Skip fields ahead of the first user's first angle leave the job time at the formula, at
       K = 1, 4 and 8, each beside the same job with the skip fields after its angles
     - ``job_skips_ahead``
     - ``cg_job.groups``
   * - jobs
     - A slot skipped for want of report data shifts the grid by ``P``
     - ``mem_slow_slots``, ``err_abort_slow``
     - ``c_slot_skipped``
   * - jobs
     - Every mode: K of 1 to 8, 1 to 8 users, 1 to 8 antennas, every FFT size and grouping, SU
       and Frobenius
     - the ``job_*`` cases, ``ppdu_random_200``, ``ppdu_mode_switch`` and the error cases
     - ``cg_job.streams``, ``cg_job.users``, ``cg_job.antennas``, ``cg_job.nfft``,
       ``cg_job.grouping``, ``cg_job.single_user``, ``cg_job.frobenius``
   * - jobs
     - One stream on eight antennas (corner case)
     - ``job_u1s1_g64``
     - ``c_one_stream_eight_antennas``
   * - jobs
     - Layouts outside the job-time conditions get equal report shares, exact weights and the
       formula plus ``P`` for each skipped slot, also at the 4 KB boundary with reads at the
       256-cycle limit
     - ``mem_equal_shares``
     - line and branch of czf_rdma_plan
   * - AXI
     - Bursts of at most 16 beats that never cross 4 KB, eight reads outstanding, ``RREADY``
       high while a read is outstanding, ``ARREADY`` delays
     - ``report_4k_boundary`` and every job case (port checker and memory model)
     - ``c_read_to_4k_boundary``, ``c_reads_eight``, ``c_read_address_wait``
   * - AXI
     - SLVERR and DECERR end the job with ``AXI_ERROR``, the shadow ``EMPTY``, the next job
       exact (use case 5)
     - ``err_slverr_mid_job``, ``err_decerr_last_beat``
     - ``c_read_slverr``, ``c_read_decerr``, ``c_axi_error_running``
   * - abort
     - ``ABORT`` of a running job, owed beats drained, then the next job exact (use case 5)
     - ``err_abort_slow``
     - ``c_abort_running``
   * - abort
     - Abort in the check, in the grant cycle, in the cycle of the last word write, with an
       error beat in the same cycle, and with no job running
     - ``cover_abort_edges`` in the checks, in the grant cycle, in the last write and with no job
       running; ``cover_abort_error_sweep`` with the abort swept from 2 cycles before to 2 cycles
       after an error beat that the memory gives on a cycle the firmware knows
     - ``c_abort_checking``, ``c_abort_at_grant``, ``c_abort_at_last_write``,
       ``c_abort_with_error``, ``c_abort_ignored``
   * - abort
     - ``ABORT`` while czf_wprod takes the X rows of a group, then the next job exact
     - ``cover_abort_x_rows``, with the abort swept from the cycle before X row 0 of group 3 to the
       cycle after row 7 (K = 8), one offset a round. Each round checks the aborted result, a PPDU
       on the active bank, and the time and weights of the next job
     - ``c_abort_x_rows``, ``cg_abort.x_row``
   * - abort
     - ``ABORT`` in the take cycle, alone and with ``FLUSH``, of a sounding job, a selection job
       and a flushed head, each ending ``ABORTED`` ``ERR_LAT`` after the write with no read and no
       bank change, and ``FLUSH`` alone in the take cycle, which leaves the taken job running
     - ``take_abort``, ``take_abort_flush``, ``take_flush``, ``take_abort_sel``,
       ``take_abort_flushed``, and ``take_abort_sweep`` with the abort from 3 cycles before to 3
       cycles after the take, one offset a round
     - ``c_abort_at_take``, ``c_abort_at_flushed_take``
   * - abort
     - Jobs cut by an abort one or two cycles before the last write, before a group slot and
       between the two half-words of a word, by an error beat that completes a selection pass, by
       a flush of a queued selection job and by a reset while layouts are locked, each exact at
       the ports with every bound checker on
     - ``cut_abort_last_write``, ``cut_abort_slot``, ``cut_abort_half_words``,
       ``cut_sel_error_pass``, ``cut_flush_sel_queued``, ``cut_reset_locked``, and the sweeps
       ``cut_sweep_abort``, ``cut_sweep_error``, ``cut_sweep_flush`` and ``cut_sweep_reset`` around
       the take, the grant, the header step, the slots, both half-words, the last write, the push
       and the ends of selection passes
     - ``c_abort_running``, ``c_axi_error_running``, ``c_flush_queued``
   * - abort
     - ``FLUSH`` of queued jobs, each ending ``ABORTED``, and a doorbell after it
     - ``err_flush_queue``
     - ``c_flush_queued``, ``c_flushed_take``
   * - results
     - Status, tag, bank, singular count, saturation count, cycle counts and slot delay of
       every result, with bank 0 for a job that never got a grant
     - every job and error case
     - ``cg_result.status``
   * - results
     - A word of 16 antennas and 8 streams counts up to 256 saturated parts in
       ``RESULT_WEIGHT_SAT`` and raises ``WEIGHT_SAT``
     - ``f16_weight_sat_144`` (12 antennas, six streams), ``f16_weight_sat_256`` (every part of
       the word), and the two czf_wprod unit vectors of the same jobs
     - ``c_word_sat_past_255``
   * - results
     - Float overflow in a job sets the result's overflow bit
     - ``cover_registers``
     - ``c_result_overflow``
   * - numerics
     - Float add, multiply, reciprocal and reciprocal square root, complex products and the
       eight-term tree
     - czf_arith unit testbench
     - line and branch of ``rtl/arith``
   * - numerics
     - Angle decoding, the sine table and the reconstruction of V
     - czf_givens unit testbench and every job case
     - line and branch of czf_unpack, czf_givens and czf_sincos_rom
   * - numerics
     - Reconstructed V orthonormal within 2^-10 (invariant)
     - model self-test ``test_bit_true_v``, with the RTL equal to the model in the czf_givens
       unit testbench
     - line and branch of czf_givens
   * - numerics
     - Gauss-Jordan with the pivot threshold, matched-filter weights for a flagged group
     - czf_gj unit testbench, ``err_singular_g250``, ``job_u4s2_g1024``
     - ``c_group_singular``
   * - numerics
     - Two users with identical V and λ = 0 (corner case)
     - ``err_singular_g250``, the ``job_u4s2_*`` cases
     - ``c_group_singular``
   * - numerics
     - W, residual correction, per-stream and Frobenius normalization, gain, Q1.11 rounding
       with saturation counts
     - every job case through its probe PPDU
     - ``c_weight_saturated``, ``cg_job.frobenius``
   * - numerics
     - Every weight word and saturation count of czf_wprod on its exact cycle, for K and Nt from
       1 to 8, per-stream and Frobenius, λ = 0 and λ > 0, gains that saturate, matched-filter
       groups and SU jobs, with groups at the shortest period P and skipped slots
     - czf_wprod unit testbench
     - none
   * - numerics
     - Float overflow of each source of czf_wprod (W product, residual, correction, the powers,
       norms, root and gain, and the scaling), each group raising one source, with
       ``wprod_overflow`` low before the cycle of the unit note and high from it, and low when a
       flush comes before that cycle
     - czf_wprod unit testbench, ten overflow groups and eight of them flushed
     - none
   * - abort
     - A flush in the middle of a group drops every group in flight, and the next job's words are
       exact
     - czf_wprod unit testbench
     - none
   * - selection
     - Chosen users, streams, order, overflow bit and stop reason of czf_sel equal to the
       selection model, with ``done`` on the cycle of the step times, for C from 1 to 32, S from 1
       to 16, every ``U_LIMIT`` and ``K_LIMIT``, with and without SNR weighting
     - czf_sel unit testbench
     - none
   * - selection
     - Nearly collinear candidates, exact twins, a four-stream candidate that repeats a chosen
       stream, residuals at the q floor, ties and cut ties, every stop condition
     - czf_sel unit testbench, directed jobs
     - none
   * - selection
     - ``pass_stored`` exactly 3 cycles after the last sample group's last column, and rows taken
       only from the sample groups
     - czf_sel unit testbench
     - none
   * - abort
     - A flush or a reset of czf_sel in a pass and in the iterations gives no ``pass_stored`` and
       no ``done``, and the next job is exact
     - czf_sel unit testbench
     - none
   * - numerics
     - Inter-stream leakage below -40 dB at the 99th percentile (use case 3)
     - ``make accuracy`` on the model, ``make accuracy-rtl`` on the RTL's weights of the same
       10,000 groups
     - none
   * - banks
     - Bank states and their transitions for both banks
     - every job case, ``lock_slots``, the error cases
     - ``cg_bank.bank0_step``, ``cg_bank.bank1_step``, ``cg_bank.active``
   * - banks
     - ``RELEASE`` empties a bank, is ignored for an active, ``WRITING`` or named bank, and is
       ignored when a grant takes the shadow in the same cycle
     - ``lock_slots``, ``cover_bank_release``
     - ``c_release_done``, ``c_release_ignored``, ``c_release_at_grant``
   * - TX vectors
     - Every response code in priority order, answered ``TXV_LAT`` cycles later
     - ``txv_refused``, ``err_stale_txv``, ``txv_pending_two``, ``txv_race_before8`` to
       ``txv_race_after8``; proof ``czf_seq_response``
     - ``cg_txv.code``
   * - TX vectors
     - A vector naming a bank whose job is still running is refused ``BUSY`` (corner case)
     - ``txv_race_after1`` to ``txv_race_after8``, ``jobs_back_to_back``
     - ``cg_txv.code``
   * - TX vectors
     - A vector whose job ends in the check cycle is judged on the finished bank, and one whose
       job ends in the response cycle is refused ``BUSY``
     - ``cover_txv_job_end``, with responses 0 to 3 cycles after the last weight write
     - ``c_txv_job_end_at_check``, ``c_txv_job_end_at_response``
   * - TX vectors
     - One vector every cycle
     - proof ``czf_seq_response`` only (the MAC model presents at most one vector every other
       cycle)
     - none
   * - TX vectors
     - Two pending vectors, ``FULL`` on a third, ``CANCEL_COMMIT``
     - ``txv_pending_two``, ``txv_commit_same_cycle``
     - ``cg_bank.pending``, ``c_cancel_commit``
   * - commit
     - The PPDU start takes the head as it stood, and a vector accepted in that cycle does not
       serve it (corner case)
     - ``txv_commit_same_cycle``, ``ppdu_muted``
     - ``c_txv_accept_at_ppdu_start``, ``cg_commit.pending``
   * - commit
     - In one cycle the PPDU start takes the head, ``CANCEL_COMMIT`` empties the rest, and then
       an accepted vector is appended
     - ``cover_cancel_reset``
     - ``c_cancel_at_commit``, ``c_cancel_at_accept``
   * - commit
     - Commit with and without a swap, and a PPDU never mixes banks (invariant)
     - every PPDU case, ``ppdu_random_200``; proofs ``czf_seq_tone_bank``,
       ``czf_seq_tone_commit``
     - ``cg_commit.swap``
   * - commit
     - A refused vector leaves the pending queue and the active bank unchanged (invariant)
     - ``txv_refused``; proof ``czf_seq_refused``
     - ``cg_txv.code``
   * - commit
     - A PPDU start with no pending vector mutes the PPDU
     - ``ppdu_muted``, ``txv_pending_two``, ``txv_commit_same_cycle``
     - ``c_ppdu_muted``, ``c_tone_muted``
   * - commit
     - Tone-map slot locks, including the ``L`` cycles after a commit
     - ``lock_slots`` (also a job waiting for its grant), ``lock_load_ppdu``, ``lock_swap_cycle``
     - ``c_apb_locked_map_write``, ``c_apb_locked_map_read``
   * - tones
     - Every tone leaves exactly ``L`` cycles after it enters, bit-exact, one tone a cycle
       (use case 1, invariant)
     - every case (IFFT sink), ``ppdu_random_200`` for 200 random PPDUs
     - ``c_tone_weighted``, ``cg_txv.users``, ``cg_txv.nfft``
   * - tones
     - A gap at the input inside a PPDU is the same gap at the output
     - ``cover_modes_gap``
     - ``c_tone_gap``
   * - tones
     - Tones out of range, unoccupied, or of a group at or above Ngroups give zero data
     - ``ppdu_muted``, ``ppdu_random_200``, the probe PPDUs of the job cases
     - ``c_tone_range``, ``c_tone_unoccupied``, ``c_tone_beyond_groups``
   * - tones
     - Rounding and ``TONE_SHIFT``, including a shift of 0, and output saturation
     - the ``job_u2s4_*`` and ``job_u4s2_*`` cases
     - ``cg_commit.shift``, ``c_tone_sat``
   * - tones
     - A PPDU-start marker on a cycle without ``s_axis_tvalid`` is ignored
     - every case (idle inputs carry random values)
     - ``c_ppdu_start_without_tone``
   * - tones
     - Mode switches between PPDUs at the minimum gap with no change in ``L`` (use case 4)
     - ``ppdu_mode_switch``
     - ``cg_commit.swap``
   * - interpolation
     - Each real part of a tone's weight is ``w0 + ((α(w1 - w0) + 128) >>> 8)``, between ``w0`` and
       ``w1``, and the tone is bit-exact ``L`` cycles after it enters
     - model self-tests against exact fractions over every α and corner words;
       ``ppdu_random_alpha_200``, ``ppdu_mode_switch_alpha``, ``interp_alpha_1_255``,
       ``interp_extremes``, ``interp_groups_even_odd``, ``interp_ng1``
     - ``c_interp_even``, ``c_interp_odd``
   * - interpolation
     - With α = 0 the tone equals the release 1.0 tone path, whatever the word of group ``g + 1``
     - model self-test against the release 1.0 product; ``interp_alpha0_plain``, the plain maps of
       ``ppdu_random_alpha_200`` and every release 1.0 case
     - ``c_interp_zero_even``, ``c_interp_zero_odd``
   * - interpolation
     - α is taken as 0 when ``g + 1`` is at or above Ngroups, with nothing flagged, and
       ``g`` = 1,023 does not wrap to group 0
     - model self-tests of the last group and of ``g`` = 1,023 with Ngroups 1,024 and 1,023;
       ``interp_last_group``, ``ppdu_random_alpha_200``
     - ``c_interp_last_forced``, ``c_interp_group_1023``
   * - interpolation
     - A word that no job wrote never reaches the arithmetic: a one-group job and the group after
       the last of a short job (finding 21)
     - ``interp_unwritten_next``, ``ppdu_mode_switch_alpha``, ``ppdu_random_alpha_200``,
       ``reset_mid_ppdu_alpha``
     - ``c_interp_last_forced``
   * - interpolation
     - Unoccupied tones, tones past Ngroups and tones out of range give zero data whatever
       their α
     - ``ppdu_random_alpha_200``, ``ppdu_mode_switch_alpha``, ``reset_mid_ppdu_alpha``,
       ``interp_alpha_1_255``
     - ``c_interp_zeroed_forced``
   * - interpolation
     - Mode switches at the minimum gap from an interpolated map to a plain one and back
       (use case 4)
     - ``ppdu_mode_switch_alpha``
     - ``cg_commit.swap``
   * - interpolation
     - Reset in the middle of a PPDU on an interpolated map mutes the rest on time, the map keeps
       its α, and the next job's PPDUs on an interpolated map are exact
     - ``reset_mid_ppdu_alpha``
     - ``c_reset_mid_ppdu``
   * - registers
     - A tone-map entry stores group (9:0), occupied (11) and α (23:16) in every slot, and the
       reserved bits 10, 15:12 and 31:24 read as zero (finding 24)
     - ``tmap_readback``, ``interp_alpha0_plain``; model self-test of the stored bits
     - line and branch of czf_regs_tables
   * - registers
     - A plain map written with ones in the reserved bits gives the plain result (finding 24)
     - ``tmap_readback``, ``ppdu_random_alpha_200``, ``interp_alpha0_plain``
     - ``c_interp_zero_even``, ``c_interp_zero_odd``
   * - MMSE
     - Each row of G and of the residual takes its own ``λ_k = mul(JOB_LAMBDA, SNR_LIN[c_k])``, and
       the weights are bit-exact, with one code for a user of several streams and one code a stream
     - ``mmse_snr_modes``, ``mmse_random_16``, ``mmse_alternate_banks``, ``mmse_u8s1_g1024_4k``
     - ``cg_snr.mode``, ``cg_snr.count``, ``c_snr_user_shared``, ``c_snr_stream_several``,
       ``cg_job.mmse``
   * - MMSE
     - Codes on the first and the last bits of a header, at an unaligned position and at the end
       of a 1,024-bit header
     - ``mmse_snr_modes``, ``mmse_bad_layout``, ``mmse_random_16``
     - ``c_snr_header_start``, ``c_snr_header_end``
   * - MMSE
     - Every entry of the SNR_LIN table equals the model's value, and each of the 256 codes reaches
       the diagonal and the residual of a job with bit-exact weights
     - model self-test ``test_snr_lin_table_of_the_rtl`` (the table file against the model),
       ``mmse_snr_table`` (32 jobs of eight codes each)
     - line coverage of czf_snr_rom
   * - MMSE
     - Codes -128 and 127, and users of -10 dB and 53.75 dB in one job
     - ``mmse_snr_modes``, ``mmse_lambda_range``, ``mmse_random_16``
     - ``c_snr_code_min``, ``c_snr_code_max``
   * - MMSE
     - A conversion above the float range saturates and sets the float-overflow bit, and one below
       it gives +0
     - ``mmse_lambda_range``, with ``JOB_LAMBDA`` of 2^127 and of 2^-110 on codes -128 and 127
     - ``c_lambda_saturated``, ``c_lambda_flushed``, ``c_result_overflow``
   * - MMSE
     - With the MMSE bit clear every ``λ_k`` is ``JOB_LAMBDA``, also at the largest float, and an
       MMSE job with ``JOB_LAMBDA`` = 0 writes exactly the words of a fixed job with λ = 0
     - ``mmse_alternate_banks``, ``mmse_lambda_range``; the case generator also compares the
       model's words of the two jobs
     - ``cg_job.mmse``
   * - MMSE
     - Two users with identical V are not flagged at low SNR and are flagged at high SNR
     - ``mmse_snr_modes``, one pair at -10 dB and one at 53.75 dB in one job
     - ``c_group_singular``
   * - MMSE
     - ``BAD_LAYOUT`` for an MMSE job whose user has SNR mode 0 or 3, codes past its header in
       either mode, or no header, pushed ``CHECK_LAT`` after the take, after ``BAD_MODE`` and before
       ``SHORT_REPORT``; an SU job with the MMSE bit and no SNR fields, a fixed job with invalid SNR
       fields and a bad layout named past the user count are accepted
     - ``mmse_bad_layout``
     - ``cg_result.status``, ``c_header_single_user``
   * - MMSE
     - Every job that passes its checks takes the header step, and the λ register is loaded in both
       modes and read live, so no job takes the λ of the job before (finding 19)
     - ``mmse_alternate_banks`` (MMSE, fixed, ``JOB_LAMBDA`` = 0 and another K in turn on the two
       banks), ``mmse_random_16``, ``mmse_header_abort``, ``mmse_header_error``; the stability
       assertion of the λ register in every case
     - ``c_header_fixed_job``, ``c_lambda_fixed_after_mmse``, ``c_lambda_mmse_after_fixed``
   * - MMSE
     - The header step waits for group 0 in every user's buffer and ends before group 0's slot in
       the worst mode, with the codes in the second burst of every report and every read at the
       256-cycle limit, so the job time equals the formula (finding 17)
     - ``mmse_u8s1_g1024_4k``
     - ``c_header_late``
   * - MMSE
     - With a memory slower than its contract, group 0's slot is also skipped while the header step
       has not finished, and each such slot is counted (finding 18)
     - ``mmse_header_slow``, with the beat that completes group 0 swept around the window of the
       specification (section Flow) for one user and for eight; ``mem_slow_slots``,
       ``err_abort_slow``
     - ``c_header_slot_skipped``, ``c_header_after_slot``, ``c_slot_skipped``
   * - MMSE
     - ``ABORT``, SLVERR and reset while the header step runs, each followed by an exact job
     - ``mmse_header_abort`` and ``mmse_header_error``, with the report beats given on known cycles
       and the abort or error beat swept over the header step, one offset a round
     - ``c_header_abort``, ``c_header_error``, ``c_header_reset``
   * - MMSE
     - Codes in even and odd report beats, across beat boundaries and in 1,024-bit headers, with
       reports at both parities of a 32-byte row, so that the two halves of a 256-bit buffer read
       differ where the codes sit
     - ``mmse_header_halves``
     - ``c_snr_stream_several``
   * - limits
     - With limits that no group reaches, a limited job writes the words of the same job without
       the limit bit and ``RESULT_LIMITED`` is 0, also for Frobenius at unit gain with the reset
       limits and with m just below 1.0
     - ``limit_never_binds``; the case generator also compares the model's words of the two jobs
     - ``c_limit_group_unlimited``
   * - limits
     - One tight antenna limits every group through that antenna's own row, at K = 1 (SU, and one
       stream on eight antennas), 2, 4 and 8 (finding 20)
     - ``limit_tight_antenna``
     - ``cg_limit.ring``, ``c_limit_su``, ``c_limit_group_limited``
   * - limits
     - Limits are taken by physical antenna, with a different limit on each chain of mask 0xA5
     - ``limit_sparse_mask``; the generator checks that limits taken by active index give other
       words
     - ``c_limit_zero_outside_mask``
   * - limits
     - Groups flagged singular, MMSE with Frobenius and per-stream normalization, under limits
     - ``limit_singular_mmse``, ``mmse_random_16``, ``limit_random_16``
     - ``c_limit_frobenius``, ``c_limit_mmse``
   * - limits
     - A group whose m is exactly 1.0 is not limited, and one whose m is the next float above it
       is
     - ``limit_m_one``
     - ``c_limit_m_one``
   * - limits
     - ``BAD_MODE`` for a negative, zero or zero-exponent limit on an antenna of the mask,
       ``CHECK_LAT`` after the take; the same limits with the limit bit clear, and non-positive
       limits outside the mask, are accepted (finding 21)
     - ``limit_bad_mode``
     - ``cg_limit.refusal``, ``c_limit_zero_outside_mask``, ``cg_result.status``
   * - limits
     - The step raises no float overflow with limits whose reciprocal is +0, with a zero gain, or
       from zero limits outside the mask (finding 21)
     - ``limit_overflow_clear``, ``limit_bad_mode``
     - none (the float-overflow bit is read clear in every result)
   * - limits
     - r overflows with the smallest positive limit and a gain of 4, from r alone, and not with a
       gain of 2 (finding 23)
     - ``limit_overflow_r``
     - ``c_limit_overflow``
   * - limits
     - Every stored word of a limited job meets the bound on stored words, and the row that gives
       m in a limited group the lower bound
     - the case generator, on the model's words of every limited job of every case, which the RTL
       must equal bit for bit
     - none
   * - limits
     - The limited groups and m of the model equal those of the limit step computed again from
       the specification on the model's W and scales
     - the case generator, for every limited job of every case
     - none
   * - limits
     - Every interpolated weight of a limited bank meets the looser bound of interpolated tones
       (finding 22)
     - ``limit_interp``, ``limit_random_16`` (checked by the generator on every tone of the maps)
     - ``c_limit_interp``
   * - limits
     - Jobs alternating limited and unlimited on the two banks, so that no job takes the limits or
       the limit bit of the job before
     - ``limit_alternate_banks``, ``limit_random_16``, ``mmse_random_16``
     - ``c_limit_group_limited``, ``c_limit_group_unlimited``
   * - limits
     - Abort, SLVERR and reset in a limited job, each followed by an exact limited job; the
       aborted job's ``RESULT_LIMITED`` counts its limited words written before the abort, and
       every ``JOB_ANT_LIMIT`` reads 1.0 after the reset
     - ``limit_recovery``
     - ``c_limit_abort``, ``c_limit_error``, ``c_reset_mid_job``
   * - limits
     - The job time of the worst mode with the limit bit set equals the formula
     - ``limit_u8s1_g1024``
     - ``cg_job.groups``
   * - registers
     - ``JOB_ANT_LIMIT`` reads back as written, 1.0 after reset, and ``RESULT_LIMITED`` is read
       with every result and reads 0 with the FIFO empty
     - ``apb_read_timing``, ``limit_bad_mode``, ``limit_recovery``, every job case
     - line and branch of czf_regs
   * - selection
     - Candidates pack into passes in index order, at most eight candidates and eight streams a
       pass: one candidate, one pass of eight, 32 one-stream candidates in four passes, mixed
       streams packed unevenly, and the six passes of the worst packing
     - ``sel_one_candidate``, ``sel_one_pass``, ``sel_four_passes``, ``sel_mixed_nc``,
       ``sel_six_passes``, ``sel_random_16``
     - ``cg_sel.passes``
   * - selection
     - A pass may hold more streams than Nt (eight one-stream candidates at Nt = 2)
     - ``sel_k_above_nt``, ``sel_random_16``
     - ``cg_sel.passes``
   * - selection
     - The rule bit for bit: orthogonal candidates all chosen and none dropped, an exact twin
       dropped, a four-stream candidate dropped by the one stream that repeats a chosen
       candidate, the largest ``SEL_ALPHA2`` below 1.0 accepted and 1.0 refused, and a twin dropped
       by its residual below 2^-20 of its ``E0`` after earlier choices took most of its energy
     - ``sel_rule_drops``; the generator checks each condition on the model's trace
     - ``c_sel_drop``, ``c_sel_drop_partial``
   * - selection
     - The argmax takes the lowest index among equal ``cut(M)``, for exact twins and for metrics
       that differ only in the cleared fraction bits, where the later candidate's metric is the
       larger
     - ``sel_rule_ties``; the generator also checks every argmax of every selection case against
       the metrics of the model's trace
     - ``c_sel_tie``, ``c_sel_cut_tie``
   * - selection
     - A residual below 2^-20 gives q = +0 for its sample, and the job goes on
     - ``sel_rule_floor``
     - ``c_sel_floor``
   * - selection
     - Every stop condition: no candidate active at an argmax, the metric at or below
       ``SEL_MIN_METRIC`` (also -0, taken as 0), ``U_LIMIT`` users chosen, and no candidate active
       after a choice; a job can end ``OK`` with no user chosen
     - ``sel_stops``, ``sel_one_candidate``, ``sel_random_16``
     - ``cg_sel.stop``
   * - selection
     - SNR weighting from ``JOB_SEL`` with the ``JOB_MODE`` MMSE bit clear, with codes that
       reverse the choice of unit weights; the MMSE bit and the other ignored fields of
       ``JOB_MODE`` change nothing
     - ``sel_snr_weight``, ``sel_random_16``
     - ``c_sel_snr``
   * - selection
     - Every ``BAD_MODE`` and ``BAD_LAYOUT`` cause of a selection job, ``SHORT_REPORT`` judged on
       the groups up to the last sample, ``STALE`` and their priority, each pushed
       ``SEL_CHECK_LAT`` after the take; the same conditions past C or past S are accepted
     - ``sel_checks``
     - ``cg_result.status``
   * - selection
     - ``BAD_LAYOUT`` from the fields of a pass that is not the job's last, the first of two and
       the middle of three, each one field pair over its ``P`` while the other passes fit and pushed
       ``SEL_CHECK_LAT`` after the take; the same candidates with the field pairs of every pass
       equal to its ``P``, odd field counts among them, are accepted and exact
     - ``sel_pass_fields``
     - ``cg_result.status``
   * - selection
     - Job time: ``T_sel`` and both cycle counts of every selection job that finds the engine
       idle, also with every read at the memory contract's latency limit and reports far longer
       than the last sample group, and for the worst size (32 candidates, 16 samples, the last at
       group 1,023)
     - every ``sel_*`` case, ``sel_latency_limit``, ``sel_u32_g1024``
     - ``cg_sel.passes``
   * - selection
     - With a memory slower than its contract, each skipped slot adds the P of its own pass, and
       ``RESULT_SLOT_DELAY`` counts the slots of every pass
     - ``sel_slow_slots``, with every report beat given on a known cycle, skipping 2 and 1, then 0
       and 3, slots in passes of K = 8 and 3
     - ``c_slot_skipped``
   * - selection
     - The selection table and the layouts of candidates 0 to C - 1 refuse writes while a
       selection job is queued and while it runs, and are read at any time; the tone-map slot and
       user layouts of the staging registers stay free
     - ``sel_locks``
     - ``c_sel_table_locked``, ``c_apb_locked_layout``, ``c_apb_locked_descriptor``
   * - selection
     - A selection job needs no grant and leaves both bank states unchanged when it ends ``OK``,
       with an error beat in its second pass and by an abort in a pass and in its iterations; the
       banks then serve PPDUs
     - ``sel_banks``
     - ``c_sel_bank_ready``, ``c_sel_flush_pass``, ``c_sel_flush_iterate``
   * - selection
     - Reset in a pass and in the iterations returns the selection table to its reset values, and
       the selection and weight jobs after it are exact
     - ``sel_reset``
     - ``c_sel_reset_pass``, ``c_sel_reset_iterate``, ``c_reset_mid_job``
   * - selection
     - Selection and weight jobs alternate in the queue, and the weights are those of the weight
       jobs alone
     - ``sel_alternate``, ``sel_locks``, ``sel_banks``
     - ``cg_queue.jobs``
   * - chains
     - A job on any eight of the 16 antennas places active row ``a`` at the ``a``-th set bit of its
       mask, over both halves (antennas 4 to 11) and in the upper half alone (8 to 15, with
       ``JOB_MODE`` bits 7:0 at zero), and probe, random and subset PPDUs are bit-exact on all 16
       outputs with the antennas outside the mask at zero
     - ``wide_mask_spread``, ``wide_mask_upper``, ``wide_job_u8s1_g1024_spread``
     - ``c_bank_upper_half``, ``c_ppdu_spread_mask``
   * - chains
     - The worst job (eight one-stream users, 1,024 groups) on the spread mask 0xAA55 keeps the job
       time of the formula
     - ``wide_job_u8s1_g1024_spread``
     - ``cg_job.groups``
   * - chains
     - A TX vector whose mask equals its bank's in bits 7:0 and differs in bits 15:8 is refused
       ``MODE``, for upper bits cleared, changed and added, and leaves the pending queue and the
       active bank unchanged
     - ``wide_txv_mode_upper``
     - ``c_txv_mode_upper``
   * - chains
     - While ``SOUND_ANT_MAX`` is 8, a job of more than 8 antennas is refused ``BAD_MODE``
       ``CHECK_LAT`` after the take, and a selection job of more than 8 antennas likewise. Once it is
       16, the same cases run jobs of 9 and 16 antennas exact and keep the refusals that stay: nine
       streams on 16 antennas, K above Nt, a zero limit on an upper antenna of the mask, and a
       selection job with ``SEL_ALPHA2`` of 1.0 or the SU bit
     - ``wide_bad_mode_nt``, ``wide_sel_bad_mode_nt``
     - ``c_job_nt_refused``, ``c_sel_nt_refused``
   * - chains
     - A bank written by a job on antennas 8 to 15 and rewritten by one on antennas 0 to 7 holds the
       second job's words alone. The upper rows reach the outputs only through the PPDU's mask, so
       the case cannot tell a half-word left unwritten from one that is masked
     - ``wide_bank_rewrite``
     - ``c_bank_upper_half``
   * - chains
     - Interpolation blends all 256 parts of a tone's weight on spread masks
     - ``wide_interp_spread``
     - ``c_ppdu_spread_mask``, ``c_interp_even``, ``c_interp_odd``
   * - limits
     - Limits are taken by physical antenna 8 to 15: a tight upper antenna limits every group at
       K = 1 and K = 8 on channels drawn from fixed seeds, so every case seed limits the same rows,
       non-positive limits of upper antennas outside the mask are accepted, and a zero limit on an
       upper antenna of the mask is refused ``BAD_MODE``
     - ``wide_limit_upper``
     - ``c_limit_group_limited``, ``c_limit_zero_outside_mask``
   * - registers
     - A layout of more than 64 entries, with angles in the second descriptor window, fills the
       field pairs of its period and runs exact at the formula's time; one pair more is refused
       ``BAD_LAYOUT``. The second window is locked with the layout and read at any time
     - ``wide_layout_long``
     - ``c_desc_high_write``, ``c_desc_high_read``, ``c_desc_high_locked``
   * - registers
     - The write check on the 4-bit row: φ of row 14 accepted and of row 15 refused, ψ of row 15
       accepted and with row equal to col refused, the width limits, in both windows and both
       halves of a word; ``LAYOUT_CFG`` keeps a count of 8 bits; a release 1.x layout reads back
       unchanged and runs exact
     - ``wide_desc_entries``
     - ``c_apb_bad_entry``, ``c_desc_high_write``
   * - registers
     - ``VERSION``, ``JOB_ANT_HI`` and the limits of antennas 8 to 15 at their reset values and read
       back, the addresses beside them unmapped, and the doorbell's copy kept by a running job when
       they are rewritten
     - ``wide_registers``
     - line and branch of czf_regs
   * - reset
     - A reset while a limited job runs, with ``JOB_ANT_HI`` and all 16 limits staged away from
       their reset values, returns ``JOB_MODE`` and ``JOB_ANT_HI`` to 0 and every limit to 1.0. A job
       on antennas 0 to 5 staged without a ``JOB_ANT_HI`` write is then exact, and so is a limited
       job on antennas 4 to 11 staged without any limit write, which the reset limits of 1.0 limit
       through rows of antennas 8 to 11
     - ``wide_reset_staging``
     - ``c_reset_upper_staged``, ``c_reset_mid_job``
   * - registers
     - The last descriptor entries that a job can read. A weight job reads at most 84 entries of a
       layout and a selection pass at most 122 (the model notes give the counts). A weight job whose
       layout ends in 43 angles at entries 41 to 83 is exact, and a selection pass of eight
       one-stream candidates on two antennas reads a layout of 114 entries with its ψ at entry 113,
       where the choice drops a repeated candidate only when that ψ is read right. Entries 122 to
       127 are reached by APB writes and reads alone
     - ``wide_layout_tail``, ``wide_desc_entries``
     - ``c_sel_layout_tail``, ``c_desc_high_read``
   * - frame
     - A job of 9 antennas, whose beat 1 holds one row, and jobs of 16 antennas with one stream, with
       two four-stream users, and in SU on 14 antennas run exact at ``P = 16K`` with the formula's
       time, and their PPDUs are exact on all 16 outputs
     - ``f16_nt9``, ``f16_u1s1_g64``, ``f16_u2s4``, ``f16_su``
     - ``c_f16_nt9``, ``c_f16_nt16``, ``c_f16_plain``, ``c_f16_su``
   * - frame
     - Descriptor rows 8 to 15 reach the weights: φ(14,3), ψ(15,3) and ψ(15,1) in a 16-antenna job
       are bit-exact, and the model gives other words when row bit 3 is dropped
     - ``f16_desc_rows``
     - ``c_f16_nt16``
   * - frame
     - Limited jobs on 16 antennas at K = 6, 7 and 8 over 96 groups, with the limit binding in every
       group, and an MMSE job and a K = 8 job whose tight antenna is in the upper half: every group
       limited, words and ``RESULT_LIMITED`` exact
     - ``f16_limit_k678``, ``f16_limit_upper``
     - ``c_f16_limit``, ``c_f16_mmse``, ``c_limit_group_limited``
   * - frame
     - Singular groups of a 16-antenna job are flagged exactly, and interpolated tones of jobs on 16
       and 12 antennas are exact
     - ``f16_singular``, ``f16_interp``
     - ``c_group_singular``, ``c_interp_even``, ``c_interp_odd``
   * - frame
     - Selection jobs on 16 and 12 antennas: a twin dropped, a normalization below the floor giving
       q = +0, and candidates of mixed streams, choice, counts and time exact
     - ``f16_sel``, ``wide_sel_bad_mode_nt``
     - ``c_f16_sel``, ``c_sel_drop``, ``c_sel_floor``
   * - frame
     - The worst job at F = 16 (eight one-stream users on 16 antennas, 1,024 groups) and then at
       F = 8, with reads at the 256-cycle limit and reports just below a 4 KB boundary, each equal to
       the formula (133,326 and 67,115 cycles)
     - ``f16_job_u8s1_g1024``
     - ``cg_job.groups``, ``c_f16_nt16``
   * - frame
     - The layout check counts field pairs against ``P = F K``: 32 pairs at ``P = 32`` on 16
       antennas run and 33 are refused ``BAD_LAYOUT``, and a layout refused there runs on 8
       antennas at ``P = 40`` with 40 pairs, where 41 are refused
     - ``f16_bad_layout``
     - ``cg_result.status``
   * - frame
     - A 16-antenna PPDU, an 8-antenna one and a 16-antenna one at the minimum gap are exact at their
       input cycle plus L
     - ``f16_ppdu_switch``
     - ``c_f16_after_f8``
   * - frame
     - SLVERR, abort and reset in a 16-antenna job, each followed by an exact 16-antenna job; the
       error ends within the bound of its group at ``P = 16K`` and the abort 3 cycles after its
       write
     - ``f16_err_slverr``, ``f16_abort``, ``f16_reset_mid_job``
     - ``cg_result.status``, ``c_reset_mid_job``
   * - frame
     - The random PPDU, MMSE, limit and selection cases draw 1 to 16 antennas
     - ``ppdu_random_200``, ``ppdu_random_alpha_200``, ``mmse_random_16``, ``limit_random_16``,
       ``sel_random_16``
     - ``cg_job.antennas``

The ``f16_`` cases are listed by ``make_case.py`` once ``SOUND_ANT_MAX`` in ``czf_pkg`` is 16, and
from then on the random cases draw Nt of 9 to 16 as well. While it is 8, every other case generates
the files of release 1.5.

Frame cover points
~~~~~~~~~~~~~~~~~~

The job points of the frame of 16 are sampled on the result push of a job that ends ``OK`` with
more than eight antennas, on the job of czf_jobctl: ``c_f16_plain`` (SU, MMSE and limit bits
clear), ``c_f16_su``, ``c_f16_mmse`` (MMSE without SU), ``c_f16_limit``, ``c_f16_sel``, and
``c_f16_nt9`` and ``c_f16_nt16`` for Nt of 9 and of 16. ``c_f16_after_f8`` is the first weighted tone of a
PPDU whose bank has more than eight antennas when the previous weighted tone was of a PPDU with
eight or fewer. ``c_job_nt_refused`` and ``c_sel_nt_refused`` count refusals of jobs of more than
eight antennas for any cause, so they stay reachable once such jobs run.

Interpolation cover points
~~~~~~~~~~~~~~~~~~~~~~~~~~

The interpolation points are sampled on a tone of a PPDU that is not muted, at the stage where
czf_seq holds the tone-map entry and the forced α. A weighted tone is one that is in range,
occupied and of a group below Ngroups. The cases named hit each point with seed 1, as counted in
their own coverage data. A plain map, which every release 1.0 case writes, hits the first two.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - cover point
     - tone
     - hit by
   * - ``c_interp_zero_even``, ``c_interp_zero_odd``
     - weighted, entry α of 0, even or odd group
     - ``interp_alpha0_plain``, ``tmap_readback``, ``ppdu_random_alpha_200``,
       ``ppdu_mode_switch_alpha``
   * - ``c_interp_even``, ``c_interp_odd``
     - weighted, forced α not 0, even or odd group
     - ``ppdu_random_alpha_200``, ``ppdu_mode_switch_alpha``, ``reset_mid_ppdu_alpha``, every
       ``interp_*`` case but ``interp_alpha0_plain``
   * - ``c_interp_last_forced``
     - weighted, entry α not 0, ``g + 1`` at or above Ngroups
     - ``interp_unwritten_next``, ``interp_last_group``, ``ppdu_random_alpha_200``,
       ``ppdu_mode_switch_alpha``, ``reset_mid_ppdu_alpha``
   * - ``c_interp_group_1023``
     - weighted, entry α not 0, ``g`` = 1,023
     - ``interp_last_group``
   * - ``c_interp_zeroed_forced``
     - looked up but zeroed (unoccupied or past Ngroups), entry α not 0
     - ``ppdu_random_alpha_200``, ``ppdu_mode_switch_alpha``, ``reset_mid_ppdu_alpha``,
       ``interp_alpha_1_255``, ``interp_last_group``

MMSE cover points
~~~~~~~~~~~~~~~~~

The SNR points are sampled on an item of ``czf_snr_if`` in a job with the MMSE bit set and SU
clear. The item's user is the job user whose first stream is the item's row, and the SNR fields
are those of that user's layout. The header points follow ``hdr_valid`` and ``hdr_done`` of
``czf_jobcfg_if``, the λ points follow ``czf_lambda_if``. The cases named hit each point with
seed 1, as counted in their own coverage data.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - cover point
     - condition
     - hit by
   * - ``cg_snr.mode``
     - SNR mode 1 and 2
     - ``mmse_snr_modes``, ``mmse_random_16`` and most MMSE cases
   * - ``cg_snr.count``
     - 1 to 4 streams in an item
     - ``mmse_random_16``
   * - ``c_snr_user_shared``, ``c_snr_stream_several``
     - mode 1 for a user of several streams, mode 2 for a user of several streams
     - ``mmse_snr_modes``, ``mmse_alternate_banks``, ``mmse_random_16``
   * - ``c_snr_header_start``, ``c_snr_header_end``
     - the first code at header bit 0, the last code ending on the header's last bit
     - ``mmse_snr_modes``
   * - ``c_snr_code_min``, ``c_snr_code_max``
     - a code of -128, of 127, among the item's streams
     - ``mmse_snr_modes``, ``mmse_lambda_range``
   * - ``c_header_fixed_job``
     - ``hdr_valid`` in a job with the MMSE bit clear
     - every ``job_*`` case, ``mmse_alternate_banks``
   * - ``c_header_single_user``
     - ``hdr_valid`` in an SU job with the MMSE bit set
     - ``mmse_bad_layout``, ``mmse_random_16``
   * - ``c_header_late``
     - ``hdr_valid`` at least 512 cycles after the grant (two reads at the contract's limit) and
       before group 0's slot
     - ``mmse_u8s1_g1024_4k``
   * - ``c_header_after_slot``
     - ``hdr_valid`` ``T0`` or more cycles after the grant, so group 0's slot has been skipped
     - ``mem_slow_slots``, ``err_abort_slow``
   * - ``c_header_slot_skipped``
     - a slot skipped after ``hdr_valid`` and before ``hdr_done``
     - ``mmse_header_slow``
   * - ``c_header_abort``, ``c_header_error``, ``c_header_reset``
     - an abort, an error beat, or the first cycle of the units' reset after ``hdr_valid`` and
       before ``hdr_done``
     - ``mmse_header_abort``, ``mmse_header_error``
   * - ``c_lambda_saturated``, ``c_lambda_flushed``
     - the register valid in an MMSE job, with a used row at ``FP_MAX`` and czf_gram's overflow
       flag set, or a used row at +0 from a scale that is not zero
     - ``mmse_lambda_range``
   * - ``c_lambda_fixed_after_mmse``, ``c_lambda_mmse_after_fixed``
     - the register becoming valid for a fixed job after an MMSE job loaded it last, and the reverse
     - ``mmse_alternate_banks``, ``mmse_random_16``

Power-limit cover points
~~~~~~~~~~~~~~~~~~~~~~~~

The limit points are sampled on ``weight_sat_valid`` and ``weight_limited`` of ``czf_jobcfg_if``,
one pulse a written word, on the result push, and on the job of czf_jobctl. A refusal cause is
that of a limit of an antenna in the mask: negative (sign set, exponent not zero), zero (all bits
zero), or zero exponent with another bit set. A bank is limited from the grant of a limited job
onto it. The cases named hit each point with seed 1.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - cover point
     - condition
     - hit by
   * - ``c_limit_group_limited``, ``c_limit_group_unlimited``
     - a word of a limited job, of a limited group or of one that is not
     - ``limit_tight_antenna``, ``limit_never_binds`` and most ``limit_*`` cases
   * - ``c_limit_m_one``
     - the limit step of a limited job compares an m of exactly 1.0 and keeps the scales, seen at
       the step's root issue inside czf_wprod_limit
     - ``limit_m_one``
   * - ``cg_limit.ring``
     - a limited word at K = 1, 2, 3 to 5 and 6 to 8
     - ``limit_tight_antenna``, ``limit_random_16``
   * - ``c_limit_su``, ``c_limit_frobenius``, ``c_limit_mmse``
     - a limited word of an SU job, of a Frobenius job, of an MMSE job
     - ``limit_tight_antenna``, ``limit_overflow_r``; ``limit_singular_mmse``
   * - ``cg_limit.refusal``
     - a ``BAD_MODE`` result of a limited job, by the cause of the limit in its mask
     - ``limit_bad_mode``
   * - ``c_limit_zero_outside_mask``
     - the grant of a limited job with a limit outside its mask that is not a positive float
     - ``limit_bad_mode``, ``limit_sparse_mask``, ``limit_random_16``
   * - ``c_limit_overflow``
     - an ``OK`` result of a limited job with the float-overflow bit
     - ``limit_overflow_r``
   * - ``c_limit_interp``
     - a weighted tone with a forced α that is not 0, on the active bank while it is limited
     - ``limit_interp``, ``limit_random_16``
   * - ``c_limit_abort``, ``c_limit_error``
     - an abort of a granted limited job, an error beat in a limited job
     - ``limit_recovery``

Selection cover points
~~~~~~~~~~~~~~~~~~~~~~

The selection points follow ``czf_sel_if`` between czf_jobctl and czf_sel, and the event signals
of czf_sel's control part, each a one-cycle pulse. A job's pass count is taken at ``iterate``. A
selection job runs from ``start`` until ``done`` or ``flush``, and is in its iterations from
``iterate``. The cases named hit each point with seed 1.

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - cover point
     - condition
     - hit by
   * - ``cg_sel.passes``
     - one, four and six passes in a job (32 streams never need more than six)
     - ``sel_one_pass``, ``sel_four_passes``, ``sel_six_passes``
   * - ``cg_sel.stop``
     - the stop reason at ``done``: no candidate active at the argmax, the metric at the
       minimum, ``U_LIMIT`` users, no candidate active after a choice
     - ``sel_stops``
   * - ``c_sel_floor``
     - a normalization gave q = +0 for a sample
     - ``sel_rule_floor``
   * - ``c_sel_tie``, ``c_sel_cut_tie``
     - an argmax found a later active candidate with the same ``cut(M)``, and such a tie with
       different uncut metrics
     - ``sel_rule_ties``
   * - ``c_sel_drop``, ``c_sel_drop_partial``
     - a candidate dropped, and one dropped by some but not all of its streams
     - ``sel_rule_drops``, ``sel_mixed_nc``
   * - ``c_sel_snr``
     - ``done`` of a job with SNR weighting
     - ``sel_snr_weight``
   * - ``c_sel_flush_pass``, ``c_sel_flush_iterate``
     - ``flush`` in a pass and in the iterations
     - ``sel_banks``
   * - ``c_sel_reset_pass``, ``c_sel_reset_iterate``
     - the first cycle of the units' reset in a pass and in the iterations
     - ``sel_reset``
   * - ``c_sel_bank_ready``
     - a selection job running while a bank is ``READY``
     - ``sel_banks``
   * - ``c_sel_table_locked``
     - a write to the selection table refused by its lock
     - ``sel_locks``

Selection unit testbench
------------------------

``dv/unit/sel/czf_sel_tb.sv`` drives czf_sel as czf_jobctl and the front end would and checks
every job against the selection model. ``dv/model/gen_sel_vectors.py`` writes the jobs: the job
word, the table, the SNR codes, V's columns at each sample group, and the expected result, which
is the rule of ``czf_select.py`` applied to the conjugates of those columns. The columns come
from reconstructed V of random channels, or are written directly for the directed jobs, since
czf_sel sees only columns.

For each pass the bench pulses ``pass_start`` with the pass's fields and, for pass 0, ``start``
with the job word. The SNR items of the header step follow one user a cycle, with gaps now and
then. Every group from 0 to ``s_last`` then delivers one column of each stream of the pass, eight
cycles apart, with a slot skipped now and then and once in a while a lead of ``T0`` before group
0. Groups that are not sample groups carry random columns with large exponents, so a row taken
from them changes the result. The next pass starts in the cycle after ``pass_stored``, and
``iterate`` comes in the cycle after the last one. Fields that are not valid in a cycle carry
random values, and the table and the job word change once the result could have been pushed.

The bench checks:

* ``pass_stored`` exactly 3 cycles after the column of the last sample group's last stream, and
  never otherwise;
* ``done`` exactly ``D - 1`` cycles after ``iterate``, with ``D`` the sum of the step times of the
  model's trace, and never otherwise;
* at ``done``, ``chosen_users``, ``chosen_streams``, ``order`` (zero past the users chosen), the
  overflow bit and ``stop_reason``, bit for bit, then the results held until the next ``start``;
* the overflow bit low from the cycle after ``start`` through ``iterate``;
* each event of czf_sel_ctl pulsing at least once in a job where the model's trace has cause for
  it and never in a job where it has none, and no event outside the iterations of a job (the
  window closes 4 cycles after ``done`` or a flush).

A tie is counted, as the ports contract reads, when a later active candidate has the cut metric
of the candidate that the argmax chooses, also when the job then stops on ``SEL_MIN_METRIC``.
A flush or a reset is followed by a window in which neither ``pass_stored`` nor ``done`` may
come, as long as the job would have run, and by a clean job on the same candidates.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - jobs
     - contents
   * - sweep
     - C from 1 to 32 with S cycling through 1 to 16, ``U_LIMIT`` and ``K_LIMIT`` over their
       ranges, Nt from 1 to 8
   * - collinear
     - single-stream pairs turned by a small angle, some meeting the drop test and some not
   * - twins
     - bitwise copies of candidates of one to four streams, and a copy turned by 90 degrees
   * - repeat
     - a four-stream candidate that repeats a chosen stream (partial drop), and the reverse
   * - floor
     - a stream that repeats its candidate's previous stream, a zero column, and norms of exactly
       2^-20 and one unit below
   * - tie
     - exact ties, metrics that differ only below bit 8 of the fraction (cut ties, with the larger
       uncut metric at either index), and a difference in bit 8
   * - snr
     - SNR codes -128 and 127, one code a user and one a stream
   * - stop
     - every stop reason, and ``SEL_MIN_METRIC`` at the best cut metric and one unit below it
   * - overflow
     - an entry whose square overflows, a weighted metric that overflows, a sample scaled near
       the top of the range whose rows overflow in the dot product and the update, and two streams
       whose metrics overflow only in their sum at the argmax
   * - long
     - 16 samples up to group 1,023
   * - abort
     - a flush and a reset, each in a pass and in the iterations, each followed by a clean job
   * - random
     - the rest of the 200, drawn over every parameter, one in twelve of them flushed or reset
       and followed by a clean job

The generator checks that every directed job still shows the case it was written for, and that
the set reaches every stop reason, every event and an overflow. It fails otherwise.

With seed 1 the 201 jobs run 817,395 cycles in the event simulator and 810,879 in Verilator, whose
random gaps and fills are drawn by each simulator's own generator. Verilator builds the bench in about 47 s on four
jobs and runs it in 8 s, and the event simulator compiles and runs it in 23 s. The generator
takes about 30 s. Against the first revision of czf_sel, 191 jobs passed in both simulators. The
other nine failed only on ``event_tie`` (two of them also on ``event_cut_tie``): the unit pulses
for a tie with the best candidate so far in its scan, and in each of these jobs that candidate
is later beaten, so the bench, which counts ties with the candidate chosen, expects no pulse.
The ports contract reads either way, and the bench keeps its reading until it is settled.

Random start
------------

The cases of ``test-top`` and ``test-top-sim`` start from zero. The requirements also ask for tests
from a random initial state, so a set of cases that reaches every unit runs from random initial
values, twice in each simulator. The set is named once, in ``TOP_RANDOM_CASES`` of ``dv/tb/tb.mk``,
and the two seeds in ``TOP_RANDOM_STARTS``. ``make test-top-random`` runs it in Verilator, on the
testbench build of ``test-top``, with every variable that has no initial value drawn from the seed
at run time. ``make test-top-random-sim`` runs it in the event simulator, with czf_top and
everything below it started from two-state values drawn from the seed. The testbench's models start
as written in both. How the runs are made is described in the testbench notes (Top-level testbench,
section Random start). Every check of the testbench and every assertion is the same as in a run from
zero, and Verilator's error limit is not raised.

Checkers at power-up
~~~~~~~~~~~~~~~~~~~~

A random start leaves every register of a unit random until the unit's reset first asserts, its
reset copy in czf_top included. A checker must not judge the unit before then and must judge it
fully from the next cycle on. Every bound checker, and the two checkers of ``dv/formal`` that
the simulator runs, therefore takes its start from ``czf_check_reset``, bound with the unit's own
reset:

* ``judge`` is high in every cycle out of reset after the cycle in which the reset first asserted.
  It is the disable condition of every assertion.
* ``settled[k]`` adds that the unit was also out of reset in each of the ``k`` cycles before, so
  it falls with every reset, not only the first one. It disables the
  assertions that look ``k`` cycles back, through ``$past``, ``$stable`` or a register of the
  checker that holds the previous cycle's value, so that none compares with a value from before
  the reset.
* ``started`` is high from the cycle after the first reset asserted, in reset too. It disables
  only ``a_no_ready_in_reset`` of czf_regs_check, which checks the outputs in reset.

The flags are simulation-only, are cleared by an initial block and change on the falling clock
edge, so at a rising edge they hold the value of the cycle that ends there, whether the simulator
reads the disable condition sampled or current. Before, the event simulator read the reset current
in ``disable iff``, which judged the last cycle of every reset and not the cycle before it. Both
simulators now judge exactly the cycles out of reset.

The same holds for a job's start, flush or clear pulse in a disable condition. The event simulator
reads ``disable iff`` at the current value, as the standard says, and Verilator 5.052 at the sampled
one, so a pulse of the design there drops the attempt of the cycle before the pulse in one and that
of the pulse's own cycle in the other. Every checker therefore reads such a pulse through
``$sampled``, or states the cut in the property itself, and both simulators judge the same cycles.

The RAM wrappers have no reset. Their access checks follow the unit that holds the wrapper:
``czf_check_reset`` is bound into every such unit as ``u_ram_start``, and the checks read its
``judge`` through an upward name. They used to start once their inputs had been known, which
judges a random start from its first cycle.

The checker of a unit reads only names inside that unit, and a RAM access check the start flags of
the unit above it, so that every checker elaborates with any top that holds its unit, the layout
tops of ``rtl/layout`` among them. ``make lint`` elaborates each layout top with the checker list
in Verilator and slang. The one fact of czf_top that a unit's checker needs is the job's flush in
czf_wmem_check, described in the czf_wmem unit note, section Checker.

The reset copies of czf_top start random like any register, so one unit's copy can be low in cycle
0 and high in cycle 1, before ``rst_n`` reaches every copy in cycle 2. That unit is judged in
cycle 1, after its first reset, while units around it may not have been reset yet. An assertion
that reads their outputs in that cycle judges them early. No assertion fired there in the runs
below, in which several units took such a one-cycle reset.

Results
~~~~~~~

The runs below used case seed 1 and the starts 2 and 5, in the ``.ci/run`` of release 1.1.1 on
two cores. Every check of every run passed. ``ppdu_random_alpha_200`` joined the list in this
release.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - target
     - runs
     - result
   * - ``make test-top-random``
     - 9 cases from 2 starts
     - 18 passed, 0 failed
   * - ``make test-top-random-sim``
     - the same 18
     - 18 passed, 0 failed

In the event-simulator runs of release 1.0 both starts drew the shared reset stage high and
several unit copies low in cycle 0 (czf_regs among them from start 5), so those units took a
one-cycle reset in cycle 0 and were judged in cycle 1. Which units took one in the Verilator runs,
and in the runs of release 1.1.0, was not recorded.

The runs can fail. With the checkers as they were before this start rule, case ``job_u2s4_g1``
from a random start fired assertions in cycle 0 in both simulators (czf_gram ``a_hrow_resident``
and czf_givens ``a_angle_sets`` in Verilator, czf_regs ``a_valid_count`` and others in the event
simulator). A copy of the RTL in which the result count of czf_regs_jobs was not reset failed
``reset_first_cycle`` in the event simulator from start 5 in cycle 1 (``a_result_bound``,
``a_result_space``, ``a_result_count_bound``). From start 2 it passed, because the count was drawn
as 0, so two starts find such a fault only by chance. The copy was not run from zero, where the
count starts at its reset value.

Accuracy
--------

Use case 3 is measured twice on the same 10,000 groups: 5,000 i.i.d. Rayleigh and 5,000 correlated
channels from a fixed seed, with condition numbers up to 100, eight one-stream users on eight
antennas, the (7, 9) codebook, λ = 0 and per-stream normalization. ``make accuracy`` takes the
weights from the bit-true model. ``make accuracy-rtl`` runs the same groups through ``czf_top`` as
sounding jobs of up to 1,024 groups, five for each set and gain, and reads the weights back through
the tone path.

Each job is a case of its own, built by ``dv/model/accuracy_rtl.py`` with the case builder of the
top-level cases. The job's result and time are checked as in the job cases. A probe PPDU of two
4,096-tone symbols follows it:

* tone ``t`` of symbol ``s`` carries 2^11 on the I part of stream ``4s + t div 1024`` and zero on
  every other lane;
* the tone map sends tone ``t`` to group ``t mod 1024``;
* ``TONE_SHIFT`` is 11, so the tone path gives ``(2^11 w + 2^10) >>> 11 = w`` and each output tone
  is one weight column of one group, with no saturation.

The script checks this property on the model's tone path before it writes the case. The IFFT sink
checks every output tone against the model. A monitor bound into ``czf_top``
(``dv/tb/czf_tb_tone_log.sv``, in a testbench build of its own under ``build/accuracy_rtl``) writes
the output tones to a file, and the script takes the RTL's weights from that file.

The leakage of stream ``k`` in a group is the power of column ``k`` of HW on the other ``K - 1``
rows, relative to ``|(HW)_kk|^2``. The 99th percentile is taken over every stream of every group of
a set. The leakage of the model's and of the RTL's weights is computed with the functions of
``accuracy.py`` on the same H. The run fails:

* when a case fails, or a tone is missing or returns a value outside Q1.11;
* when the model's weights in the cases do not give exactly the leakage that ``make accuracy``
  measures;
* when the RTL's weights differ from the model's, or equal weights do not give equal figures;
* for every set and gain whose 99th percentile is not below -40 dB.

Groups whose worst stream is above -40 dB are printed.

.. list-table::
   :header-rows: 1
   :widths: 16 12 20 20 16 16

   * - channel set
     - ``JOB_GAIN``
     - RTL, 99th percentile
     - model, 99th percentile
     - groups above -40 dB
     - target
   * - i.i.d.
     - 1.0
     - -40.4 dB
     - -40.4 dB
     - 192 of 5,000
     - met
   * - correlated
     - 1.0
     - -38.8 dB
     - -38.8 dB
     - 488 of 5,000
     - missed
   * - i.i.d.
     - 1.25
     - -42.1 dB
     - -42.1 dB
     - 147 of 5,000
     - met
   * - correlated
     - 1.25
     - -40.6 dB
     - -40.6 dB
     - 247 of 5,000
     - met

The requirements set no accuracy target for MMSE jobs, so both targets also measure MMSE weights
and report the figure without judging it. The same groups run as MMSE jobs with ``JOB_LAMBDA`` = 8
and SNR codes drawn uniformly over 0 to 40 dB (codes -88 to 72), and the relative error of each
stream's Q1.11 weight column is taken against float64 MMSE weights on the same reconstructed V, the
same λ values and the same normalization. ``make accuracy`` gives a 99th percentile of 5.66e-4
i.i.d. and 5.65e-4 correlated over its 10,000 groups. ``make accuracy-rtl`` runs 10 MMSE jobs at
``JOB_GAIN`` 1.25 with one code a user and job, and its figures are 5.64e-4 i.i.d. and 5.63e-4
correlated, equal to the model's on the same jobs.

On revision 74ae998, whose RTL of the block is that of release 1.4.0, all 30 jobs passed with
every one of their 8,192 probe tones bit-exact, and the RTL's weight words equal the model's for
all 15,000 groups of the two gains and the MMSE jobs. The run ends with ``45 passed, 1 failed``,
the failure being the correlated set at the reset gain (see the known issues). With the testbench
built, the run took 849 seconds on 3 cores of a machine shared with other work, and the whole
target took 27.6 minutes with a cold build of the testbench. The target
is therefore not part of ``make test``. ``ACCURACY_RTL_GAINS=1.25`` runs the operating gain
only, and ``ACCURACY_RTL_JOBS`` sets the number of parallel jobs (default 3).

Coverage
--------

``make coverage`` measures the line and branch coverage of the RTL and checks the cover points
of this plan. The target is defined in ``dv/cov/coverage.mk``, included by the top-level Makefile
after the unit and top-level makefiles. The target does the following, in order:

* builds the top-level testbench, with ``dv/tb/czf_tb_cover.sv`` bound into ``czf_top``, and the
  five unit testbenches in Verilator with ``--coverage-line --coverage-user``;
* runs the unit testbenches on model vectors, and takes the data of every top-level case that the
  model lists from the runs of ``test-top``, which run in this build and write
  ``build/cases/NAME/coverage.dat``. ``make coverage`` runs the cases itself when those runs are
  older than the build or the cases, and generates and runs its own cases (``COV_JOBS`` at once,
  default ``JOBS``) when ``COV_SEED`` or ``COV_MAX_CYCLES`` differs from that of ``test-top``;
* merges the data of the runs that passed with ``verilator_coverage``;
* keeps the points of the files of ``rtl/czf_top.f`` that lie under ``rtl/``, which leaves out the
  testbench, the bound checkers and the macro models;
* applies the exclusions, prints them, and prints the figures of each file and the files with the
  most points missed;
* checks the line and branch totals against 90% and every cover point named in this document.

It ends with one line, ``N passed, N failed``, that counts the line check, the branch check and
one check for each cover point. It fails when any of them fails. A run that fails is listed and
its data left out, because a failed run stopped early or disagreed with the model.

Verilator counts a line point for each block of procedural statements and each ``case`` item,
and a branch point for each arm of an ``if`` and each side of a ``?:``. Continuous assignments
without a ``?:`` have no point, so purely structural files (czf_cdot8, czf_gj_pe and the
interfaces) do not appear in the figures. The points of the specializations of one parameterized
module are merged, and a point counts as reached when any instance reached it. The totals are the
figures that ``verilator_coverage`` prints for the kept points, and ``build/cov/report/annotate``
holds the annotated sources.

Cover points are sampled in the clock domain of the block while its units are out of reset,
except those that look at reset itself. ``dv/tb/czf_tb_cover.sv`` reads the ports and, where a
rule is not visible at the ports, unit signals through the hierarchy of ``czf_top``. It checks
nothing, and the testbench runs the same with or without it.

The counters slow a run down by about 2.3 times, so ``test-top`` runs every case once in this build
rather than once without counters and again here. On revision 15ba230 the 128 cases took 294
processor-seconds without counters and 670 with them (``job_u8s1_g1024`` 12.4 and 27.1 s,
``ppdu_random_alpha_200`` 15.2 and 30.3 s, ``sel_u32_g1024`` 25.3 and 53.0 s). A build at ``-Os``
with each file compiled on its own ran as slowly (26.0, 29.7 and 52.1 s), so the counters
themselves cost the time. The random-start runs keep the build without counters.

Exclusions
~~~~~~~~~~

``dv/cov/exclusions.txt`` holds one exclusion a line, as ``FILE | SOURCE TEXT | POINTS |
REASON``. The source text must occur on exactly one line of the file, and POINTS is ``line``,
``branch``, ``all`` or one branch kind (``if``, ``else``, ``cond_then``, ``cond_else``), with
``@COLUMN`` to pick one of several points on the line. An exclusion that matches no point, or
whose point was reached in the run, fails both coverage checks, since its reason no longer holds.

We accept four kinds of reason:

* a defensive default that the state encoding or the address range cannot reach;
* an overflow flag that the magnitudes of the operands cannot raise;
* an input that every instance ties to a constant;
* a point that Verilator cannot count. Verilator 5.052 drops the counter of a ``case`` item or
  ``if`` arm that ends in a ``return`` from a function, so such a point reads zero however often
  it runs. Each of these exclusions names the cover point that samples the same condition.

Code is never excluded only because no test reaches it.

Results
-------

The figures below come from ``make coverage`` with seed 1 over the 177 top-level cases and the five
unit testbenches of release 2.0.1, in the ``.ci/run`` of revision ebbee51 on two pinned cores. The
data of 182 runs was merged.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - measure
     - result
     - limit
   * - line coverage of the RTL
     - 100% (2,194 of 2,194 points)
     - 90%
   * - branch coverage of the RTL
     - 99.5% (1,305 of 1,311 points)
     - 90%
   * - cover points of this plan
     - 176 of 176 hit, none open
     - all

The six missed branch points are the ``if`` arms of ``response_code`` in czf_seq_txv, each of
which returns from the function. Verilator 5.052 does not count such an arm, so they read zero
however often they run. ``cg_txv.code`` samples the response code and hits all seven codes. They
are not excluded, so the figure is the one that Verilator reports. The float-overflow branches of
czf_sel's parts are reached only by the czf_sel unit testbench, whose overflow jobs write rows that
no reconstructed report can hold. ``mem_equal_shares`` reaches the equal-share lines of
czf_rdma_plan, and ``dv/cov/open_points.txt`` lists no point.

Mutation tests
--------------

We check that the tests catch faults by planting one-line faults in the RTL (``make mutants``,
whose notes in ``dv/mutants`` give the details). Each row of ``dv/mutants/mutants.tsv`` names the line,
the fault and the test that must fail. The runner applies the row to a copy of the RTL, builds the
test from that copy and runs it, and never changes the RTL itself.

The table holds 58 rows, 30 in control logic and 28 in the datapath. The lines are drawn by
``draw.py`` with a seeded shuffle, and each fault comes from a fixed list of operators. Draws only
append rows, the table is committed before its new rows run, and a row leaves the table only when
it no longer builds or its line is gone.

A survivor must be killed by a new test, proved equivalent, or waived with a reason, and at most
two may be waived. A proof is listed in ``dv/mutants/equivalent.tsv`` as a command, without a
result. ``make mutants`` runs that command on the survivor's own copy under a wall-clock limit of
7,200 seconds divided by ``JOBS`` (at least 900), and accepts the survivor only when this run of
the prover passes. A failed, undecided or timed-out proof leaves the row a survivor and fails the
run.

The four rows m040 to m043 were drawn from the lines of weight interpolation only (the mutation
notes in ``dv/mutants`` give the command), and each names ``ppdu_random_alpha_200``. The four rows
m044 to m047 were drawn from the lines of MMSE regularization only, and the four rows m048 to m051
from the lines of the power limits only, each on a survey of every top-level case, two from each
class. The eight rows m052 to m059 were drawn from the lines of user selection only, four from each
class, on a survey of the 20 selection cases. Rows of czf_sel name the czf_sel unit testbench. m036 left the table, because its line left czf_wprod_norm with the scale set.

In the eight-core ``.ci/run`` of revision 0d5a6f9, 37 of the 43 rows were killed by their tests,
m009, m038 and m039 were proved equivalent on their own copies, m004 and m018 are waived with the
reasons in ``dv/mutants/waivers.txt``, and m048 was open. m046, m050 and m051 survived their drawn
tests, which run no MMSE job or no limited job, and their rows now name tests chosen after that
survival, as the mutation rules allow: ``mmse_header_halves`` for m046, ``limit_tight_antenna``
for m050 and ``limit_random_16`` for m051. All three are killed there.

m048 changes a reset value that no port can see. It is now proved equivalent on its copy through a
harness of czf_wprod_ctl with czf_wprod_limit, the reader of the value, and the runner reports it
equivalent when run on that row alone.

Of the selection rows, ``dv/mutants/run.py --ids m052 ... m059`` killed m054 to m059 with their drawn
tests. m052 and m053 survived theirs (``sel_checks`` runs no sounding job into the STALE test, and
``jobs_back_to_back`` runs no selection job), and their rows now name ``jobs_back_to_back`` and
``sel_checks``, chosen after that survival, where both are killed. The table therefore counts 45
killed rows, four proved equivalent (m009, m038, m039 and m048), two waived and none open.
In the eight-core ``.ci/run`` of revision aee7f1f every row ran with that result.

The sixteen-chain change rewrote the lines of m041, m042 and m043 (czf_tone's product moved into
czf_tone_half, and czf_wmem's read selects were split by antenna half), so those rows left the
table. The four rows m060 to m063 were drawn from the lines that the change touched, two from
each class: m060 (czf_regs_jobs) is killed by ``wide_registers``, m061 (czf_regs_tables) by
``err_bad_layout``, m062 (czf_tone_half) by ``wide_mask_spread``, and m063, which changes the reset
value of czf_wprod_ctl's write bank, is proved equivalent on its copy, because the bank is read
only with a valid write. In the two-core ``.ci/run`` of revision e040f0a the table ran 45 killed,
five proved equivalent (m009, m038, m039, m048 and m063), two waived and none open. m061 is
caught by a bound checker of czf_regs, and no case has a layout of more than 16 fields that
exceeds its group bits by one, which would make the refusal visible at the ports.

The sounding path at 16 antennas moved the lines of m050 and m055, whose rows follow them, and
six rows, m064 to m069, three from each class, were drawn from its lines (czf_givens, czf_sel_ctl,
czf_sel_load and czf_wprod_resid). ``dv/mutants/run.py`` on those six rows killed m064 to m066
with ``unit:givens`` and ``unit:sel``, and m067 and m068 with their drawn case
``job_u4s2_g1024``, where m069 survived. That case runs at ``F = 8`` with λ = 0, and the three
rows of czf_wprod now name ``unit:wprod``, where all three are killed. In the six-core ``.ci/run``
of revision 4ca8d8a, before the six rows, m050 and m055 did not find their lines, and the
equivalence proofs of m038, m048 and m063 no longer passed on harnesses that mirrored the old
ports of czf_regs_jobs and czf_wprod_ctl. With the harnesses brought to the new ports and the
job word's new offsets, ``dv/mutants/equiv/equiv.py`` passes all three on the copies of that run
(m048 and m063 in 36 and 37 s, m038 in 95 s), and m009 and m039 still pass. In the eight-core
``.ci/run`` of revision 43c5e40 the table ran 51 killed, five proved equivalent (m009, m038,
m039, m048 and m063), two waived and none open.

Continuous integration
----------------------

``.ci/run`` installs what the checks use, ccache among them, and runs ``make -k -jN ci``, where N
is the number of cores that ``nproc`` reports. The ``ci`` target runs lint, elab, test, formal,
coverage and mutants, each in a make of its own, and these makes share the N job slots of the
top one through make's job server. A target starts when a slot is free and its inputs exist, so
the targets overlap instead of running in phases, and a core idles only when no job of any target
is ready. Each target prints its wall-clock minutes when it ends, and ``.ci/run`` prints them again
with the total, then the statistics of the compiler cache and one line ``N passed, N failed`` over
the logs of every test target. A failed target is listed and stops none of the others, even those
that read its results, and the run fails when any target or any check fails.

Two targets come first, because the others read what they make:

* ``make cases`` generates every top-level case once, into ``build/cases``. ``test-top`` and
  ``test-top-sim`` run there, and ``make coverage`` reads the data of the runs of ``test-top``,
  so ``ci`` starts coverage after test. The random-start runs and the unmutated copy of the
  mutant runner use folders of their own with links to those files, so that their logs stay
  apart.
* ``make benches`` builds the Verilator testbenches of ``make test``, whose objects the mutant
  runner's unmutated copy then finds in the compiler cache, and the unit vectors, which coverage
  copies and the mutant runner links.

Within a target each run is a job of its own: every top-level case in each simulator, every
random start, every proof and every mutant row. The mutant runner takes a slot from the job server
for each row. Below a parallel make Verilator is called without ``-j``, so that its own make also
takes its compiles from the shared slots.

Verilator's generated C++ is compiled through ccache (``OBJCACHE``). The cache lies in
``build/ccache``, starts empty in every run and takes paths relative to the clone, so that the
mutant copies under ``build/mutants`` hit the entries of the repository's own build. The
testbenches are generated with ``--output-groups 0``, which compiles each generated file on its
own, and the mutant copies are built with the flags of ``test-top``. A row then compiles again only
the few files that its line changes (Mutation tests, section Running).

The wall-clock limits follow the number of cores. Each limit of a mutant build, test and proof and
of a formal proof is a fixed budget divided by ``JOBS``, with a floor, so the same script fits two
cores and eight. Because the targets share the slots and do not each start N jobs, the load
that a limit meets does not grow with the number of targets that overlap. A limit reached fails
its check and is reported as a limit (``build-timeout`` or ``timeout`` for a mutant row, ``LIMIT``
for a proof).

Sign-off runs
-------------

These runs stay outside CI because of their time. For release 1.3.0 synthesis, layout and the
netlist runs were run on a revision whose RTL is that of the release, and the README gives their
figures. Layout was run again for the units whose RTL changed (czf_regs, czf_jobctl, and
czf_wprod_ctl, czf_wprod_norm, czf_wprod_out and the new czf_wprod_limit of czf_wprod), and the
other units keep their layouts of an earlier release, whose RTL and settings they still have. The
netlist ran ``limit_alternate_banks`` from both starts and the reset check. ``make accuracy-rtl``
was not run for this release.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - target
     - what it checks
   * - ``make pnr``, ``make pnr-table``
     - every unit of czf_top on its own die, czf_wprod by its eleven parts (czf_wprod_ctl among them)
       and czf_wmem at reduced depth, routed with no DRC violation, with no negative setup or hold
       slack at WC and BC, and the routed netlist proved equal to the RTL of the unit
   * - ``make synth``
     - the whole block at the slow corner, with cells, area and the worst path of each unit
   * - ``make gate-reset``, ``make gate-reset-rtl``
     - the netlist, and the RTL, from unknown values: every control output known from the first
       cycle out of reset, and no handshake output high during it
   * - ``make gate-top``, ``make gate-top-x``
     - ``interp_ng1`` (``GATE_CASE``) on the netlist from a random and from an unknown start, with
       every check of the testbench
   * - ``make accuracy-rtl``
     - the 10,000 accuracy groups through czf_top at ``JOB_GAIN`` 1.0 and 1.25, and as MMSE jobs
       at 1.25, every weight word back through the tone path and compared with the model
