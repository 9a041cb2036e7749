// Float reciprocal square root from a seed table and one second-order Newton step.
module czf_frsqrt
  import czf_pkg::*;
  import czf_fp_pkg::*;
(
    input  logic clk,
    input  fp_t  a,
    output fp_t  y,
    output logic overflow
);

  localparam int SCALED_W = FP_SIG_W + 1;  // significand doubled for an even exponent
  localparam int SQUARE_SEED_W = 2 * SEED_W;
  localparam int ONE_POINT = FP_FRAC_W + SQUARE_SEED_W;  // fraction bits of the product
  localparam int ERR_SHIFT = ONE_POINT - NEWTON_FRAC_W;
  localparam int DIFF_W = NEWTON_ERR_W + ERR_SHIFT;
  localparam int EXP_BASE = 3 * FP_BIAS - 1;  // (380 - e) / 2, rounded down

  typedef enum logic [1:0] {
    RESULT_NEWTON,
    RESULT_EXACT,
    RESULT_MAX
  } result_kind_e;

  typedef struct packed {
    result_kind_e        kind;
    logic [FP_EXP_W-1:0] exponent;
  } control_t;

  // STAGE 1: SEED AND ITS SQUARE
  fp_fields_t              fields;
  logic                    even;
  logic       [SEED_W-1:0] seed;
  control_t                control;

  czf_frsqrt_seed u_seed (
      .index({even, fields.fraction[FP_FRAC_W-1-:RECIP_INDEX_W]}),
      .seed (seed)
  );

  always_comb begin
    fields = a;
    even = ~fields.exponent[0];

    // An odd exponent with a zero fraction is an exact power of two one step higher.
    control.exponent = FP_EXP_W'((EXP_CALC_W'(EXP_BASE) - EXP_CALC_W'(fields.exponent)) >> 1)
        + FP_EXP_W'((fields.fraction == '0) && !even);
    if (fp_is_zero(a) || fields.sign) control.kind = RESULT_MAX;
    else if ((fields.fraction == '0) && !even) control.kind = RESULT_EXACT;
    else control.kind = RESULT_NEWTON;
  end

  control_t                     s1_control;
  logic     [       SEED_W-1:0] s1_seed;
  logic     [SQUARE_SEED_W-1:0] s1_seed_square;
  logic     [     SCALED_W-1:0] s1_scaled;

  always_ff @(posedge clk) begin
    s1_control <= control;
    s1_seed <= seed;
    s1_seed_square <= SQUARE_SEED_W'(seed) * SQUARE_SEED_W'(seed);
    s1_scaled <= SCALED_W'({1'b1, fields.fraction}) << even;
  end

  // STAGE 2: PRODUCT
  control_t              s2_control;
  logic     [SEED_W-1:0] s2_seed;
  logic     [DIFF_W-1:0] s2_product_low;

  // Only the low bits of the product are formed, because 2^36 minus the product always fits in them.
  always_ff @(posedge clk) begin
    s2_control <= s1_control;
    s2_seed <= s1_seed;
    s2_product_low <= DIFF_W'(s1_scaled) * DIFF_W'(s1_seed_square);
  end

  // STAGE 3: ERROR TERM
  logic signed [DIFF_W-1:0] difference;

  always_comb begin
    difference = -$signed(s2_product_low);
  end

  control_t                       s3_control;
  logic        [      SEED_W-1:0] s3_seed;
  logic signed [NEWTON_ERR_W-1:0] s3_error;

  always_ff @(posedge clk) begin
    s3_control <= s2_control;
    s3_seed <= s2_seed;
    s3_error <= NEWTON_ERR_W'(difference >>> ERR_SHIFT);
  end

  // STAGE 4: SQUARE
  logic signed [  NEWTON_CUT_W-1:0] error_cut;
  logic signed [2*NEWTON_CUT_W-1:0] square_full;

  always_comb begin
    error_cut   = NEWTON_CUT_W'(s3_error >>> NEWTON_CUT);
    square_full = (2 * NEWTON_CUT_W)'(error_cut) * (2 * NEWTON_CUT_W)'(error_cut);
  end

  control_t                          s4_control;
  logic        [         SEED_W-1:0] s4_seed;
  logic signed [   NEWTON_ERR_W-1:0] s4_error;
  logic        [NEWTON_SQUARE_W-1:0] s4_square;

  always_ff @(posedge clk) begin
    s4_control <= s3_control;
    s4_seed <= s3_seed;
    s4_error <= s3_error;
    s4_square <= NEWTON_SQUARE_W'(square_full >>> (NEWTON_FRAC_W - 2 * NEWTON_CUT));
  end

  // STAGE 5: FACTOR
  logic [NEWTON_FACTOR_W-1:0] square_term;

  always_comb begin
    square_term = (NEWTON_FACTOR_W'(s4_square) + (NEWTON_FACTOR_W'(s4_square) << 1)) >> 3;
  end

  control_t                       s5_control;
  logic     [         SEED_W-1:0] s5_seed;
  logic     [NEWTON_FACTOR_W-1:0] s5_factor;

  always_ff @(posedge clk) begin
    s5_control <= s4_control;
    s5_seed <= s4_seed;
    s5_factor <= NEWTON_FACTOR_W'(2 ** NEWTON_FRAC_W) + NEWTON_FACTOR_W'(s4_error >>> 1)
        + square_term;
  end

  // STAGE 6: ESTIMATE
  control_t                    s6_control;
  logic     [NEWTON_EST_W-1:0] s6_estimate;

  always_ff @(posedge clk) begin
    s6_control  <= s5_control;
    s6_estimate <= NEWTON_EST_W'(s5_seed) * NEWTON_EST_W'(s5_factor);
  end

  // STAGE 7: ROUND
  control_t                 s7_control;
  logic     [FP_FRAC_W-1:0] s7_fraction;

  // The estimate lies in [2^33, 2^34) and rounds below 2^34, so the leading one is dropped.
  always_ff @(posedge clk) begin
    s7_control <= s6_control;
    s7_fraction <= FP_FRAC_W'((s6_estimate + NEWTON_EST_W'(2 ** (NEWTON_EST_W - FP_SIG_W - 1)))
        >> (NEWTON_EST_W - FP_SIG_W));
  end

  // STAGE 8: PACK
  fp_t result;

  always_comb begin
    case (s7_control.kind)
      RESULT_NEWTON: result = {1'b0, s7_control.exponent, s7_fraction};
      RESULT_EXACT: result = {1'b0, s7_control.exponent, FP_FRAC_W'(0)};
      default: result = FP_MAX;
    endcase
  end

  always_ff @(posedge clk) begin
    y <= result;
    overflow <= s7_control.kind == RESULT_MAX;
  end

endmodule
