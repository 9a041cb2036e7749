// Assertions on the weight banks: writes reach only the shadow and never meet a tone read.
module czf_wmem_check
  import czf_pkg::*;
(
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
    input logic               write_dropped
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (rst_n !== 1'b1); a_write_shadow :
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
  assert property (write_dropped |-> $past(write_valid))
  else $error("drop reported without a write");

  a_read_registered :
  assert property (rd_en |=> read_en)
  else $error("weight read request lost");

endmodule

bind czf_wmem czf_wmem_check u_wmem_check (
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
    .write_dropped(wread.write_dropped)
);
