// Ring store of matrix rows for czf_wprod, eight complex lanes, with optional column reads.
module czf_wprod_store
  import czf_pkg::*;
#(
    parameter int DEPTH = 32,
    parameter bit SKEW = 1'b0,  // rotate rows across the banks so that columns can be read
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic                clk,
    // Lanes of one row, each with its own enable
    input  logic [ NSTREAM-1:0] we,
    input  logic [  ADDR_W-1:0] waddr,
    input  cfp_t [ NSTREAM-1:0] wdata,
    // Row read at raddr, or with column_read, column rcol of the rows raddr on
    input  logic [COUNT8_W-1:0] rows,         // rows of a column read
    input  logic                re,
    input  logic                column_read,
    input  logic [  ADDR_W-1:0] raddr,
    input  logic [STREAM_W-1:0] rcol,
    // Two cycles after the read
    output cfp_t [ NSTREAM-1:0] rdata
);

  // Lane j of the row at address r sits in bank (r + j) mod 8 when skewed. A column then has one
  // entry in every bank, each at its own address.
  logic [ NSTREAM-1:0][ADDR_W-1:0] bank_raddr;
  logic [ NSTREAM-1:0]             bank_re;
  logic [ NSTREAM-1:0]             bank_we;
  cfp_t [ NSTREAM-1:0]             bank_wdata;
  cfp_t [ NSTREAM-1:0]             bank_rdata;
  logic [STREAM_W-1:0]             write_turn;
  logic [STREAM_W-1:0]             read_turn;
  logic [STREAM_W-1:0]             read_turn_held;

  assign write_turn = SKEW ? STREAM_W'(waddr) : '0;
  assign read_turn  = !SKEW ? '0 : column_read ? STREAM_W'(raddr) + rcol : STREAM_W'(raddr);

  always_comb begin
    logic [STREAM_W-1:0] column_row;
    for (int b = 0; b < NSTREAM; b++) begin
      bank_we[b]    = we[STREAM_W'(b)-write_turn];
      bank_wdata[b] = wdata[STREAM_W'(b)-write_turn];
      // Bank b holds row b - raddr - rcol of the column, taken modulo 8 before the add.
      // Banks past the column's last row are not read, since the next group may be writing there.
      column_row = STREAM_W'(b) - read_turn;
      bank_raddr[b] = SKEW && column_read ? raddr + ADDR_W'(column_row) : raddr;
      bank_re[b] = re && !(SKEW && column_read && COUNT8_W'(column_row) >= rows);
    end
  end

  for (genvar b = 0; b < NSTREAM; b++) begin : g_bank
    czf_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH($bits(cfp_t))
    ) u_ram (
        .clk  (clk),
        .re   (bank_re[b]),
        .raddr(bank_raddr[b]),
        .rdata(bank_rdata[b]),
        .we   (bank_we[b]),
        .waddr(waddr),
        .wdata(bank_wdata[b])
    );
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    read_turn_held <= read_turn;
    for (int j = 0; j < NSTREAM; j++) begin
      rdata[j] <= bank_rdata[STREAM_W'(j)+read_turn_held];
    end
  end

endmodule
