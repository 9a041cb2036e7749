// Cosine and sine of an angle index, from the quarter-wave table.
module czf_givens_sincos
  import czf_pkg::*;
  import czf_fp_pkg::*;
#(
    parameter int COPIES = 1  // output registers, one for each multiplier that reads them
) (
    input  logic                     clk,
    input  logic [ANGLE_INDEX_W-1:0] index,
    output fp_t  [       COPIES-1:0] cosine,
    output fp_t  [       COPIES-1:0] sine
);

  localparam int OFFSET_W = ANGLE_INDEX_W - 2;
  localparam int ADDR_W = OFFSET_W + 1;
  localparam logic [ADDR_W-1:0] QUARTER = ADDR_W'(2 ** OFFSET_W);

  // TABLE READS
  logic [ADDR_W-1:0] low_addr;
  logic [ADDR_W-1:0] high_addr;
  fp_t               low_value;
  fp_t               high_value;

  assign low_addr  = {1'b0, index[OFFSET_W-1:0]};
  assign high_addr = QUARTER - low_addr;

  czf_sincos_rom u_low (
      .addr(low_addr),
      .data(low_value)
  );

  czf_sincos_rom u_high (
      .addr(high_addr),
      .data(high_value)
  );

  fp_t        low_q;  // S[o]
  fp_t        high_q;  // S[256-o]
  logic [1:0] quadrant_q;

  always_ff @(posedge clk) begin
    low_q      <= low_value;
    high_q     <= high_value;
    quadrant_q <= index[ANGLE_INDEX_W-1-:2];
  end

  // QUADRANT
  fp_t sine_base;
  fp_t cosine_base;
  fp_t sine_value;
  fp_t cosine_value;

  assign sine_base    = quadrant_q[0] ? high_q : low_q;
  assign cosine_base  = quadrant_q[0] ? low_q : high_q;
  assign sine_value   = quadrant_q[1] ? fp_neg(sine_base) : sine_base;
  assign cosine_value = (quadrant_q[0] ^ quadrant_q[1]) ? fp_neg(cosine_base) : cosine_base;

  // OUTPUT COPIES
  // Each multiplier gets its own output register, because one register driving the first stage
  // of several multipliers misses the clock. The copies are kept, or synthesis joins them again.
  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    (* keep *)
    fp_t sine_q;
    (* keep *)
    fp_t cosine_q;

    always_ff @(posedge clk) begin
      sine_q   <= sine_value;
      cosine_q <= cosine_value;
    end

    assign sine[c]   = sine_q;
    assign cosine[c] = cosine_q;
  end

endmodule
