// Complex float multiply, four products and two sums.
module czf_cmul
  import czf_pkg::*;
  import czf_fp_pkg::*;
(
    input  logic clk,
    input  cfp_t a,
    input  cfp_t b,
    input  logic conj_b,
    output cfp_t y,
    output logic overflow
);

  // PRODUCTS
  fp_t  b_im;
  fp_t  real_real;
  fp_t  imag_imag;
  fp_t  real_imag;
  fp_t  imag_real;
  logic real_real_overflow;
  logic imag_imag_overflow;
  logic real_imag_overflow;
  logic imag_real_overflow;

  assign b_im = conj_b ? fp_neg(b.im) : b.im;

  czf_fmul u_real_real (
      .clk     (clk),
      .a       (a.re),
      .b       (b.re),
      .y       (real_real),
      .overflow(real_real_overflow)
  );

  czf_fmul u_imag_imag (
      .clk     (clk),
      .a       (a.im),
      .b       (b_im),
      .y       (imag_imag),
      .overflow(imag_imag_overflow)
  );

  czf_fmul u_real_imag (
      .clk     (clk),
      .a       (a.re),
      .b       (b_im),
      .y       (real_imag),
      .overflow(real_imag_overflow)
  );

  czf_fmul u_imag_real (
      .clk     (clk),
      .a       (a.im),
      .b       (b.re),
      .y       (imag_real),
      .overflow(imag_real_overflow)
  );

  // SUMS
  fp_t  imag_imag_negated;
  logic sum_re_overflow;
  logic sum_im_overflow;
  logic product_overflow;

  assign imag_imag_negated = fp_neg(imag_imag);

  czf_fadd u_sum_re (
      .clk     (clk),
      .a       (real_real),
      .b       (imag_imag_negated),
      .y       (y.re),
      .overflow(sum_re_overflow)
  );

  czf_fadd u_sum_im (
      .clk     (clk),
      .a       (real_imag),
      .b       (imag_real),
      .y       (y.im),
      .overflow(sum_im_overflow)
  );

  czf_arith_delay #(
      .WIDTH(1),
      .DEPTH(FADD_LAT)
  ) u_product_overflow (
      .clk(clk),
      .d  (real_real_overflow | imag_imag_overflow | real_imag_overflow | imag_real_overflow),
      .q  (product_overflow)
  );

  assign overflow = product_overflow | sum_re_overflow | sum_im_overflow;

endmodule
