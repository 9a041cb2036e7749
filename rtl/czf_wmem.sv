// Two weight banks: the tone path reads the bank of each tone, compute writes the shadow.
module czf_wmem
  import czf_pkg::*;
#(
    parameter int WORDS = WMEM_DEPTH  // words a bank, fewer only for layout trials
) (
    input logic clk,
    input logic rst_n,

    czf_wwrite_if.wmem wwrite,
    czf_wread_if.wmem  wread,
    czf_tone_if.wmem   tone
);

  localparam int WORD_W = czf_ram_pkg::address_width(WORDS);

  // READ REQUEST
  logic               read_en;
  logic               read_bank;
  logic [GROUP_W-1:0] read_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) read_en <= 1'b0;
    else read_en <= wread.rd_en;
  end

  always_ff @(posedge clk) begin
    read_bank <= wread.rd_bank;
    read_addr <= wread.rd_addr;
  end

  // WRITE GUARD
  // Compute may only write the shadow. A write that names the active bank, or a bank that a
  // draining tone reads in the same cycle, is dropped and reported.
  logic write_active;
  logic write_busy;
  logic write_ok;

  assign write_active = wwrite.bank == wread.active_bank;
  assign write_busy   = read_en & (read_bank == wwrite.bank);
  assign write_ok     = wwrite.valid & ~write_active & ~write_busy;

  always_ff @(posedge clk) begin
    if (!rst_n) wread.write_dropped <= 1'b0;
    else wread.write_dropped <= wwrite.valid & (write_active | write_busy);
  end

  // BANKS
  wword_t [NBANK-1:0] bank_rdata;

  for (genvar b = 0; b < NBANK; b++) begin : g_bank
    logic              bank_read;
    logic              bank_write;
    logic              bank_enable;
    logic [WORD_W-1:0] bank_addr;

    assign bank_read   = read_en & (read_bank == 1'(b));
    assign bank_write  = write_ok & (wwrite.bank == 1'(b));
    assign bank_enable = bank_read | bank_write;
    assign bank_addr   = WORD_W'(bank_read ? read_addr : wwrite.addr);

    // A reduced bank keeps the macro shape and column count of the full one.
    czf_ram_1p #(
        .DEPTH     (WORDS),
        .WIDTH     (WWORD_W),
        .TILE_DEPTH(WMEM_DEPTH)
    ) u_ram (
        .clk  (clk),
        .en   (bank_enable),
        .we   (bank_write),
        .addr (bank_addr),
        .wdata(wwrite.data),
        .rdata(bank_rdata[b])
    );
  end

  // READ DATA
  logic data_bank;

  always_ff @(posedge clk) begin
    data_bank    <= read_bank;
    tone.weights <= bank_rdata[data_bank];
  end

endmodule
