// First weight-product stage, W = H^H X, one entry a cycle.
module czf_wprod_w
  import czf_pkg::*;
#(
    parameter  int SLOTS        = 4,                       // groups in the column stores
    localparam int GROUP_SLOT_W = $clog2(SLOTS),
    localparam int COLUMN_ADDR  = GROUP_SLOT_W + STREAM_W
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   clear,
    input  logic [   COUNT8_W-1:0] k,
    input  logic [ANT_COUNT_W-1:0] nt,
    input  logic [    NSTREAM-1:0] lane_used,
    input  logic                   start,
    // Column reads of the X and H stores, data in the next cycle. Columns 8 to 15 of H are in the
    // store of beat 1, at the address of their column less 8.
    output logic                   read,
    output logic [COLUMN_ADDR-1:0] x_addr,
    output logic [COLUMN_ADDR-1:0] h_addr,
    input  cfp_t [    NSTREAM-1:0] x_column,
    input  cfp_t [    NSTREAM-1:0] h_column,
    input  cfp_t [    NSTREAM-1:0] h_upper_column,
    // W[a][k], columns k outer
    output logic                   w_valid,
    output logic [      ANT_W-1:0] w_row,
    output logic [   STREAM_W-1:0] w_col,
    output logic                   w_beat_end,      // row 7 or Nt - 1 of a column
    output cfp_t                   w_data,
    output logic                   overflow
);

  localparam int STAGE_LAT = 2 + DOT8_LAT;  // read, operands, dot product

  // SEQUENCE
  // Columns k outer, antennas a inner.
  logic                    active;
  logic [       ANT_W-1:0] antenna;
  logic [    STREAM_W-1:0] stream;
  logic                    column_end;
  logic                    beat_end;
  logic                    final_entry;
  logic [GROUP_SLOT_W-1:0] slot;

  assign read        = start || active;
  assign x_addr      = {slot, stream};
  assign h_addr      = {slot, antenna[LANE_W-1:0]};
  assign column_end  = ANT_COUNT_W'(antenna) == nt - 1'b1;
  assign beat_end    = column_end || antenna[LANE_W-1:0] == '1;
  assign final_entry = column_end && COUNT8_W'(stream) == k - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active  <= 1'b0;
      antenna <= '0;
      stream  <= '0;
      slot    <= '0;
    end else if (read) begin
      active <= !final_entry;
      if (final_entry) begin
        antenna <= '0;
        stream  <= '0;
        slot    <= slot + 1'b1;
      end else if (column_end) begin
        antenna <= '0;
        stream  <= stream + 1'b1;
      end else begin
        antenna <= antenna + 1'b1;
      end
    end
  end

  // CONTROL PIPELINE
  logic [STAGE_LAT-1:0] stage_valid;
  logic [STAGE_LAT-1:0] stage_beat_end;
  logic [    ANT_W-1:0] stage_row      [STAGE_LAT];
  logic [ STREAM_W-1:0] stage_col      [STAGE_LAT];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGE_LAT-2:0], read};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_beat_end <= '0;
      stage_row      <= '{default: '0};
      stage_col      <= '{default: '0};
    end else begin
      stage_beat_end <= {stage_beat_end[STAGE_LAT-2:0], beat_end};
      stage_row[0]   <= antenna;
      stage_col[0]   <= stream;
      for (int s = 1; s < STAGE_LAT; s++) begin
        stage_row[s] <= stage_row[s-1];
        stage_col[s] <= stage_col[s-1];
      end
    end
  end

  // DOT PRODUCT
  // W[a][k] = sum over m of conj(H[m][a]) X[m][k]; the complex product commutes bit for bit.
  // Operands are masked before their register, so the multipliers start from flops.
  cfp_t x_terms[NSTREAM];
  cfp_t h_terms[NSTREAM];
  logic dot_overflow;

  always_ff @(posedge clk) begin
    for (int m = 0; m < NSTREAM; m++) begin
      x_terms[m] <= lane_used[m] ? x_column[m] : '0;
      h_terms[m] <= !lane_used[m] ? '0 : stage_row[0][LANE_W] ? h_upper_column[m] : h_column[m];
    end
  end

  czf_cdot8 u_dot (
      .clk     (clk),
      .a       (x_terms),
      .b       (h_terms),
      .conj_b  (1'b1),
      .y       (w_data),
      .overflow(dot_overflow)
  );

  assign w_valid    = stage_valid[STAGE_LAT-1];
  assign w_beat_end = stage_beat_end[STAGE_LAT-1];
  assign w_row      = stage_row[STAGE_LAT-1];
  assign w_col      = stage_col[STAGE_LAT-1];
  assign overflow   = w_valid && dot_overflow;

endmodule
