// TX-vector check pipeline of czf_seq, answering TXV_LAT cycles after each vector.
module czf_seq_txv
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,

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
    input  logic [   TSF_W-1:0] tsf,
    input  logic [        31:0] csi_max_age,

    // Bank table, as it will stand at the start of the next cycle
    input bank_state_e [NBANK-1:0] state_next,
    input logic        [      1:0] pending_count_next,
    input bank_meta_t  [NBANK-1:0] record,
    input logic                    job_end,
    input logic                    job_ok,
    input logic                    job_bank,
    // The check reads only the TSF and mode fields of a finishing job's record.
    /* verilator lint_off UNUSEDSIGNAL */
    input bank_meta_t              job_meta,
    /* verilator lint_on UNUSEDSIGNAL */

    // Checks in flight and the accepted vector
    output logic      [    TXV_LAT:0] flight_valid,
    output logic      [    TXV_LAT:0] flight_bank,
    output logic                      push,
    output ppdu_cfg_t                 push_cfg,
    output logic      [NGROUPS_W-1:0] push_ngroups
);

  localparam int SUM_W = 6;  // sum of up to eight 3-bit counts
  localparam int AGE_W = $bits(csi_max_age);
  localparam int UPPER_W = TSF_W - AGE_W;

  typedef logic [NUSER-1:0][USER_W-1:0] user_map_t;
  typedef logic [NUSER-1:0][2:0] nss_map_t;

  // STAGE 1: PORT REGISTER
  logic                     in_valid;
  logic                     in_bank;
  logic      [         2:0] in_nfft;
  logic      [    NANT-1:0] in_mask;
  logic      [COUNT8_W-1:0] in_users;
  user_map_t                in_user;
  nss_map_t                 in_nss;
  logic      [   TSF_W-1:0] in_tsf;
  logic      [        31:0] in_max_age;

  always_ff @(posedge clk) begin
    if (!rst_n) in_valid <= 1'b0;
    else in_valid <= txv_valid;
  end

  always_ff @(posedge clk) begin
    in_bank    <= txv_bank;
    in_nfft    <= txv_nfft;
    in_mask    <= txv_ant_mask;
    in_users   <= txv_users;
    in_user    <= txv_user;
    in_nss     <= txv_nss;
    in_tsf     <= tsf;
    in_max_age <= csi_max_age;
  end

  // STAGE 2: FORMAT, PREFIX SUMS AND AGE WINDOW
  logic     [NUSER-1:0]            in_ppdu;  // PPDU user j is present
  logic     [  NUSER:0][SUM_W-1:0] in_start;
  logic                            in_malformed;
  logic                            in_duplicate;
  logic     [NUSER-1:0]            in_named;  // job user named by some PPDU user
  nss_map_t                        in_nss_for;  // streams asked of each job user
  logic     [  TSF_W:0]            in_window;  // borrow and lowest fresh TSF

  always_comb begin
    logic [SUM_W-1:0] running;
    in_malformed = (in_users == '0) || (in_users > COUNT8_W'(NUSER)) || (in_nfft > 3'(NFFT_4096))
        || (in_mask == '0);
    running = '0;
    in_start[0] = '0;
    for (int j = 0; j < NUSER; j++) begin
      in_ppdu[j] = COUNT8_W'(j) < in_users;
      if (in_ppdu[j] && (in_nss[j] == '0 || in_nss[j] > 3'(MAX_NC))) in_malformed = 1'b1;
      running = running + (in_ppdu[j] ? SUM_W'(in_nss[j]) : '0);
      in_start[j+1] = running;
    end
    if (running > SUM_W'(NSTREAM)) in_malformed = 1'b1;
  end

  always_comb begin
    in_duplicate = 1'b0;
    in_named     = '0;
    in_nss_for   = '0;
    for (int j = 0; j < NUSER; j++) begin
      for (int k = j + 1; k < NUSER; k++) begin
        if (in_ppdu[j] && in_ppdu[k] && in_user[j] == in_user[k]) in_duplicate = 1'b1;
      end
      if (in_ppdu[j]) begin
        in_named[in_user[j]]   = 1'b1;
        in_nss_for[in_user[j]] = in_nss_for[in_user[j]] | in_nss[j];
      end
    end
  end

  // A bank TSF is fresh when it lies in the circular window [tsf - max_age, tsf]. The upper
  // half is formed for both borrows beside the lower half, so no carry crosses 64 bits.
  logic [  AGE_W:0] window_lower;
  logic [UPPER_W:0] window_upper_less;

  assign window_lower = {1'b0, in_tsf[AGE_W-1:0]} - {1'b0, in_max_age};
  assign window_upper_less = {1'b0, in_tsf[TSF_W-1:AGE_W]} - 1'b1;
  assign in_window = window_lower[AGE_W] ?
      {window_upper_less, window_lower[AGE_W-1:0]} :
      {1'b0, in_tsf[TSF_W-1:AGE_W], window_lower[AGE_W-1:0]};

  logic                             fmt_valid;
  logic                             fmt_bank;
  logic      [      2:0]            fmt_nfft;
  logic      [ NANT-1:0]            fmt_mask;
  logic      [NUSER-1:0]            fmt_ppdu;
  user_map_t                        fmt_user;
  logic      [  NUSER:0][SUM_W-1:0] fmt_start;
  logic                             fmt_malformed;
  logic                             fmt_duplicate;
  logic      [NUSER-1:0]            fmt_named;
  nss_map_t                         fmt_nss_for;
  logic      [TSF_W-1:0]            fmt_newest;
  logic      [TSF_W-1:0]            fmt_oldest;
  logic                             fmt_wrap;

  always_ff @(posedge clk) begin
    if (!rst_n) fmt_valid <= 1'b0;
    else fmt_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    fmt_bank      <= in_bank;
    fmt_nfft      <= in_nfft;
    fmt_mask      <= in_mask;
    fmt_ppdu      <= in_ppdu;
    fmt_user      <= in_user;
    fmt_start     <= in_start;
    fmt_malformed <= in_malformed;
    fmt_duplicate <= in_duplicate;
    fmt_named     <= in_named;
    fmt_nss_for   <= in_nss_for;
    fmt_newest    <= in_tsf;
    fmt_oldest    <= in_window[TSF_W-1:0];
    fmt_wrap      <= in_window[TSF_W];
  end

  // STAGE 3: LANE ASSIGNMENT
  // PPDU user j owns input lanes start[j] to start[j+1] - 1.
  logic      [NSTREAM-1:0]               fmt_lane_enable;
  user_map_t                             fmt_lane_user;
  logic      [NSTREAM-1:0][STREAM_W-1:0] fmt_lane_offset;

  always_comb begin
    for (int s = 0; s < NSTREAM; s++) begin
      fmt_lane_enable[s] = SUM_W'(s) < fmt_start[NUSER];
      fmt_lane_user[s]   = '0;
      fmt_lane_offset[s] = '0;
      for (int j = 0; j < NUSER; j++) begin
        if (fmt_ppdu[j] && SUM_W'(s) >= fmt_start[j] && SUM_W'(s) < fmt_start[j+1]) begin
          fmt_lane_user[s]   = fmt_lane_user[s] | fmt_user[j];
          fmt_lane_offset[s] = fmt_lane_offset[s] | STREAM_W'(SUM_W'(s) - fmt_start[j]);
        end
      end
    end
  end

  // BANK CHECKS
  function automatic logic is_stale(input logic [TSF_W-1:0] bank_tsf,
                                    input logic [TSF_W-1:0] oldest, input logic [TSF_W-1:0] newest,
                                    input logic wrap);
    logic above_oldest;
    logic below_newest;
    above_oldest = bank_tsf >= oldest;
    below_newest = bank_tsf <= newest;
    return wrap ? !(above_oldest || below_newest) : !(above_oldest && below_newest);
  endfunction

  function automatic logic is_mode_mismatch(
      input nfft_e bank_nfft, input logic [NANT-1:0] bank_mask,
      input logic [COUNT8_W-1:0] bank_users, input nss_map_t bank_nc, input logic [2:0] nfft,
      input logic [NANT-1:0] mask, input logic [NUSER-1:0] named, input nss_map_t nss_for);
    logic mismatch;
    mismatch = (nfft != 3'(bank_nfft)) || (mask != bank_mask);
    for (int u = 0; u < NUSER; u++) begin
      if (named[u] && (COUNT8_W'(u) >= bank_users || nss_for[u] != bank_nc[u])) mismatch = 1'b1;
    end
    return mismatch;
  endfunction

  // The record is checked here, a cycle ahead of the response, both as it stands and as a job
  // that ends in this cycle writes it. The response cycle then checks only a job that ends there.
  logic fmt_ending;
  logic fmt_record_stale;
  logic fmt_record_mismatch;
  logic fmt_job_stale;
  logic fmt_job_mismatch;

  assign fmt_ending = job_end & job_ok & (job_bank == fmt_bank);
  assign fmt_record_stale = is_stale(record[fmt_bank].tsf, fmt_oldest, fmt_newest, fmt_wrap);
  assign fmt_job_stale = is_stale(job_meta.tsf, fmt_oldest, fmt_newest, fmt_wrap);

  assign fmt_record_mismatch = is_mode_mismatch(
      record[fmt_bank].nfft,
      record[fmt_bank].ant_mask,
      record[fmt_bank].users,
      record[fmt_bank].nc,
      fmt_nfft,
      fmt_mask,
      fmt_named,
      fmt_nss_for
  );

  assign fmt_job_mismatch = is_mode_mismatch(
      job_meta.nfft,
      job_meta.ant_mask,
      job_meta.users,
      job_meta.nc,
      fmt_nfft,
      fmt_mask,
      fmt_named,
      fmt_nss_for
  );

  logic                                  lane_valid;
  logic                                  lane_bank;
  logic      [        2:0]               lane_nfft;
  logic      [   NANT-1:0]               lane_mask;
  logic                                  lane_malformed;
  logic                                  lane_duplicate;
  logic      [  NUSER-1:0]               lane_named;
  nss_map_t                              lane_nss_for;
  logic      [  TSF_W-1:0]               lane_newest;
  logic      [  TSF_W-1:0]               lane_oldest;
  logic                                  lane_wrap;
  logic      [NSTREAM-1:0]               lane_enable;
  user_map_t                             lane_user;
  logic      [NSTREAM-1:0][STREAM_W-1:0] lane_offset;
  logic                                  lane_ended;  // record written by a job since the check
  logic                                  lane_record_stale;
  logic                                  lane_record_mismatch;
  logic                                  lane_ended_stale;
  logic                                  lane_ended_mismatch;

  always_ff @(posedge clk) begin
    if (!rst_n) lane_valid <= 1'b0;
    else lane_valid <= fmt_valid;
  end

  always_ff @(posedge clk) begin
    lane_bank            <= fmt_bank;
    lane_nfft            <= fmt_nfft;
    lane_mask            <= fmt_mask;
    lane_malformed       <= fmt_malformed;
    lane_duplicate       <= fmt_duplicate;
    lane_named           <= fmt_named;
    lane_nss_for         <= fmt_nss_for;
    lane_newest          <= fmt_newest;
    lane_oldest          <= fmt_oldest;
    lane_wrap            <= fmt_wrap;
    lane_enable          <= fmt_lane_enable;
    lane_user            <= fmt_lane_user;
    lane_offset          <= fmt_lane_offset;
    lane_ended           <= fmt_ending;
    lane_record_stale    <= fmt_record_stale;
    lane_record_mismatch <= fmt_record_mismatch;
    lane_ended_stale     <= fmt_job_stale;
    lane_ended_mismatch  <= fmt_job_mismatch;
  end

  // STAGE 4: BANK CHECKS AND RESPONSE
  // The bank is judged as it will stand in the response cycle. A job that ends in this cycle
  // changes the record only at the clock edge, so its record is checked straight from job_meta.
  function automatic txv_code_e response_code(input logic malformed, input bank_state_e named,
                                              input logic stale, input logic mismatch,
                                              input logic full);
    if (malformed) return TXV_MALFORMED;
    if (named == BANK_WRITING) return TXV_BUSY;
    if (named == BANK_EMPTY) return TXV_EMPTY;
    if (stale) return TXV_STALE;
    if (mismatch) return TXV_MODE;
    if (full) return TXV_FULL;
    return TXV_OK;
  endfunction

  logic        bypass;
  logic        full;
  logic        record_stale;
  logic        record_mismatch;
  logic        job_stale;
  logic        job_mismatch;
  bank_state_e named_state;
  txv_code_e   record_code;
  txv_code_e   job_code;
  txv_code_e   code;

  assign bypass = job_end & job_ok & (job_bank == lane_bank);
  assign named_state = state_next[lane_bank];
  assign full = pending_count_next >= 2'(TXV_QUEUE_DEPTH);

  assign record_stale = lane_ended ? lane_ended_stale : lane_record_stale;
  assign record_mismatch = lane_ended ? lane_ended_mismatch : lane_record_mismatch;
  assign job_stale = is_stale(job_meta.tsf, lane_oldest, lane_newest, lane_wrap);

  assign job_mismatch = is_mode_mismatch(
      job_meta.nfft,
      job_meta.ant_mask,
      job_meta.users,
      job_meta.nc,
      lane_nfft,
      lane_mask,
      lane_named,
      lane_nss_for
  );

  assign record_code = response_code(
      lane_malformed, named_state, record_stale, record_mismatch | lane_duplicate, full
  );
  assign job_code = response_code(
      lane_malformed, named_state, job_stale, job_mismatch | lane_duplicate, full
  );
  assign code = bypass ? job_code : record_code;

  logic                                  resp_bank;
  logic      [        2:0]               resp_nfft;
  logic      [   NANT-1:0]               resp_mask;
  logic      [NSTREAM-1:0]               resp_lane_enable;
  user_map_t                             resp_lane_user;
  logic      [NSTREAM-1:0][STREAM_W-1:0] resp_lane_offset;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      txv_resp_valid  <= 1'b0;
      txv_resp_accept <= 1'b0;
      txv_resp_code   <= '0;
    end else begin
      txv_resp_valid  <= lane_valid;
      txv_resp_accept <= lane_valid && code == TXV_OK;
      txv_resp_code   <= lane_valid ? code : TXV_OK;
    end
  end

  always_ff @(posedge clk) begin
    resp_bank        <= lane_bank;
    resp_nfft        <= lane_nfft;
    resp_mask        <= lane_mask;
    resp_lane_enable <= lane_enable;
    resp_lane_user   <= lane_user;
    resp_lane_offset <= lane_offset;
  end

  // ACCEPTED VECTOR
  // The record is read in the response cycle, when it matches the state that was checked.
  logic [NUSER-1:0][STREAM_W-1:0] resp_first_stream;

  assign resp_first_stream = record[resp_bank].first_stream;
  assign push = txv_resp_valid & txv_resp_accept;
  assign push_ngroups = record[resp_bank].ngroups;

  always_comb begin
    push_cfg             = '0;
    push_cfg.bank        = resp_bank;
    push_cfg.tmap_slot   = record[resp_bank].tmap_slot;
    push_cfg.nfft        = nfft_e'(resp_nfft);
    push_cfg.ant_mask    = resp_mask;
    push_cfg.lane_enable = resp_lane_enable;
    for (int s = 0; s < NSTREAM; s++) begin
      push_cfg.lane_column[s] = resp_first_stream[resp_lane_user[s]] + resp_lane_offset[s];
    end
  end

  // CHECKS IN FLIGHT
  assign flight_valid = {txv_resp_valid, lane_valid, fmt_valid, in_valid, txv_valid};
  assign flight_bank  = {resp_bank, lane_bank, fmt_bank, in_bank, txv_bank};

endmodule
