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
  fp_t  real_real;
  fp_t  imag_imag;
  fp_t  real_imag;
  fp_t  imag_real;
  logic real_real_overflow;
  logic imag_imag_overflow;
  logic real_imag_overflow;
  logic imag_real_overflow;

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
      .b       (b.im),
      .y       (imag_imag),
      .overflow(imag_imag_overflow)
  );

  czf_fmul u_real_imag (
      .clk     (clk),
      .a       (a.re),
      .b       (b.im),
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

  // SIGNS
  // The conjugate flips the sign of the two products of b.im. It is applied to the products
  // rather than to b, to keep it out of the multiplier inputs. The adders ignore the sign of a
  // zero, so a zero product may carry either sign.
  logic conj_product;
  fp_t  imag_imag_term;
  fp_t  real_imag_term;

  czf_arith_delay #(
      .WIDTH(1),
      .DEPTH(FMUL_LAT)
  ) u_conj (
      .clk(clk),
      .d  (conj_b),
      .q  (conj_product)
  );

  assign imag_imag_term = {imag_imag[FP_W-1] ^ ~conj_product, imag_imag[FP_W-2:0]};
  assign real_imag_term = {real_imag[FP_W-1] ^ conj_product, real_imag[FP_W-2:0]};

  // SUMS
  logic sum_re_overflow;
  logic sum_im_overflow;
  logic product_overflow;

  czf_fadd u_sum_re (
      .clk     (clk),
      .a       (real_real),
      .b       (imag_imag_term),
      .y       (y.re),
      .overflow(sum_re_overflow)
  );

  czf_fadd u_sum_im (
      .clk     (clk),
      .a       (real_imag_term),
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
