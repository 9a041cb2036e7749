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
  localparam int SLICE_W = 6;  // multiplier bits of one partial product
  localparam int SLICES = (FP_SIG_W + SLICE_W - 1) / SLICE_W;
  localparam int PARTIAL_W = FP_SIG_W + SLICE_W;
  localparam int EXP_STEPS = 3;  // the exponent grows by the leading bit and the rounding carry

  // STAGE 1: PARTIAL PRODUCTS AND EXPONENT
  // The first stage forms only short partial products behind its input delay. They are added in
  // stage 2, where the exponent cases that rounding can reach are already known.
  fp_fields_t                       fields_a;
  fp_fields_t                       fields_b;
  logic        [      FP_SIG_W-1:0] significand_a;
  logic        [SLICES*SLICE_W-1:0] significand_b;
  logic signed [    EXP_CALC_W-1:0] exponent;

  always_comb begin
    fields_a = a;
    fields_b = b;
    significand_a = {1'b1, fields_a.fraction};
    significand_b = (SLICES * SLICE_W)'({1'b1, fields_b.fraction});
    exponent = EXP_CALC_W'(fields_a.exponent) + EXP_CALC_W'(fields_b.exponent)
        - EXP_CALC_W'(FP_BIAS);
  end

  logic                 s1_zero;
  logic                 s1_sign;
  logic [ FP_EXP_W-1:0] s1_exponent;
  logic [EXP_STEPS-1:0] s1_flush;
  logic [EXP_STEPS-1:0] s1_saturate;
  logic [PARTIAL_W-1:0] s1_partial  [SLICES];

  always_ff @(posedge clk) begin
    s1_zero <= fp_is_zero(a) || fp_is_zero(b);
    s1_sign <= fields_a.sign ^ fields_b.sign;
    s1_exponent <= exponent[FP_EXP_W-1:0];
    for (int k = 0; k < EXP_STEPS; k++) begin
      s1_flush[k] <= exponent + EXP_CALC_W'(k) < EXP_CALC_W'(1);
      s1_saturate[k] <= exponent + EXP_CALC_W'(k) > EXP_CALC_W'(EXP_MAX);
    end
    for (int k = 0; k < SLICES; k++) begin
      s1_partial[k] <= PARTIAL_W'(significand_a) * PARTIAL_W'(significand_b[SLICE_W*k+:SLICE_W]);
    end
  end

  // STAGE 2: ADD, NORMALIZE AND ROUND
  // Both normalizations are incremented, and every exponent that rounding can reach is formed,
  // while the sum settles. The leading bit and the rounding decision then only select.
  logic       [        PRODUCT_W-1:0] product;
  logic                               top;
  logic       [         FP_SIG_W-1:0] upper;  // significand when the leading bit is set
  logic       [         FP_SIG_W-1:0] lower;
  logic       [           FP_SIG_W:0] upper_next;
  logic       [           FP_SIG_W:0] lower_next;
  logic                               upper_round;
  logic                               lower_round;
  logic       [           FP_SIG_W:0] rounded;
  logic       [         FP_EXP_W-1:0] exponent_step                                     [EXP_STEPS];
  logic       [$clog2(EXP_STEPS)-1:0] step;
  fp_result_t                         result;

  always_comb begin
    product = '0;
    for (int k = 0; k < SLICES; k++) begin
      product = product + (PRODUCT_W'(s1_partial[k]) << (SLICE_W * k));
    end
    top = product[PRODUCT_W-1];
    upper = product[PRODUCT_W-1-:FP_SIG_W];
    lower = product[PRODUCT_W-2-:FP_SIG_W];
    upper_next = {1'b0, upper} + 1'b1;
    lower_next = {1'b0, lower} + 1'b1;
    upper_round = product[FP_SIG_W-1] & (|product[FP_SIG_W-2:0] | upper[0]);
    lower_round = product[FP_SIG_W-2] & (|product[FP_SIG_W-3:0] | lower[0]);
    if (top) rounded = upper_round ? upper_next : {1'b0, upper};
    else rounded = lower_round ? lower_next : {1'b0, lower};
    for (int k = 0; k < EXP_STEPS; k++) begin
      exponent_step[k] = s1_exponent + FP_EXP_W'(k);
    end

    // A rounding carry leaves the low bits of rounded at zero, which is the right fraction.
    step = $bits(step)'(top) + $bits(step)'(rounded[FP_SIG_W]);
    result.overflow = 1'b0;
    if (s1_zero || s1_flush[step]) begin
      result.value = FP_ZERO;
    end else if (s1_saturate[step]) begin
      result.value = {s1_sign, FP_MAX[FP_W-2:0]};
      result.overflow = 1'b1;
    end else begin
      result.value = {s1_sign, exponent_step[step], rounded[FP_FRAC_W-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    y <= result.value;
    overflow <= result.overflow;
  end

endmodule
