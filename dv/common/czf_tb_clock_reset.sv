// Clock, cycle count and reset of the block testbenches.
module czf_tb_clock_reset #(
    parameter int HALF_PERIOD = 5,
    parameter int RESET_LAG   = 2   // rst_n to the units' own reset registers
) (
    input  int     reset_cycles,   // rst_n low from cycle 0 for this many cycles
    input  logic   reset_request,  // any later reset
    output logic   clk = 1'b0,
    output longint cycle = 0,      // cycle 0 ends at the first rising edge
    output logic   rst_n,
    output logic   in_reset        // the units are held in reset in this cycle
);

  // CLOCK AND CYCLE
  always #(HALF_PERIOD) clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // RESET
  // rst_n changes in the update of the rising edge that starts the cycle, as a register output
  // does, and in_reset follows it through as many stages as the block's own synchronizer.
  logic [RESET_LAG-1:0] reset_stages = '0;

  always @(posedge clk) reset_stages <= RESET_LAG'({reset_stages, rst_n});

  assign rst_n = !(cycle < longint'(reset_cycles) || reset_request);
  assign in_reset = !reset_stages[RESET_LAG-1];

endmodule
