// One-port RAM with registered read data, in flops or tiled PDK macros.
module czf_ram_1p
  import czf_ram_pkg::*;
#(
    parameter  int DEPTH      = 64,
    parameter  int WIDTH      = 32,
    parameter  int TILE_DEPTH = DEPTH,                // depth that the macro is chosen for
    localparam int ADDR_W     = address_width(DEPTH)
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] memory[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) memory[addr] <= wdata;
      if (en && !we) rdata <= memory[addr];
    end

  end else begin : g_macros
    localparam int MACRO = pick_ram(TILE_DEPTH, WIDTH);
    localparam int MACRO_DEPTH = RAM_DEPTH[MACRO];
    localparam int MACRO_WIDTH = RAM_WIDTH[MACRO];
    localparam int MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_W = address_width(ROWS);
    localparam int PADDED_W = COLUMNS * MACRO_WIDTH;

    // ADDRESS SPLIT
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [       ROW_W-1:0] row;
    logic [       ROW_W-1:0] read_row;

    if (ROWS > 1) begin : g_rows
      assign macro_addr = addr[MACRO_ADDR_W-1:0];
      assign row = addr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign macro_addr = MACRO_ADDR_W'(addr);
      assign row = '0;
    end

    always_ff @(posedge clk) begin
      if (en && !we) read_row <= row;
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
        czf_ram_1p_macro #(
            .MACRO(MACRO)
        ) u_tile (
            .clk  (clk),
            .en   (en && row == ROW_W'(r)),
            .we   (we),
            .addr (macro_addr),
            .wdata(padded_wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rdata(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    assign rdata = row_rdata[read_row][WIDTH-1:0];
  end

endmodule
