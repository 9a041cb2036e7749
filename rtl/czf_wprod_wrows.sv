// Rows of W for the correction, gathered from the entries that leave the first stage by column.
module czf_wprod_wrows
  import czf_pkg::*;
#(
    parameter  int SLOTS        = 8,                     // groups held
    localparam int GROUP_SLOT_W = $clog2(SLOTS),
    localparam int ADDR_W       = GROUP_SLOT_W + LANE_W
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    input  logic [COUNT8_W-1:0] k,
    // W[a][k], columns k outer, antennas a inner
    input  logic                valid,
    input  logic [  LANE_W-1:0] row,
    input  logic [STREAM_W-1:0] col,
    input  logic                final_entry,
    input  cfp_t                data,
    // Row a of slot s at address {s, a}, read data in the cycle after the read
    input  logic                re,
    input  logic [  ADDR_W-1:0] raddr,
    output cfp_t [ NSTREAM-1:0] rdata
);

  // ENTRIES
  // Row a is complete when W[a][K-1] arrives, and it is written in that cycle. Column 7 is never
  // held, because it can only be the last column.
  cfp_t [     NSTREAM-2:0] held     [NLANE];
  cfp_t [     NSTREAM-1:0] row_data;
  logic                    we;
  logic [GROUP_SLOT_W-1:0] slot;

  always_ff @(posedge clk) begin
    for (int j = 0; j < NSTREAM - 1; j++) begin
      if (valid && col == STREAM_W'(j)) held[row][j] <= data;
    end
  end

  always_comb begin
    for (int j = 0; j < NSTREAM - 1; j++) row_data[j] = col == STREAM_W'(j) ? data : held[row][j];
    row_data[NSTREAM-1] = data;
  end

  assign we = valid && COUNT8_W'(col) == k - 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      slot <= '0;
    end else if (valid && final_entry) begin
      slot <= slot + 1'b1;
    end
  end

  czf_wprod_store #(
      .DEPTH(SLOTS * NLANE)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr({slot, row}),
      .wdata(row_data)
  );

endmodule
