// Access checks of the two-port RAM wrapper.
module czf_ram_1r1w_check #(
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = czf_ram_pkg::address_width(DEPTH)
) (
    input logic              clk,
    input logic              re,
    input logic [ADDR_W-1:0] raddr,
    input logic              we,
    input logic [ADDR_W-1:0] waddr
);

  // START
  // The wrapper has no reset of its own, so checking follows the reset of the unit that holds it.
  // The start flags of that unit are bound into it as u_ram_start and found upwards by name.
  logic judge;

  assign judge = u_ram_start.judge;

  default disable iff (!judge); a_known_read :
  assert property (@(posedge clk) re |-> !$isunknown(raddr))
  else $error("czf_ram_1r1w: unknown read address");

  a_known_write :
  assert property (@(posedge clk) we |-> !$isunknown(waddr))
  else $error("czf_ram_1r1w: unknown write address");

  a_read_range :
  assert property (@(posedge clk) re |-> 32'(raddr) < DEPTH)
  else $error("czf_ram_1r1w: read address %0d outside depth %0d", raddr, DEPTH);

  a_write_range :
  assert property (@(posedge clk) we |-> 32'(waddr) < DEPTH)
  else $error("czf_ram_1r1w: write address %0d outside depth %0d", waddr, DEPTH);

  // Flops return the old word here and the macros do not, so no design may rely on it.
  a_no_collision :
  assert property (@(posedge clk) re && we |-> raddr != waddr)
  else $error("czf_ram_1r1w: read and write of address %0d in one cycle", raddr);

endmodule
