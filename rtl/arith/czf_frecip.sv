// Float reciprocal from a seed table and one second-order Newton step.
module czf_frecip
  import czf_pkg::*;
  import czf_fp_pkg::*;
(
    input  logic clk,
    input  fp_t  a,
    output fp_t  y,
    output logic overflow
);

  localparam int PRODUCT_W = FP_SIG_W + SEED_W;
  localparam int ERR_SHIFT = FP_FRAC_W + SEED_W - NEWTON_FRAC_W;
  localparam int EXP_NEWTON = 2 * FP_BIAS - 1;  // 253 - e, as 1/m lies in (1/2, 1)

  typedef enum logic [1:0] {
    RESULT_NEWTON,
    RESULT_EXACT,
    RESULT_ZERO,
    RESULT_MAX
  } result_kind_e;

  typedef struct packed {
    result_kind_e        kind;
    logic                sign;
    logic [FP_EXP_W-1:0] exponent;
  } control_t;

  // STAGE 1: SEED AND PRODUCT
  fp_fields_t                   fields;
  logic        [    SEED_W-1:0] seed;
  logic signed [EXP_CALC_W-1:0] exponent;
  control_t                     control;

  czf_frecip_seed u_seed (
      .index(fields.fraction[FP_FRAC_W-1-:RECIP_INDEX_W]),
      .seed (seed)
  );

  always_comb begin
    fields = a;

    // A zero fraction is an exact power of two one exponent step higher.
    exponent = EXP_CALC_W'(EXP_NEWTON) - EXP_CALC_W'(fields.exponent)
        + EXP_CALC_W'(fields.fraction == '0);
    control.sign = fields.sign;
    control.exponent = exponent[FP_EXP_W-1:0];
    if (fp_is_zero(a)) control.kind = RESULT_MAX;
    else if (exponent < EXP_CALC_W'(1)) control.kind = RESULT_ZERO;
    else if (fields.fraction == '0) control.kind = RESULT_EXACT;
    else control.kind = RESULT_NEWTON;
  end

  control_t                 s1_control;
  logic     [   SEED_W-1:0] s1_seed;
  logic     [PRODUCT_W-1:0] s1_product;

  always_ff @(posedge clk) begin
    s1_control <= control;
    s1_seed <= seed;
    s1_product <= PRODUCT_W'({1'b1, fields.fraction}) * PRODUCT_W'(seed);
  end

  // STAGE 2: ERROR TERM
  logic signed [PRODUCT_W:0] difference;

  always_comb begin
    difference = $signed((PRODUCT_W + 1)'(2 ** (PRODUCT_W - 1))) - $signed({1'b0, s1_product});
  end

  control_t                       s2_control;
  logic        [      SEED_W-1:0] s2_seed;
  logic signed [NEWTON_ERR_W-1:0] s2_error;

  always_ff @(posedge clk) begin
    s2_control <= s1_control;
    s2_seed <= s1_seed;
    s2_error <= NEWTON_ERR_W'(difference >>> ERR_SHIFT);
  end

  // STAGE 3: SQUARE
  logic signed [  NEWTON_CUT_W-1:0] error_cut;
  logic signed [2*NEWTON_CUT_W-1:0] square_full;

  always_comb begin
    error_cut   = NEWTON_CUT_W'(s2_error >>> NEWTON_CUT);
    square_full = (2 * NEWTON_CUT_W)'(error_cut) * (2 * NEWTON_CUT_W)'(error_cut);
  end

  control_t                          s3_control;
  logic        [         SEED_W-1:0] s3_seed;
  logic signed [   NEWTON_ERR_W-1:0] s3_error;
  logic        [NEWTON_SQUARE_W-1:0] s3_square;

  always_ff @(posedge clk) begin
    s3_control <= s2_control;
    s3_seed <= s2_seed;
    s3_error <= s2_error;
    s3_square <= NEWTON_SQUARE_W'(square_full >>> (NEWTON_FRAC_W - 2 * NEWTON_CUT));
  end

  // STAGE 4: FACTOR
  control_t                       s4_control;
  logic     [         SEED_W-1:0] s4_seed;
  logic     [NEWTON_FACTOR_W-1:0] s4_factor;

  always_ff @(posedge clk) begin
    s4_control <= s3_control;
    s4_seed <= s3_seed;
    s4_factor <= NEWTON_FACTOR_W'(2 ** NEWTON_FRAC_W) + NEWTON_FACTOR_W'(s3_error)
        + NEWTON_FACTOR_W'(s3_square);
  end

  // STAGE 5: ESTIMATE
  control_t                    s5_control;
  logic     [NEWTON_EST_W-1:0] s5_estimate;

  always_ff @(posedge clk) begin
    s5_control  <= s4_control;
    s5_estimate <= NEWTON_EST_W'(s4_seed) * NEWTON_EST_W'(s4_factor);
  end

  // STAGE 6: ROUND AND PACK
  logic [FP_FRAC_W-1:0] fraction;
  fp_t                  result;

  // The estimate lies in [2^33, 2^34) and rounds below 2^34, so the leading one is dropped.
  always_comb begin
    fraction = FP_FRAC_W'((s5_estimate + NEWTON_EST_W'(2 ** (NEWTON_EST_W - FP_SIG_W - 1)))
        >> (NEWTON_EST_W - FP_SIG_W));
    case (s5_control.kind)
      RESULT_NEWTON: result = {s5_control.sign, s5_control.exponent, fraction};
      RESULT_EXACT: result = {s5_control.sign, s5_control.exponent, FP_FRAC_W'(0)};
      RESULT_ZERO: result = FP_ZERO;
      RESULT_MAX: result = FP_MAX;
    endcase
  end

  always_ff @(posedge clk) begin
    y <= result;
    overflow <= s5_control.kind == RESULT_MAX;
  end

endmodule
