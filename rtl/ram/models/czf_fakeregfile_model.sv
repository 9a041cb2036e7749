// Behavioral core of the two-port PDK register files for simulation.
module czf_fakeregfile_model #(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] memory[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) memory[waddr_in] <= (wdata_in & wmask_in) | (memory[waddr_in] & ~wmask_in);
  end

  // A read of the word being written in the same cycle is undefined and reads as unknown.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= wen_in && raddr_in == waddr_in ? 'x : memory[raddr_in];
    end
  end

endmodule
