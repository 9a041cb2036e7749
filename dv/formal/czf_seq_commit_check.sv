// Bank-commit atomicity and the TX-vector response bound of czf_seq, as concurrent assertions.
module czf_seq_commit_check
  import czf_pkg::*;
#(
    parameter int REQUEST_STAGE = 7
) (
    input logic clk,
    input logic rst_n,

    // TX vectors
    input logic            txv_valid,
    input logic            txv_bank,
    input logic [     2:0] txv_nfft,
    input logic [NANT-1:0] txv_ant_mask,
    input logic            txv_resp_valid,
    input logic            txv_resp_accept,
    input logic [     2:0] txv_resp_code,

    // Tones and weight reads
    input logic                   s_axis_tvalid,
    input logic [AXIS_USER_W-1:0] s_axis_tuser,
    input logic                   wread_rd_en,
    input logic                   wread_rd_bank,

    // Bank table
    input bank_state_e [          NBANK-1:0] state,
    input logic                              active_bank,
    input logic        [TXV_QUEUE_DEPTH-1:0] pend_valid,
    input ppdu_cfg_t   [TXV_QUEUE_DEPTH-1:0] pend_cfg,
    input logic                              disp_req,
    input logic                              disp_grant,
    input logic                              grant_bank,
    input logic                              job_end,
    input logic                              job_ok,
    input logic                              job_bank,
    input logic        [           NANT+2:0] job_mode,       // FFT code and mask
    input logic                              cancel_commit,
    input logic        [          NBANK-1:0] release_bank
);

  localparam int HISTORY = (TXV_LAT > REQUEST_STAGE) ? TXV_LAT : REQUEST_STAGE;

  // START
  // Not every checker uses every flag.
  /* verilator lint_off UNUSEDSIGNAL */
  logic started;
  logic judge;
  logic [HISTORY:1] settled;
  /* verilator lint_on UNUSEDSIGNAL */

  czf_check_reset #(
      .HISTORY(HISTORY)
  ) u_start (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started),
      .judge  (judge),
      .settled(settled)
  );

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!judge);

  // REFERENCE BANK TABLE
  logic                                        commit;
  bank_state_e [          NBANK-1:0]           ref_state;
  logic                                        ref_active;
  logic        [TXV_QUEUE_DEPTH-1:0]           ref_pend_valid;
  logic        [TXV_QUEUE_DEPTH-1:0]           ref_pend_bank;
  logic        [TXV_QUEUE_DEPTH-1:0][NANT+2:0] ref_pend_mode;
  logic        [          NBANK-1:0][NANT+2:0] ref_record_mode;
  logic        [          NBANK-1:0]           ref_named_flight;
  logic                                        ref_resp_bank;
  logic        [           NANT+2:0]           ref_resp_mode;
  logic                                        ref_queue_full;

  assign commit = s_axis_tvalid & s_axis_tuser[TUSER_PPDU_START];

  czf_seq_bank_ref u_ref (
      .clk            (clk),
      .rst_n          (rst_n),
      .txv_valid      (txv_valid),
      .txv_bank       (txv_bank),
      .txv_nfft       (txv_nfft),
      .txv_ant_mask   (txv_ant_mask),
      .txv_resp_valid (txv_resp_valid),
      .txv_resp_accept(txv_resp_accept),
      .commit         (commit),
      .cancel_commit  (cancel_commit),
      .release_bank   (release_bank),
      .disp_grant     (disp_grant),
      .grant_bank     (grant_bank),
      .job_end        (job_end),
      .job_ok         (job_ok),
      .job_bank       (job_bank),
      .job_mode       (job_mode),
      .state          (ref_state),
      .active_bank    (ref_active),
      .pend_valid     (ref_pend_valid),
      .pend_bank      (ref_pend_bank),
      .pend_mode      (ref_pend_mode),
      .record_mode    (ref_record_mode),
      .named_flight   (ref_named_flight),
      .resp_bank      (ref_resp_bank),
      .resp_mode      (ref_resp_mode),
      .queue_full     (ref_queue_full)
  );

  // COMMITTED BANK OF THE CURRENT PPDU
  logic expect_muted;
  logic expect_bank;
  logic current_muted;
  logic current_bank;
  logic swap_now;

  always_comb begin
    expect_muted = current_muted;
    expect_bank  = current_bank;
    if (commit) begin
      expect_muted = !ref_pend_valid[0];
      expect_bank  = ref_pend_bank[0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) current_muted <= 1'b1;
    else if (commit) current_muted <= expect_muted;
  end

  always_ff @(posedge clk) begin
    if (commit) current_bank <= expect_bank;
  end

  assign swap_now = commit & ref_pend_valid[0] & (ref_pend_bank[0] != ref_active);

  // Bank of the last valid tone that reached the request stage
  // A tone presented in reset is dropped, so it never reaches the request stage.
  logic [REQUEST_STAGE:1] age_valid;
  logic [REQUEST_STAGE:1] age_start;
  logic                   request_tone;
  logic                   request_start;
  logic                   seen_tone;
  logic                   seen_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) age_valid <= '0;
    else age_valid <= {age_valid[REQUEST_STAGE-1:1], s_axis_tvalid};
  end

  always_ff @(posedge clk) begin
    age_start <= {age_start[REQUEST_STAGE-1:1], s_axis_tuser[TUSER_PPDU_START]};
  end

  assign request_tone  = age_valid[REQUEST_STAGE];
  assign request_start = age_start[REQUEST_STAGE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_tone <= 1'b0;
    end else if (request_tone) begin
      seen_tone <= 1'b1;
      seen_bank <= wread_rd_bank;
    end
  end

  // Pending queue of the design, by bank
  logic [NBANK-1:0] named_pending;

  always_comb begin
    named_pending = '0;
    for (int i = 0; i < TXV_QUEUE_DEPTH; i++) begin
      if (pend_valid[i]) named_pending[pend_cfg[i].bank] = 1'b1;
    end
  end

  // CONTRACT
  m_job_end_writing :
  assert property (job_end |-> ref_state[job_bank] == BANK_WRITING)
  else $error("job end on a bank that holds no grant");

  // TONE BANK
  a_tone_bank_kept :
  assert property (request_tone && !request_start && seen_tone |-> wread_rd_bank == seen_bank)
  else $error("tone bank changed without a PPDU start");

  a_tone_bank_committed :
  assert property (s_axis_tvalid && !expect_muted |-> ##REQUEST_STAGE wread_rd_bank == $past(
      expect_bank, REQUEST_STAGE
  ))
  else $error("tone does not carry the bank committed at its PPDU start");

  a_tone_read_in_ppdu :
  assert property (disable iff (!settled[REQUEST_STAGE]) wread_rd_en |-> $past(
      s_axis_tvalid && !expect_muted, REQUEST_STAGE
  ))
  else $error("weight read for a muted PPDU or without a tone");

  a_tone_read_complete :
  assert property (wread_rd_en |-> state[wread_rd_bank] != BANK_WRITING)
  else $error("weight read from a WRITING bank");

  // BANK TABLE
  // The reference takes no action for a refused vector.
  a_table_active :
  assert property (active_bank == ref_active)
  else $error("active bank differs from the reference");

  a_table_state :
  assert property (state == ref_state)
  else $error("bank states differ from the reference");

  a_table_queue :
  assert property (pend_valid == ref_pend_valid)
  else $error("pending queue occupancy differs from the reference");

  for (genvar i = 0; i < TXV_QUEUE_DEPTH; i++) begin : g_entry
    a_table_queue_bank :
    assert property (ref_pend_valid[i] |-> pend_cfg[i].bank == ref_pend_bank[i])
    else $error("pending entry %0d names another bank than the reference", i);

    a_table_queue_mode :
    assert property (ref_pend_valid[i] |->
        {pend_cfg[i].nfft, pend_cfg[i].ant_mask} == ref_pend_mode[i])
    else $error("pending entry %0d lost the FFT size or mask it was accepted with", i);

    a_pending_not_writing :
    assert property (pend_valid[i] |-> state[pend_cfg[i].bank] != BANK_WRITING)
    else $error("pending entry %0d names a WRITING bank", i);
  end

  a_accept_complete :
  assert property (txv_resp_valid && txv_resp_accept |->
      ref_state[ref_resp_bank] == BANK_READY || ref_state[ref_resp_bank] == BANK_USED)
  else $error("vector accepted for a bank without complete weights");

  a_accept_room :
  assert property (txv_resp_valid && txv_resp_accept |-> !ref_queue_full)
  else $error("vector accepted with two already pending");

  // All 16 mask bits take part in the mode match.
  a_accept_mode :
  assert property (txv_resp_valid && txv_resp_accept |->
      ref_resp_mode == ref_record_mode[ref_resp_bank])
  else
    $error(
        "vector accepted with FFT code and mask %h for bank %0d, whose job had %h",
        ref_resp_mode,
        ref_resp_bank,
        ref_record_mode[ref_resp_bank]
    );

  a_active_not_writing :
  assert property (state[active_bank] != BANK_WRITING)
  else $error("active bank is WRITING");

  // DISPATCH GRANT
  a_grant_requested :
  assert property (disp_grant |-> disp_req)
  else $error("grant without a request");

  a_grant_shadow :
  assert property (disp_grant |-> grant_bank != active_bank)
  else $error("grant on the active bank");

  a_grant_free :
  assert property (disp_grant |-> state[grant_bank] == BANK_EMPTY || state[grant_bank] == BANK_USED)
  else $error("grant on a bank that is WRITING or READY");

  a_grant_after_swap :
  assert property (swap_now |-> !disp_grant [* TONE_LAT + 1])
  else $error("grant within L cycles of a swap");

  a_grant_not_in_flight :
  assert property (disp_grant |-> !ref_named_flight[grant_bank])
  else $error("grant on a bank named by a TX-vector check in flight");

  a_grant_not_pending :
  assert property (disp_grant |-> !named_pending[grant_bank])
  else $error("grant on a bank named by a pending vector");

  // TX-VECTOR RESPONSE
  a_txv_response :
  assert property (txv_valid |-> ##TXV_LAT txv_resp_valid)
  else $error("TX vector not answered after TXV_LAT cycles");

  a_txv_response_asked :
  assert property (disable iff (!settled[TXV_LAT]) txv_resp_valid |-> $past(txv_valid, TXV_LAT))
  else $error("TX-vector response without a vector");

  a_txv_accept_code :
  assert property (txv_resp_valid |-> txv_resp_accept == (txv_resp_code == 3'(TXV_OK)))
  else $error("TX-vector accept bit disagrees with its code");

endmodule

bind czf_seq czf_seq_commit_check #(
    .REQUEST_STAGE(REQUEST_STAGE)
) u_seq_commit_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .txv_valid      (txv_valid),
    .txv_bank       (txv_bank),
    .txv_nfft       (txv_nfft),
    .txv_ant_mask   (txv_ant_mask),
    .txv_resp_valid (txv_resp_valid),
    .txv_resp_accept(txv_resp_accept),
    .txv_resp_code  (txv_resp_code),
    .s_axis_tvalid  (s_axis_tvalid),
    .s_axis_tuser   (s_axis_tuser),
    .wread_rd_en    (wread.rd_en),
    .wread_rd_bank  (wread.rd_bank),
    .state          (state),
    .active_bank    (active_bank),
    .pend_valid     (u_bank.pend_valid),
    .pend_cfg       (u_bank.pend_cfg),
    .disp_req       (bank.disp_req),
    .disp_grant     (bank.disp_grant),
    .grant_bank     (bank.grant_bank),
    .job_end        (bank.job_end),
    .job_ok         (bank.job_ok),
    .job_bank       (bank.job_bank),
    .job_mode       ({bank.job_meta.nfft, bank.job_meta.ant_mask}),
    .cancel_commit  (seqctl.cancel_commit),
    .release_bank   (seqctl.release_bank)
);
