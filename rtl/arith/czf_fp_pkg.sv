// Float helpers and constants shared by the arithmetic units and their users.
package czf_fp_pkg;
  import czf_pkg::*;

  // SIZES
  localparam int SUM_TERMS = 8;  // terms of every summation tree
  localparam int EXP_CALC_W = 10;  // signed working exponent
  localparam int EXP_MAX = 255;

  // RECIPROCAL AND RSQRT
  localparam int RECIP_INDEX_W = 7;  // fraction bits that index the seed
  localparam int RSQRT_INDEX_W = RECIP_INDEX_W + 1;  // parity of e, then fraction bits
  localparam int SEED_W = 10;
  localparam int NEWTON_FRAC_W = 24;  // fraction bits of the error term and factor
  localparam int NEWTON_ERR_W = 18;  // signed error term
  localparam int NEWTON_CUT = 8;  // error bits dropped before squaring
  localparam int NEWTON_CUT_W = NEWTON_ERR_W - NEWTON_CUT;
  localparam int NEWTON_SQUARE_W = 9;
  localparam int NEWTON_FACTOR_W = NEWTON_FRAC_W + 1;
  localparam int NEWTON_EST_W = SEED_W + NEWTON_FRAC_W;  // estimate lies in [2^33, 2^34)

  typedef struct packed {
    logic overflow;
    fp_t  value;
  } fp_result_t;

  typedef struct packed {
    logic saturated;
    wq_t  value;
  } q11_t;

  // CLASSIFY AND NEGATE

  // Only the exponent decides, so the other operand bits are left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic fp_is_zero(input fp_t a);
    return a[FP_W-2-:FP_EXP_W] == '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic fp_t fp_neg(input fp_t a);
    return fp_is_zero(a) ? FP_ZERO : {~a[FP_W-1], a[FP_W-2:0]};
  endfunction

  // Zeros with any sign or fraction compare equal.
  function automatic logic fp_less(input fp_t a, input fp_t b);
    logic signed [FP_W-1:0] key_a;
    logic signed [FP_W-1:0] key_b;
    key_a = fp_is_zero(a) ? '0 :
        a[FP_W-1] ? -$signed({1'b0, a[FP_W-2:0]}) : $signed({1'b0, a[FP_W-2:0]});
    key_b = fp_is_zero(b) ? '0 :
        b[FP_W-1] ? -$signed({1'b0, b[FP_W-2:0]}) : $signed({1'b0, b[FP_W-2:0]});
    return key_a < key_b;
  endfunction

  // ROUND AND PACK

  // The exponent is biased and belongs to the leading one of the significand.
  function automatic fp_result_t fp_round_pack(
      input logic sign, input logic signed [EXP_CALC_W-1:0] exponent,
      input logic [FP_SIG_W-1:0] significand, input logic guard, input logic sticky);
    logic round_up;
    logic [FP_SIG_W:0] rounded;
    logic signed [EXP_CALC_W-1:0] final_exp;
    fp_result_t result;

    round_up = guard & (sticky | significand[0]);
    rounded = {1'b0, significand} + (FP_SIG_W + 1)'(round_up);
    final_exp = exponent + EXP_CALC_W'(rounded[FP_SIG_W]);

    // A rounding carry leaves the low bits of rounded at zero, which is the right fraction.
    result.overflow = 1'b0;
    if (final_exp < EXP_CALC_W'(1)) begin
      result.value = FP_ZERO;
    end else if (final_exp > EXP_CALC_W'(EXP_MAX)) begin
      result.value = {sign, FP_MAX[FP_W-2:0]};
      result.overflow = 1'b1;
    end else begin
      result.value = {sign, final_exp[FP_EXP_W-1:0], rounded[FP_FRAC_W-1:0]};
    end
    return result;
  endfunction

  // Q1.11 CONVERSION

  localparam int Q11_POINT = 11;
  localparam int Q11_SHIFT_W = 5;
  localparam int Q11_SPAN = 2 ** Q11_SHIFT_W - 1;  // larger shifts leave only sticky bits
  localparam int Q11_UNIT_EXP = FP_BIAS + FP_FRAC_W - Q11_POINT;  // e at which M is the integer
  localparam int Q11_MAG_W = FP_SIG_W + 1;

  function automatic q11_t fp_to_q11(input fp_t a);
    fp_fields_t fields;
    logic [FP_EXP_W:0] shift;
    logic [Q11_SHIFT_W-1:0] shift_clamped;
    logic [FP_SIG_W+Q11_SPAN-1:0] scaled;
    logic [FP_SIG_W-1:0] whole;
    logic half;
    logic sticky;
    logic round_up;
    logic [Q11_MAG_W-1:0] magnitude;
    logic [Q11_MAG_W-1:0] limit;
    q11_t result;

    fields = a;
    shift = (FP_EXP_W + 1)'(Q11_UNIT_EXP) - {1'b0, fields.exponent};
    shift_clamped = shift > (FP_EXP_W + 1)'(Q11_SPAN) ? Q11_SHIFT_W'(Q11_SPAN)
        : shift[Q11_SHIFT_W-1:0];
    scaled = {1'b1, fields.fraction, (Q11_SPAN)'(0)} >> shift_clamped;
    whole = scaled[FP_SIG_W+Q11_SPAN-1-:FP_SIG_W];
    half = scaled[Q11_SPAN-1];
    sticky = |scaled[Q11_SPAN-2:0];
    round_up = half & (sticky | whole[0]);
    magnitude = {1'b0, whole} + Q11_MAG_W'(round_up);
    limit = fields.sign ? Q11_MAG_W'(2 ** Q11_POINT) : Q11_MAG_W'(2 ** Q11_POINT - 1);

    // At or above the unit exponent the magnitude is 2^16 or more.
    result.saturated = 1'b0;
    if (fp_is_zero(a)) begin
      result.value = '0;
    end else if (fields.exponent >= FP_EXP_W'(Q11_UNIT_EXP) || magnitude > limit) begin
      result.value = fields.sign ? wq_t'(-(2 ** Q11_POINT)) : wq_t'(2 ** Q11_POINT - 1);
      result.saturated = 1'b1;
    end else begin
      result.value = fields.sign ? -wq_t'(magnitude) : wq_t'(magnitude);
    end
    return result;
  endfunction

endpackage
