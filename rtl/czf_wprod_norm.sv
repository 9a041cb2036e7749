// Column norms, reciprocal square root and output gain of the weight product.
module czf_wprod_norm
  import czf_pkg::*;
  import czf_fp_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic [COUNT8_W-1:0] k,
    input  logic                wide,
    input  logic [    NANT-1:0] row_used,
    input  logic                frobenius,
    input  fp_t                 gain,
    // Corrected weights, column by column
    input  logic                w_valid,
    input  logic [   ANT_W-1:0] w_row,
    input  logic [STREAM_W-1:0] w_col,
    input  logic                w_col_end,
    input  cfp_t                w_data,
    // Every column norm of a group is in
    input  logic                norm_take,
    // Entry powers, and the scales as they leave the gain multiply
    output logic                e_valid,
    output fp_t                 e_data,
    output logic                s_valid,
    output fp_t                 s_data,
    output logic                overflow
);

  localparam int POWER_LAT = FMUL_LAT + FADD_LAT;
  localparam int SUM_LAT = 3 * FADD_LAT;
  localparam int ROOT_LAT = SUM_LAT + FRSQRT_LAT + FMUL_LAT;  // issue to scale

  logic frobenius_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frobenius_held <= 1'b0;
    end else begin
      frobenius_held <= frobenius;
    end
  end

  // POWER OF EACH ENTRY
  fp_t  real_square;
  fp_t  imag_square;
  logic real_overflow;
  logic imag_overflow;
  fp_t  power;
  logic power_overflow;

  czf_fmul u_real_square (
      .clk     (clk),
      .a       (w_data.re),
      .b       (w_data.re),
      .y       (real_square),
      .overflow(real_overflow)
  );

  czf_fmul u_imag_square (
      .clk     (clk),
      .a       (w_data.im),
      .b       (w_data.im),
      .y       (imag_square),
      .overflow(imag_overflow)
  );

  czf_fadd u_power (
      .clk     (clk),
      .a       (real_square),
      .b       (imag_square),
      .y       (power),
      .overflow(power_overflow)
  );

  logic                 square_overflow_aligned;
  logic [POWER_LAT-1:0] power_valid;
  logic [    ANT_W-1:0] power_row               [POWER_LAT];
  logic [ STREAM_W-1:0] power_col               [POWER_LAT];
  logic [POWER_LAT-1:0] power_col_end;

  czf_arith_delay #(
      .WIDTH(1),
      .DEPTH(FADD_LAT)
  ) u_square_overflow (
      .clk(clk),
      .d  (real_overflow || imag_overflow),
      .q  (square_overflow_aligned)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      power_valid <= '0;
    end else begin
      power_valid <= {power_valid[POWER_LAT-2:0], w_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      power_row     <= '{default: '0};
      power_col     <= '{default: '0};
      power_col_end <= '0;
    end else begin
      power_row[0]  <= w_row;
      power_col[0]  <= w_col;
      power_col_end <= {power_col_end[POWER_LAT-2:0], w_col_end};
      for (int s = 1; s < POWER_LAT; s++) begin
        power_row[s] <= power_row[s-1];
        power_col[s] <= power_col[s-1];
      end
    end
  end

  // COLUMN NORMS
  // The sum reads the collected beat in the cycle after its last entry, while the first entry of
  // the next beat is written. At F = 16 a column is two beats, rows 0 to 7 and rows 8 to Nt - 1,
  // and n_c = add(T8(beat 0), T8(beat 1)).
  fp_t                 column_terms [NLANE];
  fp_t                 column_masked[NLANE];
  logic                column_ready;
  logic                column_beat;
  logic [STREAM_W-1:0] column_index;
  logic                beat_end;

  assign beat_end = power_col_end[POWER_LAT-1] || power_row[POWER_LAT-1][LANE_W-1:0] == '1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      column_ready <= 1'b0;
    end else begin
      column_ready <= power_valid[POWER_LAT-1] && beat_end;
    end
  end

  always_ff @(posedge clk) begin
    if (power_valid[POWER_LAT-1]) begin
      column_terms[power_row[POWER_LAT-1][LANE_W-1:0]] <= power;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      column_index <= '0;
      column_beat  <= 1'b0;
    end else begin
      column_index <= power_col[POWER_LAT-1];
      column_beat  <= power_row[POWER_LAT-1][LANE_W];
    end
  end

  always_comb begin
    for (int a = 0; a < NLANE; a++) begin
      column_masked[a] = row_used[{column_beat, LANE_W'(a)}] ? column_terms[a] : FP_ZERO;
    end
  end

  fp_t                 norm;
  logic                norm_overflow;
  logic [ SUM_LAT-1:0] norm_valid;
  logic [ SUM_LAT-1:0] norm_beat;
  logic [STREAM_W-1:0] norm_col      [SUM_LAT];

  czf_fsum8 u_norm (
      .clk     (clk),
      .x       (column_masked),
      .y       (norm),
      .overflow(norm_overflow)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      norm_valid <= '0;
    end else begin
      norm_valid <= {norm_valid[SUM_LAT-2:0], column_ready};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      norm_col  <= '{default: '0};
      norm_beat <= '0;
    end else begin
      norm_col[0] <= column_index;
      norm_beat   <= {norm_beat[SUM_LAT-2:0], column_beat};
      for (int s = 1; s < SUM_LAT; s++) norm_col[s] <= norm_col[s-1];
    end
  end

  // The tree of beat 0 waits for that of beat 1 in a register.
  fp_t                 beat_held;
  fp_t                 wide_norm;
  logic                wide_overflow;
  logic [FADD_LAT-1:0] wide_valid;
  logic [STREAM_W-1:0] wide_col      [FADD_LAT];

  always_ff @(posedge clk) begin
    if (norm_valid[SUM_LAT-1] && !norm_beat[SUM_LAT-1]) beat_held <= norm;
  end

  czf_fadd u_beats (
      .clk     (clk),
      .a       (beat_held),
      .b       (norm),
      .y       (wide_norm),
      .overflow(wide_overflow)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      wide_valid <= '0;
    end else begin
      wide_valid <= {wide_valid[FADD_LAT-2:0], norm_valid[SUM_LAT-1] && norm_beat[SUM_LAT-1]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wide_col <= '{default: '0};
    end else begin
      wide_col[0] <= norm_col[SUM_LAT-1];
      for (int s = 1; s < FADD_LAT; s++) wide_col[s] <= wide_col[s-1];
    end
  end

  // NORM SNAPSHOT
  fp_t [NSTREAM-1:0] norms;
  fp_t [NSTREAM-1:0] norms_taken;

  always_ff @(posedge clk) begin
    if (!wide && norm_valid[SUM_LAT-1]) norms[norm_col[SUM_LAT-1]] <= norm;
    if (wide && wide_valid[FADD_LAT-1]) norms[wide_col[FADD_LAT-1]] <= wide_norm;
    if (norm_take) begin
      for (int c = 0; c < NSTREAM; c++) norms_taken[c] <= COUNT8_W'(c) < k ? norms[c] : FP_ZERO;
    end
  end

  // ROOT ISSUE
  // A Frobenius group sums all its norms once. A per-stream group passes each norm through the
  // same tree with seven zero terms, which is exact, so both modes share one timing.
  logic              issue_active;
  logic [STREAM_W:0] issue_count;
  logic              issue_valid;
  fp_t               root_terms   [NSTREAM];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      issue_active <= 1'b0;
      issue_count  <= '0;
    end else if (norm_take) begin
      issue_active <= 1'b1;
      issue_count  <= '0;
    end else if (issue_active) begin
      issue_count  <= issue_count + 1'b1;
      issue_active <= COUNT8_W'(issue_count) + 1'b1 < (frobenius_held ? COUNT8_W'(1) : k);
    end
  end

  assign issue_valid = issue_active;

  // The terms of each issue are registered a cycle ahead, from the norms as they are taken for the
  // first issue and from the snapshot for the others, so the tree starts from flops.
  fp_t  [ NSTREAM-1:0] issue_norms;
  logic [STREAM_W-1:0] issue_next;

  always_comb begin
    for (int c = 0; c < NSTREAM; c++) begin
      issue_norms[c] = !norm_take ? norms_taken[c] : COUNT8_W'(c) < k ? norms[c] : FP_ZERO;
    end
    issue_next = norm_take ? '0 : STREAM_W'(issue_count + 1'b1);
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NSTREAM; c++) begin
      if (frobenius_held) root_terms[c] <= issue_norms[c];
      else root_terms[c] <= c == 0 ? issue_norms[issue_next] : FP_ZERO;
    end
  end

  fp_t  total;
  logic total_overflow;
  fp_t  root;
  logic root_overflow;
  fp_t  gained;
  logic gain_overflow;

  czf_fsum8 u_total (
      .clk     (clk),
      .x       (root_terms),
      .y       (total),
      .overflow(total_overflow)
  );

  czf_frsqrt u_root (
      .clk     (clk),
      .a       (total),
      .y       (root),
      .overflow(root_overflow)
  );

  czf_fmul u_gain (
      .clk     (clk),
      .a       (root),
      .b       (gain),
      .y       (gained),
      .overflow(gain_overflow)
  );

  logic [ROOT_LAT-1:0] root_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      root_valid <= '0;
    end else begin
      root_valid <= {root_valid[ROOT_LAT-2:0], issue_valid};
    end
  end

  // TO THE LIMIT STEP
  assign e_valid = power_valid[POWER_LAT-1];
  assign e_data  = power;
  assign s_valid = root_valid[ROOT_LAT-1];
  assign s_data  = gained;

  // OVERFLOW
  localparam int TOTAL_DONE = SUM_LAT - 1;
  localparam int ROOT_DONE = SUM_LAT + FRSQRT_LAT - 1;

  assign overflow = (power_valid[POWER_LAT-1] && (power_overflow || square_overflow_aligned))
      || (norm_valid[SUM_LAT-1] && norm_overflow)
      || (wide_valid[FADD_LAT-1] && wide_overflow)
      || (root_valid[TOTAL_DONE] && total_overflow)
      || (root_valid[ROOT_DONE] && root_overflow)
      || (root_valid[ROOT_LAT-1] && gain_overflow);

endmodule
