// Tells a checker from which cycle its unit can be judged after power-up and after every reset.
module czf_check_reset #(
    parameter int HISTORY = 1  // most cycles that a property of the checker looks back
) (
    input  logic             clk,
    input  logic             rst_n,
    output logic             started,  // the unit's reset asserted in an earlier cycle
    output logic             judge,    // started, and out of reset now
    output logic [HISTORY:1] settled   // [k]: judge now and in each of the k cycles before
);

  // START FLAGS
  // The flags start clear whatever the design starts from, because the unit's registers, its
  // reset copy included, may hold anything until its reset first asserts.
  logic             reset_seen;  // in a cycle that has ended
  logic             judge_next;
  logic [HISTORY:1] judged_before;  // [k]: judge in each of the k cycles before
  logic             started_now;
  logic             judge_now;
  logic [HISTORY:1] settled_now;

  initial begin
    reset_seen    = 1'b0;
    judged_before = '0;
    started_now   = 1'b0;
    judge_now     = 1'b0;
    settled_now   = '0;
  end

  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  assign judge_next = reset_seen && (rst_n === 1'b1);

  // The outputs change on the falling edge, so at a rising edge they belong to the cycle that
  // ends there, whether a simulator reads a disable condition sampled or current. Every reset
  // clears the history, so that no $past of a settled property reaches back across a reset.
  always @(negedge clk) begin
    started_now   <= reset_seen;
    judge_now     <= judge_next;
    settled_now   <= {HISTORY{judge_next}} & judged_before;
    judged_before <= {HISTORY{judge_next}} & HISTORY'({judged_before, 1'b1});
  end

  assign started = started_now;
  assign judge   = judge_now;
  assign settled = settled_now;

endmodule
