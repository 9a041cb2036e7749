// Assertions on TX vectors, the bank table, PPDU commit and the tone control path of czf_seq.
module czf_seq_check
  import czf_pkg::*;
#(
    parameter int SEQ_STAGES = 11,
    parameter int LOOKUP_STAGE = 3,
    parameter int LOOKUP_LAT = 2,
    parameter int REQUEST_STAGE = 7,
    parameter int ALPHA_STAGE = 9,
    parameter int PAIR_STAGE = 10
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

    // Tones
    input logic                        s_axis_tvalid,
    input logic      [AXIS_USER_W-1:0] s_axis_tuser,
    input ppdu_cfg_t                   tone_cfg,
    input logic      [  NGROUPS_W-1:0] tone_ngroups,
    input logic                        tmap_rd_en,
    input logic      [     SLOT_W-1:0] tmap_rd_slot,
    input logic      [    ALPHA_W-1:0] tmap_rd_alpha,
    input logic      [      NSLOT-1:0] slot_ref,
    input logic                        wread_rd_en,
    input logic                        wread_rd_bank,
    input logic      [    GROUP_W-1:0] wread_rd_addr,
    input logic                        wread_rd_blend,
    input logic                        pair_valid,
    input logic      [    ALPHA_W-1:0] pair_alpha,
    input logic                        tone_valid,
    input logic                        tone_zero,
    input logic      [       NANT-1:0] tone_ant_mask,

    // Bank table
    input bank_state_e [          NBANK-1:0] state,
    input logic                              active_bank,
    input logic        [TXV_QUEUE_DEPTH-1:0] pend_valid,
    input ppdu_cfg_t   [TXV_QUEUE_DEPTH-1:0] pend_cfg,
    input bank_meta_t  [          NBANK-1:0] record,
    input logic        [                1:0] pending_count,
    input logic                              disp_req,
    input logic                              disp_grant,
    input logic                              grant_bank,
    input logic                              job_end,
    input logic                              job_bank,
    input logic        [          NBANK-1:0] release_bank
);

  localparam int WREAD_LAT = PAIR_STAGE - REQUEST_STAGE;
  localparam int ALPHA_LEAD = PAIR_STAGE - ALPHA_STAGE;  // fraction ahead of its pair
  localparam int INTERP_LAT = SEQ_STAGES - PAIR_STAGE;
  localparam int READ_TO_TONE = SEQ_STAGES - REQUEST_STAGE;
  localparam int ENTRY_TO_REQUEST = REQUEST_STAGE - LOOKUP_STAGE - LOOKUP_LAT;  // rd_data to request
  localparam int HISTORY = (TXV_LAT > SEQ_STAGES) ? TXV_LAT : SEQ_STAGES;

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

  function automatic logic legal_step(input bank_state_e from, input bank_state_e to);
    unique case (from)
      BANK_EMPTY:   return to == BANK_WRITING;
      BANK_WRITING: return to == BANK_READY || to == BANK_EMPTY;
      BANK_READY:   return to == BANK_USED || to == BANK_EMPTY;
      BANK_USED:    return to == BANK_EMPTY || to == BANK_WRITING;
      default:      return 1'b0;
    endcase
  endfunction

  logic        ppdu_start;
  bank_state_e active_state;

  assign ppdu_start   = s_axis_tvalid & s_axis_tuser[TUSER_PPDU_START];
  assign active_state = state[active_bank];

  // PREVIOUS CYCLE
  // Kept in registers so that no property compares across a reset.
  logic                    ran_before;
  bank_state_e [NBANK-1:0] state_before;
  bank_state_e             active_state_before;
  logic                    active_before;
  logic                    start_before;
  logic                    grant_before;
  logic                    grant_bank_before;

  always_ff @(posedge clk) begin
    ran_before          <= rst_n;
    state_before        <= state;
    active_state_before <= active_state;
    active_before       <= active_bank;
    start_before        <= ppdu_start;
    grant_before        <= disp_grant;
    grant_bank_before   <= grant_bank;
  end

  // TX-VECTOR RESPONSE
  a_txv_answered :
  assert property (txv_valid |-> ##TXV_LAT txv_resp_valid)
  else $error("TX vector without a response after TXV_LAT cycles");

  a_txv_asked :
  assert property (disable iff (!settled[TXV_LAT]) txv_resp_valid |-> $past(txv_valid, TXV_LAT))
  else $error("TX-vector response without a vector TXV_LAT cycles earlier");

  a_txv_accept_code :
  assert property (txv_resp_valid |-> txv_resp_accept == (txv_resp_code == 3'(TXV_OK)))
  else $error("TX-vector accept bit disagrees with its code");

  // Mode match takes all 16 bits of the mask. An accepted vector has the FFT size and the mask of
  // the record of its bank as it stands in the response cycle, which is the record checked.
  logic [TXV_LAT:1]           txv_bank_before;
  logic [TXV_LAT:1][     2:0] txv_nfft_before;
  logic [TXV_LAT:1][NANT-1:0] txv_mask_before;

  always_ff @(posedge clk) begin
    txv_bank_before <= {txv_bank_before[TXV_LAT-1:1], txv_bank};
    txv_nfft_before <= {txv_nfft_before[TXV_LAT-1:1], txv_nfft};
    txv_mask_before <= {txv_mask_before[TXV_LAT-1:1], txv_ant_mask};
  end

  a_txv_accept_mode :
  assert property (disable iff (!settled[TXV_LAT]) txv_resp_valid && txv_resp_accept |->
      txv_mask_before[TXV_LAT] == record[txv_bank_before[TXV_LAT]].ant_mask
      && txv_nfft_before[TXV_LAT] == 3'(record[txv_bank_before[TXV_LAT]].nfft))
  else
    $error(
        "vector accepted with mask %h for bank %0d, whose job used mask %h",
        txv_mask_before[TXV_LAT],
        txv_bank_before[TXV_LAT],
        record[txv_bank_before[TXV_LAT]].ant_mask
    );

  a_txv_code_range :
  assert property (txv_resp_valid |-> txv_resp_code <= 3'(TXV_FULL))
  else $error("TX-vector code out of range");

  // PENDING QUEUE
  a_pending_count :
  assert property (pending_count <= 2'(TXV_QUEUE_DEPTH))
  else $error("pending queue overflow");

  for (genvar i = 0; i < TXV_QUEUE_DEPTH; i++) begin : g_pending
    if (i > 0) begin : g_packed
      a_pending_packed :
      assert property (pend_valid[i] |-> pend_valid[i-1])
      else $error("pending queue has a hole below entry %0d", i);
    end

    a_grant_not_named :
    assert property (disp_grant |-> !(pend_valid[i] && pend_cfg[i].bank == grant_bank))
    else $error("grant on a bank that pending vector %0d names", i);

    a_pending_mask :
    assert property (pend_valid[i] |-> pend_cfg[i].ant_mask == record[pend_cfg[i].bank].ant_mask)
    else $error("pending vector %0d carries another mask than its bank's record", i);

    a_pending_complete :
    assert property (pend_valid[i] |->
        state[pend_cfg[i].bank] == BANK_READY || state[pend_cfg[i].bank] == BANK_USED)
    else $error("pending vector %0d names a bank without complete weights", i);
  end

  // BANK TABLE
  a_active_not_writing :
  assert property (state[active_bank] != BANK_WRITING)
  else $error("active bank is WRITING");

  a_active_kept :
  assert property (ran_before && active_bank == active_before && active_state_before != BANK_EMPTY
                   |-> active_state != BANK_EMPTY)
  else $error("active bank lost its weights");

  a_swap_on_start :
  assert property (ran_before && active_bank != active_before |-> start_before)
  else $error("active bank changed without a PPDU start");

  for (genvar b = 0; b < NBANK; b++) begin : g_bank
    logic step_legal;
    assign step_legal = legal_step(state_before[b], state[b]);

    a_legal_step :
    assert property (ran_before && state[b] != state_before[b] |-> step_legal)
    else $error("bank %0d made an illegal state change", b);

    a_writing_on_grant :
    assert property (ran_before && state[b] == BANK_WRITING && state_before[b] != BANK_WRITING
                     |-> grant_before && grant_bank_before == 1'(b))
    else $error("bank %0d became WRITING without a grant", b);

    a_release_not_active :
    assert property (release_bank[b] && active_bank == 1'(b) && state[b] != BANK_EMPTY
                     |=> state[b] != BANK_EMPTY)
    else $error("release emptied the active bank %0d", b);
  end

  // DISPATCH GRANT
  a_grant_requested :
  assert property (disp_grant |-> disp_req)
  else $error("grant without a request");

  a_grant_shadow :
  assert property (disp_grant |-> grant_bank != active_bank
                   && (state[grant_bank] == BANK_EMPTY || state[grant_bank] == BANK_USED))
  else $error("grant on a bank that is active or holds unused weights");

  a_grant_after_swap :
  assert property (ran_before && active_bank != active_before |-> !disp_grant [* TONE_LAT])
  else $error("grant within L cycles of a swap");

  a_job_end_writing :
  assert property (job_end |-> state[job_bank] == BANK_WRITING)
  else $error("job end on a bank that no job was writing");

  // TONE CONTROL
  // Tones of one PPDU share one configuration, so no PPDU mixes banks or maps.
  ppdu_cfg_t last_cfg;
  logic      seen_tone;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_tone <= 1'b0;
    end else if (s_axis_tvalid) begin
      seen_tone <= 1'b1;
      last_cfg  <= tone_cfg;
    end
  end

  a_one_cfg_per_ppdu :
  assert property (s_axis_tvalid && !ppdu_start && seen_tone |-> tone_cfg == last_cfg)
  else $error("configuration changed inside a PPDU");

  // A tone reaches czf_tone with all 16 mask bits of the configuration it took at the port.
  logic [SEQ_STAGES:1][NANT-1:0] mask_before;  // [k]: k cycles back

  always_ff @(posedge clk) mask_before <= {mask_before[SEQ_STAGES-1:1], tone_cfg.ant_mask};

  a_tone_mask :
  assert property (disable iff (!settled[SEQ_STAGES]) tone_valid |->
      tone_ant_mask == mask_before[SEQ_STAGES])
  else $error("tone reached czf_tone with another antenna mask than its configuration");

  a_tone_latency :
  assert property (s_axis_tvalid |-> ##SEQ_STAGES tone_valid)
  else $error("tone lost on its way to czf_tone");

  // The origin is traced through the pair stage, which a_pair_origin ties to the input port.
  a_tone_origin :
  assert property (disable iff (!settled[INTERP_LAT]) tone_valid |-> $past(pair_valid, INTERP_LAT))
  else $error("tone at czf_tone without a tone at czf_winterp");

  a_lookup_stage :
  assert property (disable iff (!settled[LOOKUP_STAGE]) tmap_rd_en |-> $past(
      s_axis_tvalid, LOOKUP_STAGE
  ))
  else $error("tone-map read without a tone");

  a_lookup_locked :
  assert property (tmap_rd_en |-> slot_ref[tmap_rd_slot])
  else $error("tone-map read from a slot that is not locked");

  a_request_stage :
  assert property (disable iff (!settled[REQUEST_STAGE]) wread_rd_en |-> $past(
      s_axis_tvalid, REQUEST_STAGE
  ))
  else $error("weight read without a tone");

  a_request_bank :
  assert property (wread_rd_en |-> state[wread_rd_bank] != BANK_WRITING)
  else $error("weight read from a bank that is being written");

  a_weights_read :
  assert property (wread_rd_en |-> ##READ_TO_TONE tone_valid && !tone_zero)
  else $error("weight word read for a tone that is zeroed");

  a_weights_present :
  assert property (disable iff (!settled[READ_TO_TONE]) tone_valid && !tone_zero |-> $past(
      wread_rd_en, READ_TO_TONE
  ))
  else $error("tone multiplied without a weight read");

  // INTERPOLATION FRACTION
  // The fraction of group g is used only when group g + 1 is in the bank, compared in 11 bits.
  function automatic logic [ALPHA_W-1:0] forced_alpha(
      input logic read, input logic [GROUP_W-1:0] group, input logic [NGROUPS_W-1:0] ngroups,
      input logic [ALPHA_W-1:0] alpha);
    return (read && {1'b0, group} + NGROUPS_W'(1) < ngroups) ? alpha : '0;
  endfunction

  // Ngroups and entry of the tone at the request stage, taken from the ports
  logic [   REQUEST_STAGE:1][NGROUPS_W-1:0] ngroups_before;  // [k]: k cycles back
  logic [ENTRY_TO_REQUEST:1][  ALPHA_W-1:0] entry_alpha_before;
  logic [       ALPHA_W-1:0]                request_alpha;

  always_ff @(posedge clk) begin
    ngroups_before     <= {ngroups_before[REQUEST_STAGE-1:1], tone_ngroups};
    entry_alpha_before <= {entry_alpha_before[ENTRY_TO_REQUEST-1:1], tmap_rd_alpha};
  end

  assign request_alpha = forced_alpha(
      wread_rd_en,
      wread_rd_addr,
      ngroups_before[REQUEST_STAGE],
      entry_alpha_before[ENTRY_TO_REQUEST]
  );

  a_blend_read :
  assert property (wread_rd_blend |-> wread_rd_en)
  else $error("blend requested without a weight read");

  a_blend_next_group :
  assert property (disable iff (!settled[REQUEST_STAGE]) wread_rd_blend |->
      {1'b0, wread_rd_addr} + NGROUPS_W'(1) < ngroups_before[REQUEST_STAGE])
  else $error("blend requested on the last group of the bank");

  a_blend_alpha :
  assert property (disable iff (!settled[REQUEST_STAGE]) wread_rd_blend == (request_alpha != '0))
  else $error("blend disagrees with the fraction of the tone-map entry");

  a_pair_latency :
  assert property (s_axis_tvalid |-> ##PAIR_STAGE pair_valid)
  else $error("tone lost on its way to czf_winterp");

  a_pair_origin :
  assert property (disable iff (!settled[PAIR_STAGE]) pair_valid |-> $past(
      s_axis_tvalid, PAIR_STAGE
  ))
  else $error("fraction at czf_winterp without an input tone");

  // The fraction leaves ALPHA_LEAD cycles ahead of its word pair, so both are judged at the pair
  // stage of their tone.
  a_pair_alpha :
  assert property (disable iff (!settled[PAIR_STAGE]) pair_valid |-> $past(
      pair_alpha, ALPHA_LEAD
  ) == $past(
      request_alpha, WREAD_LAT
  ))
  else $error("fraction differs from the tone-map entry after forcing");

  a_pair_alpha_zeroed :
  assert property (disable iff (!settled[INTERP_LAT+ALPHA_LEAD]) tone_valid && tone_zero |-> $past(
      pair_alpha, INTERP_LAT + ALPHA_LEAD
  ) == '0)
  else $error("nonzero fraction on a zeroed tone");

  // The lane map must be one-to-one, because the lane select ORs the lanes of a column.
  function automatic logic columns_distinct(input logic [NSTREAM-1:0] enable,
                                            input logic [NSTREAM-1:0][STREAM_W-1:0] column);
    for (int s = 0; s < NSTREAM; s++) begin
      for (int t = s + 1; t < NSTREAM; t++) begin
        if (enable[s] && enable[t] && column[s] == column[t]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  logic lanes_distinct;

  assign lanes_distinct = columns_distinct(tone_cfg.lane_enable, tone_cfg.lane_column);

  a_lane_map :
  assert property (s_axis_tvalid && !lanes_distinct |-> ##SEQ_STAGES !tone_valid || tone_zero)
  else $error("two lanes feed one column");

endmodule

bind czf_seq czf_seq_check #(
    .SEQ_STAGES   (SEQ_STAGES),
    .LOOKUP_STAGE (LOOKUP_STAGE),
    .LOOKUP_LAT   (LOOKUP_LAT),
    .REQUEST_STAGE(REQUEST_STAGE),
    .ALPHA_STAGE  (ALPHA_STAGE),
    .PAIR_STAGE   (PAIR_STAGE)
) u_seq_check (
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
    .tone_cfg       (tone_cfg),
    .tone_ngroups   (tone_ngroups),
    .tmap_rd_en     (tmap.rd_en),
    .tmap_rd_slot   (tmap.rd_slot),
    .tmap_rd_alpha  (tmap.rd_data.alpha),
    .slot_ref       (tmap.slot_ref),
    .wread_rd_en    (wread.rd_en),
    .wread_rd_bank  (wread.rd_bank),
    .wread_rd_addr  (wread.rd_addr),
    .wread_rd_blend (wread.rd_blend),
    .pair_valid     (pair.valid),
    .pair_alpha     (pair.alpha),
    .tone_valid     (tone.valid),
    .tone_zero      (tone.zero),
    .tone_ant_mask  (tone.ant_mask),
    .state          (state),
    .active_bank    (active_bank),
    .pend_valid     (u_bank.pend_valid),
    .pend_cfg       (u_bank.pend_cfg),
    .record         (record),
    .pending_count  (seqctl.pending_count),
    .disp_req       (bank.disp_req),
    .disp_grant     (bank.disp_grant),
    .grant_bank     (bank.grant_bank),
    .job_end        (bank.job_end),
    .job_bank       (bank.job_bank),
    .release_bank   (seqctl.release_bank)
);
