// Float sum of eight terms over the fixed pairwise tree.
module czf_fsum8
  import czf_pkg::*;
  import czf_fp_pkg::*;
(
    input  logic clk,
    input  fp_t  x       [SUM_TERMS],
    output fp_t  y,
    output logic overflow
);

  localparam int PAIRS = SUM_TERMS / 2;
  localparam int QUADS = SUM_TERMS / 4;

  // PAIRS
  fp_t  pair_sum     [PAIRS];
  logic pair_overflow[PAIRS];

  for (genvar k = 0; k < PAIRS; k++) begin : g_pair
    czf_fadd u_add (
        .clk     (clk),
        .a       (x[2*k]),
        .b       (x[2*k+1]),
        .y       (pair_sum[k]),
        .overflow(pair_overflow[k])
    );
  end

  // QUADS
  fp_t  quad_sum     [QUADS];
  logic quad_overflow[QUADS];

  for (genvar k = 0; k < QUADS; k++) begin : g_quad
    logic add_overflow;
    logic earlier_overflow;

    czf_fadd u_add (
        .clk     (clk),
        .a       (pair_sum[2*k]),
        .b       (pair_sum[2*k+1]),
        .y       (quad_sum[k]),
        .overflow(add_overflow)
    );

    czf_arith_delay #(
        .WIDTH(1),
        .DEPTH(FADD_LAT)
    ) u_flag (
        .clk(clk),
        .d  (pair_overflow[2*k] | pair_overflow[2*k+1]),
        .q  (earlier_overflow)
    );

    assign quad_overflow[k] = add_overflow | earlier_overflow;
  end

  // TOTAL
  logic total_add_overflow;
  logic total_earlier_overflow;

  czf_fadd u_total (
      .clk     (clk),
      .a       (quad_sum[0]),
      .b       (quad_sum[1]),
      .y       (y),
      .overflow(total_add_overflow)
  );

  czf_arith_delay #(
      .WIDTH(1),
      .DEPTH(FADD_LAT)
  ) u_total_flag (
      .clk(clk),
      .d  (quad_overflow[0] | quad_overflow[1]),
      .q  (total_earlier_overflow)
  );

  assign overflow = total_add_overflow | total_earlier_overflow;

endmodule
