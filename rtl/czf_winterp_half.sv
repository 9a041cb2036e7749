// One antenna half of the weight interpolation, with its own copies of the fraction.
module czf_winterp_half
  import czf_pkg::*;
#(
    localparam int ANTENNAS = NANT / NHALF
) (
    input logic clk,

    input logic   [ALPHA_W-1:0] in_alpha,  // one cycle ahead of its words
    input whalf_t               in_w0,     // group g
    input whalf_t               in_w1,     // group g + 1, or group g again when alpha is 0

    output whalf_t out_weights
);

  localparam int NPART = WHALF_W / WQ_W;  // real parts of a half-word
  localparam int ROW_PARTS = NPART / ANTENNAS;  // parts of one antenna row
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
  // only, 192 loads a bit. The block carries keep because synthesis may otherwise join the equal
  // copies back into one register. On the block rather than the variable, it leaves the output
  // nets free for buffering.
  alpha_t [ANTENNAS-1:0] alpha_row;

  (* keep *)
  always_ff @(posedge clk) begin
    for (int m = 0; m < ANTENNAS; m++) alpha_row[m] <= in_alpha;
  end

  // WEIGHT REGISTER
  always_ff @(posedge clk) begin
    for (int k = 0; k < NPART; k++) begin
      out_weights[WQ_W*k+:WQ_W] <=
          blend(in_w0[WQ_W*k+:WQ_W], in_w1[WQ_W*k+:WQ_W], alpha_row[k/ROW_PARTS]);
    end
  end

endmodule
