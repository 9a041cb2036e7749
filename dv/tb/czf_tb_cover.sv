module czf_tb_cover
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic unit_rst_n, // reset copy of the units

    // APB
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  apb_decode_error,
    input logic                  apb_locked,
    input logic                  apb_bad_entry,
    input logic                  apb_refused,
    input logic                  apb_layout,
    input logic                  apb_desc,
    input logic                  apb_tmap,
    input logic [           2:0] job_queue_count,
    input logic [           2:0] result_count,
    input logic                  csr_write,
    input logic [           5:0] csr_offset,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           4:0] counter_select,
    input logic [           4:0] counter_event,
    input logic [   FAULT_W-1:0] fault_event,
    input logic                  irq,

    // AXI reads
    input logic                  arvalid,
    input logic                  arready,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [           7:0] arlen,
    input logic                  rvalid,
    input logic                  rready,
    input logic [           1:0] rresp,
    input logic [           3:0] reads_outstanding,

    // Tones
    input logic                   s_axis_tvalid,
    input logic [AXIS_USER_W-1:0] s_axis_tuser,
    input logic                   m_axis_tvalid,
    input logic                   tone_valid,        // tone at the product stage
    input logic                   tone_muted,
    input logic                   tone_range,
    input logic                   tone_lookup,
    input logic                   tone_occupied,
    input logic                   tone_weighted,
    input logic [    GROUP_W-1:0] tone_group,
    input logic [  NGROUPS_W-1:0] tone_ngroups,
    input logic [    ALPHA_W-1:0] tone_entry_alpha,  // fraction as the tone map holds it
    input logic [    ALPHA_W-1:0] tone_alpha,        // fraction after forcing
    input logic                   tone_sat,

    // TX vectors
    input logic                txv_valid,
    input logic                txv_bank,
    input logic [         2:0] txv_nfft,
    input logic [    NANT-1:0] txv_ant_mask,
    input logic [COUNT8_W-1:0] txv_users,
    input logic                txv_resp_valid,
    input logic                txv_resp_accept,
    input logic [         2:0] txv_resp_code,
    input logic                txv_check_valid,  // check stage of the vector pipeline

    // Bank table and commit
    input bank_state_e [NBANK-1:0] bank_state,
    input logic active_bank,
    input logic [1:0] pending_count,
    input logic commit,
    input logic commit_take,
    input logic swap,
    input logic ppdu_muted,
    input logic cancel_commit,
    input logic [NBANK-1:0] release_bank,
    input logic [NBANK-1:0] release_ok,
    input logic [$clog2(TONE_LAT+1)-1:0] swap_hold,  // cycles without a grant after a swap
    input logic [NBANK-1:0] named_pending,  // banks named by pending vectors
    input logic [NBANK-1:0] named_flight,  // banks named by checks in flight
    input logic [TONE_SHIFT_W-1:0] tone_shift,
    input logic [NANT-1:0] ppdu_ant_mask,  // antennas of the current PPDU

    // Jobs
    input job_t        job,
    input logic        disp_req,
    input logic        disp_grant,
    input logic        job_end,
    input logic        busy,
    input logic        take,
    input logic        take_flushed,
    input logic        granted,           // the job in the engine holds its grant
    input logic        abort_job,
    input logic        run_abort,
    input logic        run_error,
    input logic        last_write,
    input logic        flush,
    input logic        result_push,
    input job_status_e result_status,
    input logic        result_overflow,
    input logic        result_space,
    input logic        reads_owed,
    input logic        slot_skipped,
    input logic        group_singular,
    input logic        weight_saturated,
    input logic        weight_word,       // a weight word written
    input logic [WORD_SAT_W-1:0] weight_word_sat,  // that word's saturated parts
    input logic        weight_limited,    // that word's group was scaled by the limits
    input logic        limit_m_one,       // a limited job's compare met m of exactly 1.0

    // X rows into czf_wprod
    input logic                ginv_valid,
    input logic [STREAM_W-1:0] ginv_row,

    // Header step and regularization
    input layout_cfg_t [NLAYOUT-1:0] layout_cfg,
    input logic hdr_valid,
    input logic hdr_done,
    input logic gram_overflow,
    input logic snr_valid,
    input logic [STREAM_W-1:0] snr_row,
    input logic [2:0] snr_count,
    input logic [MAX_NC-1:0][SNR_CODE_W-1:0] snr_code,
    input fp_t [NSTREAM-1:0] lambda,
    input logic lambda_valid,

    // Selection jobs
    input sel_job_t       sel_job,
    input logic           sel_start,
    input logic           sel_pass_start,
    input logic           sel_iterate,
    input logic           sel_done,
    input logic           sel_flush,
    input logic     [1:0] sel_stop_reason,  // valid with sel_done
    input logic           sel_floor,        // a normalization gave q = +0
    input logic           sel_tie,          // a later active candidate tied at the argmax
    input logic           sel_cut_tie,      // a tie whose uncut metrics differ
    input logic           sel_drop,         // a candidate was dropped
    input logic           sel_drop_partial  // some but not all of its streams met the test
);

  default clocking cb @(posedge clk);
  endclocking

  // SAMPLING VIEW
  logic running;
  logic apb_done;

  assign running  = unit_rst_n;
  assign apb_done = running && psel && penable && pready;

  // Fields of each vector, kept until its response
  logic [TXV_LAT-1:0][COUNT8_W-1:0] users_history;
  logic [TXV_LAT-1:0][         2:0] nfft_history;

  always_ff @(posedge clk) begin
    users_history <= {users_history[TXV_LAT-2:0], txv_users};
    nfft_history  <= {nfft_history[TXV_LAT-2:0], txv_nfft};
  end

  logic accepted;
  assign accepted = running && txv_resp_valid && txv_resp_accept;

  // Bank states of the previous cycle out of reset
  bank_state_e [NBANK-1:0] bank_previous;
  logic                    bank_previous_valid;

  always_ff @(posedge clk) begin
    bank_previous       <= bank_state;
    bank_previous_valid <= running;
  end

  logic [NBANK-1:0][3:0] bank_step;
  for (genvar b = 0; b < NBANK; b++) begin : g_step
    assign bank_step[b] = {bank_previous[b], bank_state[b]};
  end

  logic stepping;
  assign stepping = running && bank_previous_valid;

  localparam logic [3:0] EMPTY_TO_WRITING = {BANK_EMPTY, BANK_WRITING};
  localparam logic [3:0] WRITING_TO_READY = {BANK_WRITING, BANK_READY};
  localparam logic [3:0] WRITING_TO_EMPTY = {BANK_WRITING, BANK_EMPTY};
  localparam logic [3:0] READY_TO_USED = {BANK_READY, BANK_USED};
  localparam logic [3:0] READY_TO_EMPTY = {BANK_READY, BANK_EMPTY};
  localparam logic [3:0] USED_TO_WRITING = {BANK_USED, BANK_WRITING};
  localparam logic [3:0] USED_TO_EMPTY = {BANK_USED, BANK_EMPTY};

  // TX VECTORS
  covergroup cg_txv @(posedge clk);
    code: coverpoint txv_resp_code iff (running && txv_resp_valid) {
      bins ok = {TXV_OK};
      bins busy = {TXV_BUSY};
      bins empty = {TXV_EMPTY};
      bins stale = {TXV_STALE};
      bins mode = {TXV_MODE};
      bins malformed = {TXV_MALFORMED};
      bins full = {TXV_FULL};
    }
    users: coverpoint users_history[TXV_LAT-1] iff (accepted) {bins count[] = {[1 : NUSER]};}
    nfft: coverpoint nfft_history[TXV_LAT-1] iff (accepted) {
      bins size[] = {[NFFT_256 : NFFT_4096]};
    }
  endgroup

  cg_txv cg_txv_inst = new();

  c_txv_job_end_at_check :
  cover property (running && txv_check_valid && job_end);

  c_txv_job_end_at_response :
  cover property (running && txv_resp_valid && job_end);

  c_txv_in_reset :
  cover property (!unit_rst_n && txv_valid);

  c_txv_accept_at_ppdu_start :
  cover property (accepted && commit);

  // BANKS, PENDING VECTORS AND COMMIT
  covergroup cg_bank @(posedge clk);
    bank0_step: coverpoint bank_step[0] iff (stepping) {
      bins empty_to_writing = {EMPTY_TO_WRITING};
      bins writing_to_ready = {WRITING_TO_READY};
      bins writing_to_empty = {WRITING_TO_EMPTY};
      bins ready_to_used = {READY_TO_USED};
      bins ready_to_empty = {READY_TO_EMPTY};
      bins used_to_writing = {USED_TO_WRITING};
      bins used_to_empty = {USED_TO_EMPTY};
    }
    bank1_step: coverpoint bank_step[1] iff (stepping) {
      bins empty_to_writing = {EMPTY_TO_WRITING};
      bins writing_to_ready = {WRITING_TO_READY};
      bins writing_to_empty = {WRITING_TO_EMPTY};
      bins ready_to_used = {READY_TO_USED};
      bins ready_to_empty = {READY_TO_EMPTY};
      bins used_to_writing = {USED_TO_WRITING};
      bins used_to_empty = {USED_TO_EMPTY};
    }
    pending: coverpoint pending_count iff (running) {bins depth[] = {[0 : TXV_QUEUE_DEPTH]};}
    active: coverpoint active_bank iff (running);
  endgroup

  cg_bank cg_bank_inst = new();

  covergroup cg_commit @(posedge clk);
    pending: coverpoint pending_count iff (running && commit) {
      bins depth[] = {[0 : TXV_QUEUE_DEPTH]};
    }
    swap: coverpoint swap iff (running && commit_take) {
      bins same_bank = {1'b0}; bins swapped = {1'b1};
    }
    shift: coverpoint tone_shift iff (running && commit_take) {
      bins none = {0}; bins shifted = {[1 : $]};
    }
  endgroup

  cg_commit cg_commit_inst = new();

  logic shadow_named;  // a pending vector or a check in flight names the shadow

  assign shadow_named = named_pending[~active_bank] || named_flight[~active_bank];

  c_ppdu_muted :
  cover property (running && ppdu_muted);

  c_cancel_commit :
  cover property (running && cancel_commit && pending_count != 0);

  c_cancel_at_commit :
  cover property (running && cancel_commit && commit);

  c_cancel_at_accept :
  cover property (cancel_commit && accepted);

  c_release_done :
  cover property (running && (release_ok != '0));

  c_release_ignored :
  cover property (running && (release_bank != '0) && (release_ok == '0));

  c_release_at_grant :
  cover property (running && disp_grant && release_bank[~active_bank]);

  c_grant_wait_ready :
  cover property (running && disp_req && !disp_grant && bank_state[~active_bank] == BANK_READY);

  c_grant_wait_swap :
  cover property (running && disp_req && swap_hold != '0);

  c_grant_wait_named :
  cover property (running && disp_req && shadow_named);

  // TONES
  logic tone_previous;

  logic tone_resumed;  // a tone after a gap, without PPDU start

  always_ff @(posedge clk) tone_previous <= s_axis_tvalid;

  assign tone_resumed = s_axis_tvalid && !tone_previous && !s_axis_tuser[TUSER_PPDU_START];

  c_tone_range :
  cover property (running && tone_range);

  c_tone_unoccupied :
  cover property (running && tone_valid && tone_lookup && !tone_occupied);

  c_tone_beyond_groups :
  cover property (running && tone_valid && tone_lookup && tone_occupied && !tone_weighted);

  c_tone_weighted :
  cover property (running && tone_valid && tone_weighted);

  c_tone_muted :
  cover property (running && tone_valid && tone_muted);

  c_tone_sat :
  cover property (running && tone_sat);

  c_tone_gap :
  cover property (running && tone_resumed && !tone_muted);

  c_tone_in_reset :
  cover property (!unit_rst_n && s_axis_tvalid);

  c_ppdu_start_without_tone :
  cover property (running && !s_axis_tvalid && s_axis_tuser[TUSER_PPDU_START]);

  // INTERPOLATION
  logic weighted;
  logic odd_group;
  logic last_group;  // no group g + 1 in the bank
  logic entry_fraction;

  assign weighted = running && tone_valid && tone_weighted;
  assign odd_group = tone_group[0];
  assign last_group = {1'b0, tone_group} + NGROUPS_W'(1) >= tone_ngroups;
  assign entry_fraction = tone_entry_alpha != '0;

  c_interp_zero_even :
  cover property (weighted && !entry_fraction && !odd_group);

  c_interp_zero_odd :
  cover property (weighted && !entry_fraction && odd_group);

  c_interp_even :
  cover property (weighted && tone_alpha != '0 && !odd_group);

  c_interp_odd :
  cover property (weighted && tone_alpha != '0 && odd_group);

  c_interp_last_forced :
  cover property (weighted && entry_fraction && last_group);

  c_interp_group_1023 :
  cover property (weighted && entry_fraction && tone_group == GROUP_W'(MAX_GROUPS - 1));

  c_interp_zeroed_forced :
  cover property (running && tone_valid && tone_lookup && !tone_weighted && entry_fraction);

  // SOUNDING JOBS
  covergroup cg_job @(posedge clk);
    streams: coverpoint job.k iff (running && disp_grant) {bins k[] = {[1 : NSTREAM]};}
    users: coverpoint job.users iff (running && disp_grant) {bins count[] = {[1 : NUSER]};}
    antennas: coverpoint job.nt iff (running && disp_grant) {bins count[] = {[1 : SOUND_ANT_MAX]};}
    single_user: coverpoint job.su iff (running && disp_grant);
    mmse: coverpoint job.mmse iff (running && disp_grant && !job.su);
    frobenius: coverpoint job.frobenius iff (running && disp_grant && !job.su);
    nfft: coverpoint job.nfft iff (running && disp_grant) {bins size[] = {[NFFT_256 : NFFT_4096]};}
    grouping: coverpoint job.ng iff (running && disp_grant) {bins ng[] = {[NG_1 : NG_16]};}
    groups: coverpoint job.ngroups iff (running && disp_grant) {
      bins one = {1}; bins some = {[2 : MAX_GROUPS - 1]}; bins all = {MAX_GROUPS};
    }
  endgroup

  cg_job cg_job_inst = new();

  covergroup cg_result @(posedge clk);
    status: coverpoint result_status iff (running && result_push) {
      bins ok = {JOB_OK};
      bins axi_error = {JOB_AXI_ERROR};
      bins short_report = {JOB_SHORT_REPORT};
      bins stale = {JOB_STALE};
      bins bad_layout = {JOB_BAD_LAYOUT};
      bins bad_mode = {JOB_BAD_MODE};
      bins aborted = {JOB_ABORTED};
    }
  endgroup

  cg_result cg_result_inst = new();

  covergroup cg_queue @(posedge clk);
    jobs: coverpoint job_queue_count iff (running) {bins depth[] = {[0 : JOBQ_DEPTH]};}
    results: coverpoint result_count iff (running) {bins depth[] = {[0 : RESQ_DEPTH]};}
  endgroup

  cg_queue cg_queue_inst = new();

  c_one_stream_eight_antennas :
  cover property (running && disp_grant && job.k == COUNT8_W'(1)
                  && job.nt == ANT_COUNT_W'(SOUND_ANT_MAX));

  c_slot_skipped :
  cover property (running && slot_skipped);

  c_group_singular :
  cover property (running && group_singular);

  c_weight_saturated :
  cover property (running && weight_saturated);

  c_word_sat_past_255 :
  cover property (running && weight_word && (weight_word_sat > WORD_SAT_W'(255)));

  c_result_overflow :
  cover property (running && result_push && result_overflow);

  c_result_after_full :
  cover property (running && !result_space ##1 result_push);

  c_flushed_take :
  cover property (running && take_flushed);

  c_abort_at_take :
  cover property (running && take && abort_job && !take_flushed);

  c_abort_at_flushed_take :
  cover property (running && take_flushed && abort_job);

  c_flush_queued :
  cover property (running && flush && job_queue_count != 0);

  c_take_waits_for_beats :
  cover property (running && !busy && job_queue_count != 0 && reads_owed);

  c_abort_checking :
  cover property (running && run_abort && !disp_req && !granted);

  c_abort_running :
  cover property (running && run_abort && granted);

  c_abort_at_grant :
  cover property (running && run_abort && disp_grant);

  c_abort_at_last_write :
  cover property (running && run_abort && last_write);

  c_abort_with_error :
  cover property (running && run_abort && run_error);

  c_abort_ignored :
  cover property (running && abort_job && !run_abort);

  c_axi_error_running :
  cover property (running && run_error);

  c_abort_x_rows :
  cover property (running && run_abort && ginv_valid);

  covergroup cg_abort @(posedge clk);
    x_row: coverpoint ginv_row iff (running && run_abort && ginv_valid) {
      bins row[] = {[0 : NSTREAM - 1]};
    }
  endgroup

  cg_abort cg_abort_inst = new();

  // HEADER STEP
  // Group 0 complete only after two reads at the memory contract's limit, one after the other
  localparam int HEADER_LATE = 2 * czf_tb_pkg::AXI_LATENCY_MAX_DEFAULT;
  localparam logic [SNR_CODE_W-1:0] SNR_CODE_MIN = SNR_CODE_W'(-128);
  localparam logic [SNR_CODE_W-1:0] SNR_CODE_MAX = SNR_CODE_W'(127);

  logic mmse_job;
  layout_cfg_t snr_layout;  // layout of the item's user
  snr_mode_e snr_mode;
  logic [2:0] snr_codes;  // codes that the item's user has in its header
  logic [10:0] snr_end;  // header bit after the item's last code
  logic snr_item;  // an SNR item of an MMSE job
  logic snr_code_min;
  logic snr_code_max;
  logic [15:0] grant_count;
  logic [15:0] grant_age;  // cycles since the grant, saturating
  logic header_started;
  logic header_running;  // from hdr_valid until hdr_done or the job's end

  assign mmse_job = job.mmse && !job.su;

  // The user of an SNR item is the one whose first stream is the item's row
  always_comb begin
    snr_layout = '0;
    for (int u = 0; u < NUSER; u++) begin
      if (u < int'(job.users) && job.first_stream[u] == snr_row) begin
        snr_layout = layout_cfg[job.layout[u]];
      end
    end
  end

  assign snr_mode  = snr_layout.snr_mode;
  assign snr_codes = snr_mode == SNR_USER ? 3'd1 : snr_count;
  assign snr_end   = 11'(snr_layout.snr_pos) + 11'(SNR_CODE_W) * 11'(snr_codes);

  always_comb begin
    snr_code_min = 1'b0;
    snr_code_max = 1'b0;
    for (int n = 0; n < MAX_NC; n++) begin
      if (n < int'(snr_count)) begin
        snr_code_min |= snr_code[n] == SNR_CODE_MIN;
        snr_code_max |= snr_code[n] == SNR_CODE_MAX;
      end
    end
  end

  assign snr_item = running && snr_valid && mmse_job;
  assign grant_age = disp_grant ? '0 : grant_count;
  assign header_running = header_started && !hdr_done;

  always_ff @(posedge clk) begin
    if (!running) begin
      grant_count    <= '1;
      header_started <= 1'b0;
    end else begin
      if (grant_age != '1) grant_count <= grant_age + 1'b1;
      if (disp_grant || run_abort || run_error) header_started <= 1'b0;
      else if (hdr_valid) header_started <= 1'b1;
    end
  end

  covergroup cg_snr @(posedge clk);
    mode: coverpoint snr_mode iff (snr_item) {bins user = {SNR_USER}; bins stream = {SNR_STREAM};}
    count: coverpoint snr_count iff (snr_item) {bins streams[] = {[1 : MAX_NC]};}
  endgroup

  cg_snr cg_snr_inst = new();

  c_snr_user_shared :
  cover property (snr_item && snr_mode == SNR_USER && snr_count > 3'd1);

  c_snr_stream_several :
  cover property (snr_item && snr_mode == SNR_STREAM && snr_count > 3'd1);

  c_snr_header_start :
  cover property (snr_item && snr_layout.snr_pos == '0);

  c_snr_header_end :
  cover property (snr_item && snr_end == snr_layout.header_bits);

  c_snr_code_min :
  cover property (snr_item && snr_code_min);

  c_snr_code_max :
  cover property (snr_item && snr_code_max);

  c_header_fixed_job :
  cover property (running && hdr_valid && !job.mmse && !job.su);

  c_header_single_user :
  cover property (running && hdr_valid && job.mmse && job.su);

  c_header_late :
  cover property (running && hdr_valid && grant_age >= 16'(HEADER_LATE) && grant_age < 16'(T0));

  c_header_after_slot :
  cover property (running && hdr_valid && grant_age >= 16'(T0));

  // Group 0's words are buffered, since the step has started, but the step has not finished
  c_header_slot_skipped :
  cover property (running && slot_skipped && header_running);

  c_header_abort :
  cover property (running && run_abort && header_running);

  c_header_error :
  cover property (running && run_error && header_running);

  // Sampled in the first cycle of the units' reset, which still holds the values from before it
  c_header_reset :
  cover property ($fell(unit_rst_n) && header_running);

  // REGULARIZATION
  logic [NSTREAM-1:0] row_used;
  logic lambda_saturated;  // a used row at the largest magnitude
  logic lambda_flushed;  // a used row at zero from a scale that is not
  logic lambda_previous;
  logic loaded_mmse;  // the register was last loaded by an MMSE job

  always_comb begin
    lambda_saturated = 1'b0;
    lambda_flushed   = 1'b0;
    for (int k = 0; k < NSTREAM; k++) begin
      row_used[k] = k < int'(job.k);
      lambda_saturated |= row_used[k] && lambda[k][FP_W-2:0] == FP_MAX[FP_W-2:0];
      lambda_flushed |= row_used[k] && lambda[k] == FP_ZERO;
    end
  end

  always_ff @(posedge clk) begin
    lambda_previous <= running && lambda_valid;
    if (!running) loaded_mmse <= 1'b0;
    else if (lambda_valid && !lambda_previous) loaded_mmse <= mmse_job;
  end

  c_lambda_saturated :
  cover property (running && lambda_valid && mmse_job && gram_overflow && lambda_saturated);

  c_lambda_flushed :
  cover property (running && lambda_valid && mmse_job && job.lambda != FP_ZERO && lambda_flushed);

  c_lambda_fixed_after_mmse :
  cover property (running && lambda_valid && !lambda_previous && !mmse_job && loaded_mmse);

  c_lambda_mmse_after_fixed :
  cover property (running && lambda_valid && !lambda_previous && mmse_job && !loaded_mmse);

  // POWER LIMITS
  localparam logic [1:0] CAUSE_NONE = 2'd0;
  localparam logic [1:0] CAUSE_NEGATIVE = 2'd1;
  localparam logic [1:0] CAUSE_ZERO = 2'd2;
  localparam logic [1:0] CAUSE_ZERO_EXPONENT = 2'd3;

  logic [NANT-1:0] limit_negative;  // in the mask, sign set, exponent not zero
  logic [NANT-1:0] limit_zero;  // in the mask, all zero
  logic [NANT-1:0] limit_zero_exponent;  // in the mask, exponent zero, other bits not
  logic [NANT-1:0] limit_bad_outside;  // outside the mask, not a positive float
  logic [1:0] refusal_cause;
  logic limited_word;
  logic [NBANK-1:0] bank_limited;  // the job that last took the bank was limited

  always_comb begin
    for (int p = 0; p < NANT; p++) begin
      fp_t  value;
      logic zero_exponent;
      value = job.ant_limit[p];
      zero_exponent = value[FP_W-2-:FP_EXP_W] == '0;
      limit_negative[p] = job.ant_mask[p] && value[FP_W-1] && !zero_exponent;
      limit_zero[p] = job.ant_mask[p] && value == FP_ZERO;
      limit_zero_exponent[p] = job.ant_mask[p] && zero_exponent && value != FP_ZERO;
      limit_bad_outside[p] = !job.ant_mask[p] && (value[FP_W-1] || zero_exponent);
    end
  end

  always_comb begin
    if (limit_negative != '0) refusal_cause = CAUSE_NEGATIVE;
    else if (limit_zero != '0) refusal_cause = CAUSE_ZERO;
    else if (limit_zero_exponent != '0) refusal_cause = CAUSE_ZERO_EXPONENT;
    else refusal_cause = CAUSE_NONE;
  end

  assign limited_word = running && weight_word && job.limit && weight_limited;

  always_ff @(posedge clk) begin
    if (!running) bank_limited <= '0;
    else if (disp_grant) bank_limited[~active_bank] <= job.limit;
  end

  covergroup cg_limit @(posedge clk);
    ring: coverpoint job.k iff (limited_word) {
      bins one = {1}; bins two = {2}; bins three_to_five = {[3 : 5]}; bins six_to_eight = {[6 : 8]};
    }
    refusal: coverpoint refusal_cause iff (running && result_push && result_status == JOB_BAD_MODE && job.limit) {
      bins negative = {CAUSE_NEGATIVE};
      bins zero = {CAUSE_ZERO};
      bins zero_exponent = {CAUSE_ZERO_EXPONENT};
    }
  endgroup

  cg_limit cg_limit_inst = new();

  c_limit_group_limited :
  cover property (limited_word);

  c_limit_group_unlimited :
  cover property (running && weight_word && job.limit && !weight_limited);

  // The bypass at the compare's edge is seen only inside the limit step.
  c_limit_m_one :
  cover property (running && limit_m_one);

  c_limit_su :
  cover property (limited_word && job.su);

  c_limit_frobenius :
  cover property (limited_word && job.frobenius && !job.su);

  c_limit_mmse :
  cover property (limited_word && job.mmse && !job.su);

  c_limit_zero_outside_mask :
  cover property (running && disp_grant && job.limit && (limit_bad_outside != '0));

  c_limit_overflow :
  cover property (running && result_push && result_status == JOB_OK && job.limit && result_overflow);

  c_limit_interp :
  cover property (weighted && tone_alpha != '0 && bank_limited[active_bank]);

  c_limit_abort :
  cover property (running && run_abort && granted && job.limit);

  c_limit_error :
  cover property (running && run_error && job.limit);

  // REPORT READS
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  logic burst_to_boundary;  // a short burst that ends on a 4 KB boundary

  assign burst_to_boundary = arlen != 8'(MAX_BURST - 1) && (araddr[11:4] + arlen + 1'b1) == 9'h100;

  c_read_slverr :
  cover property (running && rvalid && rready && rresp == RESP_SLVERR);

  c_read_decerr :
  cover property (running && rvalid && rready && rresp == RESP_DECERR);

  c_reads_eight :
  cover property (running && reads_outstanding == 4'(MAX_OUTSTANDING));

  c_read_address_wait :
  cover property (running && arvalid && !arready);

  c_read_to_4k_boundary :
  cover property (running && arvalid && arready && burst_to_boundary);

  // READ TIMING
  // The class of a read follows from its address and PSLVERR: descriptor reads are never
  // refused, and a tone-map read is refused only by a lock.
  logic [2:0] read_waits;  // wait states so far, saturating
  logic read_done;
  logic read_desc_window;
  logic read_map_window;
  logic read_register;
  logic read_unmapped;

  always_ff @(posedge clk) begin
    if (!(psel && penable) || pready) read_waits <= '0;
    else if (read_waits != '1) read_waits <= read_waits + 1'b1;
  end

  assign read_done = apb_done && !pwrite;
  assign read_desc_window = czf_tb_pkg::in_descriptor_window(paddr);
  assign read_map_window = czf_tb_pkg::in_tone_map_window(paddr);
  assign read_register = paddr < DESC_WINDOW_BASE && !pslverr;
  assign read_unmapped = pslverr && !read_map_window;

  c_apb_read_register :
  cover property (read_done && read_register && read_waits == 3'd1);

  c_apb_read_unmapped :
  cover property (read_done && read_unmapped && read_waits == 3'd1);

  c_apb_read_map_locked :
  cover property (read_done && read_map_window && pslverr && read_waits == 3'd1);

  c_apb_read_descriptor :
  cover property (read_done && read_desc_window && read_waits == 3'd3);

  c_apb_read_map :
  cover property (read_done && read_map_window && !pslverr && read_waits == 3'd3);

  c_apb_read_error_after_wait :
  cover property (read_done && pslverr && read_waits != '0);

  c_apb_read_back_to_back :
  cover property (read_done ##1 psel && !penable && !pwrite ##1 psel && penable && !pwrite);

  c_apb_write_after_read :
  cover property (read_done ##1 psel && !penable && pwrite ##1 psel && penable && pwrite);

  c_apb_read_map_during_job :
  cover property (read_done && busy && read_map_window && !pslverr);

  // A value that changes while the read waits, which it must not return
  logic read_waiting;

  assign read_waiting = running && psel && penable && !pwrite && !pready;

  c_apb_read_push_in_wait :
  cover property (read_waiting && result_push);

  c_apb_read_count_in_wait :
  cover property (read_waiting && counter_event != '0);

  // REGISTERS
  logic counter_cleared;  // a counter written in the cycle of its event
  logic fault_cleared;  // a fault bit written 1 in the cycle of its event

  assign counter_cleared = csr_write && |(counter_select & counter_event);
  assign fault_cleared = csr_write && csr_offset == REG_FAULT[7:2]
      && |(pwdata[FAULT_W-1:0] & fault_event);

  logic descriptor_read_in_job;  // a descriptor read completed while a job runs

  assign descriptor_read_in_job = running && busy && apb_done && apb_desc && !pwrite;

  c_apb_decode_error :
  cover property (apb_done && apb_decode_error && pslverr);

  c_apb_locked_layout :
  cover property (apb_done && apb_locked && apb_layout && pwrite && pslverr);

  c_apb_locked_descriptor :
  cover property (apb_done && apb_locked && apb_desc && pwrite && pslverr);

  c_apb_locked_map_write :
  cover property (apb_done && apb_locked && apb_tmap && pwrite && pslverr);

  // From the ports, because a read completes after the cycle in which its lock is judged
  c_apb_locked_map_read :
  cover property (read_done && read_map_window && pslverr);

  c_apb_bad_entry :
  cover property (apb_done && apb_bad_entry && pslverr);

  c_doorbell_refused :
  cover property (apb_done && apb_refused && pslverr);

  c_doorbell_at_take :
  cover property (apb_done && apb_refused && take);

  c_table_read_wait :
  cover property (running && psel && penable && !pready);

  c_table_read_during_job :
  cover property (descriptor_read_in_job);

  c_apb_in_reset :
  cover property (!unit_rst_n && psel && penable);

  c_counter_clear_at_event :
  cover property (apb_done && counter_cleared);

  c_fault_clear_at_event :
  cover property (apb_done && fault_cleared);

  c_irq_raised :
  cover property (running && !irq ##1 irq);

  // LAYOUTS NAMED BY UNUSED USERS
  // The staging registers and the layouts of every queued job are followed from the APB writes, so
  // the point does not depend on how the block stores its queue.
  localparam int QUEUE_W = $clog2(JOBQ_DEPTH + 1);

  logic apb_write_done;
  logic [APB_ADDR_W-1:0] word_address;
  logic [APB_ADDR_W-1:0] user_offset;
  logic [NUSER-1:0][LAYOUT_W-1:0] staged_layout;
  logic [COUNT8_W-1:0] staged_users;
  logic [NLAYOUT-1:0] staged_used;
  logic [NLAYOUT-1:0] staged_unused;
  logic doorbell_queued;
  logic [JOBQ_DEPTH-1:0][NLAYOUT-1:0] queued_used;
  logic [JOBQ_DEPTH-1:0][NLAYOUT-1:0] queued_unused;
  logic [QUEUE_W-1:0] queued_count;
  logic [QUEUE_W-1:0] queued_kept;  // entries left after a take
  logic [NLAYOUT-1:0] named_used;  // by a user of a queued job or of the job in the engine
  logic [NLAYOUT-1:0] named_unused;  // by a USER_CFG past the user count of a queued job
  logic [LAYOUT_W-1:0] access_layout;

  assign apb_write_done = apb_done && pwrite && !pslverr;
  assign word_address = {paddr[APB_ADDR_W-1:2], 2'b00};
  assign user_offset = word_address - REG_USER_BASE;
  assign doorbell_queued = apb_write_done && word_address == REG_DOORBELL;
  assign queued_kept = (take && queued_count != '0) ? queued_count - 1'b1 : queued_count;

  always_comb begin
    staged_used   = '0;
    staged_unused = '0;
    for (int u = 0; u < NUSER; u++) begin
      if (u < int'(staged_users)) staged_used[staged_layout[u]] = 1'b1;
      else staged_unused[staged_layout[u]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!running) begin
      staged_layout <= '0;
      staged_users  <= COUNT8_W'(1);
      queued_used   <= '0;
      queued_unused <= '0;
      queued_count  <= '0;
    end else begin
      if (apb_write_done && word_address == REG_JOB_MODE) begin
        staged_users <= COUNT8_W'(pwdata[10:8]) + 1'b1;
      end
      if (apb_write_done && word_address >= REG_USER_BASE && word_address < REG_RESULT_INFO
          && user_offset[3:2] == 2'd3) begin
        staged_layout[user_offset[6:4]] <= pwdata[LAYOUT_W-1:0];
      end
      if (take && queued_count != '0) begin
        for (int q = 0; q < JOBQ_DEPTH - 1; q++) begin
          queued_used[q]   <= queued_used[q+1];
          queued_unused[q] <= queued_unused[q+1];
        end
      end
      if (doorbell_queued) begin
        queued_used[queued_kept]   <= staged_used;
        queued_unused[queued_kept] <= staged_unused;
      end
      queued_count <= queued_kept + QUEUE_W'(doorbell_queued);
    end
  end

  always_comb begin
    named_used   = '0;
    named_unused = '0;
    for (int q = 0; q < JOBQ_DEPTH; q++) begin
      if (q < int'(queued_count)) begin
        named_used   = named_used | queued_used[q];
        named_unused = named_unused | queued_unused[q];
      end
    end
    for (int u = 0; u < NUSER; u++) begin
      if (busy && u < int'(job.users)) named_used[job.layout[u]] = 1'b1;
    end
  end

  assign access_layout = apb_desc ? paddr[9:7] : paddr[5:3];

  c_layout_write_unused_user :
  cover property (apb_write_done && (apb_layout || apb_desc) && named_unused[access_layout]
                  && !named_used[access_layout]);

  // SELECTION JOBS
  localparam int SEL_TABLE_END = int'(REG_SEL_MIN_METRIC) + 4;

  logic       sel_running;  // from start until done or flush
  logic       sel_iterating;  // from iterate until done or flush
  logic [2:0] sel_passes;  // passes started in the job

  always_ff @(posedge clk) begin
    if (!running) begin
      sel_running   <= 1'b0;
      sel_iterating <= 1'b0;
      sel_passes    <= '0;
    end else begin
      if (sel_start) sel_running <= 1'b1;
      else if (sel_done || sel_flush) sel_running <= 1'b0;
      if (sel_iterate) sel_iterating <= 1'b1;
      else if (sel_done || sel_flush) sel_iterating <= 1'b0;
      if (sel_start) sel_passes <= 3'd1;
      else if (sel_pass_start) sel_passes <= sel_passes + 3'd1;
    end
  end

  logic sel_table_access;

  assign sel_table_access = int'(paddr) >= int'(SEL_CAND_BASE) && int'(paddr) < SEL_TABLE_END;

  covergroup cg_sel @(posedge clk);
    passes: coverpoint sel_passes iff (running && sel_iterate) {
      bins one = {1}; bins four = {4}; bins six = {6};
    }
    stop: coverpoint sel_stop_reason iff (running && sel_done) {
      bins none_active = {2'd0};
      bins metric = {2'd1};
      bins users = {2'd2};
      bins none_after = {2'd3};
    }
  endgroup

  cg_sel cg_sel_inst = new();

  c_sel_floor :
  cover property (running && sel_floor);

  c_sel_tie :
  cover property (running && sel_tie);

  c_sel_cut_tie :
  cover property (running && sel_cut_tie);

  c_sel_drop :
  cover property (running && sel_drop);

  c_sel_drop_partial :
  cover property (running && sel_drop && sel_drop_partial);

  c_sel_snr :
  cover property (running && sel_done && sel_job.snr);

  c_sel_flush_pass :
  cover property (running && sel_flush && sel_running && !sel_iterating);

  c_sel_flush_iterate :
  cover property (running && sel_flush && sel_iterating);

  // Sampled in the first cycle of the units' reset, which still holds the values from before it
  c_sel_reset_pass :
  cover property ($fell(unit_rst_n) && sel_running && !sel_iterating);

  c_sel_reset_iterate :
  cover property ($fell(unit_rst_n) && sel_iterating);

  c_sel_bank_ready :
  cover property (running && sel_running && (bank_state[0] == BANK_READY || bank_state[1] == BANK_READY));

  c_sel_table_locked :
  cover property (apb_done && apb_locked && sel_table_access && pwrite && pslverr);

  // SIXTEEN CHAINS
  localparam int HALF = NANT / 2;  // first antenna of the upper half
  localparam int DESC_WINDOW_BYTES = NLAYOUT * 128;

  logic [TXV_LAT-1:0][NANT-1:0] mask_history;
  logic [TXV_LAT-1:0] bank_history;
  logic [NBANK-1:0][NANT-1:0] bank_mask;  // mask of the job that last took each bank
  logic [NBANK-1:0][2:0] bank_nfft;
  logic [NANT-1:0] answered_mask;  // mask of the vector answered now
  logic [NANT-1:0] named_mask;  // mask of the bank it names
  logic txv_upper_only;  // the two masks differ in the upper half alone
  logic desc_high;  // an access to the second descriptor window
  logic job_nt_wide;  // the job in the engine has more antennas than one beat, so F = 16

  always_ff @(posedge clk) begin
    mask_history <= {mask_history[TXV_LAT-2:0], txv_ant_mask};
    bank_history <= {bank_history[TXV_LAT-2:0], txv_bank};
  end

  always_ff @(posedge clk) begin
    if (!running) begin
      bank_mask <= '0;
      bank_nfft <= '0;
    end else if (disp_grant) begin
      bank_mask[~active_bank] <= job.ant_mask;
      bank_nfft[~active_bank] <= 3'(job.nfft);
    end
  end

  assign answered_mask = mask_history[TXV_LAT-1];
  assign named_mask = bank_mask[bank_history[TXV_LAT-1]];
  assign txv_upper_only = answered_mask[HALF-1:0] == named_mask[HALF-1:0]
      && answered_mask[NANT-1:HALF] != named_mask[NANT-1:HALF]
      && nfft_history[TXV_LAT-1] == bank_nfft[bank_history[TXV_LAT-1]];
  assign desc_high = paddr >= DESC_WINDOW_HI_BASE
      && paddr < DESC_WINDOW_HI_BASE + APB_ADDR_W'(DESC_WINDOW_BYTES);
  assign job_nt_wide = job.nt > ANT_COUNT_W'(NLANE);

  // JOB_ANT_HI and the upper limits as firmware last wrote them, followed from the APB writes
  logic [HALF-1:0] staged_ant_hi;
  logic [HALF-1:0] upper_limit_moved;  // written away from its reset value of 1.0
  logic [APB_ADDR_W-1:0] upper_limit_offset;
  logic upper_staged;  // both away from their reset values

  assign upper_limit_offset = word_address - REG_JOB_ANT_LIMIT_HI;
  assign upper_staged = staged_ant_hi != '0 && upper_limit_moved != '0;

  always_ff @(posedge clk) begin
    if (!running) begin
      staged_ant_hi     <= '0;
      upper_limit_moved <= '0;
    end else if (apb_write_done) begin
      if (word_address == REG_JOB_ANT_HI) staged_ant_hi <= pwdata[HALF-1:0];
      if (word_address >= REG_JOB_ANT_LIMIT_HI && upper_limit_offset < APB_ADDR_W'(4 * HALF)) begin
        upper_limit_moved[upper_limit_offset[4:2]] <= pwdata[FP_W-1:0] != FP_ONE;
      end
    end
  end

  // Layouts of the selection candidates, followed from the SEL_CFG writes. A weight job reads at
  // most 84 entries of a layout, so only a selection pass reaches the entries past them.
  localparam int WEIGHT_JOB_FIELDS = 84;

  logic [NCAND-1:0][LAYOUT_W-1:0] cand_layout;
  logic [APB_ADDR_W-1:0] cand_offset;
  logic sel_tail_named;  // a candidate of the job names a layout of more than 84 fields

  assign cand_offset = word_address - SEL_CAND_BASE;

  always_ff @(posedge clk) begin
    if (!running) cand_layout <= '0;
    else if (apb_write_done && sel_table_access && word_address < SEL_SAMPLE_BASE
             && cand_offset[3:2] == 2'd3) begin
      cand_layout[cand_offset[8:4]] <= pwdata[LAYOUT_W-1:0];
    end
  end

  always_comb begin
    sel_tail_named = 1'b0;
    for (int c = 0; c < NCAND; c++) begin
      if (c <= int'(sel_job.cands_m1)) begin
        sel_tail_named |= int'(layout_cfg[cand_layout[c]].num_fields) > WEIGHT_JOB_FIELDS;
      end
    end
  end

  c_bank_upper_half :
  cover property (running && disp_grant && !job.sel && job.ant_mask[NANT-1:HALF] != '0);

  c_ppdu_spread_mask :
  cover property (running && tone_valid && tone_weighted && !tone_muted
                  && ppdu_ant_mask[HALF-1:0] != '0 && ppdu_ant_mask[NANT-1:HALF] != '0);

  c_txv_mode_upper :
  cover property (running && txv_resp_valid && txv_resp_code == TXV_MODE && txv_upper_only);

  c_desc_high_write :
  cover property (apb_done && desc_high && pwrite && !pslverr);

  c_desc_high_read :
  cover property (apb_done && desc_high && !pwrite && !pslverr);

  c_desc_high_locked :
  cover property (apb_done && desc_high && pwrite && pslverr && apb_locked);

  c_job_nt_refused :
  cover property (running && result_push && result_status == JOB_BAD_MODE && !job.sel && job_nt_wide);

  c_sel_nt_refused :
  cover property (running && result_push && result_status == JOB_BAD_MODE && job.sel && job_nt_wide);

  c_sel_layout_tail :
  cover property (running && sel_start && sel_tail_named);

  // Sampled as rst_n falls, while the staging registers still hold what was written
  c_reset_upper_staged :
  cover property ($fell(rst_n) && running && busy && upper_staged);

  // FRAME OF 16
  logic wide_done;  // a job at F = 16 ends OK
  logic ppdu_wide;  // the current PPDU serves a bank of more than eight antennas
  logic tone_counted;
  logic last_tone_wide;  // the PPDU of the previous weighted tone was at F = 16
  logic last_tone_valid;

  assign wide_done = running && result_push && result_status == JOB_OK && job_nt_wide;
  assign ppdu_wide = $countones(ppdu_ant_mask) > NLANE;
  assign tone_counted = running && tone_valid && tone_weighted && !tone_muted;

  always_ff @(posedge clk) begin
    if (!running) begin
      last_tone_wide  <= 1'b0;
      last_tone_valid <= 1'b0;
    end else if (tone_counted) begin
      last_tone_wide  <= ppdu_wide;
      last_tone_valid <= 1'b1;
    end
  end

  c_f16_plain :
  cover property (wide_done && !job.sel && !job.su && !job.mmse && !job.limit);

  c_f16_su :
  cover property (wide_done && !job.sel && job.su);

  c_f16_mmse :
  cover property (wide_done && !job.sel && job.mmse && !job.su);

  c_f16_limit :
  cover property (wide_done && !job.sel && job.limit);

  c_f16_sel :
  cover property (wide_done && job.sel);

  c_f16_nt9 :
  cover property (wide_done && !job.sel && job.nt == ANT_COUNT_W'(NLANE + 1));

  c_f16_nt16 :
  cover property (wide_done && !job.sel && job.nt == ANT_COUNT_W'(NANT));

  // The first weighted tone of a PPDU at F = 16 whose previous PPDU was at F = 8
  c_f16_after_f8 :
  cover property (tone_counted && ppdu_wide && last_tone_valid && !last_tone_wide);

  // RESET
  c_reset_mid_job :
  cover property ($fell(rst_n) && busy && running);

  c_reset_mid_ppdu :
  cover property ($fell(rst_n) && running && (s_axis_tvalid || m_axis_tvalid) && !tone_muted);

  c_reset_reads_owed :
  cover property ($fell(rst_n) && running && reads_owed);

  c_first_cycle_apb :
  cover property ($rose(unit_rst_n) && psel && penable);

  c_first_cycle_read :
  cover property ($rose(unit_rst_n) && psel && penable && !pwrite);

  c_first_cycle_txv :
  cover property ($rose(unit_rst_n) && txv_valid);

  c_first_cycle_tone :
  cover property ($rose(unit_rst_n) && s_axis_tvalid);

endmodule

bind czf_top czf_tb_cover u_tb_cover (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(paddr),
    .unit_rst_n(u_regs.rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pready(pready),
    .pslverr(pslverr),
    .apb_decode_error(u_regs.decode_error),
    .apb_locked(u_regs.locked),
    .apb_bad_entry(u_regs.bad_entry),
    .apb_refused(u_regs.refused),
    .apb_layout(u_regs.layout_area),
    .apb_desc(u_regs.desc_area),
    .apb_tmap(u_regs.tmap_area),
    .job_queue_count(u_regs.queue_count),
    .result_count(u_regs.result_count),
    .csr_write(u_regs.csr_write),
    .csr_offset(u_regs.offset),
    .pwdata(pwdata),
    .counter_select(u_regs.counter_sel),
    .counter_event(u_regs.counter_event),
    .fault_event(u_regs.fault_event),
    .irq(irq),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .araddr(m_axi_araddr),
    .arlen(m_axi_arlen),
    .rvalid(m_axi_rvalid),
    .rready(m_axi_rready),
    .rresp(m_axi_rresp),
    .reads_outstanding(u_rdma.outstanding),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tuser(s_axis_tuser),
    .m_axis_tvalid(m_axis_tvalid),
    .tone_valid(tone.valid),
    .tone_muted(u_seq.u_bank.current.muted),
    .tone_range(seqctl.tone_range),
    .tone_lookup(u_seq.u_tone.ctl[u_seq.SEQ_STAGES].lookup),
    .tone_occupied(u_seq.u_tone.ctl[u_seq.SEQ_STAGES].entry.occupied),
    .tone_weighted(u_seq.u_tone.ctl[u_seq.SEQ_STAGES].need),
    .tone_group(u_seq.u_tone.ctl[u_seq.SEQ_STAGES].entry.group),
    .tone_ngroups(u_seq.u_tone.ctl[u_seq.SEQ_STAGES].ngroups),
    .tone_entry_alpha(u_seq.u_tone.ctl[u_seq.SEQ_STAGES].entry.alpha),
    .tone_alpha(u_seq.u_tone.ctl[u_seq.SEQ_STAGES].alpha),
    .tone_sat(seqctl.tone_sat),
    .txv_valid(txv_valid),
    .txv_bank(txv_bank),
    .txv_nfft(txv_nfft),
    .txv_ant_mask(txv_ant_mask),
    .txv_users(txv_users),
    .txv_resp_valid(txv_resp_valid),
    .txv_resp_accept(txv_resp_accept),
    .txv_resp_code(txv_resp_code),
    .txv_check_valid(u_seq.u_txv.lane_valid),
    .bank_state(seqctl.bank_state),
    .active_bank(seqctl.active_bank),
    .pending_count(seqctl.pending_count),
    .commit(u_seq.u_bank.commit),
    .commit_take(u_seq.u_bank.commit_take),
    .swap(u_seq.u_bank.swap),
    .ppdu_muted(seqctl.ppdu_muted),
    .cancel_commit(seqctl.cancel_commit),
    .release_bank(seqctl.release_bank),
    .release_ok(u_seq.u_bank.release_ok),
    .swap_hold(u_seq.u_bank.swap_hold),
    .named_pending(u_seq.u_bank.named_pending),
    .named_flight(u_seq.u_bank.named_flight),
    .tone_shift(seqctl.tone_shift),
    .ppdu_ant_mask(u_seq.u_bank.current.ant_mask),
    .job(u_jobctl.job),
    .disp_req(bank.disp_req),
    .disp_grant(bank.disp_grant),
    .job_end(bank.job_end),
    .busy(jobq.busy),
    .take(jobq.pop),
    .take_flushed(u_jobctl.flushed_take),
    .granted(u_jobctl.granted),
    .abort_job(jobq.abort_job),
    .run_abort(u_jobctl.run_abort),
    .run_error(u_jobctl.run_error),
    .last_write(u_jobctl.last_write),
    .flush(u_regs.flush),
    .result_push(jobq.result_push),
    .result_status(jobq.result_status),
    .result_overflow(jobq.result_overflow),
    .result_space(jobq.result_space),
    .reads_owed(jobq.reads_owed),
    .slot_skipped(jobq.slot_skipped),
    .group_singular(jobq.group_singular),
    .weight_saturated(jobq.weight_saturated),
    .weight_word(jobcfg.weight_sat_valid),
    .weight_word_sat(jobcfg.weight_sat),
    .weight_limited(jobcfg.weight_limited),
    .limit_m_one      (u_wprod.u_limit.root_issue && u_wprod.u_limit.limit
                       && (u_wprod.u_limit.peak_held == FP_ONE)),
    .ginv_valid(ginv.valid),
    .ginv_row(ginv.row),
    .layout_cfg(desc.layout_cfg),
    .hdr_valid(jobcfg.hdr_valid),
    .hdr_done(jobcfg.hdr_done),
    .gram_overflow(jobcfg.gram_overflow),
    .snr_valid(snr_codes.valid),
    .snr_row(snr_codes.row),
    .snr_count(snr_codes.count),
    .snr_code(snr_codes.code),
    .lambda(row_lambda.lambda),
    .lambda_valid(row_lambda.valid),
    .sel_job(sel_ctl.job),
    .sel_start(sel_ctl.start),
    .sel_pass_start(sel_ctl.pass_start),
    .sel_iterate(sel_ctl.iterate),
    .sel_done(sel_ctl.done),
    .sel_flush(sel_ctl.flush),
    .sel_stop_reason(u_sel.u_ctl.stop_reason),
    .sel_floor(u_sel.u_ctl.event_floor),
    .sel_tie(u_sel.u_ctl.event_tie),
    .sel_cut_tie(u_sel.u_ctl.event_cut_tie),
    .sel_drop(u_sel.u_ctl.event_drop),
    .sel_drop_partial(u_sel.u_ctl.event_drop_partial)
);
