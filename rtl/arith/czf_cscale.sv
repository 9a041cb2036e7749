// Complex float times a real float.
module czf_cscale
  import czf_pkg::*;
(
    input  logic clk,
    input  cfp_t a,
    input  fp_t  r,
    output cfp_t y,
    output logic overflow
);

  logic re_overflow;
  logic im_overflow;

  czf_fmul u_re (
      .clk     (clk),
      .a       (a.re),
      .b       (r),
      .y       (y.re),
      .overflow(re_overflow)
  );

  czf_fmul u_im (
      .clk     (clk),
      .a       (a.im),
      .b       (r),
      .y       (y.im),
      .overflow(im_overflow)
  );

  assign overflow = re_overflow | im_overflow;

endmodule
