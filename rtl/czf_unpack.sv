// Descriptor-driven field extractor that sends the angles of each group, two fields a cycle.
module czf_unpack
  import czf_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          czf_jobcfg_if.unpack cfg,
          czf_report_if.unpack report,
          czf_desc_if.unpack   desc,
          czf_angle_if.unpack  angle,
          czf_snr_if.unpack    snr
);

  localparam int ROW_W = report.ROW_W;
  localparam int RING_W = report.RING_W;
  localparam int SLICE_W = report.SLICE_W;
  localparam int STREAM_WORD_W = report.STREAM_WORD_W;
  localparam int STREAM_BIT_W = report.STREAM_BIT_W;
  localparam int DESC_LAT = desc.DESC_LAT;
  localparam int LAYOUT_BITS_W = 11;
  localparam int PAIR_W = FIELD_W - 1;
  localparam int OFFSET_W = FIELD_W + 5;  // bits ahead of a pair inside its group
  localparam int WORD_BITS_W = 7;  // bit inside a 128-bit word
  localparam int RING_BIT_W = RING_W + WORD_BITS_W + 1;  // slice bit with one wrap pending
  localparam int SLICE_BIT_W = SLICE_W + WORD_BITS_W;
  localparam int READY_SETTLE = 2;  // cycles for a new group end to reach the ready flag
  localparam int HEADER_BIT_W = LAYOUT_BITS_W;  // report bit of the first code, at most 1,143
  localparam int HEADER_WORD_W = HEADER_BIT_W - WORD_BITS_W;
  localparam int CODE_BITS = MAX_NC * SNR_CODE_W;

  assign report.layout_cfg = desc.layout_cfg;

  // JOB SETUP
  // Everything the job needs is copied one cycle after start, when cfg.job is valid.
  logic setup;
  logic job_active;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush) begin
      setup      <= 1'b0;
      job_active <= 1'b0;
    end else begin
      setup <= cfg.start;
      if (cfg.start) job_active <= 1'b0;
      else if (setup) job_active <= 1'b1;
    end
  end

  logic [COUNT8_W-1:0]                    users;
  logic [   NUSER-1:0]                    in_job;
  logic [   NUSER-1:0][     LAYOUT_W-1:0] layout;
  logic [   NUSER-1:0][       PAIR_W-1:0] last_pair;
  logic [   NUSER-1:0]                    odd_fields;
  logic [   NUSER-1:0][LAYOUT_BITS_W-1:0] group_bits;

  always_comb begin
    for (int u = 0; u < NUSER; u++) in_job[u] = COUNT8_W'(u) < users;
  end

  layout_cfg_t [NUSER-1:0]                   job_layout;
  logic        [NUSER-1:0][STREAM_BIT_W-1:0] job_head_end;

  always_comb begin
    for (int u = 0; u < NUSER; u++) begin
      job_layout[u] = desc.layout_cfg[cfg.job.layout[u]];
      job_head_end[u] = STREAM_BIT_W'({cfg.job.addr[u][3:0], 3'b000}) +
          STREAM_BIT_W'(job_layout[u].header_bits);
    end
  end

  always_ff @(posedge clk) begin
    if (setup) begin
      users <= cfg.job.users;
      for (int u = 0; u < NUSER; u++) begin
        layout[u]     <= cfg.job.layout[u];
        last_pair[u]  <= PAIR_W'((job_layout[u].num_fields - 1'b1) >> 1);
        odd_fields[u] <= job_layout[u].num_fields[0];
        group_bits[u] <= job_layout[u].group_bits;
      end
    end
  end

  // HEADER STEP SETUP
  logic                                     codes_taken;  // MMSE job with more than SU
  logic      [NUSER-1:0][HEADER_WORD_W-1:0] code_word;
  logic      [NUSER-1:0][  WORD_BITS_W-1:0] code_bit;
  snr_mode_e [NUSER-1:0]                    code_mode;
  logic      [NUSER-1:0][              2:0] user_nc;
  logic      [NUSER-1:0][     STREAM_W-1:0] user_row;

  logic      [NUSER-1:0][ HEADER_BIT_W-1:0] code_start;

  always_comb begin
    for (int u = 0; u < NUSER; u++) begin
      code_start[u] = HEADER_BIT_W'({cfg.job.addr[u][3:0], 3'b000}) +
          HEADER_BIT_W'(job_layout[u].snr_pos);
    end
  end

  always_ff @(posedge clk) begin
    if (setup) begin
      codes_taken <= cfg.job.mmse && !cfg.job.su;
      for (int u = 0; u < NUSER; u++) begin
        code_word[u] <= code_start[u][HEADER_BIT_W-1:WORD_BITS_W];
        code_bit[u]  <= code_start[u][WORD_BITS_W-1:0];
        code_mode[u] <= job_layout[u].snr_mode;
        user_nc[u]   <= cfg.job.nc[u];
        user_row[u]  <= cfg.job.first_stream[u];
      end
    end
  end

  // HEADER SEQUENCER
  // One user a cycle from the header token. Every user's codes sit in its group 0 words, which are
  // all written by then and not released before group 0's last pair.
  logic                                      hs_valid;
  logic [       USER_W-1:0]                  hs_user;
  logic                                      hs_last;
  logic [HEADER_WORD_W-1:0]                  hs_word;
  logic [  HEADER_WORD_W:0]                  hs_high;
  logic [              1:0][HEADER_WORD_W:0] hs_bank_word;  // word read from the even and odd bank
  logic [              1:0]                  hs_rd_en;
  logic [              1:0][      ROW_W-1:0] hs_rd_row;

  assign hs_last = COUNT8_W'(hs_user) + 1'b1 == users;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush || cfg.start) begin
      hs_valid <= 1'b0;
    end else if (cfg.hdr_valid && job_active) begin
      hs_valid <= 1'b1;
    end else if (hs_valid && hs_last) begin
      hs_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg.hdr_valid) hs_user <= '0;
    else if (hs_valid) hs_user <= hs_user + 1'b1;
  end

  // A slice holds at least 32 words, so the codes, in words 0 to 9, never wrap.
  assign hs_word = code_word[hs_user];
  assign hs_high = {1'b0, hs_word} + 1'b1;
  assign hs_bank_word[0] = hs_word[0] ? hs_high : {1'b0, hs_word};
  assign hs_bank_word[1] = hs_word[0] ? {1'b0, hs_word} : hs_high;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      hs_rd_en[b] = hs_valid && codes_taken &&
          (STREAM_WORD_W'(hs_bank_word[b]) < report.level[hs_user]);
      hs_rd_row[b] = report.base_row[hs_user] + ROW_W'(hs_bank_word[b] >> 1);
    end
  end

  // SEQUENCER
  // On each group token the pairs of users 0 to U-1 leave one a cycle, with no gap between users.
  logic                seq_valid;
  logic [  USER_W-1:0] seq_user;
  logic [  PAIR_W-1:0] seq_pair;
  logic [  PAIR_W-1:0] seq_last_pair;
  logic                seq_odd;
  logic [LAYOUT_W-1:0] seq_layout;
  logic [ GROUP_W-1:0] seq_grp;
  logic                seq_grp_first;
  logic                seq_grp_last;
  logic                seq_user_last;
  logic                seq_end;
  logic                token;

  // A group that fills the whole period ends in the cycle of the next token.
  assign seq_user_last = seq_pair == seq_last_pair;
  assign seq_end       = seq_valid && seq_user_last && COUNT8_W'(seq_user) + 1'b1 == users;
  assign token         = cfg.grp_valid && job_active && (!seq_valid || seq_end);

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush || cfg.start) begin
      seq_valid <= 1'b0;
    end else if (token) begin
      seq_valid <= 1'b1;
    end else if (seq_end) begin
      seq_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (token) begin
      seq_user      <= '0;
      seq_pair      <= '0;
      seq_last_pair <= last_pair[0];
      seq_odd       <= odd_fields[0];
      seq_layout    <= layout[0];
      seq_grp       <= cfg.grp;
      seq_grp_first <= cfg.grp_first;
      seq_grp_last  <= cfg.grp_last;
    end else if (seq_valid) begin
      if (seq_user_last) begin
        seq_user      <= seq_user + 1'b1;
        seq_pair      <= '0;
        seq_last_pair <= last_pair[seq_user+1'b1];
        seq_odd       <= odd_fields[seq_user+1'b1];
        seq_layout    <= layout[seq_user+1'b1];
      end else begin
        seq_pair <= seq_pair + 1'b1;
      end
    end
  end

  assign desc.rd_en     = seq_valid;
  assign desc.rd_layout = seq_layout;
  assign desc.rd_pair   = seq_pair;

  // PAIR TAG
  typedef struct packed {
    logic [USER_W-1:0]  user;
    logic               first;      // first pair of the user
    logic               last;       // last pair of the user
    logic               second;     // entry 2j+1 is a field of the layout
    logic [GROUP_W-1:0] grp;
    logic               grp_first;
    logic               grp_last;
  } tag_t;

  tag_t seq_tag;

  assign seq_tag = '{
          user: seq_user,
          first: seq_pair == '0,
          last: seq_user_last,
          second: !(seq_user_last && seq_odd),
          grp: seq_grp,
          grp_first: seq_grp_first,
          grp_last: seq_grp_last
      };

  // DESCRIPTOR WAIT
  logic [DESC_LAT-1:0] wait_valid;
  tag_t [DESC_LAT-1:0] wait_tag;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush || cfg.start) wait_valid <= '0;
    else wait_valid <= {wait_valid[DESC_LAT-2:0], seq_valid};
  end

  always_ff @(posedge clk) begin
    wait_tag <= {wait_tag[DESC_LAT-2:0], seq_tag};
  end

  // STAGE D: PAIR OFFSET INSIDE THE GROUP
  logic                       d_valid;
  tag_t                       d_tag;
  desc_entry_t                d_entry0;
  desc_entry_t                d_entry1;
  logic        [OFFSET_W-1:0] d_width0;
  logic        [OFFSET_W-1:0] d_width1;
  logic        [OFFSET_W-1:0] pair_offset;
  logic        [OFFSET_W-1:0] offset_sum;

  assign d_valid     = wait_valid[DESC_LAT-1];
  assign d_tag       = wait_tag[DESC_LAT-1];
  assign d_entry0    = desc.rd_data[0];
  assign d_entry1    = desc.rd_data[1];
  assign d_width0    = OFFSET_W'(d_entry0.width_m1) + 1'b1;
  assign d_width1    = d_tag.second ? OFFSET_W'(d_entry1.width_m1) + 1'b1 : '0;
  assign pair_offset = d_tag.first ? '0 : offset_sum;

  always_ff @(posedge clk) begin
    if (d_valid) offset_sum <= pair_offset + d_width0 + d_width1;
  end

  logic                       e_valid;
  tag_t                       e_tag;
  desc_entry_t                e_entry0;
  desc_entry_t                e_entry1;
  logic        [OFFSET_W-1:0] e_offset;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush || cfg.start) e_valid <= 1'b0;
    else e_valid <= d_valid;
  end

  always_ff @(posedge clk) begin
    e_tag    <= d_tag;
    e_entry0 <= d_entry0;
    e_entry1 <= d_entry1;
    e_offset <= pair_offset;
  end

  // PER-USER POSITION
  // ring_start is the slice bit where the user's current group starts and abs_start the same bit
  // counted from the first beat of the report. The next values are formed ahead, so the last pair
  // of a user can move to the next group in the same cycle as the next group's first pair reads it.
  logic [NUSER-1:0][  RING_BIT_W-1:0] ring_start;
  logic [NUSER-1:0][  RING_BIT_W-1:0] ring_sum;
  logic [NUSER-1:0][  RING_BIT_W-1:0] ring_next;
  logic [NUSER-1:0][STREAM_BIT_W-1:0] abs_start;
  logic [NUSER-1:0][STREAM_BIT_W-1:0] abs_next;
  logic [NUSER-1:0][ SLICE_BIT_W-1:0] slice_bits;
  logic                               e_move;

  assign e_move = e_valid && e_tag.last;

  always_comb begin
    for (int u = 0; u < NUSER; u++) slice_bits[u] = {report.size[u], WORD_BITS_W'(0)};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_start <= '0;
      abs_start  <= '0;
    end else if (setup) begin
      for (int u = 0; u < NUSER; u++) begin
        ring_start[u] <= RING_BIT_W'(job_head_end[u]);
        abs_start[u]  <= job_head_end[u];
      end
    end else if (e_move) begin
      ring_start[e_tag.user] <= ring_next[e_tag.user];
      abs_start[e_tag.user]  <= abs_next[e_tag.user];
    end
  end

  always_ff @(posedge clk) begin
    for (int u = 0; u < NUSER; u++) begin
      ring_sum[u] <= ring_start[u] + RING_BIT_W'(group_bits[u]);
      ring_next[u] <= (ring_sum[u] >= RING_BIT_W'(slice_bits[u])) ?
          ring_sum[u] - RING_BIT_W'(slice_bits[u]) : ring_sum[u];
      abs_next[u] <= abs_start[u] + STREAM_BIT_W'(group_bits[u]);
    end
  end

  // STAGE E: SLICE BIT OF THE PAIR
  logic                            f_valid;
  tag_t                            f_tag;
  desc_entry_t                     f_entry0;
  desc_entry_t                     f_entry1;
  logic        [   RING_BIT_W-1:0] f_ring_bit;
  logic        [STREAM_WORD_W-1:0] f_word_index;  // counted from the first beat of the report
  logic        [STREAM_WORD_W-1:0] f_free;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush || cfg.start) f_valid <= 1'b0;
    else f_valid <= e_valid;
  end

  always_ff @(posedge clk) begin
    f_tag <= e_tag;
    f_entry0 <= e_entry0;
    f_entry1 <= e_entry1;
    f_ring_bit <= ring_start[e_tag.user] + RING_BIT_W'(e_offset);
    f_word_index <= STREAM_WORD_W'((abs_start[e_tag.user] + STREAM_BIT_W'(e_offset)) >>
        WORD_BITS_W);
    f_free <= STREAM_WORD_W'(abs_next[e_tag.user] >> WORD_BITS_W);
  end

  // STAGE F: WORD INSIDE THE SLICE
  logic [RING_BIT_W-WORD_BITS_W-1:0] f_word;

  assign f_word = f_ring_bit[RING_BIT_W-1:WORD_BITS_W];

  logic                            g_valid;
  tag_t                            g_tag;
  desc_entry_t                     g_entry0;
  desc_entry_t                     g_entry1;
  logic        [       RING_W-1:0] g_word;
  logic        [  WORD_BITS_W-1:0] g_bit;
  logic        [STREAM_WORD_W-1:0] g_word_index;
  logic        [STREAM_WORD_W-1:0] g_free;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush || cfg.start) g_valid <= 1'b0;
    else g_valid <= f_valid;
  end

  always_ff @(posedge clk) begin
    g_tag <= f_tag;
    g_entry0 <= f_entry0;
    g_entry1 <= f_entry1;
    g_word   <= (f_word >= (RING_BIT_W - WORD_BITS_W)'(report.size[f_tag.user])) ?
        RING_W'(f_word - (RING_BIT_W - WORD_BITS_W)'(report.size[f_tag.user])) : RING_W'(f_word);
    g_bit <= f_ring_bit[WORD_BITS_W-1:0];
    g_word_index <= f_word_index;
    g_free <= f_free;
  end

  // STAGE G: BANK ROWS OF THE WORD AND THE NEXT
  // A word is read only when it has been written. A layout keeps its fields inside the group, so
  // every word that a field needs was written before the token, and the rest are never needed.
  logic [RING_W-1:0] g_high;
  logic [RING_W-1:0] g_even;
  logic [RING_W-1:0] g_odd;
  logic              g_low_written;
  logic              g_high_written;

  assign g_high = (SLICE_W'(g_word) + 1'b1 == report.size[g_tag.user]) ? '0 : g_word + 1'b1;
  assign g_even = g_word[0] ? g_high : g_word;
  assign g_odd = g_word[0] ? g_word : g_high;
  assign g_low_written = g_word_index < report.level[g_tag.user];
  assign g_high_written = g_word_index + 1'b1 < report.level[g_tag.user];

  logic [1:0][ROW_W-1:0] g_rd_row;

  assign g_rd_row[0] = report.base_row[g_tag.user] + ROW_W'(g_even >> 1);
  assign g_rd_row[1] = report.base_row[g_tag.user] + ROW_W'(g_odd >> 1);

  logic                            h_valid;
  tag_t                            h_tag;
  desc_entry_t                     h_entry0;
  desc_entry_t                     h_entry1;
  logic                            h_swap;  // the low word sits in the odd bank
  logic        [  WORD_BITS_W-1:0] h_bit;
  logic        [STREAM_WORD_W-1:0] h_free;

  // The header step ends before group 0's token, so its reads never meet those of a pair.
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush || cfg.start) begin
      h_valid      <= 1'b0;
      report.rd_en <= '0;
    end else begin
      h_valid <= g_valid;
      report.rd_en <= hs_rd_en | {
        g_valid && (g_word[0] ? g_low_written : g_high_written),
        g_valid && (g_word[0] ? g_high_written : g_low_written)
      };
    end
  end

  always_ff @(posedge clk) begin
    h_tag         <= g_tag;
    h_entry0      <= g_entry0;
    h_entry1      <= g_entry1;
    h_swap        <= g_word[0];
    h_bit         <= g_bit;
    h_free        <= g_free;
    report.rd_row <= hs_valid ? hs_rd_row : g_rd_row;
  end

  // STAGE H: BUFFER READ AND RELEASE
  // A user's words below its next group are released once the last read of its group is issued.
  logic [NUSER-1:0][STREAM_WORD_W-1:0] freed;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start || cfg.flush) begin
      freed <= '0;
    end else if (h_valid && h_tag.last) begin
      freed[h_tag.user] <= h_free;
    end
  end

  assign report.freed = freed;

  // STAGES I AND J: FIELDS AND ANGLES
  czf_unpack_field #(
      .WORD_BITS_W(WORD_BITS_W)
  ) u_field (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (cfg.flush || cfg.start),
      .in_valid    (h_valid),
      .in_user     (h_tag.user),
      .in_last     (h_tag.last),
      .in_open     (h_tag.first && (h_tag.user == '0)),
      .in_second   (h_tag.second),
      .in_grp      (h_tag.grp),
      .in_grp_first(h_tag.grp_first),
      .in_grp_last (h_tag.grp_last),
      .in_entry0   (h_entry0),
      .in_entry1   (h_entry1),
      .in_swap     (h_swap),
      .in_bit      (h_bit),
      .rd_data     (report.rd_data),
      .angle       (angle)
  );

  // HEADER READ
  logic                   hr_valid;
  logic [     USER_W-1:0] hr_user;
  logic                   hr_last;
  logic                   hr_swap;
  logic [WORD_BITS_W-1:0] hr_bit;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush || cfg.start) hr_valid <= 1'b0;
    else hr_valid <= hs_valid;
  end

  always_ff @(posedge clk) begin
    hr_user <= hs_user;
    hr_last <= hs_last;
    hr_swap <= hs_word[0];
    hr_bit  <= code_bit[hs_user];
  end

  // HEADER CODES
  logic                                    hc_valid;
  logic [      USER_W-1:0]                 hc_user;
  logic                                    hc_last;
  logic                                    hc_swap;
  logic [ WORD_BITS_W-1:0]                 hc_bit;
  logic [2*AXI_DATA_W-1:0]                 hc_window;
  logic [   CODE_BITS-1:0]                 hc_bits;
  logic [      MAX_NC-1:0][SNR_CODE_W-1:0] hc_code;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush || cfg.start) hc_valid <= 1'b0;
    else hc_valid <= hr_valid;
  end

  always_ff @(posedge clk) begin
    hc_user <= hr_user;
    hc_last <= hr_last;
    hc_swap <= hr_swap;
    hc_bit  <= hr_bit;
  end

  assign hc_window = hc_swap ? {report.rd_data[0], report.rd_data[1]} :
      {report.rd_data[1], report.rd_data[0]};
  assign hc_bits = hc_window[{1'b0, hc_bit}+:CODE_BITS];

  always_comb begin
    for (int n = 0; n < MAX_NC; n++) begin
      if (!codes_taken || (3'(n) >= user_nc[hc_user])) hc_code[n] = '0;
      else if (code_mode[hc_user] == SNR_USER) hc_code[n] = hc_bits[SNR_CODE_W-1:0];
      else hc_code[n] = hc_bits[n*SNR_CODE_W+:SNR_CODE_W];
    end
  end

  logic hdr_done;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush || cfg.start) begin
      snr.valid <= 1'b0;
      hdr_done  <= 1'b0;
    end else begin
      snr.valid <= hc_valid;
      if (snr.valid && snr.last) hdr_done <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    snr.row   <= user_row[hc_user];
    snr.count <= user_nc[hc_user];
    snr.code  <= hc_code;
    snr.last  <= hc_last;
  end

  assign cfg.hdr_done = hdr_done;

  // NEXT-GROUP READY
  // ready_end is the last bit of the group that the next token will start.
  logic [NUSER-1:0][STREAM_BIT_W-1:0] ready_end;
  logic [NUSER-1:0]                   user_ready;
  logic                               all_ready;
  logic [      1:0]                   settle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_end <= '0;
    end else if (setup) begin
      for (int u = 0; u < NUSER; u++) begin
        ready_end[u] <= job_head_end[u] + STREAM_BIT_W'(job_layout[u].group_bits) - 1'b1;
      end
    end else if (token) begin
      for (int u = 0; u < NUSER; u++) begin
        ready_end[u] <= ready_end[u] + STREAM_BIT_W'(group_bits[u]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush || cfg.start) begin
      user_ready <= '0;
      all_ready  <= 1'b0;
      settle     <= '0;
    end else begin
      for (int u = 0; u < NUSER; u++) begin
        user_ready[u] <= !in_job[u] ||
            report.level[u] > STREAM_WORD_W'(ready_end[u] >> WORD_BITS_W);
      end
      all_ready <= job_active && report.part_valid && &user_ready;
      if (setup || token) settle <= 2'(READY_SETTLE);
      else if (settle != '0) settle <= settle - 1'b1;
    end
  end

  assign cfg.grp_data_ready = all_ready && settle == '0;

endmodule
