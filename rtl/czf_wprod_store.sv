// Ring of matrix rows for czf_wprod, eight complex lanes a word on one RAM.
module czf_wprod_store
  import czf_pkg::*;
#(
    parameter  int DEPTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic               clk,
    input  logic               rst_n,
    // Whole rows
    input  logic               we,
    input  logic [ ADDR_W-1:0] waddr,
    input  cfp_t [NSTREAM-1:0] wdata,
    // Read data in the cycle after the read
    input  logic               re,
    input  logic [ ADDR_W-1:0] raddr,
    output cfp_t [NSTREAM-1:0] rdata
);

  czf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(NSTREAM * $bits(cfp_t))
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );

endmodule
