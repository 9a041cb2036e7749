// Two weight banks split by group parity, read as the word pair of a tone and written by compute.
module czf_wmem
  import czf_pkg::*;
#(
    parameter int WORDS = WMEM_DEPTH  // words a bank, fewer only for layout trials
) (
    input logic clk,
    input logic rst_n,

    czf_wwrite_if.wmem wwrite,
    czf_wread_if.wmem  wread,
    czf_wpair_if.wmem  pair
);

  localparam int HALVES = 2;  // indexed by group parity
  localparam int EVEN = 0;
  localparam int ODD = 1;
  localparam int HALF_WORDS = WORDS / 2;
  localparam int HALF_ADDR_W = czf_ram_pkg::address_width(HALF_WORDS);
  localparam logic [HALF_ADDR_W-1:0] HALF_LAST = HALF_ADDR_W'(HALF_WORDS - 1);

  typedef logic [HALF_ADDR_W-1:0] half_addr_t;

  if (WORDS < 2 || WORDS % 2 != 0 || WORDS > WMEM_DEPTH) begin : g_bad_words
    $error("czf_wmem: WORDS must be even and 2 to %0d, not %0d", WMEM_DEPTH, WORDS);
  end

  // READ REQUEST
  // The even half holds the successor of an odd group one address up. The last group of a bank
  // has none, so its even address is held on the last word rather than stepping out of the half.
  // Such a tone never blends and does not read the even half.
  half_addr_t request_odd_addr;
  half_addr_t request_even_addr;

  assign request_odd_addr = HALF_ADDR_W'(wread.rd_addr >> 1);
  assign request_even_addr = wread.rd_addr[0] && request_odd_addr != HALF_LAST ?
      request_odd_addr + half_addr_t'(1) : request_odd_addr;

  logic                    read_en;
  logic                    read_bank;
  logic                    read_parity;  // g[0], the half of w0
  logic                    read_blend;
  half_addr_t [HALVES-1:0] read_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) read_en <= 1'b0;
    else read_en <= wread.rd_en;
  end

  always_ff @(posedge clk) begin
    read_bank       <= wread.rd_bank;
    read_parity     <= wread.rd_addr[0];
    read_blend      <= wread.rd_blend;
    read_addr[EVEN] <= request_even_addr;
    read_addr[ODD]  <= request_odd_addr;
  end

  // WRITE GUARD
  // Compute may only write the shadow. A write that names the active bank, or a bank that a
  // draining tone reads in the same cycle, is dropped and reported. Both rules take the whole
  // bank, whichever halves the read uses.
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

  half_addr_t write_addr;

  assign write_addr = HALF_ADDR_W'(wwrite.addr >> 1);

  // BANKS
  wword_t [NBANK-1:0][HALVES-1:0] half_rdata;

  for (genvar b = 0; b < NBANK; b++) begin : g_bank
    logic bank_read;
    logic bank_write;

    assign bank_read  = read_en & (read_bank == 1'(b));
    assign bank_write = write_ok & (wwrite.bank == 1'(b));

    for (genvar h = 0; h < HALVES; h++) begin : g_half
      logic       half_read;
      logic       half_write;
      logic       half_enable;
      half_addr_t half_addr;

      // A tone without blend reads only the half of its own group, to save the read power of the
      // other half.
      assign half_read   = bank_read & (read_blend | (read_parity == 1'(h)));
      assign half_write  = bank_write & (wwrite.addr[0] == 1'(h));
      assign half_enable = half_read | half_write;
      assign half_addr   = bank_read ? read_addr[h] : write_addr;

      // A reduced half keeps the macro shape and column count of a full one.
      czf_ram_1p #(
          .DEPTH     (HALF_WORDS),
          .WIDTH     (WWORD_W),
          .TILE_DEPTH(WMEM_HALF_DEPTH)
      ) u_ram (
          .clk  (clk),
          .en   (half_enable),
          .we   (half_write),
          .addr (half_addr),
          .wdata(wwrite.data),
          .rdata(half_rdata[b][h])
      );
    end
  end

  // READ DATA
  logic data_bank;
  logic data_w0_half;
  logic data_w1_half;

  always_ff @(posedge clk) begin
    data_bank    <= read_bank;
    data_w0_half <= read_parity;
    data_w1_half <= read_parity ^ read_blend;
  end

  // WORD PAIR
  // Without blend w1 selects the same half as w0, so the other half, unread and perhaps never
  // written, cannot reach the interpolation.
  wword_t [HALVES-1:0] bank_word;

  assign bank_word = half_rdata[data_bank];

  always_ff @(posedge clk) begin
    pair.w0 <= bank_word[data_w0_half];
    pair.w1 <= bank_word[data_w1_half];
  end

endmodule
