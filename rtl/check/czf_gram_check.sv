// Assertions on the column input, the G entry order and timing, the H skew buffer and the row lambda of czf_gram.
module czf_gram_check
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job
    input logic                start,
    input logic                flush,
    input logic [COUNT8_W-1:0] k,
    input logic                wide,      // F = 16
    input logic                overflow,
    input logic                sel,       // a pass of a selection job

    // Columns in
    input logic                vcol_valid,
    input logic [ GROUP_W-1:0] vcol_grp,
    input logic [STREAM_W-1:0] vcol_stream,
    input logic                vcol_beat,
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
    input logic                hrow_rd_beat,

    // Header step items
    input logic                snr_valid,
    input logic [STREAM_W-1:0] snr_row,
    input logic [         2:0] snr_count,
    input logic                snr_last,

    // Row lambda
    input fp_t  [ NSTREAM-1:0] lambda,
    input logic                lambda_valid,
    input logic                lambda_write,
    input logic [STREAM_W-1:0] lambda_write_row,
    input logic                lambda_write_last,
    input logic                job_done,

    // Internal
    input logic                row_valid,
    input logic                start_group,
    input logic                computing,
    input logic                entry_read,
    input logic                entry_read_beat,
    input logic                entry_read_done,
    input logic [STREAM_W-1:0] entry_read_row,
    input logic [STREAM_W-1:0] entry_read_col,
    input logic                diagonal_read,
    input logic [STREAM_W-1:0] diagonal_row
);

  localparam int COLUMN_GAP = 8;  // fewest cycles between two columns at F = 8
  localparam int WIDE_COLUMN_GAP = 16;  // between the beats 0 of two columns at F = 16
  localparam int LAST_ENTRY_LAT = 59;  // last column of a group to its last G entry
  localparam int WIDE_LAST_ENTRY_LAT = 98;  // the same at F = 16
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

  // JOB CUTS
  // A start or flush drops every attempt that has one of its cycles, where a property names it
  // in its disable condition. It is read through $sampled, because a disable condition is
  // otherwise read at its current value, which at the clock edge already belongs to the next
  // cycle.
  logic cut;  // start or flush

  assign cut = start || flush;

  // COLUMNS IN
  // At F = 16 a column is beat 0 and then beat 1 of the same stream in the next cycle, and the
  // gap is counted between beats 0.
  logic [   GAP_W-1:0] since_column;
  logic [STREAM_W-1:0] expected_stream;
  logic                column_end;

  assign column_end = vcol_beat == wide;

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) since_column <= '1;
    else if (vcol_valid && !vcol_beat) since_column <= GAP_W'(1);
    else if (since_column != '1) since_column <= since_column + GAP_W'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) expected_stream <= '0;
    else if (vcol_valid && column_end)
      expected_stream <= vcol_last ? '0 : vcol_stream + STREAM_W'(1);
  end

  a_column_gap :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      cut
  )) vcol_valid && !vcol_beat |-> since_column >= GAP_W'(wide ? WIDE_COLUMN_GAP : COLUMN_GAP))
  else $error("czf_gram: column %0d cycles after the previous one", since_column);

  a_column_order :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      cut
  )) vcol_valid |-> vcol_stream == expected_stream)
  else $error("czf_gram: stream %0d arrived, expected %0d", vcol_stream, expected_stream);

  a_column_last :
  assert property (@(posedge clk) disable iff (!judge) vcol_valid |-> vcol_last == (COUNT8_W'(vcol_stream) == k - COUNT8_W'(1) && column_end))
  else $error("czf_gram: last flag on stream %0d beat %0d of %0d", vcol_stream, vcol_beat, k);

  a_column_beat_narrow :
  assert property (@(posedge clk) disable iff (!judge) vcol_valid && !wide |-> !vcol_beat)
  else $error("czf_gram: beat 1 of stream %0d at F = 8", vcol_stream);

  // Beat 0 of a column in the previous cycle
  logic                beat_0_seen;
  logic [STREAM_W-1:0] beat_0_stream;
  logic [ GROUP_W-1:0] beat_0_grp;

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) beat_0_seen <= 1'b0;
    else beat_0_seen <= vcol_valid && wide && !vcol_beat;
  end

  always_ff @(posedge clk) begin
    beat_0_stream <= vcol_stream;
    beat_0_grp    <= vcol_grp;
  end

  a_column_beat_pair :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      cut
  )) beat_0_seen |-> vcol_valid && vcol_beat && vcol_stream == beat_0_stream &&
      vcol_grp == beat_0_grp)
  else $error("czf_gram: beat 0 of stream %0d without its beat 1 in the next cycle", beat_0_stream);

  a_column_beat_follows :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      cut
  )) vcol_valid && vcol_beat |-> beat_0_seen)
  else $error("czf_gram: beat 1 of stream %0d without its beat 0", vcol_stream);

  a_one_group_at_a_time :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      flush
  )) start_group |-> !computing)
  else $error("czf_gram: a group's rows are complete while the previous group is computing");

  // ENTRY READS
  // An entry reads row c once at F = 8, and beats 0 and 1 of it in two cycles at F = 16.
  a_entry_read_narrow :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      flush
  )) entry_read && !wide |-> !entry_read_beat && entry_read_done)
  else $error("czf_gram: entry (%0d, %0d) read in beats at F = 8", entry_read_row, entry_read_col);

  a_entry_read_pair :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      flush
  )) entry_read && wide |-> entry_read_done == entry_read_beat)
  else
    $error(
        "czf_gram: beat %0d of entry (%0d, %0d) ends the entry %0b",
        entry_read_beat,
        entry_read_row,
        entry_read_col,
        entry_read_done
    );

  logic                read_beat_0_seen;
  logic [STREAM_W-1:0] read_beat_0_row;
  logic [STREAM_W-1:0] read_beat_0_col;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) read_beat_0_seen <= 1'b0;
    else read_beat_0_seen <= entry_read && wide && !entry_read_beat;
  end

  always_ff @(posedge clk) begin
    read_beat_0_row <= entry_read_row;
    read_beat_0_col <= entry_read_col;
  end

  a_entry_read_beat_1 :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      flush
  )) read_beat_0_seen |-> entry_read && entry_read_beat && entry_read_row == read_beat_0_row &&
      entry_read_col == read_beat_0_col)
  else
    $error(
        "czf_gram: beat 0 of entry (%0d, %0d) without its beat 1", read_beat_0_row, read_beat_0_col
    );

  // G ENTRIES
  // Entries of a group leave in row-major order of the upper triangle.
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
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      cut
  )) gmat_valid |-> gmat_row == next_row && gmat_col == next_col)
  else
    $error(
        "czf_gram: entry (%0d, %0d), expected (%0d, %0d)", gmat_row, gmat_col, next_row, next_col
    );

  a_entry_last :
  assert property (@(posedge clk) disable iff (!judge) gmat_valid |-> gmat_last ==
      (COUNT8_W'(gmat_row) == k - COUNT8_W'(1) && COUNT8_W'(gmat_col) == k - COUNT8_W'(1)))
  else $error("czf_gram: last flag on entry (%0d, %0d) at K %0d", gmat_row, gmat_col, k);

  // Entries of a group leave every cycle at F = 8 and every other cycle at F = 16. A flush cuts a
  // group short, so an entry in the flush cycle starts no check.
  a_entries_back_to_back :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      flush
  )) gmat_valid && !gmat_last && !wide && !flush |=> gmat_valid && gmat_grp == entry_grp)
  else $error("czf_gram: gap or group change inside group %0d", entry_grp);

  a_entries_every_other :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      flush
  )) gmat_valid && !gmat_last && wide &&
      !flush |=> !gmat_valid ##1 (gmat_valid && gmat_grp == entry_grp))
  else $error("czf_gram: entries of group %0d not two cycles apart at F = 16", entry_grp);

  a_last_entry_latency :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      cut
  )) vcol_valid && vcol_last && !sel && !wide |-> ##LAST_ENTRY_LAT(gmat_valid && gmat_last))
  else $error("czf_gram: last entry not %0d cycles after the last column", LAST_ENTRY_LAT);

  a_last_entry_latency_wide :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      cut
  )) vcol_valid && vcol_last && !sel && wide |-> ##WIDE_LAST_ENTRY_LAT(gmat_valid && gmat_last))
  else $error("czf_gram: last entry not %0d cycles after the last column", WIDE_LAST_ENTRY_LAT);

  logic [WIDE_LAST_ENTRY_LAT-1:0] last_column_history;

  always_ff @(posedge clk) begin
    if (!rst_n) last_column_history <= '0;
    else
      last_column_history <= {
        last_column_history[WIDE_LAST_ENTRY_LAT-2:0], vcol_valid && vcol_last && !sel
      };
  end

  a_last_entry_cause :
  assert property (@(posedge clk) disable iff (!judge) gmat_valid && gmat_last |->
      last_column_history[wide ? WIDE_LAST_ENTRY_LAT - 1 : LAST_ENTRY_LAT - 1])
  else
    $error(
        "czf_gram: last entry without a last column %0d cycles earlier",
        wide ? WIDE_LAST_ENTRY_LAT : LAST_ENTRY_LAT
    );

  // SELECTION PASSES
  // Columns and SNR items of a selection pass go to czf_sel only.
  a_sel_no_row :
  assert property (@(posedge clk) disable iff (!judge) sel |=> !row_valid)
  else $error("czf_gram: a column of a selection pass was taken");

  a_sel_no_entry :
  assert property (@(posedge clk) disable iff (!settled[1]) sel && $past(sel) |-> !gmat_valid)
  else $error("czf_gram: G entry in a selection pass");

  a_sel_no_lambda :
  assert property (@(posedge clk) disable iff (!judge) sel |-> !lambda_write && !lambda_valid)
  else $error("czf_gram: lambda converted in a selection pass");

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

  a_hrow_beat :
  assert property (@(posedge clk) disable iff (!judge) hrow_rd_en && !wide |-> !hrow_rd_beat)
  else $error("czf_gram: beat 1 of H row %0d read at F = 8", hrow_rd_row);

  // HEADER STEP ITEMS
  // Each user's item covers the rows that follow the previous one, and the last ends at row K-1.
  logic [COUNT8_W-1:0] next_item_row;
  logic                items_done;
  logic [COUNT8_W-1:0] item_end;

  assign item_end = COUNT8_W'(snr_row) + COUNT8_W'(snr_count);

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      next_item_row <= '0;
      items_done    <= 1'b0;
    end else if (snr_valid) begin
      next_item_row <= item_end;
      items_done    <= snr_last;
    end
  end

  a_item_count :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      cut
  )) snr_valid |-> snr_count >= 3'd1 && snr_count <= 3'(MAX_NC))
  else $error("czf_gram: SNR item of %0d streams", snr_count);

  a_item_rows :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      cut
  )) snr_valid |-> COUNT8_W'(snr_row) == next_item_row && item_end <= k)
  else
    $error(
        "czf_gram: SNR item of rows %0d to %0d, expected from row %0d at K %0d",
        snr_row,
        item_end - COUNT8_W'(1),
        next_item_row,
        k
    );

  a_item_last :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      cut
  )) snr_valid |-> snr_last == (item_end == k))
  else
    $error(
        "czf_gram: last flag %0b on the SNR item that ends at row %0d of %0d", snr_last, item_end, k
    );

  a_items_once :
  assert property (@(posedge clk) disable iff (!judge || $sampled(cut)) snr_valid |-> !items_done)
  else $error("czf_gram: SNR item after the job's last one");

  // ROW LAMBDA
  // Each row below K is written once a job, in row order, and the register holds still from the
  // last row's write to the job's last word.
  logic [ NSTREAM-1:0] converted;
  logic [COUNT8_W-1:0] next_write_row;
  fp_t  [ NSTREAM-1:0] lambda_before;
  logic                valid_before;

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      converted      <= '0;
      next_write_row <= '0;
    end else if (lambda_write) begin
      converted[lambda_write_row] <= 1'b1;
      next_write_row              <= next_write_row + COUNT8_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) valid_before <= 1'b0;
    else valid_before <= lambda_valid;
  end

  always_ff @(posedge clk) begin
    lambda_before <= lambda;
  end

  a_lambda_row_once :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      cut
  )) lambda_write |-> !converted[lambda_write_row])
  else $error("czf_gram: lambda of row %0d converted twice in a job", lambda_write_row);

  a_lambda_row_order :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      cut
  )) lambda_write |-> COUNT8_W'(lambda_write_row) == next_write_row &&
      COUNT8_W'(lambda_write_row) < k)
  else
    $error(
        "czf_gram: lambda of row %0d written, expected row %0d at K %0d",
        lambda_write_row,
        next_write_row,
        k
    );

  a_lambda_last_row :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      cut
  )) lambda_write |-> lambda_write_last == (COUNT8_W'(lambda_write_row) == k - COUNT8_W'(1)))
  else
    $error(
        "czf_gram: last flag %0b on the lambda of row %0d at K %0d",
        lambda_write_last,
        lambda_write_row,
        k
    );

  a_lambda_no_write_while_valid :
  assert property (@(posedge clk) disable iff (!judge) lambda_write |-> !lambda_valid)
  else $error("czf_gram: lambda of row %0d written while the register is valid", lambda_write_row);

  a_lambda_stable :
  assert property (@(posedge clk) disable iff (!judge) lambda_valid && valid_before |-> lambda === lambda_before)
  else $error("czf_gram: lambda register changed while valid");

  a_lambda_valid_rise :
  assert property (@(posedge clk) disable iff (!settled[1]) lambda_valid && !valid_before |-> $past(
      lambda_write && lambda_write_last
  ))
  else $error("czf_gram: lambda valid without the last row's write");

  a_lambda_valid_fall :
  assert property (@(posedge clk) disable iff (!settled[1]) !lambda_valid && valid_before |-> $past(
      start || flush || job_done
  ))
  else $error("czf_gram: lambda valid dropped before the job's last word");

  a_lambda_at_diagonal :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      flush
  )) diagonal_read |-> lambda_valid)
  else $error("czf_gram: diagonal entry of row %0d reads lambda before it is valid", diagonal_row);

  // OVERFLOW
  a_overflow_cleared :
  assert property (@(posedge clk) disable iff (!judge) start |=> !overflow)
  else $error("czf_gram: overflow flag not cleared at job start");

endmodule

bind czf_gram czf_gram_check u_check (
    .clk              (clk),
    .rst_n            (rst_n),
    .start            (cfg.start),
    .flush            (cfg.flush),
    .k                (cfg.job.k),
    .wide             (cfg.job.wide),
    .overflow         (cfg.gram_overflow),
    .sel              (cfg.job.sel),
    .vcol_valid       (vcol.valid),
    .vcol_grp         (vcol.grp),
    .vcol_stream      (vcol.stream),
    .vcol_beat        (vcol.beat),
    .vcol_last        (vcol.last),
    .gmat_valid       (gmat.valid),
    .gmat_grp         (gmat.grp),
    .gmat_row         (gmat.row),
    .gmat_col         (gmat.col),
    .gmat_last        (gmat.last),
    .hrow_rd_en       (hrow.rd_en),
    .hrow_rd_grp      (hrow.rd_grp),
    .hrow_rd_row      (hrow.rd_row),
    .hrow_rd_beat     (hrow.rd_beat),
    .snr_valid        (snr.valid),
    .snr_row          (snr.row),
    .snr_count        (snr.count),
    .snr_last         (snr.last),
    .lambda           (lambda.lambda),
    .lambda_valid     (lambda.valid),
    .lambda_write     (u_row_lambda.write),
    .lambda_write_row (u_row_lambda.product_row),
    .lambda_write_last(u_row_lambda.product_last),
    .job_done         (wwrite.valid && wwrite.last),
    .row_valid        (row_valid),
    .start_group      (row_valid && row_last),
    .computing        (computing),
    .entry_read       (read_valid),
    .entry_read_beat  (rdata_beat),
    .entry_read_done  (read_done),
    .entry_read_row   (read_tag.row),
    .entry_read_col   (read_tag.col),
    .diagonal_read    (read_valid && diagonal),
    .diagonal_row     (read_tag.row)
);
