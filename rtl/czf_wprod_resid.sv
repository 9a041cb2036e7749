// Second weight-product stage, the residual E = I - HW - diag(lambda) X, one entry a cycle.
module czf_wprod_resid
  import czf_pkg::*;
#(
    parameter  int STORE_DEPTH  = 32,
    localparam int STORE_ADDR_W = $clog2(STORE_DEPTH)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic [    COUNT8_W-1:0] k,
    input  logic [       NLANE-1:0] row_used,
    input  fp_t  [     NSTREAM-1:0] lambda,    // lambda_k of row k, read live
    input  logic                    start,
    input  logic                    identity,
    // Row reads, data in the next cycle: H row k, W column c, and 12 cycles later X row k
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
    output cfp_t                    e_data,
    output logic                    overflow
);

  localparam int OPERAND_LAT = 2;
  localparam int PRODUCT_DONE = OPERAND_LAT + DOT8_LAT;  // read to T and X lambda
  localparam int SUM_DONE = PRODUCT_DONE + FADD_LAT;
  localparam int STAGE_LAT = SUM_DONE + FADD_LAT;
  localparam int X_READ_DELAY = PRODUCT_DONE - FMUL_LAT - OPERAND_LAT;

  // SEQUENCE
  // Columns c outer, rows k inner, so E leaves column by column.
  logic                    active;
  logic                    group_identity;
  logic [    STREAM_W-1:0] row;
  logic [    STREAM_W-1:0] col;
  logic                    final_entry;
  logic [STORE_ADDR_W-1:0] in_base;
  logic [STORE_ADDR_W-1:0] w_read_base;

  // Both read addresses are kept in flops for the RAM pins, and their bases move on by K after a
  // group's last entry.
  assign read        = start || active;
  assign final_entry = COUNT8_W'(row) == k - 1'b1 && COUNT8_W'(col) == k - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active         <= 1'b0;
      group_identity <= 1'b0;
      row            <= '0;
      col            <= '0;
      in_base        <= '0;
      w_read_base    <= '0;
      h_addr         <= '0;
      w_addr         <= '0;
    end else begin
      if (start) group_identity <= identity;
      if (read) begin
        active <= !final_entry;
        if (final_entry) begin
          row         <= '0;
          col         <= '0;
          in_base     <= in_base + STORE_ADDR_W'(k);
          w_read_base <= w_read_base + STORE_ADDR_W'(k);
          h_addr      <= in_base + STORE_ADDR_W'(k);
          w_addr      <= w_read_base + STORE_ADDR_W'(k);
        end else if (COUNT8_W'(row) == k - 1'b1) begin
          row    <= '0;
          col    <= col + 1'b1;
          h_addr <= in_base;
          w_addr <= w_addr + 1'b1;
        end else begin
          row    <= row + 1'b1;
          h_addr <= h_addr + 1'b1;
        end
      end
    end
  end

  // CONTROL PIPELINE
  typedef struct packed {
    logic                    identity;
    logic [STREAM_W-1:0]     row;
    logic [STREAM_W-1:0]     col;
    logic [STORE_ADDR_W-1:0] x_addr;
  } entry_t;

  logic   [STAGE_LAT-1:0] stage_valid;
  entry_t                 stage       [STAGE_LAT];
  entry_t                 issue;

  assign issue = '{
          identity: start ? identity : group_identity,
          row: row,
          col: col,
          x_addr: h_addr
      };

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGE_LAT-2:0], read};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage <= '{default: '0};
    end else begin
      stage[0] <= issue;
      for (int s = 1; s < STAGE_LAT; s++) stage[s] <= stage[s-1];
    end
  end

  // X is read again late so that X[k][c] lambda meets T without a long delay line.
  assign x_read = stage_valid[X_READ_DELAY-1];
  assign x_addr = stage[X_READ_DELAY-1].x_addr;

  // T = H W
  // Operands are masked before their register, so the multipliers start from flops.
  cfp_t h_terms[NLANE];
  cfp_t w_terms[NLANE];
  cfp_t product;
  logic product_overflow;

  always_ff @(posedge clk) begin
    for (int a = 0; a < NLANE; a++) begin
      h_terms[a] <= row_used[a] ? h_row[a] : '0;
      w_terms[a] <= row_used[a] ? w_column[a] : '0;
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

  // X LAMBDA
  // Lambda of row k is taken from czf_gram's register at every entry, never at the job's start,
  // because at the start the register still holds the previous job's values.
  cfp_t x_entry;
  fp_t  lambda_held;
  cfp_t x_scaled;
  logic x_overflow;

  always_ff @(posedge clk) begin
    x_entry     <= x_row[stage[X_READ_DELAY].col];
    lambda_held <= lambda[stage[X_READ_DELAY].row];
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
      .a       (product),
      .b       (x_scaled),
      .subtract(1'b0),
      .y       (sum),
      .overflow(sum_overflow)
  );

  assign delta.re = stage[SUM_DONE-1].row == stage[SUM_DONE-1].col ? FP_ONE : FP_ZERO;
  assign delta.im = FP_ZERO;

  czf_cadd u_delta (
      .clk     (clk),
      .a       (delta),
      .b       (sum),
      .subtract(1'b1),
      .y       (e_data),
      .overflow(delta_overflow)
  );

  assign e_valid = stage_valid[STAGE_LAT-1];
  assign e_row   = stage[STAGE_LAT-1].row;

  // A group with X = I skips the correction, so nothing of this stage counts for it.
  logic product_counts;
  logic sum_counts;
  logic delta_counts;

  assign product_counts = stage_valid[PRODUCT_DONE-1] && !stage[PRODUCT_DONE-1].identity;
  assign sum_counts = stage_valid[SUM_DONE-1] && !stage[SUM_DONE-1].identity;
  assign delta_counts = e_valid && !stage[STAGE_LAT-1].identity;

  assign overflow = (product_counts && (product_overflow || x_overflow))
      || (sum_counts && sum_overflow) || (delta_counts && delta_overflow);

endmodule
