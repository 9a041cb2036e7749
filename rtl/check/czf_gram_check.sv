// Assertions on the column input, the G entry order and timing, and the H skew buffer of czf_gram.
module czf_gram_check
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job
    input logic                start,
    input logic                flush,
    input logic [COUNT8_W-1:0] k,
    input logic                overflow,

    // Columns in
    input logic                vcol_valid,
    input logic [ GROUP_W-1:0] vcol_grp,
    input logic [STREAM_W-1:0] vcol_stream,
    input logic                vcol_last,

    // G entries out
    input logic                gmat_valid,
    input logic [ GROUP_W-1:0] gmat_grp,
    input logic [STREAM_W-1:0] gmat_row,
    input logic [STREAM_W-1:0] gmat_col,
    input logic                gmat_last,

    // H reads
    input logic                hrow_rd_en,
    input logic [ GROUP_W-1:0] hrow_rd_grp,
    input logic [STREAM_W-1:0] hrow_rd_row,

    // Internal
    input logic start_group,
    input logic computing
);

  localparam int COLUMN_GAP = 8;  // fewest cycles between two columns
  localparam int LAST_ENTRY_LAT = 59;  // last column of a group to its last G entry
  localparam int HBUF_GROUP_W = 4;
  localparam int SLOTS = 2 ** HBUF_GROUP_W;
  localparam int GAP_W = 8;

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

  // COLUMNS IN
  logic [GAP_W-1:0] since_column;
  logic [STREAM_W-1:0] expected_stream;

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      since_column    <= '1;
      expected_stream <= '0;
    end else if (vcol_valid) begin
      since_column    <= GAP_W'(1);
      expected_stream <= vcol_last ? '0 : vcol_stream + STREAM_W'(1);
    end else if (since_column != '1) begin
      since_column <= since_column + GAP_W'(1);
    end
  end

  a_column_gap :
  assert property (@(posedge clk) disable iff (!judge || start || flush) vcol_valid |-> since_column >= GAP_W'(COLUMN_GAP))
  else $error("czf_gram: column %0d cycles after the previous one", since_column);

  a_column_order :
  assert property (@(posedge clk) disable iff (!judge || start || flush) vcol_valid |-> vcol_stream == expected_stream)
  else $error("czf_gram: stream %0d arrived, expected %0d", vcol_stream, expected_stream);

  a_column_last :
  assert property (@(posedge clk) disable iff (!judge) vcol_valid |-> vcol_last == (COUNT8_W'(vcol_stream) == k - COUNT8_W'(1)))
  else $error("czf_gram: last flag on stream %0d of %0d", vcol_stream, k);

  a_one_group_at_a_time :
  assert property (@(posedge clk) disable iff (!judge || flush) start_group |-> !computing)
  else $error("czf_gram: a group's rows are complete while the previous group is computing");

  // G ENTRIES
  // Entries of a group leave on consecutive cycles in row-major order of the upper triangle.
  logic [STREAM_W-1:0] next_row;
  logic [STREAM_W-1:0] next_col;
  logic [ GROUP_W-1:0] entry_grp;

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      next_row <= '0;
      next_col <= '0;
    end else if (gmat_valid) begin
      if (gmat_last) begin
        next_row <= '0;
        next_col <= '0;
      end else if (COUNT8_W'(gmat_col) == k - COUNT8_W'(1)) begin
        next_row <= gmat_row + STREAM_W'(1);
        next_col <= gmat_row + STREAM_W'(1);
      end else begin
        next_col <= gmat_col + STREAM_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (gmat_valid) entry_grp <= gmat_grp;
  end

  a_entry_order :
  assert property (@(posedge clk) disable iff (!judge || start || flush) gmat_valid |-> gmat_row == next_row && gmat_col == next_col)
  else
    $error(
        "czf_gram: entry (%0d, %0d), expected (%0d, %0d)", gmat_row, gmat_col, next_row, next_col
    );

  a_entry_last :
  assert property (@(posedge clk) disable iff (!judge) gmat_valid |-> gmat_last ==
      (COUNT8_W'(gmat_row) == k - COUNT8_W'(1) && COUNT8_W'(gmat_col) == k - COUNT8_W'(1)))
  else $error("czf_gram: last flag on entry (%0d, %0d) at K %0d", gmat_row, gmat_col, k);

  a_entries_back_to_back :
  assert property (@(posedge clk) disable iff (!judge || flush) gmat_valid && !gmat_last |=> gmat_valid && gmat_grp == entry_grp)
  else $error("czf_gram: gap or group change inside group %0d", entry_grp);

  a_last_entry_latency :
  assert property (@(posedge clk) disable iff (!judge || start || flush) vcol_valid && vcol_last |-> ##LAST_ENTRY_LAT(gmat_valid && gmat_last))
  else $error("czf_gram: last entry not %0d cycles after the last column", LAST_ENTRY_LAT);

  logic [LAST_ENTRY_LAT-1:0] last_column_history;

  always_ff @(posedge clk) begin
    if (!rst_n) last_column_history <= '0;
    else last_column_history <= {last_column_history[LAST_ENTRY_LAT-2:0], vcol_valid && vcol_last};
  end

  a_last_entry_cause :
  assert property (@(posedge clk) disable iff (!judge) gmat_valid && gmat_last |-> last_column_history[LAST_ENTRY_LAT-1])
  else $error("czf_gram: last entry without a last column %0d cycles earlier", LAST_ENTRY_LAT);

  // H SKEW BUFFER
  // A read must find the rows of the group it names, not those of a group 16 later.
  logic [GROUP_W-1:0] slot_grp  [SLOTS];
  logic [  SLOTS-1:0] slot_used;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_used <= '0;
    end else if (vcol_valid) begin
      slot_used[vcol_grp[HBUF_GROUP_W-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (vcol_valid) slot_grp[vcol_grp[HBUF_GROUP_W-1:0]] <= vcol_grp;
  end

  a_hrow_resident :
  assert property (@(posedge clk) disable iff (!judge) hrow_rd_en |-> slot_used[hrow_rd_grp[HBUF_GROUP_W-1:0]] &&
      slot_grp[hrow_rd_grp[HBUF_GROUP_W-1:0]] == hrow_rd_grp)
  else
    $error(
        "czf_gram: H of group %0d row %0d read after its slot was reused", hrow_rd_grp, hrow_rd_row
    );

  a_hrow_row :
  assert property (@(posedge clk) disable iff (!judge) hrow_rd_en |-> COUNT8_W'(hrow_rd_row) < k)
  else $error("czf_gram: H row %0d read at K %0d", hrow_rd_row, k);

  // OVERFLOW
  a_overflow_cleared :
  assert property (@(posedge clk) disable iff (!judge) start |=> !overflow)
  else $error("czf_gram: overflow flag not cleared at job start");

endmodule

bind czf_gram czf_gram_check u_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .start      (cfg.start),
    .flush      (cfg.flush),
    .k          (cfg.job.k),
    .overflow   (cfg.gram_overflow),
    .vcol_valid (vcol.valid),
    .vcol_grp   (vcol.grp),
    .vcol_stream(vcol.stream),
    .vcol_last  (vcol.last),
    .gmat_valid (gmat.valid),
    .gmat_grp   (gmat.grp),
    .gmat_row   (gmat.row),
    .gmat_col   (gmat.col),
    .gmat_last  (gmat.last),
    .hrow_rd_en (hrow.rd_en),
    .hrow_rd_grp(hrow.rd_grp),
    .hrow_rd_row(hrow.rd_row),
    .start_group(row_valid && row_last),
    .computing  (computing)
);
