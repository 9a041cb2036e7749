// Access checks of the one-port RAM wrapper.
module czf_ram_1p_check #(
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = czf_ram_pkg::address_width(DEPTH)
) (
    input logic              clk,
    input logic              en,
    input logic              we,
    input logic [ADDR_W-1:0] addr
);

  // START
  // The wrapper has no reset of its own, so checking follows the reset of the unit that holds it.
  // The start flags of that unit are bound into it as u_ram_start and found upwards by name.
  logic judge;

  assign judge = u_ram_start.judge;

  default disable iff (!judge); a_known_access :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}))
  else $error("czf_ram_1p: unknown write enable or address on an enabled access");

  a_address_range :
  assert property (@(posedge clk) en |-> 32'(addr) < DEPTH)
  else $error("czf_ram_1p: address %0d outside depth %0d", addr, DEPTH);

endmodule
