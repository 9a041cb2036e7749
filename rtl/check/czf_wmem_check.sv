// Assertions on the weight banks: writes reach only the shadow, and reads form the right pair.
module czf_wmem_check
  import czf_pkg::*;
#(
    parameter  int WORDS       = WMEM_DEPTH,
    localparam int HALVES      = 2,
    localparam int HALF_WORDS  = WORDS / 2,
    localparam int HALF_ADDR_W = czf_ram_pkg::address_width(HALF_WORDS)
) (
    input logic clk,
    input logic rst_n,

    input logic                                  write_valid,
    input logic                                  write_bank,
    input logic   [GROUP_W-1:0]                  write_addr,
    input logic                                  write_last,
    input logic                                  active_bank,
    input logic                                  rd_en,
    input logic                                  rd_bank,
    input logic   [GROUP_W-1:0]                  rd_addr,
    input logic                                  rd_blend,
    input logic                                  read_en,
    input logic                                  read_bank,
    input logic                                  read_parity,
    input logic                                  read_blend,
    input logic   [ HALVES-1:0][HALF_ADDR_W-1:0] read_addr,      // even, odd
    input logic                                  write_dropped,
    input wword_t                                w0,
    input wword_t                                w1
);

  localparam int EVEN = 0;
  localparam int ODD = 1;

  // START
  // Not every checker uses every flag.
  /* verilator lint_off UNUSEDSIGNAL */
  logic started;
  logic judge;
  logic [1:1] settled;
  /* verilator lint_on UNUSEDSIGNAL */

  czf_check_reset u_start (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(started),
      .judge  (judge),
      .settled(settled)
  );

  // EXPECTED HALF ADDRESSES
  // Computed in integers, so that an address that wraps in the narrower arithmetic of the unit
  // shows as a mismatch.
  int request_group;
  int expected_odd;
  int expected_even;

  assign request_group = int'(rd_addr);
  assign expected_odd  = request_group >> 1;
  assign expected_even = request_group == WORDS - 1 ? HALF_WORDS - 1 : (request_group + 1) >> 1;

  // REQUEST FIELDS
  logic [2:0] request_fields;  // bank, parity, blend
  logic [2:0] read_fields;

  assign request_fields = {rd_bank, rd_addr[0], rd_blend};
  assign read_fields    = {read_bank, read_parity, read_blend};

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!judge);

  // WRITES
  a_write_shadow :
  assert property (write_valid |-> write_bank != active_bank)
  else $error("weight write to the active bank %0d at group %0d", write_bank, write_addr);

  a_write_no_read :
  assert property (write_valid && read_en |-> write_bank != read_bank)
  else $error("weight write meets a tone read of bank %0d", write_bank);

  a_last_known :
  assert property (write_valid |-> !$isunknown(write_last))
  else $error("unknown last flag on a write");

  a_drop_flagged :
  assert property (write_valid && (write_bank == active_bank
                                    || (read_en && read_bank == write_bank)) |=> write_dropped)
  else $error("dropped write not reported");

  a_drop_reason :
  assert property (disable iff (!settled[1]) write_dropped |-> $past(write_valid))
  else $error("drop reported without a write");

  // READS
  a_read_registered :
  assert property (rd_en |=> read_en && read_fields == $past(request_fields))
  else $error("weight read request lost or changed in its register");

  a_blend_successor :
  assert property (rd_en && rd_blend |-> int'(rd_addr) < WORDS - 1)
  else $error("blend requested at group %0d, which has no successor in the bank", rd_addr);

  a_odd_address :
  assert property (rd_en |=> int'(read_addr[ODD]) == $past(expected_odd))
  else $error("odd half address %0d, expected %0d", read_addr[ODD], $past(expected_odd));

  a_even_address :
  assert property (rd_en |=> int'(read_addr[EVEN]) == $past(expected_even))
  else $error("even half address %0d, expected %0d", read_addr[EVEN], $past(expected_even));

  a_half_range :
  assert property (read_en |-> int'(read_addr[EVEN]) < HALF_WORDS
                   && int'(read_addr[ODD]) < HALF_WORDS)
  else $error("half address beyond %0d words", HALF_WORDS);

  // A plain tone gives one word on both outputs. Case equality keeps this true in the event
  // simulator when that word was never written and reads as unknown.
  a_pair_plain :
  assert property (read_en && !read_blend |=> ##1 w1 === w0)
  else $error("w1 differs from w0 on a tone without blend");

  // RANGE OF A REDUCED BANK
  if (WORDS < 2 ** GROUP_W) begin : g_range
    a_write_range :
    assert property (write_valid |-> int'(write_addr) < WORDS)
    else $error("weight write to group %0d beyond %0d words", write_addr, WORDS);

    a_read_range :
    assert property (rd_en |-> int'(rd_addr) < WORDS)
    else $error("weight read of group %0d beyond %0d words", rd_addr, WORDS);
  end

endmodule

bind czf_wmem czf_wmem_check #(
    .WORDS(WORDS)
) u_wmem_check (
    .clk          (clk),
    .rst_n        (rst_n),
    .write_valid  (wwrite.valid),
    .write_bank   (wwrite.bank),
    .write_addr   (wwrite.addr),
    .write_last   (wwrite.last),
    .active_bank  (wread.active_bank),
    .rd_en        (wread.rd_en),
    .rd_bank      (wread.rd_bank),
    .rd_addr      (wread.rd_addr),
    .rd_blend     (wread.rd_blend),
    .read_en      (read_en),
    .read_bank    (read_bank),
    .read_parity  (read_parity),
    .read_blend   (read_blend),
    .read_addr    (read_addr),
    .write_dropped(wread.write_dropped),
    .w0           (pair.w0),
    .w1           (pair.w1)
);
