// Complex float dot product of eight terms.
module czf_cdot8
  import czf_pkg::*;
  import czf_fp_pkg::*;
(
    input  logic clk,
    input  cfp_t a       [SUM_TERMS],
    input  cfp_t b       [SUM_TERMS],
    input  logic conj_b,
    output cfp_t y,
    output logic overflow
);

  localparam int SUM_LAT = 3 * FADD_LAT;

  // PRODUCTS
  fp_t                  product_re       [SUM_TERMS];
  fp_t                  product_im       [SUM_TERMS];
  logic [SUM_TERMS-1:0] product_overflow;

  for (genvar k = 0; k < SUM_TERMS; k++) begin : g_product
    cfp_t product;

    czf_cmul u_cmul (
        .clk     (clk),
        .a       (a[k]),
        .b       (b[k]),
        .conj_b  (conj_b),
        .y       (product),
        .overflow(product_overflow[k])
    );

    assign product_re[k] = product.re;
    assign product_im[k] = product.im;
  end

  // SUMS
  logic sum_re_overflow;
  logic sum_im_overflow;
  logic earlier_overflow;

  czf_fsum8 u_sum_re (
      .clk     (clk),
      .x       (product_re),
      .y       (y.re),
      .overflow(sum_re_overflow)
  );

  czf_fsum8 u_sum_im (
      .clk     (clk),
      .x       (product_im),
      .y       (y.im),
      .overflow(sum_im_overflow)
  );

  czf_arith_delay #(
      .WIDTH(1),
      .DEPTH(SUM_LAT)
  ) u_flag (
      .clk(clk),
      .d  (|product_overflow),
      .q  (earlier_overflow)
  );

  assign overflow = sum_re_overflow | sum_im_overflow | earlier_overflow;

endmodule
