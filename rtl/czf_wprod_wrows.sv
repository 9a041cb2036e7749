// Rows of W for the correction, gathered from the entries that leave the first stage by column.
module czf_wprod_wrows
  import czf_pkg::*;
#(
    parameter  int DEPTH  = 64,            // rows of the ring
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic [COUNT8_W-1:0] k,
    // W[a][k], columns k outer, antennas a inner
    input  logic                valid,
    input  logic [   ANT_W-1:0] row,
    input  logic [STREAM_W-1:0] col,
    input  cfp_t                data,
    // Row a of a group at the group's base plus a, read data in the cycle after the read
    input  logic                re,
    input  logic [  ADDR_W-1:0] raddr,
    output cfp_t [ NSTREAM-1:0] rdata
);

  // ENTRIES
  // Row a is complete when W[a][K-1] arrives, and it is written in that cycle. Column 7 is never
  // held, because it can only be the last column. The holding registers are packed so that
  // synthesis keeps them in flops.
  cfp_t [   NANT-1:0][NSTREAM-2:0] held;
  cfp_t [NSTREAM-1:0]              row_data;
  logic                            we;
  logic [ ADDR_W-1:0]              waddr;

  always_ff @(posedge clk) begin
    for (int j = 0; j < NSTREAM - 1; j++) begin
      if (valid && col == STREAM_W'(j)) held[row][j] <= data;
    end
  end

  always_comb begin
    for (int j = 0; j < NSTREAM - 1; j++) row_data[j] = col == STREAM_W'(j) ? data : held[row][j];
    row_data[NSTREAM-1] = data;
  end

  // The rows of the last column arrive in order, so the write address is a counter.
  assign we = valid && COUNT8_W'(col) == k - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      waddr <= '0;
    end else if (we) begin
      waddr <= waddr + 1'b1;
    end
  end

  czf_wprod_store #(
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(row_data)
  );

endmodule
