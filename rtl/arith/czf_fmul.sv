// Float multiplier with round to nearest even.
module czf_fmul
  import czf_pkg::*;
  import czf_fp_pkg::*;
(
    input  logic clk,
    input  fp_t  a,
    input  fp_t  b,
    output fp_t  y,
    output logic overflow
);

  localparam int PRODUCT_W = 2 * FP_SIG_W;

  // STAGE 1: MULTIPLY
  fp_fields_t fields_a;
  fp_fields_t fields_b;

  always_comb begin
    fields_a = a;
    fields_b = b;
  end

  logic                         s1_zero;
  logic                         s1_sign;
  logic signed [EXP_CALC_W-1:0] s1_exponent;
  logic        [ PRODUCT_W-1:0] s1_product;

  always_ff @(posedge clk) begin
    s1_zero <= fp_is_zero(a) || fp_is_zero(b);
    s1_sign <= fields_a.sign ^ fields_b.sign;
    s1_exponent <= EXP_CALC_W'(fields_a.exponent) + EXP_CALC_W'(fields_b.exponent)
        - EXP_CALC_W'(FP_BIAS);
    s1_product <= PRODUCT_W'({1'b1, fields_a.fraction}) * PRODUCT_W'({1'b1, fields_b.fraction});
  end

  // STAGE 2: NORMALIZE AND ROUND
  logic                         top;
  logic signed [EXP_CALC_W-1:0] exponent;
  logic        [  FP_SIG_W-1:0] significand;
  logic                         guard;
  logic                         sticky;
  fp_result_t                   result;

  always_comb begin
    top = s1_product[PRODUCT_W-1];
    exponent = s1_exponent + EXP_CALC_W'(top);
    significand = top ? s1_product[PRODUCT_W-1-:FP_SIG_W] : s1_product[PRODUCT_W-2-:FP_SIG_W];
    guard = top ? s1_product[FP_SIG_W-1] : s1_product[FP_SIG_W-2];
    sticky = top ? |s1_product[FP_SIG_W-2:0] : |s1_product[FP_SIG_W-3:0];
    result = fp_round_pack(s1_sign, exponent, significand, guard, sticky);
    if (s1_zero) result = '0;
  end

  always_ff @(posedge clk) begin
    y <= result.value;
    overflow <= result.overflow;
  end

endmodule
