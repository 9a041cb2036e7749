// One-port RAM wrapper left open for formal proofs, so its read data are free.
module czf_ram_1p
  import czf_ram_pkg::*;
#(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = address_width(DEPTH)
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [ WIDTH-1:0] rdata
);

endmodule
