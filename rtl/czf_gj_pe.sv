// Gauss-Jordan processing element, y = a - b * c.
module czf_gj_pe
  import czf_pkg::*;
(
    input  logic clk,
    input  cfp_t a,
    input  cfp_t b,
    input  cfp_t c,
    output cfp_t y,
    output logic overflow
);

  // PRODUCT
  cfp_t product;
  logic product_overflow;

  czf_cmul u_cmul (
      .clk     (clk),
      .a       (b),
      .b       (c),
      .conj_b  (1'b0),
      .y       (product),
      .overflow(product_overflow)
  );

  cfp_t a_aligned;

  czf_arith_delay #(
      .WIDTH($bits(cfp_t)),
      .DEPTH(CMUL_LAT)
  ) u_a_delay (
      .clk(clk),
      .d  (a),
      .q  (a_aligned)
  );

  // DIFFERENCE
  logic difference_overflow;
  logic product_overflow_aligned;

  czf_cadd u_cadd (
      .clk     (clk),
      .a       (a_aligned),
      .b       (product),
      .subtract(1'b1),
      .y       (y),
      .overflow(difference_overflow)
  );

  czf_arith_delay #(
      .WIDTH(1),
      .DEPTH(FADD_LAT)
  ) u_overflow_delay (
      .clk(clk),
      .d  (product_overflow),
      .q  (product_overflow_aligned)
  );

  assign overflow = difference_overflow | product_overflow_aligned;

endmodule
