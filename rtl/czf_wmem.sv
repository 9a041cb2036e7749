// Two weight banks split by group parity and antenna half, read as the word pair of a tone.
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

  localparam int PARITIES = 2;  // indexed by group parity
  localparam int EVEN = 0;
  localparam int ODD = 1;
  localparam int HALF_WORDS = WORDS / 2;  // words of one parity
  localparam int HALF_ADDR_W = czf_ram_pkg::address_width(HALF_WORDS);
  localparam logic [HALF_ADDR_W-1:0] HALF_LAST = HALF_ADDR_W'(HALF_WORDS - 1);

  typedef logic [HALF_ADDR_W-1:0] half_addr_t;

  if (WORDS < 2 || WORDS % 2 != 0 || WORDS > WMEM_DEPTH) begin : g_bad_words
    $error("czf_wmem: WORDS must be even and 2 to %0d, not %0d", WMEM_DEPTH, WORDS);
  end

  // READ REQUEST
  // The even arrays hold the successor of an odd group one address up. The last group of a bank
  // has none, so its even address is held on the last word rather than stepping out of the
  // array. Such a tone never blends and does not read the even arrays.
  half_addr_t request_odd_addr;
  half_addr_t request_even_addr;

  assign request_odd_addr = HALF_ADDR_W'(wread.rd_addr >> 1);
  assign request_even_addr = wread.rd_addr[0] && request_odd_addr != HALF_LAST ?
      request_odd_addr + half_addr_t'(1) : request_odd_addr;

  logic                      read_en;
  logic                      read_bank;
  logic                      read_parity;  // g[0], the parity of w0
  logic                      read_blend;
  half_addr_t [PARITIES-1:0] read_addr;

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
  // Compute may only write the shadow. A half-word write that names the active bank, or a bank
  // that a draining tone reads in the same cycle, is dropped and reported. Both rules take the
  // whole bank, whichever arrays the read uses.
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

  logic       [GROUP_W-1:0] write_group;
  logic                     write_half;  // antenna half of the beat
  half_addr_t               write_addr;

  assign write_group = wwrite.addr[GROUP_W-1:0];
  assign write_half  = wwrite.addr[GROUP_W];
  assign write_addr  = HALF_ADDR_W'(write_group >> 1);

  // BANKS
  // Array [b][h][a] holds antenna half a of the groups of parity h in bank b.
  whalf_t [NBANK-1:0][PARITIES-1:0][NHALF-1:0] array_rdata;
  logic   [NBANK-1:0][PARITIES-1:0][NHALF-1:0] array_read;
  logic   [NBANK-1:0][PARITIES-1:0][NHALF-1:0] array_write;

  for (genvar b = 0; b < NBANK; b++) begin : g_bank
    logic bank_read;
    logic bank_write;

    assign bank_read  = read_en & (read_bank == 1'(b));
    assign bank_write = write_ok & (wwrite.bank == 1'(b));

    for (genvar h = 0; h < PARITIES; h++) begin : g_parity
      logic       parity_read;
      half_addr_t parity_addr;

      // A tone without blend reads only the parity of its own group, both antenna halves, to save
      // the read power of the other two arrays.
      assign parity_read = bank_read & (read_blend | (read_parity == 1'(h)));
      assign parity_addr = bank_read ? read_addr[h] : write_addr;

      for (genvar a = 0; a < NHALF; a++) begin : g_half
        assign array_read[b][h][a] = parity_read;
        assign array_write[b][h][a] = bank_write & (write_group[0] == 1'(h))
            & (write_half == 1'(a));

        // A reduced array keeps the macro shape and column count of a full one.
        czf_ram_1p #(
            .DEPTH     (HALF_WORDS),
            .WIDTH     (WHALF_W),
            .TILE_DEPTH(WMEM_HALF_DEPTH)
        ) u_ram (
            .clk  (clk),
            .en   (array_read[b][h][a] | array_write[b][h][a]),
            .we   (array_write[b][h][a]),
            .addr (parity_addr),
            .wdata(wwrite.data),
            .rdata(array_rdata[b][h][a])
        );
      end
    end
  end

  // READ DATA SELECTS
  // Each antenna half takes its own copy of the selects, so that a select bit drives the muxes of
  // one half-word pair, as many as the whole pair of release 1.4. The block carries keep because
  // synthesis may otherwise join the equal copies back into one register.
  logic [NHALF-1:0] data_bank;
  logic [NHALF-1:0] data_w0_parity;
  logic [NHALF-1:0] data_w1_parity;

  (* keep *)
  always_ff @(posedge clk) begin
    for (int a = 0; a < NHALF; a++) begin
      data_bank[a]      <= read_bank;
      data_w0_parity[a] <= read_parity;
      data_w1_parity[a] <= read_parity ^ read_blend;
    end
  end

  // WORD PAIR
  // Antenna half 1 is the upper half of each word. Without blend w1 selects the same parity as
  // w0, so the other parity, unread and perhaps never written, cannot reach the interpolation.
  always_ff @(posedge clk) begin
    for (int a = 0; a < NHALF; a++) begin
      pair.w0[WHALF_W*a+:WHALF_W] <= array_rdata[data_bank[a]][data_w0_parity[a]][a];
      pair.w1[WHALF_W*a+:WHALF_W] <= array_rdata[data_bank[a]][data_w1_parity[a]][a];
    end
  end

endmodule
