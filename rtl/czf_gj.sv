// Gauss-Jordan inversion of G, four groups interleaved on eight complex PEs.
module czf_gj
  import czf_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          czf_jobcfg_if.gj cfg,
          czf_gmat_if.gj   gmat,
          czf_ginv_if.gj   ginv
);

  localparam int SLOTS = 4;
  localparam int SLOT_INDEX_W = $clog2(SLOTS);
  localparam int SLICE = 8;  // cycles a slot holds the PEs in each frame
  localparam int PHASE_W = SLOT_INDEX_W + $clog2(SLICE);
  localparam int LOAD_DEPTH = 32;
  localparam int LOAD_ADDR_W = $clog2(LOAD_DEPTH);
  localparam int DRAIN_DEPTH = 16;
  localparam int DRAIN_ADDR_W = $clog2(DRAIN_DEPTH);
  localparam int OUT_DEPTH = 16;
  localparam int OUT_INDEX_W = $clog2(OUT_DEPTH);

  // The load buffer row 0 of a new group is read in the last cycle of its slot's slice, where no
  // step reads it, one frame before the group's first step.
  localparam logic [$clog2(SLICE)-1:0] LAST_CYCLE = $clog2(SLICE)'(SLICE - 1);

  // Phase in the cycle after the job's first arrival, so slot 0 reads its row 0 right away.
  localparam logic [PHASE_W-1:0] ANCHOR_PHASE = PHASE_W'(SLICE - 1);

  // JOB
  logic                clear;
  logic [COUNT8_W-1:0] k;
  logic [PERIOD_W-1:0] period;
  logic                su;
  logic [ NSTREAM-1:0] lane_used;

  assign clear  = cfg.start || cfg.flush;
  assign k      = cfg.job.k;
  assign period = cfg.job.period;
  assign su     = cfg.job.su;

  always_comb begin
    for (int j = 0; j < NSTREAM; j++) lane_used[j] = COUNT8_W'(j) < k;
  end

  // LOAD BUFFER
  logic                   arrive;
  logic [    GROUP_W-1:0] arrive_grp;
  logic                   arrive_first;
  logic                   arrive_last;
  logic [LOAD_ADDR_W-1:0] arrive_base;
  logic                   load_rd_en;
  logic [LOAD_ADDR_W-1:0] load_rd_addr;
  cfp_t [    NSTREAM-1:0] load_row;

  czf_gj_load #(
      .DEPTH(LOAD_DEPTH)
  ) u_load (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .k           (k),
      .gmat        (gmat),
      .arrive      (arrive),
      .arrive_grp  (arrive_grp),
      .arrive_first(arrive_first),
      .arrive_last (arrive_last),
      .arrive_base (arrive_base),
      .rd_en       (load_rd_en),
      .rd_addr     (load_rd_addr),
      .rd_row      (load_row)
  );

  // SLOT GRID
  // The job's first arrival anchors the frame and the group-slot grid. Later groups arrive a whole
  // number of periods after it, so a skipped slot only leaves its slot empty.
  logic                    anchor;
  logic [     PHASE_W-1:0] phase;
  logic [    PERIOD_W-1:0] period_count;
  logic [SLOT_INDEX_W-1:0] grid_slot;
  logic [SLOT_INDEX_W-1:0] arrive_slot;

  assign anchor      = arrive && arrive_first;
  assign arrive_slot = anchor ? '0 : grid_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase        <= '0;
      period_count <= '0;
      grid_slot    <= '0;
    end else begin
      phase <= anchor ? ANCHOR_PHASE : phase + 1'b1;
      if (anchor) begin
        period_count <= PERIOD_W'(1);
        grid_slot    <= '0;
      end else if (period_count == period - 1'b1) begin
        period_count <= '0;
        grid_slot    <= grid_slot + 1'b1;
      end else begin
        period_count <= period_count + 1'b1;
      end
    end
  end

  // SLOT STATE
  logic [ SLOT_INDEX_W-1:0] slice_slot;
  logic [$clog2(SLICE)-1:0] slice_cycle;
  logic [ SLOT_INDEX_W-1:0] next_slot;
  logic                     slice_end;
  logic                     first_row;

  assign slice_slot  = phase[PHASE_W-1-:SLOT_INDEX_W];
  assign slice_cycle = phase[$clog2(SLICE)-1:0];
  assign next_slot   = slice_slot + 1'b1;
  assign slice_end   = slice_cycle == LAST_CYCLE;

  logic [       SLOTS-1:0]                   pending;  // arrived, row 0 not yet read
  logic [       SLOTS-1:0]                   starting;  // row 0 read, first step in the next frame
  logic [       SLOTS-1:0]                   running;
  logic [       SLOTS-1:0][    STREAM_W-1:0] step;  // pivot of the step in the slot's slice
  logic [       SLOTS-1:0][ LOAD_ADDR_W-1:0] pending_base;
  logic [       SLOTS-1:0][DRAIN_ADDR_W-1:0] pending_drain;
  logic [       SLOTS-1:0][ OUT_INDEX_W-1:0] pending_index;
  logic [       SLOTS-1:0][ LOAD_ADDR_W-1:0] run_base;
  logic [       SLOTS-1:0][DRAIN_ADDR_W-1:0] run_drain;
  logic [       SLOTS-1:0][ OUT_INDEX_W-1:0] run_index;
  logic [ OUT_INDEX_W-1:0]                   arrive_index;
  logic [DRAIN_ADDR_W-1:0]                   arrive_drain_base;

  assign first_row = slice_end && pending[slice_slot];

  // Each slot advances one cycle before its slice: a started group takes step 0, a running group
  // moves to its next pivot, and a group past its last pivot leaves the slot.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pending  <= '0;
      starting <= '0;
      running  <= '0;
      step     <= '0;
    end else begin
      if (arrive) begin
        pending[arrive_slot] <= 1'b1;
      end
      if (first_row) begin
        pending[slice_slot]  <= 1'b0;
        starting[slice_slot] <= 1'b1;
      end
      if (slice_end) begin
        if (starting[next_slot]) begin
          starting[next_slot] <= 1'b0;
          running[next_slot]  <= 1'b1;
          step[next_slot]     <= '0;
        end else if (running[next_slot] && COUNT8_W'(step[next_slot]) == k - 1'b1) begin
          running[next_slot] <= 1'b0;
        end else if (running[next_slot]) begin
          step[next_slot] <= step[next_slot] + 1'b1;
        end
      end
    end
  end

  // The running group of a slot has issued its last row by the time row 0 of the next group is
  // read, so the record moves over then.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_base  <= '0;
      pending_drain <= '0;
      pending_index <= '0;
      run_base      <= '0;
      run_drain     <= '0;
      run_index     <= '0;
    end else begin
      if (arrive) begin
        pending_base[arrive_slot]  <= arrive_base;
        pending_drain[arrive_slot] <= arrive_drain_base;
        pending_index[arrive_slot] <= arrive_index;
      end
      if (first_row) begin
        run_base[slice_slot]  <= pending_base[slice_slot];
        run_drain[slice_slot] <= pending_drain[slice_slot];
        run_index[slice_slot] <= pending_index[slice_slot];
      end
    end
  end

  // ROW ISSUE
  // Step p updates rows p+1, p+2, ... K-1, 0, ... p in that order, so the next pivot row is
  // ready first and the pivot row itself, which needs no read, comes last.
  logic                    issue_valid;
  logic [    STREAM_W-1:0] issue_pivot;
  logic [      STREAM_W:0] issue_sum;
  logic [    STREAM_W-1:0] issue_row;
  logic                    issue_from_load;
  logic                    issue_to_drain;
  logic [DRAIN_ADDR_W-1:0] issue_drain_addr;

  assign issue_pivot = step[slice_slot];
  assign issue_valid = running[slice_slot] && COUNT8_W'(slice_cycle) < k;
  assign issue_sum = (STREAM_W + 1)'(issue_pivot) + (STREAM_W + 1)'(slice_cycle) + 1'b1;
  assign issue_row = issue_sum >= (STREAM_W + 1)'(k) ? STREAM_W'(issue_sum - (STREAM_W + 1)'(k))
      : STREAM_W'(issue_sum);
  assign issue_from_load = issue_pivot == '0;
  assign issue_to_drain = COUNT8_W'(issue_pivot) == k - 1'b1;
  assign issue_drain_addr = run_drain[slice_slot] + DRAIN_ADDR_W'(issue_row);

  assign load_rd_en = first_row || (issue_valid && issue_from_load && issue_row != issue_pivot);
  assign load_rd_addr = first_row ? pending_base[slice_slot]
      : run_base[slice_slot] + LOAD_ADDR_W'(issue_row);

  // PE ARRAY
  cfp_t [       SLOTS-1:0][NSTREAM-1:0] pivot_row;
  fp_t  [       SLOTS-1:0]              pivot_recip;
  logic                                 array_valid;
  logic                                 array_to_drain;
  logic [DRAIN_ADDR_W-1:0]              array_drain_addr;
  cfp_t [     NSTREAM-1:0]              array_row;
  logic                                 array_overflow;

  czf_gj_array #(
      .SLOTS       (SLOTS),
      .DRAIN_ADDR_W(DRAIN_ADDR_W)
  ) u_array (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .lane_used       (lane_used),
      .issue_valid     (issue_valid),
      .issue_from_load (issue_from_load),
      .issue_slot      (slice_slot),
      .issue_row       (issue_row),
      .issue_pivot     (issue_pivot),
      .issue_to_drain  (issue_to_drain),
      .issue_drain_addr(issue_drain_addr),
      .load_row        (load_row),
      .pivot_row       (pivot_row),
      .pivot_recip     (pivot_recip),
      .out_valid       (array_valid),
      .out_to_drain    (array_to_drain),
      .out_drain_addr  (array_drain_addr),
      .out_data        (array_row),
      .out_overflow    (array_overflow)
  );

  // PIVOT PATH
  logic                   test_valid;
  logic [OUT_INDEX_W-1:0] test_group;
  logic                   test_first;
  logic                   test_bad;
  logic                   pivot_overflow;

  czf_gj_pivot #(
      .SLOTS      (SLOTS),
      .OUT_INDEX_W(OUT_INDEX_W)
  ) u_pivot (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .threshold  (cfg.job.threshold),
      .lane_used  (lane_used),
      .next_valid (issue_valid && slice_cycle == '0 && !issue_to_drain),
      .next_slot  (slice_slot),
      .next_index (issue_row),
      .next_group (run_index[slice_slot]),
      .first_valid(first_row),
      .first_slot (slice_slot),
      .first_group(pending_index[slice_slot]),
      .load_row   (load_row),
      .array_row  (array_row),
      .pivot_row  (pivot_row),
      .pivot_recip(pivot_recip),
      .test_valid (test_valid),
      .test_group (test_group),
      .test_first (test_first),
      .test_bad   (test_bad),
      .overflow   (pivot_overflow)
  );

  // DRAIN AND RELEASE
  czf_gj_drain #(
      .DRAIN_DEPTH(DRAIN_DEPTH),
      .OUT_DEPTH  (OUT_DEPTH)
  ) u_drain (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .k                (k),
      .su               (su),
      .lane_used        (lane_used),
      .arrive           (arrive),
      .arrive_grp       (arrive_grp),
      .arrive_last      (arrive_last),
      .arrive_index     (arrive_index),
      .arrive_drain_base(arrive_drain_base),
      .write_valid      (array_valid && array_to_drain),
      .write_addr       (array_drain_addr),
      .write_data       (array_row),
      .test_valid       (test_valid),
      .test_group       (test_group),
      .test_first       (test_first),
      .test_bad         (test_bad),
      .ginv             (ginv),
      .singular         (cfg.singular)
  );

  // OVERFLOW
  // An SU job runs the inversion on its own schedule too, but its result is replaced by I, so
  // nothing it computes can raise the overflow flag.
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start) begin
      cfg.gj_overflow <= 1'b0;
    end else if ((array_overflow || pivot_overflow) && !su) begin
      cfg.gj_overflow <= 1'b1;
    end
  end

endmodule
