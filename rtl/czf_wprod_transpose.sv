// Turns the rows of a group into column words on a RAM, for reads by column.
module czf_wprod_transpose
  import czf_pkg::*;
#(
    parameter  int SLOTS        = 4,                       // groups held
    localparam int GROUP_SLOT_W = $clog2(SLOTS),
    localparam int ADDR_W       = GROUP_SLOT_W + STREAM_W
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                clear,
    // Rows 0 to K-1 of a group on consecutive cycles
    input  logic                valid,
    input  logic [STREAM_W-1:0] row,
    input  logic                last,
    input  cfp_t [ NSTREAM-1:0] data,
    // Column c of slot s at address {s, c}, read data in the cycle after the read
    input  logic                re,
    input  logic [  ADDR_W-1:0] raddr,
    output cfp_t [ NSTREAM-1:0] rdata
);

  // ROWS
  cfp_t [NSTREAM-1:0] rows[NSTREAM];

  always_ff @(posedge clk) begin
    if (valid) rows[row] <= data;
  end

  // COLUMN WRITES
  // Column 0 is written with the last row, which is taken from the input, and the others follow
  // on the next seven cycles. Every column of the slot is written whatever K and Nt are. The
  // column count rests at 0, so the RAM address comes straight from flops.
  logic                    active;
  logic [    STREAM_W-1:0] count;
  logic [GROUP_SLOT_W-1:0] slot;
  logic                    we;
  logic [    STREAM_W-1:0] column;
  cfp_t [     NSTREAM-1:0] column_data;

  assign we     = (valid && last) || active;
  assign column = count;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active <= 1'b0;
      count  <= '0;
      slot   <= '0;
    end else if (valid && last) begin
      active <= 1'b1;
      count  <= STREAM_W'(1);
    end else if (active) begin
      count <= count + 1'b1;
      if (count == '1) begin
        active <= 1'b0;
        slot   <= slot + 1'b1;
      end
    end
  end

  always_comb begin
    for (int m = 0; m < NSTREAM; m++) begin
      column_data[m] = valid && row == STREAM_W'(m) ? data[column] : rows[m][column];
    end
  end

  czf_wprod_store #(
      .DEPTH(SLOTS * NSTREAM)
  ) u_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr({slot, column}),
      .wdata(column_data)
  );

endmodule
