// Second weight-product stage, the residual E = I - HW - diag(lambda) X, one entry a beat.
module czf_wprod_resid
  import czf_pkg::*;
#(
    parameter  int STORE_DEPTH  = 64,
    localparam int STORE_ADDR_W = $clog2(STORE_DEPTH)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic [    COUNT8_W-1:0] k,
    input  logic                    wide,
    input  logic [        NANT-1:0] row_used,
    input  fp_t  [     NSTREAM-1:0] lambda,    // lambda_k of row k, read live
    input  logic                    start,
    input  logic                    identity,
    // Row reads, data in the next cycle: H row k and W column c of a beat, and later X row k
    output logic                    read,
    output logic [STORE_ADDR_W-1:0] h_addr,
    output logic [STORE_ADDR_W-1:0] w_addr,
    output logic                    x_read,
    output logic [STORE_ADDR_W-1:0] x_addr,
    input  cfp_t [     NSTREAM-1:0] h_row,
    input  cfp_t [     NSTREAM-1:0] w_column,
    input  cfp_t [     NSTREAM-1:0] x_row,
    // E[k][c], rows k inner
    output logic                    e_valid,
    output logic [    STREAM_W-1:0] e_row,
    output logic                    e_last,    // row K-1
    output cfp_t                    e_data,
    output logic                    overflow
);

  localparam int OPERAND_LAT = 2;
  localparam int PRODUCT_DONE = OPERAND_LAT + DOT8_LAT;  // read to T and X lambda
  localparam int SUM_DONE = PRODUCT_DONE + FADD_LAT;
  localparam int STAGE_LAT = SUM_DONE + FADD_LAT;
  localparam int X_READ_DELAY = PRODUCT_DONE - FMUL_LAT - OPERAND_LAT;

  // At F = 16 every entry takes two reads, beat 0 and then beat 1, and the two trees of T meet in
  // one more add. The entry is carried by its beat-1 read, and everything after T is that much
  // later.
  localparam int WIDE_LAG = FADD_LAT;
  localparam int PIPE_LAT = STAGE_LAT + WIDE_LAG;

  // SEQUENCE
  // Columns c outer, rows k inner, beats innermost, so E leaves column by column.
  logic                    active;
  logic                    group_identity;
  logic                    beat;
  logic [    STREAM_W-1:0] row;
  logic [    STREAM_W-1:0] col;
  logic                    last_beat;
  logic                    final_entry;
  logic [STORE_ADDR_W-1:0] h_base;
  logic [STORE_ADDR_W-1:0] w_base;
  logic [STORE_ADDR_W-1:0] x_base;
  logic                    beat_next;
  logic [    STREAM_W-1:0] row_next;
  logic [    STREAM_W-1:0] col_next;
  logic [STORE_ADDR_W-1:0] h_base_next;
  logic [STORE_ADDR_W-1:0] w_base_next;
  logic [STORE_ADDR_W-1:0] x_base_next;
  logic [STORE_ADDR_W-1:0] group_rows;  // rows of H and of W by column a group
  logic [STORE_ADDR_W-1:0] w_offset_next;

  assign read          = start || active;
  assign last_beat     = beat || !wide;
  assign final_entry   = last_beat && COUNT8_W'(row) == k - 1'b1 && COUNT8_W'(col) == k - 1'b1;
  assign group_rows    = wide ? STORE_ADDR_W'({k, 1'b0}) : STORE_ADDR_W'(k);
  assign w_offset_next = wide ? STORE_ADDR_W'({col_next, beat_next}) : STORE_ADDR_W'(col_next);

  always_comb begin
    beat_next   = beat;
    row_next    = row;
    col_next    = col;
    h_base_next = h_base;
    w_base_next = w_base;
    x_base_next = x_base;
    if (read) begin
      if (final_entry) begin
        beat_next   = 1'b0;
        row_next    = '0;
        col_next    = '0;
        h_base_next = h_base + group_rows;
        w_base_next = w_base + group_rows;
        x_base_next = x_base + STORE_ADDR_W'(k);
      end else if (!last_beat) begin
        beat_next = 1'b1;
      end else if (COUNT8_W'(row) == k - 1'b1) begin
        beat_next = 1'b0;
        row_next  = '0;
        col_next  = col + 1'b1;
      end else begin
        beat_next = 1'b0;
        row_next  = row + 1'b1;
      end
    end
  end

  // Both read addresses are kept in flops for the RAM pins. Beat 1 of H row k follows the group's
  // K rows of beat 0, and beat b of W column c is row 2c + b of the group.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active         <= 1'b0;
      group_identity <= 1'b0;
      beat           <= 1'b0;
      row            <= '0;
      col            <= '0;
      h_base         <= '0;
      w_base         <= '0;
      x_base         <= '0;
      h_addr         <= '0;
      w_addr         <= '0;
    end else begin
      if (start) group_identity <= identity;
      if (read) active <= !final_entry;
      beat <= beat_next;
      row <= row_next;
      col <= col_next;
      h_base <= h_base_next;
      w_base <= w_base_next;
      x_base <= x_base_next;
      h_addr <= h_base_next + STORE_ADDR_W'(row_next) + (beat_next ? STORE_ADDR_W'(k) : '0);
      w_addr <= w_base_next + w_offset_next;
    end
  end

  // CONTROL PIPELINE
  typedef struct packed {
    logic                    identity;
    logic                    beat;
    logic [STREAM_W-1:0]     row;
    logic [STREAM_W-1:0]     col;
    logic [STORE_ADDR_W-1:0] x_addr;
  } entry_t;

  logic   [PIPE_LAT-1:0] stage_valid;
  entry_t                stage       [PIPE_LAT];
  entry_t                issue;

  assign issue = '{
          identity: start ? identity : group_identity,
          beat: beat,
          row: row,
          col: col,
          x_addr: x_base + STORE_ADDR_W'(row)
      };

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[PIPE_LAT-2:0], read};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage <= '{default: '0};
    end else begin
      stage[0] <= issue;
      for (int s = 1; s < PIPE_LAT; s++) stage[s] <= stage[s-1];
    end
  end

  // Taps of the entry after T, on its last beat. At F = 8 every read is an entry's last beat.
  localparam int X_READ_TAP = X_READ_DELAY - 1;
  localparam int X_TAKE_TAP = X_READ_DELAY;
  localparam int TERM_TAP = PRODUCT_DONE - 1;
  localparam int SUM_TAP = SUM_DONE - 1;
  localparam int OUT_TAP = STAGE_LAT - 1;

  logic                    x_read_tap;
  logic [STORE_ADDR_W-1:0] x_read_addr;
  logic [    STREAM_W-1:0] x_take_row;
  logic [    STREAM_W-1:0] x_take_col;
  logic                    term_tap;
  logic                    term_identity;
  logic                    sum_tap;
  logic                    sum_identity;
  logic                    sum_diagonal;
  logic                    out_identity;
  logic [    STREAM_W-1:0] out_row;

  always_comb begin
    if (wide) begin
      x_read_tap    = stage_valid[X_READ_TAP+WIDE_LAG] && stage[X_READ_TAP+WIDE_LAG].beat;
      x_read_addr   = stage[X_READ_TAP+WIDE_LAG].x_addr;
      x_take_row    = stage[X_TAKE_TAP+WIDE_LAG].row;
      x_take_col    = stage[X_TAKE_TAP+WIDE_LAG].col;
      term_tap      = stage_valid[TERM_TAP+WIDE_LAG] && stage[TERM_TAP+WIDE_LAG].beat;
      term_identity = stage[TERM_TAP+WIDE_LAG].identity;
      sum_tap       = stage_valid[SUM_TAP+WIDE_LAG] && stage[SUM_TAP+WIDE_LAG].beat;
      sum_identity  = stage[SUM_TAP+WIDE_LAG].identity;
      sum_diagonal  = stage[SUM_TAP+WIDE_LAG].row == stage[SUM_TAP+WIDE_LAG].col;
      e_valid       = stage_valid[OUT_TAP+WIDE_LAG] && stage[OUT_TAP+WIDE_LAG].beat;
      out_identity  = stage[OUT_TAP+WIDE_LAG].identity;
      out_row       = stage[OUT_TAP+WIDE_LAG].row;
    end else begin
      x_read_tap    = stage_valid[X_READ_TAP];
      x_read_addr   = stage[X_READ_TAP].x_addr;
      x_take_row    = stage[X_TAKE_TAP].row;
      x_take_col    = stage[X_TAKE_TAP].col;
      term_tap      = stage_valid[TERM_TAP];
      term_identity = stage[TERM_TAP].identity;
      sum_tap       = stage_valid[SUM_TAP];
      sum_identity  = stage[SUM_TAP].identity;
      sum_diagonal  = stage[SUM_TAP].row == stage[SUM_TAP].col;
      e_valid       = stage_valid[OUT_TAP];
      out_identity  = stage[OUT_TAP].identity;
      out_row       = stage[OUT_TAP].row;
    end
  end

  // X is read again late so that X[k][c] lambda meets T without a long delay line.
  assign x_read = x_read_tap;
  assign x_addr = x_read_addr;

  // T = H W
  // Operands are masked before their register, so the multipliers start from flops. The read
  // data belongs to the read of the cycle before, whose beat selects the rows.
  cfp_t h_terms          [NLANE];
  cfp_t w_terms          [NLANE];
  cfp_t product;
  logic product_overflow;

  always_ff @(posedge clk) begin
    for (int a = 0; a < NLANE; a++) begin
      h_terms[a] <= row_used[{stage[0].beat, LANE_W'(a)}] ? h_row[a] : '0;
      w_terms[a] <= row_used[{stage[0].beat, LANE_W'(a)}] ? w_column[a] : '0;
    end
  end

  czf_cdot8 u_product (
      .clk     (clk),
      .a       (h_terms),
      .b       (w_terms),
      .conj_b  (1'b0),
      .y       (product),
      .overflow(product_overflow)
  );

  // T16 = add(T8(beat 0), T8(beat 1)) at F = 16
  logic beat_tap;
  cfp_t beat_held;
  cfp_t wide_term;
  logic wide_overflow;
  cfp_t term;

  assign beat_tap = stage_valid[PRODUCT_DONE-1];

  always_ff @(posedge clk) begin
    if (beat_tap && !stage[PRODUCT_DONE-1].beat) beat_held <= product;
  end

  czf_cadd u_beats (
      .clk     (clk),
      .a       (beat_held),
      .b       (product),
      .subtract(1'b0),
      .y       (wide_term),
      .overflow(wide_overflow)
  );

  assign term = wide ? wide_term : product;

  // X LAMBDA
  // Lambda of row k is taken from czf_gram's register at every entry, never at the job's start,
  // because at the start the register still holds the previous job's values.
  cfp_t x_entry;
  fp_t  lambda_held;
  cfp_t x_scaled;
  logic x_overflow;

  always_ff @(posedge clk) begin
    x_entry     <= x_row[x_take_col];
    lambda_held <= lambda[x_take_row];
  end

  czf_cscale u_x_scale (
      .clk     (clk),
      .a       (x_entry),
      .r       (lambda_held),
      .y       (x_scaled),
      .overflow(x_overflow)
  );

  // E = delta - (T + X lambda)
  cfp_t sum;
  logic sum_overflow;
  cfp_t delta;
  logic delta_overflow;

  czf_cadd u_sum (
      .clk     (clk),
      .a       (term),
      .b       (x_scaled),
      .subtract(1'b0),
      .y       (sum),
      .overflow(sum_overflow)
  );

  assign delta.re = sum_diagonal ? FP_ONE : FP_ZERO;
  assign delta.im = FP_ZERO;

  czf_cadd u_delta (
      .clk     (clk),
      .a       (delta),
      .b       (sum),
      .subtract(1'b1),
      .y       (e_data),
      .overflow(delta_overflow)
  );

  assign e_row  = out_row;
  assign e_last = COUNT8_W'(out_row) == k - 1'b1;

  // A group with X = I skips the correction, so nothing of this stage counts for it. Each beat's
  // tree counts as it leaves, and the add of the beats with X lambda.
  logic beat_counts;
  logic term_counts;
  logic sum_counts;
  logic delta_counts;

  assign beat_counts = beat_tap && !stage[PRODUCT_DONE-1].identity;
  assign term_counts = term_tap && !term_identity;
  assign sum_counts = sum_tap && !sum_identity;
  assign delta_counts = e_valid && !out_identity;

  assign overflow = (beat_counts && product_overflow) || (term_counts && x_overflow)
      || (term_counts && wide && wide_overflow) || (sum_counts && sum_overflow)
      || (delta_counts && delta_overflow);

endmodule
