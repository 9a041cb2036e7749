// Assertions on the fraction copies and the interpolated weights, part by part.
module czf_winterp_check
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                              pair_valid,
    input logic   [ALPHA_W-1:0]              pair_alpha,
    input wword_t                            pair_w0,
    input wword_t                            pair_w1,
    input logic   [   NANT-1:0][ALPHA_W-1:0] alpha_row,
    input wword_t                            weights
);

  localparam int NPART = WWORD_W / WQ_W;
  localparam int ROW_PARTS = NPART / NANT;

  function automatic logic in_range(input wq_t value, input wq_t a, input wq_t b);
    return (value >= a && value <= b) || (value >= b && value <= a);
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
  // Copy 0 holds the fraction of the cycle before and every other copy equals it. The copies load
  // in every cycle, valid tone or not, so the checks hold in every cycle, unknown bits included.
  a_alpha_copy :
  assert property (alpha_row[0] === $past(pair_alpha))
  else $error("fraction copy of row 0 differs from the fraction a cycle earlier");

  for (genvar m = 1; m < NANT; m++) begin : g_row
    a_copies_equal :
    assert property (alpha_row[m] === alpha_row[0])
    else $error("fraction copy of row %0d differs from that of row 0", m);
  end

  // EVERY PART
  // A zeroed tone is valid here but may come with words that were never read, so the range and
  // known checks wait for known inputs. Each part is judged with the fraction copy of its row.
  for (genvar k = 0; k < NPART; k++) begin : g_part
    localparam int ROW = k / ROW_PARTS;

    logic inputs_known;

    assign inputs_known = !$isunknown(
        {alpha_row[ROW], pair_w0[WQ_W*k+:WQ_W], pair_w1[WQ_W*k+:WQ_W]}
    );

    a_between :
    assert property (pair_valid && inputs_known |=> in_range(
        weights[WQ_W*k+:WQ_W], $past(pair_w0[WQ_W*k+:WQ_W]), $past(pair_w1[WQ_W*k+:WQ_W])
    ))
    else $error("part %0d of the weights outside its two words", k);

    a_alpha_zero :
    assert property (pair_valid && alpha_row[ROW] == '0 && !$isunknown(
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
    .alpha_row (alpha_row),
    .weights   (tone.weights)
);
