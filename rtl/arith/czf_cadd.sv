// Complex float add or subtract.
module czf_cadd
  import czf_pkg::*;
  import czf_fp_pkg::*;
(
    input  logic clk,
    input  cfp_t a,
    input  cfp_t b,
    input  logic subtract,
    output cfp_t y,
    output logic overflow
);

  cfp_t b_signed;
  logic re_overflow;
  logic im_overflow;

  assign b_signed.re = subtract ? fp_neg(b.re) : b.re;
  assign b_signed.im = subtract ? fp_neg(b.im) : b.im;

  czf_fadd u_re (
      .clk     (clk),
      .a       (a.re),
      .b       (b_signed.re),
      .y       (y.re),
      .overflow(re_overflow)
  );

  czf_fadd u_im (
      .clk     (clk),
      .a       (a.im),
      .b       (b_signed.im),
      .y       (y.im),
      .overflow(im_overflow)
  );

  assign overflow = re_overflow | im_overflow;

endmodule
