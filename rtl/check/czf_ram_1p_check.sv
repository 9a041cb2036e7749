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
  // The wrapper has no reset, so checking starts once every input has been known (see the
  // two-port check).
  logic started;

  initial started = 1'b0;

  always @(posedge clk) begin
    if (!$isunknown({en, we, addr})) started <= 1'b1;
  end

  default disable iff (!started); a_known_access :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}))
  else $error("czf_ram_1p: unknown write enable or address on an enabled access");

  a_address_range :
  assert property (@(posedge clk) en |-> 32'(addr) < DEPTH)
  else $error("czf_ram_1p: address %0d outside depth %0d", addr, DEPTH);

endmodule
