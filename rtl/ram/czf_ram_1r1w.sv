// Two-port RAM, one read and one write port, with registered read data.
module czf_ram_1r1w
  import czf_ram_pkg::*;
#(
    parameter  int DEPTH  = 64,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = address_width(DEPTH)
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (we) memory[waddr] <= wdata;
      if (re) rdata <= memory[raddr];
    end

  end else begin : g_macros
    localparam int MACRO = pick_regfile(DEPTH, WIDTH);
    localparam int MACRO_DEPTH = REGFILE_DEPTH[MACRO];
    localparam int MACRO_WIDTH = REGFILE_WIDTH[MACRO];
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = address_width(ROWS);
    localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

    // ADDRESS SPLIT
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [       ROW_W-1:0] read_row;
    logic [       ROW_W-1:0] write_row;
    logic [       ROW_W-1:0] data_row;

    if (ROWS > 1) begin : g_rows
      assign macro_raddr = raddr[MACRO_ADDR_W-1:0];
      assign macro_waddr = waddr[MACRO_ADDR_W-1:0];
      assign read_row = raddr[ADDR_W-1:MACRO_ADDR_W];
      assign write_row = waddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_raddr = MACRO_ADDR_W'(raddr);
      assign macro_waddr = MACRO_ADDR_W'(waddr);
      assign read_row = '0;
      assign write_row = '0;
    end

    always_ff @(posedge clk) begin
      if (re) data_row <= read_row;
    end

    // TILES
    logic [PADDED_W-1:0] padded_wdata;

    // Pad bits of the last column are written as zeros and never read. Rows past the last one
    // read as zero, so that an out-of-range row select gives a defined value.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PADDED_W-1:0] row_rdata[2**ROW_W];
    /* verilator lint_on UNUSEDSIGNAL */

    assign padded_wdata = PADDED_W'(wdata);

    for (genvar r = ROWS; r < 2 ** ROW_W; r++) begin : g_empty_row
      assign row_rdata[r] = '0;
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        czf_ram_1r1w_macro #(
            .MACRO(MACRO)
        ) u_tile (
            .clk  (clk),
            .re   (re && read_row == ROW_W'(r)),
            .raddr(macro_raddr),
            .rdata(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .we   (we && write_row == ROW_W'(r)),
            .waddr(macro_waddr),
            .wdata(padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign rdata = row_rdata[data_row][WIDTH-1:0];
  end

endmodule
