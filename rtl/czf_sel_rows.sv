// Row store of the selection, written by the passes and by the projection, read by the iterations.
module czf_sel_rows
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Rows of the passes
    input logic                 load_we,
    input logic [SEL_ROW_W-1:0] load_waddr,
    input cfp_t [    NLANE-1:0] load_wdata,

    // Rows written back by the projection
    input logic                 proj_we,
    input logic [SEL_ROW_W-1:0] proj_waddr,
    input cfp_t [    NLANE-1:0] proj_wdata,

    // Read data in the cycle after the read
    input  logic                 re,
    input  logic [SEL_ROW_W-1:0] raddr,
    output cfp_t [    NLANE-1:0] rdata
);

  localparam int ROW_W = $bits(cfp_t) * NLANE;

  // WRITE PORT
  // The passes and the iterations never write in one cycle.
  logic                 we;
  logic [SEL_ROW_W-1:0] waddr;
  logic [    ROW_W-1:0] wdata;

  assign we    = load_we || proj_we;
  assign waddr = proj_we ? proj_waddr : load_waddr;
  assign wdata = proj_we ? proj_wdata : load_wdata;

  // STORE
  czf_ram_1r1w #(
      .DEPTH(SEL_ROWS),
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
