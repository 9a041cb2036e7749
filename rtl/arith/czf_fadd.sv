// Float adder with round to nearest even.
module czf_fadd
  import czf_pkg::*;
  import czf_fp_pkg::*;
(
    input  logic clk,
    input  fp_t  a,
    input  fp_t  b,
    output fp_t  y,
    output logic overflow
);

  localparam int MAG_W = FP_EXP_W + FP_FRAC_W;
  localparam int GUARD_BITS = 3;  // guard, round and sticky
  localparam int ALIGN_W = FP_SIG_W + GUARD_BITS;
  localparam int SUM_W = ALIGN_W + 1;
  localparam int SHIFT_W = 5;
  localparam int SHIFT_SPAN = 2 ** SHIFT_W - 1;  // larger differences leave only the sticky bit
  localparam int WIDE_W = ALIGN_W - 1 + SHIFT_SPAN;
  localparam int COUNT_W = $clog2(SUM_W + 1);

  // STAGE 1: ORDER AND ALIGN
  fp_fields_t                fields_a;
  fp_fields_t                fields_b;
  logic       [   MAG_W-1:0] magnitude_a;
  logic       [   MAG_W-1:0] magnitude_b;
  logic       [FP_SIG_W-1:0] significand_a;
  logic       [FP_SIG_W-1:0] significand_b;
  logic                      a_larger;
  logic       [FP_EXP_W-1:0] difference;
  logic       [ SHIFT_W-1:0] shift;
  logic       [FP_SIG_W-1:0] small_significand;
  logic       [  WIDE_W-1:0] small_wide;
  logic       [ ALIGN_W-1:0] small_aligned;

  always_comb begin
    fields_a = a;
    fields_b = b;
    magnitude_a = fp_is_zero(a) ? '0 : a[MAG_W-1:0];
    magnitude_b = fp_is_zero(b) ? '0 : b[MAG_W-1:0];
    significand_a = fp_is_zero(a) ? '0 : {1'b1, fields_a.fraction};
    significand_b = fp_is_zero(b) ? '0 : {1'b1, fields_b.fraction};
    a_larger = magnitude_a >= magnitude_b;

    // Both differences are formed beside the compare to keep it off the shift path.
    difference = a_larger ? fields_a.exponent - fields_b.exponent
        : fields_b.exponent - fields_a.exponent;
    shift = difference > FP_EXP_W'(SHIFT_SPAN) ? SHIFT_W'(SHIFT_SPAN) : difference[SHIFT_W-1:0];
    small_significand = a_larger ? significand_b : significand_a;
    small_wide = {small_significand, (WIDE_W - FP_SIG_W)'(0)} >> shift;
    small_aligned = {small_wide[WIDE_W-1-:ALIGN_W-1], |small_wide[WIDE_W-ALIGN_W:0]};
  end

  logic                s1_sign;
  logic [FP_EXP_W-1:0] s1_exponent;
  logic                s1_subtract;
  logic [ ALIGN_W-1:0] s1_large;
  logic [ ALIGN_W-1:0] s1_small;

  always_ff @(posedge clk) begin
    s1_sign <= a_larger ? fields_a.sign : fields_b.sign;
    s1_exponent <= a_larger ? fields_a.exponent : fields_b.exponent;
    s1_subtract <= fields_a.sign ^ fields_b.sign;
    s1_large <= {a_larger ? significand_a : significand_b, GUARD_BITS'(0)};
    s1_small <= small_aligned;
  end

  // STAGE 2: ADD AND COUNT
  logic [  SUM_W-1:0] sum;
  logic [COUNT_W-1:0] leading_zeros;

  always_comb begin
    sum = s1_subtract ? {1'b0, s1_large} - {1'b0, s1_small} : {1'b0, s1_large} + {1'b0, s1_small};
    leading_zeros = COUNT_W'(SUM_W);
    for (int i = 0; i < SUM_W; i++) begin
      if (sum[i]) leading_zeros = COUNT_W'(SUM_W - 1 - i);
    end
  end

  logic                s2_sign;
  logic [FP_EXP_W-1:0] s2_exponent;
  logic [   SUM_W-1:0] s2_sum;
  logic [ COUNT_W-1:0] s2_leading_zeros;

  always_ff @(posedge clk) begin
    s2_sign <= s1_sign;
    s2_exponent <= s1_exponent;
    s2_sum <= sum;
    s2_leading_zeros <= leading_zeros;
  end

  // STAGE 3: NORMALIZE AND ROUND
  logic        [     SUM_W-1:0] normalized;
  logic signed [EXP_CALC_W-1:0] exponent;
  fp_result_t                   result;

  always_comb begin
    normalized = s2_sum << s2_leading_zeros;
    exponent = EXP_CALC_W'(s2_exponent) + EXP_CALC_W'(1) - EXP_CALC_W'(s2_leading_zeros);
    result = fp_round_pack(
      s2_sign,
      exponent,
      normalized[SUM_W-1-:FP_SIG_W],
      normalized[SUM_W-1-FP_SIG_W],
      |normalized[SUM_W-2-FP_SIG_W:0]
    );
    if (s2_sum == '0) result = '0;
  end

  always_ff @(posedge clk) begin
    y <= result.value;
    overflow <= result.overflow;
  end

endmodule
