// Two-port RAM wrapper for equivalence proofs: contents abstracted, read data held between reads.
module czf_ram_1r1w
  import czf_ram_pkg::*;
#(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = address_width(DEPTH)
) (
    // Never connected by the RTL, so the proof script can make it a shared free input.
    input logic [WIDTH-1:0] equiv_value,

    input  logic              clk,
    input  logic              rst_n = 1'b1,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  // PORT COPIES
  // The proof script exposes these and compares them between the two designs.
  (* keep *) logic              equiv_read;
  (* keep *) logic [ADDR_W-1:0] equiv_raddr;
  (* keep *) logic              equiv_write;
  (* keep *) logic [ADDR_W-1:0] equiv_waddr;
  (* keep *) logic [ WIDTH-1:0] equiv_wdata;

  assign equiv_read  = re;
  assign equiv_raddr = raddr;
  assign equiv_write = we;
  assign equiv_waddr = waddr;
  assign equiv_wdata = wdata;

  // The reset of the RTL wrapper clears only its copy table, never the data.
  logic unused_reset;

  assign unused_reset = rst_n;

  always_ff @(posedge clk) begin
    if (re) rdata <= equiv_value;
  end

endmodule
