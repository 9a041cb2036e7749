// Gauss-Jordan load buffer, G mirrored into full rows as czf_gram delivers it.
module czf_gj_load
  import czf_pkg::*;
  import czf_fp_pkg::*;
#(
    parameter  int DEPTH  = 32,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         clear,
    input  logic          [COUNT8_W-1:0] k,
           czf_gmat_if.gj                gmat,
    // Group arrival, the cycle after its last entry
    output logic                         arrive,
    output logic          [ GROUP_W-1:0] arrive_grp,
    output logic                         arrive_first,
    output logic                         arrive_last,
    output logic          [  ADDR_W-1:0] arrive_base,
    // Row read, data one cycle after the enable
    input  logic                         rd_en,
    input  logic          [  ADDR_W-1:0] rd_addr,
    output cfp_t          [ NSTREAM-1:0] rd_row
);

  // ENTRY REGISTER
  logic                entry_valid;
  logic [ GROUP_W-1:0] entry_grp;
  logic                entry_grp_first;
  logic                entry_grp_last;
  logic [STREAM_W-1:0] entry_row;
  logic [STREAM_W-1:0] entry_col;
  logic                entry_last;
  cfp_t                entry_data;
  cfp_t                entry_mirror;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      entry_valid <= 1'b0;
    end else begin
      entry_valid <= gmat.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_grp       <= '0;
      entry_grp_first <= 1'b0;
      entry_grp_last  <= 1'b0;
      entry_row       <= '0;
      entry_col       <= '0;
      entry_last      <= 1'b0;
    end else begin
      entry_grp       <= gmat.grp;
      entry_grp_first <= gmat.grp_first;
      entry_grp_last  <= gmat.grp_last;
      entry_row       <= gmat.row;
      entry_col       <= gmat.col;
      entry_last      <= gmat.last;
    end
  end

  always_ff @(posedge clk) begin
    entry_data <= gmat.data;
  end

  assign entry_mirror.re = entry_data.re;
  assign entry_mirror.im = fp_neg(entry_data.im);

  // FILL POINTER
  // Each group takes K rows of the ring, so short groups leave no holes.
  logic [ADDR_W-1:0] fill_base;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      fill_base <= '0;
    end else if (entry_valid && entry_last) begin
      fill_base <= fill_base + ADDR_W'(k);
    end
  end

  assign arrive       = entry_valid && entry_last;
  assign arrive_grp   = entry_grp;
  assign arrive_first = entry_grp_first;
  assign arrive_last  = entry_grp_last;
  assign arrive_base  = fill_base;

  // COLUMN BANKS
  // Entry (r, c) goes to bank c at row r, and its conjugate to bank r at row c, so both writes
  // of one entry land in different banks.
  for (genvar c = 0; c < NSTREAM; c++) begin : g_bank
    logic              direct;
    logic              mirror;
    logic              bank_we;
    logic [ADDR_W-1:0] bank_waddr;
    cfp_t              bank_wdata;

    assign direct = entry_valid && entry_col == STREAM_W'(c);
    assign mirror = entry_valid && entry_row == STREAM_W'(c) && entry_row != entry_col;
    assign bank_we = direct || mirror;
    assign bank_waddr = fill_base + ADDR_W'(direct ? entry_row : entry_col);
    assign bank_wdata = direct ? entry_data : entry_mirror;

    czf_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH($bits(cfp_t))
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .re   (rd_en),
        .raddr(rd_addr),
        .rdata(rd_row[c]),
        .we   (bank_we),
        .waddr(bank_waddr),
        .wdata(bank_wdata)
    );
  end

endmodule
