// Row store of the selection, one half-row a word, written by the passes and the projection.
module czf_sel_rows
  import czf_pkg::*;
#(
    localparam int ADDR_W = SEL_ROW_W + $clog2(NBEAT)  // stream, sample and beat
) (
    input logic clk,
    input logic rst_n,

    // Rows of the passes
    input logic              load_we,
    input logic [ADDR_W-1:0] load_waddr,
    input cfp_t [ NLANE-1:0] load_wdata,

    // Rows written back by the projection
    input logic              proj_we,
    input logic [ADDR_W-1:0] proj_waddr,
    input cfp_t [ NLANE-1:0] proj_wdata,

    // Read data in the cycle after the read
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output cfp_t [ NLANE-1:0] rdata
);

  localparam int ROW_W = $bits(cfp_t) * NLANE;
  localparam int DEPTH = SEL_ROWS * NBEAT;

  // WRITE PORT
  // The passes and the iterations never write in one cycle.
  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ ROW_W-1:0] wdata;

  assign we    = load_we || proj_we;
  assign waddr = proj_we ? proj_waddr : load_waddr;
  assign wdata = proj_we ? proj_wdata : load_wdata;

  // STORE
  czf_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(ROW_W)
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
