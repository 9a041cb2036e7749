// One-port RAM wrapper for equivalence proofs: contents abstracted, read data held between reads.
module czf_ram_1p
  import czf_ram_pkg::*;
#(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = address_width(DEPTH)
) (
    // Never connected by the RTL, so the proof script can make it a shared free input.
    input logic [WIDTH-1:0] equiv_value,

    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // PORT COPIES
  // The proof script exposes these and compares them between the two designs.
  (* keep *) logic              equiv_read;
  (* keep *) logic [ADDR_W-1:0] equiv_raddr;
  (* keep *) logic              equiv_write;
  (* keep *) logic [ADDR_W-1:0] equiv_waddr;
  (* keep *) logic [ WIDTH-1:0] equiv_wdata;

  assign equiv_read  = en && !we;
  assign equiv_raddr = addr;
  assign equiv_write = en && we;
  assign equiv_waddr = addr;
  assign equiv_wdata = wdata;

  always_ff @(posedge clk) begin
    if (en && !we) rdata <= equiv_value;
  end

endmodule
