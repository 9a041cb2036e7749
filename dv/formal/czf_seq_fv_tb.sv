// Random stimulus for the czf_seq formal harness, so that its checkers also run in simulation.
module czf_seq_fv_tb;
  import czf_pkg::*;

  localparam int MODES = 4;
  localparam int JOB_MIN = 3;
  localparam int JOB_MAX = 80;
  localparam int NGROUPS = 16;

  logic                           clk;
  logic                           rst_n;
  logic        [       TSF_W-1:0] tsf;
  logic                           txv_valid;
  logic                           txv_bank;
  logic        [             2:0] txv_nfft;
  logic        [        NANT-1:0] txv_ant_mask;
  logic        [    COUNT8_W-1:0] txv_users;
  logic        [     3*NUSER-1:0] txv_user;
  logic        [     3*NUSER-1:0] txv_nss;
  logic                           s_axis_tvalid;
  logic        [ AXIS_DATA_W-1:0] s_axis_tdata;
  logic        [ AXIS_USER_W-1:0] s_axis_tuser;
  logic                           s_axis_tlast;
  logic                           disp_req;
  logic                           job_end;
  logic                           job_ok;
  logic                           job_bank;
  bank_meta_t                     job_meta;
  logic                           cancel_commit;
  logic        [       NBANK-1:0] release_bank;
  logic        [            31:0] csi_max_age;
  logic        [TONE_SHIFT_W-1:0] tone_shift;
  tmap_entry_t                    tmap_rd_data;
  logic                           write_dropped;
  logic                           tone_sat;

  czf_seq_fv u_fv (
      .clk          (clk),
      .rst_n        (rst_n),
      .tsf          (tsf),
      .txv_valid    (txv_valid),
      .txv_bank     (txv_bank),
      .txv_nfft     (txv_nfft),
      .txv_ant_mask (txv_ant_mask),
      .txv_users    (txv_users),
      .txv_user     (txv_user),
      .txv_nss      (txv_nss),
      .s_axis_tvalid(s_axis_tvalid),
      .s_axis_tdata (s_axis_tdata),
      .s_axis_tuser (s_axis_tuser),
      .s_axis_tlast (s_axis_tlast),
      .disp_req     (disp_req),
      .job_end      (job_end),
      .job_ok       (job_ok),
      .job_bank     (job_bank),
      .job_meta     (job_meta),
      .cancel_commit(cancel_commit),
      .release_bank (release_bank),
      .csi_max_age  (csi_max_age),
      .tone_shift   (tone_shift),
      .tmap_rd_data (tmap_rd_data),
      .write_dropped(write_dropped),
      .tone_sat     (tone_sat)
  );

  always #5 clk = ~clk;

  // MODES
  // Mode 0 is two users of one stream on antennas 0 to 3, mode 1 one user of two streams on
  // antennas 0 to 7. Modes 2 and 3 are modes 0 and 1 with antennas of the upper half added, so a
  // vector of one against a bank of the other differs only in mask bits 15:8.
  function automatic logic [NANT-1:0] mode_mask(input int mode);
    unique case (mode)
      0: return 16'h000f;
      1: return 16'h00ff;
      2: return 16'hf00f;
      default: return 16'hffff;
    endcase
  endfunction

  function automatic bank_meta_t mode_meta(input int mode);
    bank_meta_t meta;
    meta = '0;
    meta.ngroups = NGROUPS_W'(NGROUPS);
    meta.tmap_slot = SLOT_W'($urandom_range(0, NSLOT - 1));
    meta.ant_mask = mode_mask(mode);
    if (mode % 2 == 0) begin
      meta.nfft = NFFT_1024;
      meta.users = 4'd2;
      meta.nc[0] = 3'd1;
      meta.nc[1] = 3'd1;
      meta.first_stream[1] = 3'd1;
      meta.k = 4'd2;
    end else begin
      meta.nfft = NFFT_4096;
      meta.users = 4'd1;
      meta.nc[0] = 3'd2;
      meta.k = 4'd2;
    end
    return meta;
  endfunction

  task automatic drive_txv(input int mode);
    logic [3*NUSER-1:0] user;
    logic [3*NUSER-1:0] nss;
    user = '0;
    nss  = '0;
    txv_bank <= 1'($urandom_range(0, 1));
    txv_ant_mask <= mode_mask(mode);
    if (mode % 2 == 0) begin
      user[5:3] = 3'd1;
      nss[2:0]  = 3'd1;
      nss[5:3]  = 3'd1;
      txv_nfft  <= 3'(NFFT_1024);
      txv_users <= ($urandom_range(0, 15) == 0) ? 4'd0 : 4'd2;
    end else begin
      nss[2:0] = 3'd2;
      txv_nfft  <= 3'(NFFT_4096);
      txv_users <= ($urandom_range(0, 15) == 0) ? 4'd0 : 4'd1;
    end
    txv_user <= user;
    txv_nss  <= nss;
  endtask

  // JOB ENGINE
  // Requests a grant, holds it for a random time and ends the job, as czf_jobctl does.
  typedef enum logic [1:0] {
    ENGINE_IDLE,
    ENGINE_REQUEST,
    ENGINE_RUN
  } engine_e;

  engine_e engine;
  int      remaining;
  logic    granted_bank;

  always @(posedge clk) begin
    if (!rst_n) begin
      engine <= ENGINE_IDLE;
    end else begin
      case (engine)
        ENGINE_IDLE: if ($urandom_range(0, 19) == 0) engine <= ENGINE_REQUEST;
        ENGINE_REQUEST: begin
          if (u_fv.bank.disp_grant) begin
            engine       <= ENGINE_RUN;
            granted_bank <= u_fv.bank.grant_bank;
            remaining    <= $urandom_range(JOB_MIN, JOB_MAX);
          end
        end
        default: begin
          if (remaining == 0) engine <= ENGINE_IDLE;
          else remaining <= remaining - 1;
        end
      endcase
    end
  end

  // STIMULUS
  int cycles;
  int cycle;
  int reset_left;

  always @(negedge clk) begin
    tuser_t      tuser;
    tmap_entry_t entry;
    bank_meta_t  meta;

    cycle <= cycle + 1;
    tsf   <= tsf + 1'b1;

    if (reset_left > 0) begin
      rst_n      <= 1'b0;
      reset_left <= reset_left - 1;
    end else begin
      rst_n <= 1'b1;
      if ($urandom_range(0, 4999) == 0) reset_left <= $urandom_range(1, 3);
    end

    txv_valid <= $urandom_range(0, 5) == 0;
    drive_txv($urandom_range(0, MODES - 1));

    tuser = '0;
    tuser.tone = TONE_W'($urandom_range(0, 1100));
    tuser.ppdu_start = $urandom_range(0, 39) == 0;
    entry = tmap_entry_t'($urandom());
    entry.group = GROUP_W'($urandom_range(0, NGROUPS + 4));
    s_axis_tvalid <= $urandom_range(0, 9) != 0;
    s_axis_tdata  <= {8{$urandom()}};
    s_axis_tuser  <= tuser;
    s_axis_tlast  <= $urandom_range(0, 63) == 0;
    tmap_rd_data  <= entry;

    meta = mode_meta($urandom_range(0, MODES - 1));
    meta.tsf = tsf;
    disp_req      <= engine == ENGINE_REQUEST;
    job_end       <= engine == ENGINE_RUN && remaining == 0;
    job_ok        <= $urandom_range(0, 4) != 0;
    job_bank      <= granted_bank;
    job_meta      <= meta;

    cancel_commit <= $urandom_range(0, 399) == 0;
    release_bank  <= {$urandom_range(0, 199) == 0, $urandom_range(0, 199) == 0};
    csi_max_age   <= ($urandom_range(0, 9) == 0) ? 32'd50 : 32'd5000;
    tone_shift    <= TONE_SHIFT_W'($urandom());
    tone_sat      <= $urandom_range(0, 99) == 0;
  end

  // EVENTS SEEN
  int accepted;
  int refused;
  int grants;
  int swaps;
  int reads;
  int blends;
  int upper_refused;
  int upper_accepted;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_fv.txv_resp_valid && u_fv.txv_resp_accept) accepted <= accepted + 1;
      if (u_fv.txv_resp_valid && !u_fv.txv_resp_accept) refused <= refused + 1;
      if (u_fv.bank.disp_grant) grants <= grants + 1;
      if (u_fv.swap_now) swaps <= swaps + 1;
      if (u_fv.wread.rd_en) reads <= reads + 1;
      if (u_fv.wread.rd_blend) blends <= blends + 1;
      if (u_fv.txv_resp_valid && u_fv.txv_resp_code == 3'(TXV_MODE) && u_fv.resp_upper_only) begin
        upper_refused <= upper_refused + 1;
      end
      if (u_fv.txv_resp_valid && u_fv.txv_resp_accept && u_fv.ref_resp_mode[NANT-1:NANT/2] != '0)
      begin
        upper_accepted <= upper_accepted + 1;
      end
    end
  end

  // RUN
  initial begin
    clk            = 1'b0;
    rst_n          = 1'b0;
    tsf            = '0;
    txv_valid      = 1'b0;
    s_axis_tvalid  = 1'b0;
    s_axis_tuser   = '0;
    disp_req       = 1'b0;
    job_end        = 1'b0;
    cancel_commit  = 1'b0;
    release_bank   = '0;
    csi_max_age    = 32'd5000;
    write_dropped  = 1'b0;
    tone_sat       = 1'b0;
    engine         = ENGINE_IDLE;
    cycle          = 0;
    reset_left     = 3;
    accepted       = 0;
    refused        = 0;
    grants         = 0;
    swaps          = 0;
    reads          = 0;
    blends         = 0;
    upper_refused  = 0;
    upper_accepted = 0;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    wait (cycle == cycles);
    $display(
        "czf_seq_fv_tb: %0d cycles, %0d accepted, %0d refused, %0d grants, %0d swaps, %0d reads",
        cycles, accepted, refused, grants, swaps, reads);
    $display("czf_seq_fv_tb: %0d blended reads", blends);
    $display("czf_seq_fv_tb: %0d refused MODE on mask bits 15:8 alone, %0d accepted with them set",
             upper_refused, upper_accepted);
    if (accepted == 0 || refused == 0 || grants == 0 || swaps == 0 || reads == 0
        || blends == 0 || upper_refused == 0 || upper_accepted == 0) begin
      $error("stimulus left an event unexercised");
    end
    $finish;
  end

endmodule
