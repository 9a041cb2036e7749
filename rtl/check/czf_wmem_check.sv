// Assertions on the weight banks: writes reach only the shadow and never meet a tone read.
module czf_wmem_check
  import czf_pkg::*;
#(
    parameter int WORDS = WMEM_DEPTH
) (
    input logic clk,
    input logic rst_n,

    input logic               write_valid,
    input logic               write_bank,
    input logic [GROUP_W-1:0] write_addr,
    input logic               write_last,
    input logic               active_bank,
    input logic               rd_en,
    input logic               read_en,
    input logic               read_bank,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [GROUP_W-1:0] read_addr,     // checked on reduced banks only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic               write_dropped
);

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

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!judge); a_write_shadow :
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

  a_read_registered :
  assert property (rd_en |=> read_en)
  else $error("weight read request lost");

  // RANGE OF A REDUCED BANK
  if (WORDS < 2 ** GROUP_W) begin : g_range
    a_write_range :
    assert property (write_valid |-> 32'(write_addr) < WORDS)
    else $error("weight write to group %0d beyond %0d words", write_addr, WORDS);

    a_read_range :
    assert property (read_en |-> 32'(read_addr) < WORDS)
    else $error("weight read of group %0d beyond %0d words", read_addr, WORDS);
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
    .read_en      (read_en),
    .read_bank    (read_bank),
    .read_addr    (read_addr),
    .write_dropped(wread.write_dropped)
);
