// Assertions on the weight banks: half-words reach only the shadow, and reads form the right pair.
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

    input logic                                       write_valid,
    input logic                                       write_bank,
    input logic   [  GROUP_W:0]                       write_addr,     // {half, group}
    input logic                                       write_last,
    input logic   [  NBANK-1:0][     HALVES-1:0][1:0] array_read,     // [bank][parity][half]
    input logic   [  NBANK-1:0][     HALVES-1:0][1:0] array_write,    // [bank][parity][half]
    input logic                                       active_bank,
    input logic                                       rd_en,
    input logic                                       rd_bank,
    input logic   [GROUP_W-1:0]                       rd_addr,
    input logic                                       rd_blend,
    input logic                                       read_en,
    input logic                                       read_bank,
    input logic                                       read_parity,
    input logic                                       read_blend,
    input logic   [ HALVES-1:0][HALF_ADDR_W-1:0]      read_addr,      // even, odd
    input logic                                       write_dropped,
    input wword_t                                     w0,
    input wword_t                                     w1
);

  localparam int EVEN = 0;
  localparam int ODD = 1;

  logic [GROUP_W-1:0] write_group;
  logic               write_half;

  assign write_group = write_addr[GROUP_W-1:0];
  assign write_half  = write_addr[GROUP_W];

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

  // EXPECTED PARITY ADDRESSES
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
  else $error("weight write to the active bank %0d at group %0d", write_bank, write_group);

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

  // JOB FLUSH
  // czf_wmem has no job port, so czf_top writes the flush of its job here through the bound
  // czf_wmem_flush_feed. Any other holder of czf_wmem has no job, so the flush stays low and no
  // pair may be cut.
  logic               job_flush = 1'b0;

  // HALF-WORD PAIRS
  // Every group is written as two beats in consecutive cycles, one for each antenna half, to one
  // bank and group, and the job's last flag comes only on a second beat. A flush in the cycle of
  // the first beat ends the job there, so its second beat is never written. A beat after the cut
  // counts as a first beat and must start a new job.
  logic               second_due;
  logic               first_bank;
  logic [GROUP_W-1:0] first_group;
  logic               first_half;

  always_ff @(posedge clk) begin
    if (!rst_n) second_due <= 1'b0;
    else second_due <= write_valid && !second_due && !job_flush;
  end

  always_ff @(posedge clk) begin
    if (write_valid) begin
      first_bank  <= write_bank;
      first_group <= write_group;
      first_half  <= write_half;
    end
  end

  a_pair_second :
  assert property (second_due |-> write_valid)
  else $error("first half-word of group %0d without its second beat", first_group);

  a_pair_same_word :
  assert property (second_due && write_valid |->
      write_bank == first_bank && write_group == first_group && write_half != first_half)
  else
    $error(
        "second half-word names bank %0d group %0d half %0d after bank %0d group %0d half %0d",
        write_bank,
        write_group,
        write_half,
        first_bank,
        first_group,
        first_half
    );

  a_last_second :
  assert property (write_valid && write_last |-> second_due)
  else $error("last flag on the first half-word of group %0d", write_group);

  // JOB ORDER
  // A job writes its groups from 0 upward, one pair a group, and the last flag on the second beat
  // of its last group closes the run. A job that ends on an error or an abort stops without the
  // flag and closes the run with its flush, so a pair for group 0 may always start a new job.
  logic               run_open;  // a pair has been written since the last flag, flush or reset
  logic               run_bank;
  logic [GROUP_W-1:0] run_group;  // group of the latest pair

  always_ff @(posedge clk) begin
    if (!rst_n || job_flush) run_open <= 1'b0;
    else if (write_valid && second_due) run_open <= !write_last;
  end

  always_ff @(posedge clk) begin
    if (write_valid && !second_due) begin
      run_bank  <= write_bank;
      run_group <= write_group;
    end
  end

  a_group_order :
  assert property (write_valid && !second_due && write_group != '0 |->
      run_open && write_bank == run_bank && write_group == run_group + 1'b1)
  else
    $error(
        "pair for bank %0d group %0d does not follow group %0d of an open job",
        write_bank,
        write_group,
        run_group
    );

  // GUARD BY BANK
  // A beat that passes the guard writes exactly the one array of its bank, parity and half, and a
  // dropped beat writes none.
  logic                              write_pass;
  logic [NBANK-1:0][HALVES-1:0][1:0] expected_write;

  assign write_pass = write_valid && write_bank != active_bank
      && !(read_en && read_bank == write_bank);

  always_comb begin
    expected_write = '0;
    if (write_pass) expected_write[write_bank][write_group[0]][write_half] = 1'b1;
  end

  a_array_write :
  assert property (array_write == expected_write)
  else $error("array write enables %b, expected %b", array_write, expected_write);

  // READS
  // A tone reads its bank in one cycle: both antenna halves of the parity of its group, and with
  // blend both parities, four arrays and 6,144 bits. No other array is read.
  logic [NBANK-1:0][HALVES-1:0][1:0] expected_read;

  always_comb begin
    expected_read = '0;
    if (read_en) begin
      for (int h = 0; h < HALVES; h++) begin
        if (read_blend || read_parity == 1'(h)) expected_read[read_bank][h] = 2'b11;
      end
    end
  end

  a_read_arrays :
  assert property (array_read == expected_read)
  else $error("array read enables %b, expected %b", array_read, expected_read);

  a_read_blend_all :
  assert property (read_en && read_blend |-> &array_read[read_bank])
  else $error("blended tone does not read all four arrays of bank %0d", read_bank);

  a_read_write_apart :
  assert property ((array_read & array_write) == '0)
  else $error("an array is read and written in one cycle");

  a_read_registered :
  assert property (rd_en |=> read_en && read_fields == $past(request_fields))
  else $error("weight read request lost or changed in its register");

  a_blend_successor :
  assert property (rd_en && rd_blend |-> int'(rd_addr) < WORDS - 1)
  else $error("blend requested at group %0d, which has no successor in the bank", rd_addr);

  a_odd_address :
  assert property (rd_en |=> int'(read_addr[ODD]) == $past(expected_odd))
  else $error("odd parity address %0d, expected %0d", read_addr[ODD], $past(expected_odd));

  a_even_address :
  assert property (rd_en |=> int'(read_addr[EVEN]) == $past(expected_even))
  else $error("even parity address %0d, expected %0d", read_addr[EVEN], $past(expected_even));

  a_half_range :
  assert property (read_en |-> int'(read_addr[EVEN]) < HALF_WORDS
                   && int'(read_addr[ODD]) < HALF_WORDS)
  else $error("parity address beyond %0d words", HALF_WORDS);

  // A plain tone gives one word on both outputs. Case equality keeps this true in the event
  // simulator when that word was never written and reads as unknown.
  a_pair_plain :
  assert property (read_en && !read_blend |=> ##1 w1 === w0)
  else $error("w1 differs from w0 on a tone without blend");

  // RANGE OF A REDUCED BANK
  if (WORDS < 2 ** GROUP_W) begin : g_range
    a_write_range :
    assert property (write_valid |-> int'(write_group) < WORDS)
    else $error("weight write to group %0d beyond %0d words", write_group, WORDS);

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
    .array_read   (array_read),
    .array_write  (array_write),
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
