// Burst choice and read address channel of the report reader.
module czf_rdma_issue
  import czf_pkg::*;
#(
    parameter int SLICE_W       = 10,
    parameter int STREAM_WORD_W = 15,
    parameter int STREAM_BIT_W  = 22,
    parameter int LAYOUT_BITS_W = 11,
    parameter int BURST_LEN_W   = 4,
    parameter int COUNT_W       = 4
) (
    input logic clk,
    input logic rst_n,
    input logic enable,  // plan ready and job not stopped
    input logic drop,  // forget bursts not on the bus yet
    input logic [COUNT8_W-1:0] users,
    input logic [NGROUPS_W-1:0] ngroups,
    input logic [NUSER-1:0][AXI_ADDR_W-1:4] beat_base,
    input logic [NUSER-1:0][STREAM_WORD_W-1:0] total_words,
    input logic [NUSER-1:0][STREAM_WORD_W-1:0] first_words,
    input logic [NUSER-1:0][STREAM_BIT_W-1:0] first_end,
    input logic [NUSER-1:0][LAYOUT_BITS_W-1:0] group_bits,
    input logic [NUSER-1:0][SLICE_W-1:0] size,
    input logic [NUSER-1:0][STREAM_WORD_W-1:0] freed,
    input logic [COUNT_W-1:0] outstanding,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic burst_push,
    output logic [USER_W-1:0] burst_user,
    output logic [BURST_LEN_W-1:0] burst_len_m1,
    output logic burst_discard,
    output logic busy
);

  localparam int LEN_W = BURST_LEN_W + 1;
  localparam int PAGE_BEATS = 256;  // 16-byte beats in 4 KB
  localparam int PAGE_W = $clog2(PAGE_BEATS);
  localparam int KEY_W = NGROUPS_W + 1;
  localparam int HOLD_CYCLES = 3;  // a pick is seen by the next pick after this many cycles

  // PER-USER PROGRESS
  // resv counts words with buffer space reserved and a burst chosen. covered counts the groups
  // whose words are all reserved and orders the users by deadline.
  logic [NUSER-1:0][STREAM_WORD_W-1:0] resv;
  logic [NUSER-1:0][    NGROUPS_W-1:0] covered;
  logic [NUSER-1:0][ STREAM_BIT_W-1:0] covered_end;  // last bit of group `covered`
  logic [NUSER-1:0]                    in_job;

  always_comb begin
    for (int u = 0; u < NUSER; u++) in_job[u] = COUNT8_W'(u) < users;
  end

  logic                         pick_valid;
  logic [USER_W-1:0]            pick_user;
  logic [ NUSER-1:0][LEN_W-1:0] e1_len;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      for (int u = 0; u < NUSER; u++) begin
        resv[u]        <= '0;
        covered[u]     <= '0;
        covered_end[u] <= first_end[u];
      end
    end else begin
      for (int u = 0; u < NUSER; u++) begin
        if (covered[u] < ngroups && STREAM_WORD_W'(covered_end[u] >> 7) < resv[u]) begin
          covered[u]     <= covered[u] + 1'b1;
          covered_end[u] <= covered_end[u] + STREAM_BIT_W'(group_bits[u]);
        end
      end
      if (pick_valid) begin
        resv[pick_user] <= resv[pick_user] + STREAM_WORD_W'(e1_len[pick_user]);
      end
    end
  end

  // Group 0 of every user is requested before anything else.
  logic first_phase;

  always_ff @(posedge clk) begin
    if (!rst_n || !enable) begin
      first_phase <= 1'b1;
    end else begin
      first_phase <= 1'b0;
      for (int u = 0; u < NUSER; u++) begin
        if (in_job[u] && resv[u] < first_words[u]) first_phase <= 1'b1;
      end
    end
  end

  // STAGE E1: NEXT BURST OF EACH USER
  // A burst stops at 16 beats, at the 4 KB page end and at the report end.
  logic [NUSER-1:0][        LEN_W-1:0] next_len;
  logic [NUSER-1:0][STREAM_WORD_W-1:0] remaining;
  logic [NUSER-1:0][       PAGE_W-1:0] page_beat;
  logic [NUSER-1:0][         PAGE_W:0] to_page;

  always_comb begin
    for (int u = 0; u < NUSER; u++) begin
      remaining[u] = total_words[u] - resv[u];
      page_beat[u] = beat_base[u][PAGE_W+3:4] + resv[u][PAGE_W-1:0];
      to_page[u]   = (PAGE_W + 1)'(PAGE_BEATS) - (PAGE_W + 1)'(page_beat[u]);
      next_len[u]  = LEN_W'(MAX_BURST);
      if (to_page[u] < (PAGE_W + 1)'(next_len[u])) next_len[u] = LEN_W'(to_page[u]);
      if (remaining[u] < STREAM_WORD_W'(next_len[u])) next_len[u] = LEN_W'(remaining[u]);
    end
  end

  logic [NUSER-1:0][STREAM_WORD_W-1:0] e1_used;
  logic [NUSER-1:0]                    e1_want;

  always_ff @(posedge clk) begin
    for (int u = 0; u < NUSER; u++) begin
      e1_len[u]  <= next_len[u];
      e1_used[u] <= resv[u] - freed[u];
      e1_want[u] <= in_job[u] && resv[u] < (first_phase ? first_words[u] : total_words[u]);
    end
  end

  // STAGE E2: ELIGIBLE USERS AND THEIR DEADLINES
  logic [NUSER-1:0]                eligible;
  logic [NUSER-1:0][NGROUPS_W-1:0] deadline;

  always_ff @(posedge clk) begin
    for (int u = 0; u < NUSER; u++) begin
      eligible[u] <= e1_want[u] &&
          (e1_used[u] + STREAM_WORD_W'(e1_len[u]) <= STREAM_WORD_W'(size[u]));
      deadline[u] <= covered[u];
    end
  end

  // STAGE G1: EARLIEST DEADLINE
  // A three-level tree keeps the pick inside one cycle. Ties go to the lower user.
  logic [  NUSER-1:0][ KEY_W-1:0] key;
  logic [NUSER/2-1:0][ KEY_W-1:0] level1_key;
  logic [NUSER/2-1:0][USER_W-1:0] level1_user;
  logic [NUSER/4-1:0][ KEY_W-1:0] level2_key;
  logic [NUSER/4-1:0][USER_W-1:0] level2_user;
  logic [ USER_W-1:0]             best_user;

  always_comb begin
    for (int u = 0; u < NUSER; u++) key[u] = {!eligible[u], deadline[u]};
    for (int n = 0; n < NUSER / 2; n++) begin
      if (key[2*n] <= key[2*n+1]) begin
        level1_key[n]  = key[2*n];
        level1_user[n] = USER_W'(2 * n);
      end else begin
        level1_key[n]  = key[2*n+1];
        level1_user[n] = USER_W'(2 * n + 1);
      end
    end
    for (int n = 0; n < NUSER / 4; n++) begin
      if (level1_key[2*n] <= level1_key[2*n+1]) begin
        level2_key[n]  = level1_key[2*n];
        level2_user[n] = level1_user[2*n];
      end else begin
        level2_key[n]  = level1_key[2*n+1];
        level2_user[n] = level1_user[2*n+1];
      end
    end
    best_user = (level2_key[0] <= level2_key[1]) ? level2_user[0] : level2_user[1];
  end

  logic               req_valid;
  logic [        1:0] hold;
  logic [COUNT_W-1:0] in_flight;
  logic               pick;

  assign in_flight = outstanding + COUNT_W'(m_axi_arvalid) + COUNT_W'(req_valid) +
      COUNT_W'(pick_valid);
  assign pick = enable && !drop && (|eligible) && hold == '0 && !pick_valid && !req_valid &&
      in_flight < COUNT_W'(MAX_OUTSTANDING);

  // The hold also covers the cycles after enable rises, until the E stages hold this job's values.
  always_ff @(posedge clk) begin
    if (!rst_n || drop || !enable) begin
      pick_valid <= 1'b0;
      hold       <= 2'(HOLD_CYCLES);
    end else begin
      pick_valid <= pick;
      if (pick) hold <= 2'(HOLD_CYCLES);
      else if (hold != '0) hold <= hold - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pick) pick_user <= best_user;
  end

  // STAGE G2: REQUEST
  logic [ AXI_ADDR_W-1:4] req_beat;
  logic [BURST_LEN_W-1:0] req_len_m1;
  logic [     USER_W-1:0] req_user;
  logic                   ar_load;

  always_ff @(posedge clk) begin
    if (!rst_n || drop) begin
      req_valid <= 1'b0;
    end else if (pick_valid) begin
      req_valid <= 1'b1;
    end else if (ar_load) begin
      req_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      req_beat   <= beat_base[pick_user] + (AXI_ADDR_W - 4)'(resv[pick_user]);
      req_len_m1 <= BURST_LEN_W'(e1_len[pick_user] - 1'b1);
      req_user   <= pick_user;
    end
  end

  // ADDRESS CHANNEL
  // An address already presented stays until it is accepted, and its beats are then discarded.
  logic [USER_W-1:0] ar_user;
  logic              ar_discard;

  assign ar_load = req_valid && !drop && (!m_axi_arvalid || m_axi_arready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      ar_discard    <= 1'b0;
    end else if (ar_load) begin
      m_axi_arvalid <= 1'b1;
      ar_discard    <= 1'b0;
    end else begin
      if (m_axi_arready) m_axi_arvalid <= 1'b0;
      if (drop) ar_discard <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      m_axi_araddr <= {req_beat, 4'b0000};
      m_axi_arlen  <= 8'(req_len_m1);
      ar_user      <= req_user;
    end
  end

  assign burst_push    = m_axi_arvalid && m_axi_arready;
  assign burst_user    = ar_user;
  assign burst_len_m1  = m_axi_arlen[BURST_LEN_W-1:0];
  assign burst_discard = ar_discard || drop;
  assign busy          = pick_valid || req_valid || m_axi_arvalid;

endmodule
