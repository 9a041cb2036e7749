// Read extents of every user's report and its slice of the report buffer.
module czf_rdma_plan
  import czf_pkg::*;
#(
    parameter int REPORT_ROWS   = 256,
    parameter int ROW_W         = 8,
    parameter int SLICE_W       = 10,
    parameter int STREAM_WORD_W = 15,
    parameter int STREAM_BIT_W  = 22,
    parameter int LAYOUT_BITS_W = 11,
    parameter int LEAD_CYCLES   = 600
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           start,
    input  logic                                           flush,
    input  logic        [ COUNT8_W-1:0]                    job_users,
    // P is a multiple of 8, so its low bits are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [ PERIOD_W-1:0]                    job_period,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [NGROUPS_W-1:0]                    job_ngroups,
    input  logic        [    NUSER-1:0][   AXI_ADDR_W-1:0] job_addr,
    input  logic        [    NUSER-1:0][     LAYOUT_W-1:0] job_layout,
    input  layout_cfg_t [  NLAYOUT-1:0]                    layout_cfg,
    output logic                                           done,
    output logic        [ COUNT8_W-1:0]                    users,
    output logic        [NGROUPS_W-1:0]                    ngroups,
    output logic        [    NUSER-1:0][   AXI_ADDR_W-1:4] beat_base,
    output logic        [    NUSER-1:0][STREAM_WORD_W-1:0] total_words,
    output logic        [    NUSER-1:0][STREAM_WORD_W-1:0] first_words,
    output logic        [    NUSER-1:0][ STREAM_BIT_W-1:0] first_end,
    output logic        [    NUSER-1:0][LAYOUT_BITS_W-1:0] group_bits,
    output logic        [    NUSER-1:0][        ROW_W-1:0] base_row,
    output logic        [    NUSER-1:0][      SLICE_W-1:0] size
);

  localparam int OFFSET_W = 7;  // bit offset of a report inside its first beat
  localparam int HEAD_W = LAYOUT_BITS_W + 1;
  localparam int FIRST_W = LAYOUT_BITS_W + 2;
  localparam int LEAD_W = 7;
  localparam int LEAD_PRODUCT_W = LEAD_W + LAYOUT_BITS_W;
  localparam int TOTAL_PRODUCT_W = NGROUPS_W + LAYOUT_BITS_W;
  localparam int ROWS_W = LEAD_PRODUCT_W - 8 + 1;  // rows of one slice before the fit check
  localparam int SUM_W = ROWS_W + USER_W;
  localparam int MIN_HEAD_ROWS = 16;  // two full bursts
  localparam int BURST_WORDS = MAX_BURST;

  localparam int PERIOD_STEP_W = 3;  // P = F K is a multiple of 8
  localparam int PERIOD_CODE_W = PERIOD_W - PERIOD_STEP_W;
  localparam int PERIOD_CODES = 2 ** PERIOD_CODE_W;
  localparam int PERIOD_STEP = 2 ** PERIOD_STEP_W;

  // Lead of a slice in groups, ceil((LEAD_CYCLES + P) / P), by P / 8. P is 8 to 64 at F = 8 and 16
  // to 128 at F = 16. Codes that never run take the longest lead.
  function automatic logic [PERIOD_CODES-1:0][LEAD_W-1:0] lead_table();
    logic [PERIOD_CODES-1:0][LEAD_W-1:0] table_value;
    for (int code = 0; code < PERIOD_CODES; code++) begin
      int period;
      period = (code >= 1 && code <= NSTREAM * NBEAT) ? PERIOD_STEP * code : PERIOD_STEP;
      table_value[code] = LEAD_W'((LEAD_CYCLES + 2 * period - 1) / period);
    end
    return table_value;
  endfunction

  localparam logic [PERIOD_CODES-1:0][LEAD_W-1:0] LEAD_GROUPS = lead_table();

  // WALK OVER USERS
  logic              walking;
  logic [USER_W-1:0] walk_user;
  logic [LEAD_W-1:0] lead_groups;
  logic [ NUSER-1:0] in_job;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      walking   <= 1'b0;
      walk_user <= '0;
    end else if (start) begin
      walking   <= 1'b1;
      walk_user <= '0;
    end else if (walking) begin
      walk_user <= walk_user + 1'b1;
      if (walk_user == USER_W'(NUSER - 1)) walking <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (walking && walk_user == '0) begin
      users       <= job_users;
      ngroups     <= job_ngroups;
      lead_groups <= LEAD_GROUPS[job_period[PERIOD_W-1:PERIOD_STEP_W]];
      for (int u = 0; u < NUSER; u++) begin
        in_job[u]    <= COUNT8_W'(u) < job_users;
        beat_base[u] <= job_addr[u][AXI_ADDR_W-1:4];
      end
    end
  end

  // STAGE 1: LAYOUT OF THE USER
  logic [LAYOUT_BITS_W-1:0] walk_header;
  logic [LAYOUT_BITS_W-1:0] walk_group;

  assign walk_header = layout_cfg[job_layout[walk_user]].header_bits;
  assign walk_group  = layout_cfg[job_layout[walk_user]].group_bits;

  logic                     s1_valid;
  logic [       USER_W-1:0] s1_user;
  logic [     OFFSET_W-1:0] s1_offset;
  logic [LAYOUT_BITS_W-1:0] s1_header;
  logic [LAYOUT_BITS_W-1:0] s1_group;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) s1_valid <= 1'b0;
    else s1_valid <= walking;
  end

  always_ff @(posedge clk) begin
    s1_user   <= walk_user;
    s1_offset <= {job_addr[walk_user][3:0], 3'b000};
    s1_header <= walk_header;
    s1_group  <= walk_group;
  end

  // STAGE 2: PRODUCTS
  logic                       s2_valid;
  logic [         USER_W-1:0] s2_user;
  logic [         HEAD_W-1:0] s2_head;
  logic [        FIRST_W-1:0] s2_first_end;
  logic [  LAYOUT_BITS_W-1:0] s2_group;
  logic [TOTAL_PRODUCT_W-1:0] s2_total;
  logic [ LEAD_PRODUCT_W-1:0] s2_lead;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) s2_valid <= 1'b0;
    else s2_valid <= s1_valid;
  end

  always_ff @(posedge clk) begin
    s2_user      <= s1_user;
    s2_head      <= HEAD_W'(s1_offset) + HEAD_W'(s1_header);
    s2_first_end <= FIRST_W'(s1_offset) + FIRST_W'(s1_header) + FIRST_W'(s1_group) - 1'b1;
    s2_group     <= s1_group;
    s2_total     <= TOTAL_PRODUCT_W'(ngroups) * TOTAL_PRODUCT_W'(s1_group);
    s2_lead      <= LEAD_PRODUCT_W'(lead_groups) * LEAD_PRODUCT_W'(s1_group);
  end

  // STAGE 3: EXTENTS AND SLICE SIZE
  logic [ STREAM_BIT_W-1:0] total_end;
  logic [STREAM_WORD_W-1:0] user_first_words;
  logic [       ROWS_W-1:0] head_rows;
  logic [       ROWS_W-1:0] lead_rows;
  logic [       ROWS_W-1:0] user_rows;

  always_comb begin
    total_end = STREAM_BIT_W'(s2_head) + STREAM_BIT_W'(s2_total) - 1'b1;
    user_first_words = STREAM_WORD_W'(s2_first_end >> 7) + 1'b1;

    // A slice holds group 0 plus one more burst, at least two full bursts.
    head_rows = ROWS_W'((user_first_words + STREAM_WORD_W'(BURST_WORDS)) >> 1);
    if (head_rows < ROWS_W'(MIN_HEAD_ROWS)) head_rows = ROWS_W'(MIN_HEAD_ROWS);
    lead_rows = ROWS_W'((s2_lead + LEAD_PRODUCT_W'(255)) >> 8);
    user_rows = head_rows + lead_rows;
  end

  logic [NUSER-1:0][ROWS_W-1:0] rows;
  logic [NUSER-1:0][ SUM_W-1:0] base;
  logic [SUM_W-1:0]             rows_sum;
  logic                         fit_now;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      rows_sum <= '0;
      fit_now  <= 1'b0;
    end else begin
      fit_now <= s2_valid && s2_user == USER_W'(NUSER - 1);
      if (s2_valid && in_job[s2_user]) rows_sum <= rows_sum + SUM_W'(user_rows);
    end
  end

  // FIT CHECK
  // Slices sized by lead fit whenever the layouts stay within the job-time conditions. Layouts
  // outside them get equal power-of-two slices, which still hold group 0 and a burst.
  logic [ROW_W:0] equal_rows;

  always_comb begin
    unique case (users)
      COUNT8_W'(1): equal_rows = (ROW_W + 1)'(REPORT_ROWS);
      COUNT8_W'(2): equal_rows = (ROW_W + 1)'(REPORT_ROWS / 2);
      COUNT8_W'(3), COUNT8_W'(4): equal_rows = (ROW_W + 1)'(REPORT_ROWS / 4);
      default: equal_rows = (ROW_W + 1)'(REPORT_ROWS / 8);
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      done <= 1'b0;
    end else if (fit_now) begin
      done <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      total_words[s2_user] <= in_job[s2_user] ? STREAM_WORD_W'(total_end >> 7) + 1'b1 : '0;
      first_words[s2_user] <= in_job[s2_user] ? user_first_words : '0;
      first_end[s2_user]   <= STREAM_BIT_W'(s2_first_end);
      group_bits[s2_user]  <= s2_group;
      rows[s2_user]        <= in_job[s2_user] ? user_rows : '0;
      base[s2_user]        <= rows_sum;
    end else if (fit_now && rows_sum > SUM_W'(REPORT_ROWS)) begin
      for (int u = 0; u < NUSER; u++) begin
        rows[u] <= in_job[u] ? ROWS_W'(equal_rows) : '0;
        base[u] <= SUM_W'(u) * SUM_W'(equal_rows);
      end
    end
  end

  always_comb begin
    for (int u = 0; u < NUSER; u++) begin
      base_row[u] = base[u][ROW_W-1:0];
      size[u]     = SLICE_W'({rows[u], 1'b0});
    end
  end

endmodule
