// Assertions on the czf_gj handshakes, slot schedule and buffers.
module czf_gj_check
  import czf_pkg::*;
#(
    parameter int SLOTS       = 4,
    parameter int LOAD_DEPTH  = 32,
    parameter int DRAIN_DEPTH = 16,
    parameter int OUT_DEPTH   = 16
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           clear,
    input logic                                           start,
    input logic [             COUNT8_W-1:0]               k,
    input logic [             PERIOD_W-1:0]               period_count,
    // G entries
    input logic                                           gmat_valid,
    input logic [             STREAM_W-1:0]               gmat_row,
    input logic [             STREAM_W-1:0]               gmat_col,
    input logic                                           gmat_last,
    input logic [              GROUP_W-1:0]               gmat_grp,
    // Slots
    input logic                                           arrive,
    input logic                                           anchor,
    input logic [        $clog2(SLOTS)-1:0]               arrive_slot,
    input logic [        $clog2(SLOTS)-1:0]               slice_slot,
    input logic [        $clog2(SLOTS)-1:0]               next_slot,
    input logic                                           slice_end,
    input logic [                SLOTS-1:0]               pending,
    input logic [                SLOTS-1:0]               starting,
    input logic [                SLOTS-1:0]               running,
    input logic [                SLOTS-1:0][STREAM_W-1:0] step,
    input logic                                           first_row,
    input logic                                           issue_valid,
    input logic                                           issue_from_load,
    input logic [             STREAM_W-1:0]               issue_row,
    input logic [             STREAM_W-1:0]               issue_pivot,
    // Stores
    input logic                                           run_re,
    input logic [$clog2(SLOTS*NSTREAM)-1:0]               run_raddr,
    input logic                                           run_we,
    input logic [$clog2(SLOTS*NSTREAM)-1:0]               run_waddr,
    input logic                                           drain_we,
    input logic [  $clog2(DRAIN_DEPTH)-1:0]               drain_waddr,
    input logic                                           drain_re,
    input logic [  $clog2(DRAIN_DEPTH)-1:0]               drain_raddr,
    input logic [      $clog2(OUT_DEPTH):0]               out_count,
    input logic                                           release_start,
    input logic                                           pivot_from_array,
    input logic                                           pivot_from_load,
    input logic                                           pivot_store,
    input logic [        $clog2(SLOTS)-1:0]               pivot_store_slot,
    input logic                                           step_start,
    // Output
    input logic                                           ginv_valid,
    input logic [             STREAM_W-1:0]               ginv_row,
    input logic                                           ginv_last,
    input logic [              GROUP_W-1:0]               ginv_grp,
    input logic                                           singular,
    input logic                                           overflow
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

  // A start or flush (clear) drops every attempt that has one of its cycles. It is read through
  // $sampled, because a disable condition is otherwise read at its current value, which at
  // the clock edge already belongs to the next cycle.
  default disable iff (!judge || $sampled(
      clear
  ));

  // G ENTRIES
  a_entry_upper :
  assert property (gmat_valid |-> gmat_row <= gmat_col && COUNT8_W'(gmat_col) < k);

  a_entry_last_corner :
  assert property (gmat_valid && gmat_last |->
      COUNT8_W'(gmat_row) == k - 1'b1 && COUNT8_W'(gmat_col) == k - 1'b1);

  a_entry_one_group :
  assert property (gmat_valid && !gmat_last |=> !gmat_valid || gmat_grp == $past(gmat_grp));

  // SLOT GRID
  // Every group after the anchor arrives a whole number of periods after it.
  a_arrival_on_grid :
  assert property (arrive && !anchor |-> period_count == '0);

  a_slot_free_on_arrival :
  assert property (arrive |-> !pending[arrive_slot] && !starting[arrive_slot]);

  // Row 0 of a new group is read while the slot's old group runs its last step, or never ran.
  a_first_row_in_last_step :
  assert property (first_row |-> !running[slice_slot] || COUNT8_W'(step[slice_slot]) == k - 1'b1);

  a_started_slot_idle :
  assert property (slice_end && starting[next_slot] |->
      !running[next_slot] || COUNT8_W'(step[next_slot]) == k - 1'b1);

  a_load_port_single :
  assert property (first_row |-> !(issue_valid && issue_from_load && issue_row != issue_pivot));

  a_issue_row_range :
  assert property (issue_valid |-> COUNT8_W'(issue_row) < k);

  // STORES
  a_run_store_no_collision :
  assert property (run_re && run_we |-> run_raddr != run_waddr);

  a_drain_no_collision :
  assert property (drain_re && drain_we |-> drain_raddr != drain_waddr);

  a_pivot_capture_single :
  assert property (!(pivot_from_array && pivot_from_load));

  // Every step finds the scaled pivot row of its slot stored in an earlier cycle, after the
  // slot's previous step began.
  logic [SLOTS-1:0] pivot_stored;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pivot_stored <= '0;
    end else begin
      if (step_start) pivot_stored[slice_slot] <= 1'b0;
      if (pivot_store) pivot_stored[pivot_store_slot] <= 1'b1;
    end
  end

  a_pivot_stored_before_step :
  assert property (step_start |-> pivot_stored[slice_slot]);

  // Every drained row is written once before it is read.
  logic [DRAIN_DEPTH-1:0] drain_full;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      drain_full <= '0;
    end else begin
      if (drain_re) drain_full[drain_raddr] <= 1'b0;
      if (drain_we) drain_full[drain_waddr] <= 1'b1;
    end
  end

  a_drain_read_written :
  assert property (drain_re |-> drain_full[drain_raddr]);
  a_drain_write_free :
  assert property (drain_we |-> !drain_full[drain_waddr]);

  // Groups hold K rows of the load ring from their first entry to the end of their first step.
  logic [$clog2(LOAD_DEPTH):0] load_groups;
  logic                        load_done;

  assign load_done = slice_end && running[slice_slot] && step[slice_slot] == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      load_groups <= '0;
    end else begin
      load_groups <= load_groups + ($clog2(LOAD_DEPTH) + 1)
          '(gmat_valid && gmat_row == '0 && gmat_col == '0) - ($clog2(LOAD_DEPTH) + 1)'(load_done);
    end
  end

  a_load_ring_capacity :
  assert property ($isunknown(
      k
  ) || load_groups * k <= LOAD_DEPTH);  // K unknown before the first job

  // GROUP QUEUE
  a_queue_no_overflow :
  assert property (arrive |-> out_count < ($clog2(OUT_DEPTH) + 1)'(OUT_DEPTH) || release_start);
  a_queue_no_underflow :
  assert property (release_start |-> out_count != '0);

  // OUTPUT
  // A flush cuts a group short, so a row in the flush cycle starts no check.
  a_rows_in_order :
  assert property (ginv_valid && !ginv_last && !clear |=> ginv_valid && ginv_row == $past(
      ginv_row
  ) + 1'b1 && ginv_grp == $past(
      ginv_grp
  ));

  a_group_starts_at_row_0 :
  assert property (ginv_valid && ginv_last ##1 ginv_valid |-> ginv_row == '0);

  a_last_row :
  assert property (ginv_valid |-> ginv_last == (COUNT8_W'(ginv_row) == k - 1'b1));

  a_singular_with_first_row :
  assert property (singular |-> ginv_valid && ginv_row == '0);

  a_overflow_cleared :
  assert property (@(posedge clk) disable iff (!judge) start |=> !overflow);

endmodule

bind czf_gj czf_gj_check #(
    .SLOTS      (SLOTS),
    .LOAD_DEPTH (LOAD_DEPTH),
    .DRAIN_DEPTH(DRAIN_DEPTH),
    .OUT_DEPTH  (OUT_DEPTH)
) u_czf_gj_check (
    .clk             (clk),
    .rst_n           (rst_n),
    .clear           (clear),
    .start           (cfg.start),
    .k               (k),
    .period_count    (period_count),
    .gmat_valid      (gmat.valid),
    .gmat_row        (gmat.row),
    .gmat_col        (gmat.col),
    .gmat_last       (gmat.last),
    .gmat_grp        (gmat.grp),
    .arrive          (arrive),
    .anchor          (anchor),
    .arrive_slot     (arrive_slot),
    .slice_slot      (slice_slot),
    .next_slot       (next_slot),
    .slice_end       (slice_end),
    .pending         (pending),
    .starting        (starting),
    .running         (running),
    .step            (step),
    .first_row       (first_row),
    .issue_valid     (issue_valid),
    .issue_from_load (issue_from_load),
    .issue_row       (issue_row),
    .issue_pivot     (issue_pivot),
    .run_re          (u_array.run_re),
    .run_raddr       ({slice_slot, issue_row}),
    .run_we          (u_array.run_we),
    .run_waddr       (u_array.run_waddr),
    .drain_we        (array_valid && array_to_drain),
    .drain_waddr     (array_drain_addr),
    .drain_re        (u_drain.releasing),
    .drain_raddr     (u_drain.drain_raddr),
    .out_count       (u_drain.count),
    .release_start   (u_drain.release_start),
    .pivot_from_array(u_pivot.capture_from_array),
    .pivot_from_load (u_pivot.capture_from_load),
    .pivot_store     (u_pivot.store_valid),
    .pivot_store_slot(u_pivot.store_slot),
    .step_start      (issue_valid && slice_cycle == '0),
    .ginv_valid      (ginv.valid),
    .ginv_row        (ginv.row),
    .ginv_last       (ginv.last),
    .ginv_grp        (ginv.grp),
    .singular        (cfg.singular),
    .overflow        (cfg.gj_overflow)
);
