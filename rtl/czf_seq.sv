// Tone sequencer: TX vectors, bank table, PPDU commit and per-tone control.
module czf_seq
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [TSF_W-1:0] tsf,

    // TX vector
    input  logic                txv_valid,
    input  logic                txv_bank,
    input  logic [         2:0] txv_nfft,
    input  logic [    NANT-1:0] txv_ant_mask,
    input  logic [COUNT8_W-1:0] txv_users,
    input  logic [ 3*NUSER-1:0] txv_user,
    input  logic [ 3*NUSER-1:0] txv_nss,
    output logic                txv_resp_valid,
    output logic                txv_resp_accept,
    output logic [         2:0] txv_resp_code,

    // Tone input
    input logic                   s_axis_tvalid,
    input logic [AXIS_DATA_W-1:0] s_axis_tdata,
    input logic [AXIS_USER_W-1:0] s_axis_tuser,
    input logic                   s_axis_tlast,

    czf_bank_if.seq   bank,
    czf_tmap_if.seq   tmap,
    czf_seqctl_if.seq seqctl,
    czf_wread_if.seq  wread,
    czf_wpair_if.seq  pair,
    czf_tone_if.seq   tone
);

  localparam int SEQ_STAGES = TONE_LAT - tone.PRODUCT_LAT;  // input port to czf_tone
  localparam int LOOKUP_STAGE = 3;
  localparam int LOOKUP_LAT = tmap.TMAP_LAT;
  localparam int PAIR_STAGE = SEQ_STAGES - pair.INTERP_LAT;
  localparam int ALPHA_STAGE = PAIR_STAGE - pair.ALPHA_LEAD;
  localparam int REQUEST_STAGE = PAIR_STAGE - wread.WREAD_LAT;

  ppdu_cfg_t                   tone_cfg;
  logic        [NGROUPS_W-1:0] tone_ngroups;
  logic        [    TXV_LAT:0] flight_valid;
  logic        [    TXV_LAT:0] flight_bank;
  logic                        push;
  ppdu_cfg_t                   push_cfg;
  logic        [NGROUPS_W-1:0] push_ngroups;
  bank_state_e [    NBANK-1:0] state_next;
  logic        [          1:0] pending_count_next;
  bank_meta_t  [    NBANK-1:0] record;
  bank_state_e [    NBANK-1:0] state;
  logic                        active_bank;
  logic                        ppdu_muted;
  logic                        range_event;

  // TX-VECTOR CHECK
  czf_seq_txv u_txv (
      .clk               (clk),
      .rst_n             (rst_n),
      .txv_valid         (txv_valid),
      .txv_bank          (txv_bank),
      .txv_nfft          (txv_nfft),
      .txv_ant_mask      (txv_ant_mask),
      .txv_users         (txv_users),
      .txv_user          (txv_user),
      .txv_nss           (txv_nss),
      .txv_resp_valid    (txv_resp_valid),
      .txv_resp_accept   (txv_resp_accept),
      .txv_resp_code     (txv_resp_code),
      .tsf               (tsf),
      .csi_max_age       (seqctl.csi_max_age),
      .state_next        (state_next),
      .pending_count_next(pending_count_next),
      .record            (record),
      .job_end           (bank.job_end),
      .job_ok            (bank.job_ok),
      .job_bank          (bank.job_bank),
      .job_meta          (bank.job_meta),
      .flight_valid      (flight_valid),
      .flight_bank       (flight_bank),
      .push              (push),
      .push_cfg          (push_cfg),
      .push_ngroups      (push_ngroups)
  );

  // BANK TABLE AND COMMIT
  czf_seq_bank u_bank (
      .clk               (clk),
      .rst_n             (rst_n),
      .tone_valid        (s_axis_tvalid),
      .ppdu_start        (s_axis_tuser[TUSER_PPDU_START]),
      .tone_cfg          (tone_cfg),
      .tone_ngroups      (tone_ngroups),
      .flight_valid      (flight_valid),
      .flight_bank       (flight_bank),
      .push              (push),
      .push_cfg          (push_cfg),
      .push_ngroups      (push_ngroups),
      .state_next        (state_next),
      .pending_count_next(pending_count_next),
      .record            (record),
      .disp_req          (bank.disp_req),
      .disp_grant        (bank.disp_grant),
      .grant_bank        (bank.grant_bank),
      .job_end           (bank.job_end),
      .job_ok            (bank.job_ok),
      .job_bank          (bank.job_bank),
      .job_meta          (bank.job_meta),
      .cancel_commit     (seqctl.cancel_commit),
      .release_bank      (seqctl.release_bank),
      .tone_shift        (seqctl.tone_shift),
      .state             (state),
      .active_bank       (active_bank),
      .pending_count     (seqctl.pending_count),
      .current_muted     (seqctl.current_muted),
      .ppdu_muted        (ppdu_muted),
      .slot_ref          (tmap.slot_ref)
  );

  assign seqctl.bank_state  = state;
  assign seqctl.active_bank = active_bank;
  assign wread.active_bank  = active_bank;

  // TONE CONTROL
  czf_seq_tone #(
      .COPIES       (tone.PARTS),
      .STAGES       (SEQ_STAGES),
      .LOOKUP_STAGE (LOOKUP_STAGE),
      .LOOKUP_LAT   (LOOKUP_LAT),
      .REQUEST_STAGE(REQUEST_STAGE),
      .ALPHA_STAGE  (ALPHA_STAGE),
      .PAIR_STAGE   (PAIR_STAGE)
  ) u_tone (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axis_tvalid (s_axis_tvalid),
      .s_axis_tdata  (s_axis_tdata),
      .s_axis_tuser  (s_axis_tuser),
      .s_axis_tlast  (s_axis_tlast),
      .tone_cfg      (tone_cfg),
      .tone_ngroups  (tone_ngroups),
      .tmap_rd_en    (tmap.rd_en),
      .tmap_rd_slot  (tmap.rd_slot),
      .tmap_rd_tone  (tmap.rd_tone),
      .tmap_rd_data  (tmap.rd_data),
      .wread_rd_en   (wread.rd_en),
      .wread_rd_bank (wread.rd_bank),
      .wread_rd_addr (wread.rd_addr),
      .wread_rd_blend(wread.rd_blend),
      .pair_valid    (pair.valid),
      .pair_alpha    (pair.alpha),
      .out_valid     (tone.valid),
      .out_columns   (tone.columns),
      .out_user      (tone.user),
      .out_last      (tone.last),
      .out_zero      (tone.zero),
      .out_ant_mask  (tone.ant_mask),
      .out_shift     (tone.shift),
      .range_event   (range_event)
  );

  // EVENTS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seqctl.ppdu_muted   <= 1'b0;
      seqctl.tone_range   <= 1'b0;
      seqctl.tone_sat     <= 1'b0;
      seqctl.txv_refused  <= 1'b0;
      seqctl.active_write <= 1'b0;
    end else begin
      seqctl.ppdu_muted   <= ppdu_muted;
      seqctl.tone_range   <= range_event;
      seqctl.tone_sat     <= tone.sat;
      seqctl.txv_refused  <= txv_resp_valid & ~txv_resp_accept;
      seqctl.active_write <= wread.write_dropped;
    end
  end

endmodule
