// Formal harness of czf_seq: free ports, the contract on them and the properties in proof form.
module czf_seq_fv
  import czf_pkg::*;
#(
    parameter string PROOF = "all",  // property group to assert, the rest are left out
    parameter int REQUEST_STAGE = 7  // stage of the weight request in czf_seq
) (
    input logic clk,
    input logic rst_n,

    input logic [TSF_W-1:0] tsf,

    // TX vector
    input logic                txv_valid,
    input logic                txv_bank,
    input logic [         2:0] txv_nfft,
    input logic [    NANT-1:0] txv_ant_mask,
    input logic [COUNT8_W-1:0] txv_users,
    input logic [ 3*NUSER-1:0] txv_user,
    input logic [ 3*NUSER-1:0] txv_nss,

    // Tone input
    input logic                   s_axis_tvalid,
    input logic [AXIS_DATA_W-1:0] s_axis_tdata,
    input logic [AXIS_USER_W-1:0] s_axis_tuser,
    input logic                   s_axis_tlast,

    // Job control
    input logic       disp_req,
    input logic       job_end,
    input logic       job_ok,
    input logic       job_bank,
    input bank_meta_t job_meta,

    // Firmware
    input logic                    cancel_commit,
    input logic [       NBANK-1:0] release_bank,
    input logic [            31:0] csi_max_age,
    input logic [TONE_SHIFT_W-1:0] tone_shift,

    // Tone-map, weight memory and tone product
    input tmap_entry_t tmap_rd_data,
    input logic        write_dropped,
    input logic        tone_sat
);

  localparam int HOLD_W = $clog2(TONE_LAT + 2);

  localparam bit CHECK_ALL = PROOF == "all";
  localparam bit CHECK_TONE_BANK = CHECK_ALL || PROOF == "tone_bank";
  localparam bit CHECK_TONE_COMMIT = CHECK_ALL || PROOF == "tone_commit";
  localparam bit CHECK_REFUSED = CHECK_ALL || PROOF == "refused";
  localparam bit CHECK_PENDING = CHECK_ALL || PROOF == "pending";
  localparam bit CHECK_ACTIVE = CHECK_ALL || PROOF == "active";
  localparam bit CHECK_GRANT = CHECK_ALL || PROOF == "grant";
  localparam bit CHECK_RESPONSE = CHECK_ALL || PROOF == "response";
  localparam bit CHECK_MODE = CHECK_ALL || PROOF == "mode";
  localparam bit CHECK_COVER = PROOF == "cover";

  // DESIGN
  czf_bank_if bank ();
  czf_tmap_if tmap ();
  czf_seqctl_if seqctl ();
  czf_wread_if wread ();
  czf_wpair_if pair ();
  czf_tone_if tone ();

  logic txv_resp_valid;
  logic txv_resp_accept;
  logic [2:0] txv_resp_code;

  assign bank.disp_req        = disp_req;
  assign bank.job_end         = job_end;
  assign bank.job_ok          = job_ok;
  assign bank.job_bank        = job_bank;
  assign bank.job_meta        = job_meta;
  assign seqctl.cancel_commit = cancel_commit;
  assign seqctl.release_bank  = release_bank;
  assign seqctl.csi_max_age   = csi_max_age;
  assign seqctl.tone_shift    = tone_shift;
  assign tmap.rd_data         = tmap_rd_data;
  assign wread.write_dropped  = write_dropped;
  assign tone.sat             = tone_sat;
  assign pair.w0              = '0;
  assign pair.w1              = '0;
  assign tone.weights         = '0;

  czf_seq dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .tsf            (tsf),
      .txv_valid      (txv_valid),
      .txv_bank       (txv_bank),
      .txv_nfft       (txv_nfft),
      .txv_ant_mask   (txv_ant_mask),
      .txv_users      (txv_users),
      .txv_user       (txv_user),
      .txv_nss        (txv_nss),
      .txv_resp_valid (txv_resp_valid),
      .txv_resp_accept(txv_resp_accept),
      .txv_resp_code  (txv_resp_code),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tuser   (s_axis_tuser),
      .s_axis_tlast   (s_axis_tlast),
      .bank           (bank),
      .tmap           (tmap),
      .seqctl         (seqctl),
      .wread          (wread),
      .pair           (pair),
      .tone           (tone)
  );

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
      .disp_grant     (bank.disp_grant),
      .grant_bank     (bank.grant_bank),
      .job_end        (job_end),
      .job_ok         (job_ok),
      .job_bank       (job_bank),
      .job_mode       ({job_meta.nfft, job_meta.ant_mask}),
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

  // FIRST CYCLE
  // The harness alone has an initial value, so that every proof starts in reset.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) started <= 1'b1;

  always @(posedge clk) begin
    if (!started) assume (!rst_n);
  end

  // CONTRACT
  // czf_jobctl ends only the job that holds the grant, and never in the grant cycle.
  always @(posedge clk) begin
    if (started && rst_n && job_end) assume (ref_state[job_bank] == BANK_WRITING);
  end

  // TONES SEEN AT THE PORT
  // Entry k holds the tone that entered k cycles ago, with the bank that the specification
  // commits for its PPDU.
  logic [REQUEST_STAGE:1] age_valid;
  logic [REQUEST_STAGE:1] age_start;
  logic [REQUEST_STAGE:1] age_muted;
  logic [REQUEST_STAGE:1] age_bank;
  logic                   expect_muted;
  logic                   expect_bank;
  logic                   current_muted;
  logic                   current_bank;

  always_comb begin
    expect_muted = current_muted;
    expect_bank  = current_bank;
    if (commit) begin
      expect_muted = !ref_pend_valid[0];
      expect_bank  = ref_pend_bank[0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_valid     <= '0;
      current_muted <= 1'b1;
    end else begin
      age_valid <= {age_valid[REQUEST_STAGE-1:1], s_axis_tvalid};
      if (commit) current_muted <= expect_muted;
    end
  end

  always_ff @(posedge clk) begin
    age_start <= {age_start[REQUEST_STAGE-1:1], s_axis_tuser[TUSER_PPDU_START]};
    age_muted <= {age_muted[REQUEST_STAGE-1:1], expect_muted};
    age_bank  <= {age_bank[REQUEST_STAGE-1:1], expect_bank};
    if (commit) current_bank <= expect_bank;
  end

  // Bank of the last valid tone that reached the request stage.
  logic seen_tone;
  logic seen_bank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_tone <= 1'b0;
    end else if (age_valid[REQUEST_STAGE]) begin
      seen_tone <= 1'b1;
      seen_bank <= wread.rd_bank;
    end
  end

  // TX VECTORS SEEN AT THE PORT
  logic [TXV_LAT:1] txv_age;

  always_ff @(posedge clk) begin
    if (!rst_n) txv_age <= '0;
    else txv_age <= {txv_age[TXV_LAT-1:1], txv_valid};
  end

  // SWAPS OF THE ACTIVE BANK
  // Cycles since the last commit that swapped the banks, saturating at L + 1.
  logic              swap_now;
  logic [HOLD_W-1:0] since_swap;

  assign swap_now = commit & ref_pend_valid[0] & (ref_pend_bank[0] != ref_active);

  always_ff @(posedge clk) begin
    if (!rst_n) since_swap <= HOLD_W'(TONE_LAT + 1);
    else if (swap_now) since_swap <= HOLD_W'(1);
    else if (since_swap <= HOLD_W'(TONE_LAT)) since_swap <= since_swap + 1'b1;
  end

  // PROPERTIES
  logic                       check;
  logic [TXV_QUEUE_DEPTH-1:0] pend_valid;
  logic [TXV_QUEUE_DEPTH-1:0] pend_bank;
  logic [TXV_QUEUE_DEPTH-1:0] pend_mode_kept;  // entry holds the FFT code and mask it was given
  logic [          NBANK-1:0] named_pending;
  logic                       pending_writing;

  assign check = started;

  // Pending queue of the design, by bank
  always_comb begin
    named_pending   = '0;
    pending_writing = 1'b0;
    for (int i = 0; i < TXV_QUEUE_DEPTH; i++) begin
      pend_valid[i] = dut.u_bank.pend_valid[i];
      pend_bank[i] = dut.u_bank.pend_cfg[i].bank;
      pend_mode_kept[i] = {dut.u_bank.pend_cfg[i].nfft, dut.u_bank.pend_cfg[i].ant_mask}
          == ref_pend_mode[i];
      if (pend_valid[i]) begin
        named_pending[pend_bank[i]] = 1'b1;
        if (dut.state[pend_bank[i]] == BANK_WRITING) pending_writing = 1'b1;
      end
    end
  end

  // The bank of a tone changes only on a tone that carries PPDU start.
  if (CHECK_TONE_BANK) begin : g_tone_bank
    always @(posedge clk) begin
      if (check && age_valid[REQUEST_STAGE] && !age_start[REQUEST_STAGE] && seen_tone) begin
        tone_bank_kept : assert (wread.rd_bank == seen_bank);
      end
    end
  end

  // Every weight read uses the bank at the head of the queue at its PPDU start, a muted PPDU reads
  // nothing, and no read finds its bank WRITING.
  if (CHECK_TONE_COMMIT) begin : g_tone_commit
    always @(posedge clk) begin
      if (check && age_valid[REQUEST_STAGE] && !age_muted[REQUEST_STAGE]) begin
        tone_bank_committed : assert (wread.rd_bank == age_bank[REQUEST_STAGE]);
      end
      if (check && wread.rd_en) begin
        tone_read_in_ppdu : assert (age_valid[REQUEST_STAGE] && !age_muted[REQUEST_STAGE]);
        tone_read_complete : assert (dut.state[wread.rd_bank] != BANK_WRITING);
      end
    end
  end

  // The bank table follows the reference, which takes no action for a refused vector.
  if (CHECK_REFUSED) begin : g_refused
    always @(posedge clk) begin
      if (check) begin
        table_active : assert (dut.active_bank == ref_active);
        table_state : assert (dut.state == ref_state);
        table_queue : assert (pend_valid == ref_pend_valid);
        table_queue_bank : assert (((pend_bank ^ ref_pend_bank) & ref_pend_valid) == '0);
        table_queue_mode : assert ((~pend_mode_kept & ref_pend_valid) == '0);
      end
    end
  end

  // A pending vector names a bank with complete weights, never a WRITING one.
  if (CHECK_PENDING) begin : g_pending
    always @(posedge clk) begin
      if (check) pending_not_writing : assert (!pending_writing);
      if (check && txv_resp_valid && txv_resp_accept) begin
        accept_complete :
        assert (ref_state[ref_resp_bank] == BANK_READY || ref_state[ref_resp_bank] == BANK_USED);
        accept_room : assert (!ref_queue_full);
      end
    end
  end

  if (CHECK_ACTIVE) begin : g_active
    always @(posedge clk) begin
      if (check) active_not_writing : assert (dut.state[dut.active_bank] != BANK_WRITING);
    end
  end

  // A grant needs a request and an EMPTY or USED shadow that no pending vector, no check in flight
  // and no swap of the last L cycles names.
  if (CHECK_GRANT) begin : g_grant
    always @(posedge clk) begin
      if (check && bank.disp_grant) begin
        grant_requested : assert (disp_req);
        grant_shadow : assert (bank.grant_bank != dut.active_bank);
        grant_free :
        assert (dut.state[bank.grant_bank] == BANK_EMPTY
            || dut.state[bank.grant_bank] == BANK_USED);
        grant_after_swap : assert (!swap_now && since_swap > HOLD_W'(TONE_LAT));
        grant_not_in_flight : assert (!ref_named_flight[bank.grant_bank]);
        grant_not_pending : assert (!named_pending[bank.grant_bank]);
      end
    end
  end

  // Every vector presented out of reset is answered exactly TXV_LAT cycles later, once, and no
  // response comes otherwise.
  if (CHECK_RESPONSE) begin : g_response
    always @(posedge clk) begin
      if (check) txv_response : assert (txv_resp_valid == txv_age[TXV_LAT]);
      if (check && txv_resp_valid) begin
        txv_accept_code : assert (txv_resp_accept == (txv_resp_code == 3'(TXV_OK)));
      end
    end
  end

  // MODE MATCH
  // The FFT code and all 16 mask bits of an accepted vector equal those of the job that wrote its
  // bank, so a vector that differs in the upper half of the mask alone is refused.
  logic [NANT+2:0] resp_mode_diff;
  logic            resp_upper_only;  // differs in mask bits 15:8 and nowhere else

  assign resp_mode_diff = ref_resp_mode ^ ref_record_mode[ref_resp_bank];
  assign resp_upper_only = resp_mode_diff[NANT-1:NANT/2] != '0
      && resp_mode_diff[NANT+2:NANT] == '0 && resp_mode_diff[NANT/2-1:0] == '0;

  if (CHECK_MODE) begin : g_mode
    always @(posedge clk) begin
      if (check && txv_resp_valid && txv_resp_accept) begin
        accept_mode : assert (ref_resp_mode == ref_record_mode[ref_resp_bank]);
      end
    end
  end

  // REACHABILITY
  // Every event that the properties above speak of must be reachable under the contract.
  if (CHECK_COVER) begin : g_cover
    always @(posedge clk) begin
      if (check && rst_n) begin
        cover_accepted : cover (txv_resp_valid && txv_resp_accept);
        cover_refused : cover (txv_resp_valid && !txv_resp_accept);
        cover_refused_full : cover (txv_resp_valid && txv_resp_code == 3'(TXV_FULL));
        cover_refused_upper :
        cover (txv_resp_valid && txv_resp_code == 3'(TXV_MODE) && resp_upper_only);
        cover_accepted_upper :
        cover (txv_resp_valid && txv_resp_accept && ref_resp_mode[NANT-1:NANT/2] != '0);
        cover_queue_full : cover (&pend_valid);
        cover_grant : cover (bank.disp_grant);
        cover_grant_reused : cover (bank.disp_grant && dut.state[bank.grant_bank] == BANK_USED);
        cover_job_ready : cover (job_end && job_ok);
        cover_swap : cover (swap_now);
        cover_swap_back : cover (swap_now && ref_pend_bank[0] == 1'b0);
        cover_muted_start : cover (commit && !ref_pend_valid[0]);
        cover_weight_read : cover (wread.rd_en);
        cover_weight_blend : cover (wread.rd_blend);
        cover_release_used :
        cover (release_bank[0] && ref_active && ref_state[0] == BANK_USED
            && !(|(ref_pend_valid & ~ref_pend_bank)) && !ref_named_flight[0]);
      end
    end
  end

endmodule
