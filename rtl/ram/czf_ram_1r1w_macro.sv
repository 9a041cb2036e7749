// One two-port PDK register file macro, chosen by index.
module czf_ram_1r1w_macro
  import czf_ram_pkg::*;
#(
    parameter  int MACRO  = REGFILE_128X64,
    localparam int DEPTH  = REGFILE_DEPTH [MACRO],
    localparam int WIDTH  = REGFILE_WIDTH [MACRO],
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  // Writes always cover the whole word.
  logic [WIDTH-1:0] mask;

  assign mask = '1;

  case (MACRO)
    REGFILE_32X46: begin : g_32x46
      fakeregfile_32x46 u_macro (
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in (mask)
      );
    end
    REGFILE_64X64: begin : g_64x64
      fakeregfile_64x64 u_macro (
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in (mask)
      );
    end
    REGFILE_128X64: begin : g_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in (mask)
      );
    end
    default:
    begin : g_unknown
      $error("czf_ram_1r1w_macro: no register file with index %0d", MACRO);
    end
  endcase

endmodule
