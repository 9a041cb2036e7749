// Assertions on the fraction copies of both halves and the interpolated weights, part by part.
module czf_winterp_check
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                              pair_valid,
    input logic   [ALPHA_W-1:0]              pair_alpha,
    input wword_t                            pair_w0,
    input wword_t                            pair_w1,
    input logic   [   NANT-1:0][ALPHA_W-1:0] alpha_row,   // both halves, antenna order
    input wword_t                            weights
);

  localparam int NPART = WWORD_W / WQ_W;
  localparam int ROW_PARTS = NPART / NANT;

  function automatic logic in_range(input wq_t value, input wq_t a, input wq_t b);
    return (value >= a && value <= b) || (value >= b && value <= a);
  endfunction

  // The weight as the specification writes it, with the difference and the multiply, which the
  // unit never forms.
  function automatic wq_t interpolated(input wq_t w0, input wq_t w1,
                                       input logic [ALPHA_W-1:0] alpha);
    int low;
    int high;
    int step;
    low  = {{(32 - WQ_W) {w0[WQ_W-1]}}, w0};
    high = {{(32 - WQ_W) {w1[WQ_W-1]}}, w1};
    step = ({{(32 - ALPHA_W) {1'b0}}, alpha} * (high - low) + 128) >>> ALPHA_W;
    return WQ_W'(low + step);
  endfunction

  // START
  // Not every checker uses every flag.
  /* verilator lint_off UNUSEDSIGNAL */
  logic started;
  logic judge;
  logic [1:1] settled;
  /* verilator lint_on UNUSEDSIGNAL */

  czf_check_reset u_start (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started),
      .judge  (judge),
      .settled(settled)
  );

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!settled[1]);

  // FRACTION COPIES
  // Every copy, in either half, holds the fraction of the cycle before. The copies load in every
  // cycle, valid tone or not, so the check holds in every cycle, unknown bits included.
  logic [ALPHA_W-1:0] alpha_before;

  always_ff @(posedge clk) alpha_before <= pair_alpha;

  for (genvar m = 0; m < NANT; m++) begin : g_row
    a_alpha_copy :
    assert property (alpha_row[m] === alpha_before)
    else $error("fraction copy of antenna row %0d differs from the fraction a cycle earlier", m);
  end

  // EVERY PART
  // A zeroed tone is valid here but may come with words that were never read, so the value
  // checks wait for known inputs. The fraction is the checker's own copy, so a wrong copy in the
  // unit shows here too.
  for (genvar k = 0; k < NPART; k++) begin : g_part
    localparam int ROW = k / ROW_PARTS;

    logic inputs_known;
    wq_t  expected;
    wq_t  expected_before;  // of the tone whose weights are in the register
    wq_t  actual;

    assign inputs_known = !$isunknown({alpha_before, pair_w0[WQ_W*k+:WQ_W], pair_w1[WQ_W*k+:WQ_W]});
    assign expected = interpolated(pair_w0[WQ_W*k+:WQ_W], pair_w1[WQ_W*k+:WQ_W], alpha_before);
    assign actual = weights[WQ_W*k+:WQ_W];

    always_ff @(posedge clk) expected_before <= expected;

    a_exact :
    assert property (pair_valid && inputs_known |=> actual == expected_before)
    else
      $error("part %0d of antenna row %0d is %0d, expected %0d", k, ROW, actual, expected_before);

    a_between :
    assert property (pair_valid && inputs_known |=> in_range(
        weights[WQ_W*k+:WQ_W], $past(pair_w0[WQ_W*k+:WQ_W]), $past(pair_w1[WQ_W*k+:WQ_W])
    ))
    else $error("part %0d of the weights outside its two words", k);

    a_alpha_zero :
    assert property (pair_valid && alpha_before == '0 && !$isunknown(
        pair_w0[WQ_W*k+:WQ_W]
    ) |=> weights[WQ_W*k+:WQ_W] == $past(
        pair_w0[WQ_W*k+:WQ_W]
    ))
    else $error("part %0d of the weights is not w0 at alpha 0", k);

    a_known :
    assert property (pair_valid && inputs_known |=> !$isunknown(weights[WQ_W*k+:WQ_W]))
    else $error("part %0d of the weights unknown from known words", k);
  end

endmodule

bind czf_winterp czf_winterp_check u_winterp_check (
    .clk       (clk),
    .rst_n     (rst_n),
    .pair_valid(pair.valid),
    .pair_alpha(pair.alpha),
    .pair_w0   (pair.w0),
    .pair_w1   (pair.w1),
    .alpha_row ({g_half[1].u_half.alpha_row, g_half[0].u_half.alpha_row}),
    .weights   (tone.weights)
);
