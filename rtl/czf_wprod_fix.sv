// Third weight-product stage, the correction W + W E, one entry a cycle.
module czf_wprod_fix
  import czf_pkg::*;
#(
    parameter  int STORE_DEPTH  = 64,
    parameter  int W_ROWS       = 64,                   // rows of the W row ring
    localparam int STORE_ADDR_W = $clog2(STORE_DEPTH),
    localparam int W_ADDR_W     = $clog2(W_ROWS)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic [    COUNT8_W-1:0] k,
    input  logic [ ANT_COUNT_W-1:0] nt,
    input  logic [     NSTREAM-1:0] lane_used,
    input  logic                    start,
    input  logic                    identity,
    // Reads of row a of W and column c of E, data in the next cycle
    output logic                    read,
    output logic [    W_ADDR_W-1:0] w_addr,
    output logic [STORE_ADDR_W-1:0] e_addr,
    input  cfp_t [     NSTREAM-1:0] w_row,
    input  cfp_t [     NSTREAM-1:0] e_column,
    // Corrected W[a][c], column by column
    output logic                    v_valid,
    output logic [       ANT_W-1:0] v_row,
    output logic [    STREAM_W-1:0] v_col,
    output logic                    v_col_end,
    output cfp_t                    v_data,
    output logic                    overflow
);

  localparam int OPERAND_LAT = 2;
  localparam int PRODUCT_DONE = OPERAND_LAT + DOT8_LAT;
  localparam int STAGE_LAT = PRODUCT_DONE + FADD_LAT;

  // SEQUENCE
  // Columns c outer, antennas a inner, so each column's norm can be summed as it leaves. Row a of
  // W is at the group's base plus a, and the base moves on by Nt a group.
  logic                    active;
  logic                    group_identity;
  logic [       ANT_W-1:0] antenna;
  logic [    STREAM_W-1:0] col;
  logic                    column_end;
  logic                    final_entry;
  logic [STORE_ADDR_W-1:0] e_read_base;
  logic [    W_ADDR_W-1:0] w_base;

  assign read        = start || active;
  assign column_end  = ANT_COUNT_W'(antenna) == nt - 1'b1;
  assign final_entry = column_end && COUNT8_W'(col) == k - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active         <= 1'b0;
      group_identity <= 1'b0;
      antenna        <= '0;
      col            <= '0;
      w_base         <= '0;
      w_addr         <= '0;
      e_read_base    <= '0;
      e_addr         <= '0;
    end else begin
      if (start) group_identity <= identity;
      if (read) begin
        active <= !final_entry;
        if (final_entry) begin
          antenna     <= '0;
          col         <= '0;
          w_base      <= w_base + W_ADDR_W'(nt);
          w_addr      <= w_base + W_ADDR_W'(nt);
          e_read_base <= e_read_base + STORE_ADDR_W'(k);
          e_addr      <= e_read_base + STORE_ADDR_W'(k);
        end else if (column_end) begin
          antenna <= '0;
          col     <= col + 1'b1;
          w_addr  <= w_base;
          e_addr  <= e_addr + 1'b1;
        end else begin
          antenna <= antenna + 1'b1;
          w_addr  <= w_addr + 1'b1;
        end
      end
    end
  end

  // CONTROL PIPELINE
  typedef struct packed {
    logic                identity;
    logic                column_end;
    logic [ANT_W-1:0]    antenna;
    logic [STREAM_W-1:0] col;
  } entry_t;

  logic   [STAGE_LAT-1:0] stage_valid;
  entry_t                 stage       [STAGE_LAT];
  entry_t                 issue;

  assign issue = '{
          identity: start ? identity : group_identity,
          column_end: column_end,
          antenna: antenna,
          col: col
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

  // W E
  // Operands are masked before their register, so the multipliers start from flops. A group with
  // X = I gets zero operands, whose dot product is +0.
  cfp_t w_terms[NSTREAM];
  cfp_t e_terms[NSTREAM];
  cfp_t product;
  logic product_overflow;

  always_ff @(posedge clk) begin
    for (int m = 0; m < NSTREAM; m++) begin
      w_terms[m] <= lane_used[m] && !stage[0].identity ? w_row[m] : '0;
      e_terms[m] <= lane_used[m] && !stage[0].identity ? e_column[m] : '0;
    end
  end

  czf_cdot8 u_product (
      .clk     (clk),
      .a       (w_terms),
      .b       (e_terms),
      .conj_b  (1'b0),
      .y       (product),
      .overflow(product_overflow)
  );

  cfp_t entry;

  czf_arith_delay #(
      .WIDTH($bits(cfp_t)),
      .DEPTH(DOT8_LAT + 1)
  ) u_entry_delay (
      .clk(clk),
      .d  (w_row[stage[0].col]),
      .q  (entry)
  );

  // W + W E, or W itself when X = I: adding +0 returns the entry unchanged.
  logic sum_overflow;
  logic product_counts;

  assign product_counts = stage_valid[PRODUCT_DONE-1] && !stage[PRODUCT_DONE-1].identity;

  czf_cadd u_sum (
      .clk     (clk),
      .a       (entry),
      .b       (product),
      .subtract(1'b0),
      .y       (v_data),
      .overflow(sum_overflow)
  );

  assign v_valid   = stage_valid[STAGE_LAT-1];
  assign v_row     = stage[STAGE_LAT-1].antenna;
  assign v_col     = stage[STAGE_LAT-1].col;
  assign v_col_end = stage[STAGE_LAT-1].column_end;
  assign overflow  = (product_counts && product_overflow) || (v_valid && sum_overflow);

endmodule
