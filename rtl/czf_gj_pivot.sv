// Gauss-Jordan pivot path: pivot test, reciprocal and scaling of the next pivot row.
module czf_gj_pivot
  import czf_pkg::*;
  import czf_fp_pkg::*;
#(
    parameter  int SLOTS        = 4,
    parameter  int OUT_INDEX_W  = 4,
    localparam int SLOT_INDEX_W = $clog2(SLOTS)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 clear,
    input  fp_t                                  threshold,
    input  logic [     NSTREAM-1:0]              lane_used,
    // First row of a step, at its issue; it becomes the next pivot row
    input  logic                                 next_valid,
    input  logic [SLOT_INDEX_W-1:0]              next_slot,
    input  logic [    STREAM_W-1:0]              next_index,
    input  logic [ OUT_INDEX_W-1:0]              next_group,
    // Row 0 of a new group, at its load buffer read
    input  logic                                 first_valid,
    input  logic [SLOT_INDEX_W-1:0]              first_slot,
    input  logic [ OUT_INDEX_W-1:0]              first_group,
    // Row data
    input  cfp_t [     NSTREAM-1:0]              load_row,
    input  cfp_t [     NSTREAM-1:0]              array_row,
    // Pivot state of each slot
    output cfp_t [       SLOTS-1:0][NSTREAM-1:0] pivot_row,
    output fp_t  [       SLOTS-1:0]              pivot_recip,
    // Pivot test result of one group
    output logic                                 test_valid,
    output logic [ OUT_INDEX_W-1:0]              test_group,
    output logic                                 test_first,
    output logic                                 test_bad,
    output logic                                 overflow
);

  localparam int ARRAY_LAT = 2 + CMUL_LAT + FADD_LAT;  // issue to updated row
  localparam int LOAD_LAT = 3;  // read, two alignment registers
  localparam int COPY_LAT = 1;  // reciprocal into one register a lane
  localparam int PATH_LAT = 1 + FRECIP_LAT + COPY_LAT + FMUL_LAT;  // capture to scaled row

  typedef struct packed {
    logic [SLOT_INDEX_W-1:0] slot;
    logic [STREAM_W-1:0]     index;
    logic [OUT_INDEX_W-1:0]  group;
    logic                    first;
  } pivot_ctl_t;

  // ALIGNMENT
  // The row of a new group comes from the load buffer three cycles after its read, and the next
  // pivot row of a running group comes from the array ten cycles after its issue. Both then reach
  // the capture stage in the same cycle of the slot's frame, so they share one pivot path.
  logic       [ARRAY_LAT-1:0] next_valid_pipe;
  pivot_ctl_t                 next_ctl_pipe    [ ARRAY_LAT];
  logic       [ LOAD_LAT-1:0] first_valid_pipe;
  pivot_ctl_t                 first_ctl_pipe   [  LOAD_LAT];
  cfp_t       [  NSTREAM-1:0] load_row_hold    [LOAD_LAT-1];
  pivot_ctl_t                 next_ctl_issue;
  pivot_ctl_t                 first_ctl_issue;

  assign next_ctl_issue  = '{slot: next_slot, index: next_index, group: next_group, first: 1'b0};
  assign first_ctl_issue = '{slot: first_slot, index: '0, group: first_group, first: 1'b1};

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      next_valid_pipe  <= '0;
      first_valid_pipe <= '0;
    end else begin
      next_valid_pipe  <= {next_valid_pipe[ARRAY_LAT-2:0], next_valid};
      first_valid_pipe <= {first_valid_pipe[LOAD_LAT-2:0], first_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < ARRAY_LAT; s++) next_ctl_pipe[s] <= '0;
      for (int s = 0; s < LOAD_LAT; s++) first_ctl_pipe[s] <= '0;
    end else begin
      next_ctl_pipe[0]  <= next_ctl_issue;
      first_ctl_pipe[0] <= first_ctl_issue;
      for (int s = 1; s < ARRAY_LAT; s++) next_ctl_pipe[s] <= next_ctl_pipe[s-1];
      for (int s = 1; s < LOAD_LAT; s++) first_ctl_pipe[s] <= first_ctl_pipe[s-1];
    end
  end

  always_ff @(posedge clk) begin
    load_row_hold[0] <= load_row;
    for (int s = 1; s < LOAD_LAT - 1; s++) load_row_hold[s] <= load_row_hold[s-1];
  end

  // CAPTURE
  logic                     capture_from_array;
  logic                     capture_from_load;
  logic                     capture_valid;
  pivot_ctl_t               capture_ctl;
  cfp_t       [NSTREAM-1:0] capture_row;

  assign capture_from_array = next_valid_pipe[ARRAY_LAT-1];
  assign capture_from_load = first_valid_pipe[LOAD_LAT-1];
  assign capture_valid = capture_from_array || capture_from_load;
  assign capture_ctl = capture_from_load ? first_ctl_pipe[LOAD_LAT-1] : next_ctl_pipe[ARRAY_LAT-1];
  assign capture_row = capture_from_load ? load_row_hold[LOAD_LAT-2] : array_row;

  cfp_t       [ NSTREAM-1:0] candidate_row;
  fp_t                       diagonal;
  logic       [PATH_LAT-1:0] path_valid;
  pivot_ctl_t                path_ctl      [PATH_LAT];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      path_valid <= '0;
    end else begin
      path_valid <= {path_valid[PATH_LAT-2:0], capture_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (capture_valid) begin
      candidate_row <= capture_row;
    end
    diagonal <= capture_row[capture_ctl.index].re;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < PATH_LAT; s++) path_ctl[s] <= '0;
    end else begin
      path_ctl[0] <= capture_ctl;
      for (int s = 1; s < PATH_LAT; s++) path_ctl[s] <= path_ctl[s-1];
    end
  end

  // PIVOT TEST
  // The test is reported once per pivot, and the group is flagged if any of its pivots fails.
  assign test_valid = path_valid[0];
  assign test_group = path_ctl[0].group;
  assign test_first = path_ctl[0].first;
  assign test_bad   = fp_is_zero(diagonal) || diagonal[FP_W-1] || fp_less(diagonal, threshold);

  // RECIPROCAL
  localparam int RECIP_DONE = FRECIP_LAT;  // index into path_valid of the reciprocal result

  fp_t  recip;
  logic recip_overflow;

  czf_frecip u_recip (
      .clk     (clk),
      .a       (diagonal),
      .y       (recip),
      .overflow(recip_overflow)
  );

  // SCALING
  // Every lane reads the reciprocal from a register of its own, because the reciprocal output
  // cannot drive the sixteen multipliers in one cycle. The copies are kept, or synthesis joins
  // them again. The candidate row register holds until the scale input, eight cycles after
  // capture, which is the cycle in which the next slot captures.
  cfp_t [NSTREAM-1:0] scaled_row;
  logic [NSTREAM-1:0] scale_overflow;
  fp_t                recip_aligned;

  for (genvar j = 0; j < NSTREAM; j++) begin : g_scale
    (* keep *)
    fp_t lane_recip;

    always_ff @(posedge clk) begin
      lane_recip <= recip;
    end

    czf_cscale u_scale (
        .clk     (clk),
        .a       (candidate_row[j]),
        .r       (lane_recip),
        .y       (scaled_row[j]),
        .overflow(scale_overflow[j])
    );
  end

  czf_arith_delay #(
      .WIDTH(FP_W),
      .DEPTH(COPY_LAT + FMUL_LAT)
  ) u_recip_delay (
      .clk(clk),
      .d  (recip),
      .q  (recip_aligned)
  );

  // Lane p of the scaled row is replaced by r, so its product is not an operation of the step.
  logic [NSTREAM-1:0] scale_lanes;

  always_comb begin
    scale_lanes = lane_used;
    scale_lanes[path_ctl[PATH_LAT-1].index] = 1'b0;
  end

  // PIVOT STORE
  logic                    store_valid;
  logic [SLOT_INDEX_W-1:0] store_slot;

  assign store_valid = path_valid[PATH_LAT-1];
  assign store_slot  = path_ctl[PATH_LAT-1].slot;

  always_ff @(posedge clk) begin
    if (store_valid) begin
      pivot_row[store_slot]   <= scaled_row;
      pivot_recip[store_slot] <= recip_aligned;
    end
  end

  assign overflow = (path_valid[RECIP_DONE] && recip_overflow)
      || (store_valid && |(scale_overflow & scale_lanes));

endmodule
