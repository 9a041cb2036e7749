// Plane rotation of one real pair, (c*x - s*y, s*x + c*y).
module czf_givens_rotor
  import czf_pkg::*;
  import czf_fp_pkg::*;
(
    input  logic clk,
    input  fp_t  x,
    input  fp_t  y,
    input  fp_t  x_cosine,  // c for c*x
    input  fp_t  x_sine,    // s for s*x
    input  fp_t  y_cosine,  // c for c*y
    input  fp_t  y_sine,    // s for s*y
    output fp_t  x_out,
    output fp_t  y_out,
    output logic overflow   // with x_out and y_out
);

  // PRODUCTS
  fp_t        cos_x;
  fp_t        sin_y;
  fp_t        sin_x;
  fp_t        cos_y;
  logic [3:0] product_overflow;

  czf_fmul u_cos_x (
      .clk     (clk),
      .a       (x_cosine),
      .b       (x),
      .y       (cos_x),
      .overflow(product_overflow[0])
  );

  czf_fmul u_sin_y (
      .clk     (clk),
      .a       (y_sine),
      .b       (y),
      .y       (sin_y),
      .overflow(product_overflow[1])
  );

  czf_fmul u_sin_x (
      .clk     (clk),
      .a       (x_sine),
      .b       (x),
      .y       (sin_x),
      .overflow(product_overflow[2])
  );

  czf_fmul u_cos_y (
      .clk     (clk),
      .a       (y_cosine),
      .b       (y),
      .y       (cos_y),
      .overflow(product_overflow[3])
  );

  // SUMS
  logic [1:0] sum_overflow;
  logic       product_overflow_late;

  czf_fadd u_x_sum (
      .clk     (clk),
      .a       (cos_x),
      .b       (fp_neg(sin_y)),
      .y       (x_out),
      .overflow(sum_overflow[0])
  );

  czf_fadd u_y_sum (
      .clk     (clk),
      .a       (sin_x),
      .b       (cos_y),
      .y       (y_out),
      .overflow(sum_overflow[1])
  );

  czf_arith_delay #(
      .WIDTH(1),
      .DEPTH(FADD_LAT)
  ) u_product_overflow (
      .clk(clk),
      .d  (|product_overflow),
      .q  (product_overflow_late)
  );

  assign overflow = product_overflow_late | (|sum_overflow);

endmodule
