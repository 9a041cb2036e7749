// Weight interpolation: every part of the word moved from group g towards g + 1 by alpha/256.
module czf_winterp
  import czf_pkg::*;
(
    input logic clk,
    // The weight register holds data only, so the reset and the valid serve the bound checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */

    czf_wpair_if.winterp pair,
    czf_tone_if.winterp  tone
);

  localparam int NPART = WWORD_W / WQ_W;  // real parts of a word
  localparam int ROW_PARTS = NPART / NANT;  // parts of one antenna row
  localparam int SUM_W = WQ_W + ALPHA_W;  // w0 * (256 - alpha) + w1 * alpha + 128
  localparam logic signed [SUM_W-1:0] HALF = SUM_W'(1) <<< (ALPHA_W - 1);

  typedef logic [ALPHA_W-1:0] alpha_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // FOLDED PRODUCT
  // Row j is w1 where alpha has a one and w0 where it has a zero, so the rows add up to
  // w1 * alpha + w0 * (255 - alpha). One more row of w0 and the rounding constant complete the
  // sum, and synthesis builds the rows as muxes feeding one adder tree. No subtractor sits ahead
  // of the tree, and the result needs no clamp because it always lies between w0 and w1.
  function automatic wq_t blend(input wq_t w0, input wq_t w1, input alpha_t alpha);
    wq_t  row;
    sum_t sum;
    sum = sum_t'(w0) + HALF;
    for (int j = 0; j < ALPHA_W; j++) begin
      row = alpha[j] ? w1 : w0;
      sum = sum + (sum_t'(row) <<< j);
    end
    return sum[SUM_W-1-:WQ_W];
  endfunction

  // FRACTION COPIES
  // Each antenna row takes its own copy of alpha, which selects in the row muxes of its 16 parts
  // only, to cut the fan-out of one register from 1,536 loads a bit to 192. The block carries keep
  // because synthesis may otherwise join the equal copies back into one register. On the block
  // rather than the variable, it leaves the output nets free for buffering.
  alpha_t [NANT-1:0] alpha_row;

  (* keep *)
  always_ff @(posedge clk) begin
    for (int m = 0; m < NANT; m++) alpha_row[m] <= pair.alpha;
  end

  // WEIGHT REGISTER
  always_ff @(posedge clk) begin
    for (int k = 0; k < NPART; k++) begin
      tone.weights[WQ_W*k+:WQ_W] <=
          blend(pair.w0[WQ_W*k+:WQ_W], pair.w1[WQ_W*k+:WQ_W], alpha_row[k/ROW_PARTS]);
    end
  end

endmodule
