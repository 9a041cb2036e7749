// Per-antenna power limit of the column scales, one common factor a group.
module czf_wprod_limit
  import czf_pkg::*;
  import czf_fp_pkg::*;
#(
    parameter int E_DEPTH     = 256,  // power ring
    parameter int SCALE_DEPTH = 16    // s and q rings
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              start,
    input  logic                              clear,
    input  logic [   COUNT8_W-1:0]            k,
    input  logic [ANT_COUNT_W-1:0]            nt,          // active antennas, one a row
    input  logic                              wide,        // F = 16
    input  logic [    NSTREAM-1:0]            lane_used,
    input  logic                              frobenius,
    input  logic                              limit,
    input  logic [       NANT-1:0]            ant_used,
    input  fp_t  [       NANT-1:0]            ant_limit,   // by physical antenna
    input  logic [       NANT-1:0][ANT_W-1:0] antenna,     // physical antenna of each row
    // Entry powers, column by column, as czf_wprod_norm sums them
    input  logic                              e_valid,
    input  fp_t                               e_data,
    // Column scales as they leave the gain multiply, K a group or one for Frobenius
    input  logic                              norm_take,
    input  logic                              s_valid,
    input  fp_t                               s_data,
    // Scales of the next group, loaded for its scaling window
    output fp_t  [    NSTREAM-1:0]            scales,
    output logic                              scale_load,
    output logic                              limited,
    output logic                              overflow
);

  localparam int E_ADDR_W = $clog2(E_DEPTH);
  localparam int SCALE_ADDR_W = $clog2(SCALE_DEPTH);
  localparam int DOT_LAT = FMUL_LAT + 3 * FADD_LAT;
  localparam int ROW_LAT = DOT_LAT + FMUL_LAT;  // row operands to r(a)

  // Events of a group, in cycles after its norm_take
  localparam int SCALE_FIRST = 1 + 3 * FADD_LAT + FRSQRT_LAT + FMUL_LAT;
  localparam int NORM_LOAD = SCALE_FIRST + NSTREAM;  // every scale of czf_wprod_norm is in
  localparam int Q_DONE = NORM_LOAD + FMUL_LAT;  // every q is in its ring
  localparam int ROW_LOAD = Q_DONE - 1;  // entry selects of row 0
  localparam int ROW_OPERAND = Q_DONE + 2;
  localparam int MAX_TAKE = ROW_OPERAND + ROW_LAT + NLANE;
  localparam int STEP_LAT = MAX_TAKE + 1 + FRSQRT_LAT + 1 + FMUL_LAT + NSTREAM - NORM_LOAD;
  localparam int ROOT_WAIT = LIMIT_LAT - STEP_LAT;
  localparam int ROOT_ISSUE = MAX_TAKE + 1 + ROOT_WAIT;
  localparam int ROOT_TAKE = ROOT_ISSUE + FRSQRT_LAT;
  localparam int SET_LOAD = NORM_LOAD + LIMIT_LAT;

  // At F = 16 the row dots take up to NANT rows, and every event from the maximum on comes that
  // much later.
  localparam int WIDE_LAG = NANT - NLANE;
  localparam int EVENTS = SET_LOAD + WIDE_LAG;

  // The maximum is held for one period, at least NSTREAM cycles, and the root must read it there.
  if (ROOT_WAIT < 0 || ROOT_WAIT >= NSTREAM) begin : g_latency_check
    $error("limit step needs %0d cycles, LIMIT_LAT is %0d", STEP_LAT, LIMIT_LAT);
  end

  // GROUP EVENTS
  logic [EVENTS-1:0] take_delay;
  logic              row_load;
  logic              max_take;
  logic              root_issue;
  logic              scale_issue;
  logic              root_take;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      take_delay <= '0;
    end else begin
      take_delay <= {take_delay[EVENTS-2:0], norm_take};
    end
  end

  assign row_load    = take_delay[ROW_LOAD-1];
  assign max_take    = wide ? take_delay[MAX_TAKE-1+WIDE_LAG] : take_delay[MAX_TAKE-1];
  assign root_issue  = wide ? take_delay[ROOT_ISSUE-1+WIDE_LAG] : take_delay[ROOT_ISSUE-1];
  assign scale_issue = wide ? take_delay[ROOT_TAKE-2+WIDE_LAG] : take_delay[ROOT_TAKE-2];
  assign root_take   = wide ? take_delay[ROOT_TAKE-1+WIDE_LAG] : take_delay[ROOT_TAKE-1];
  assign scale_load  = wide ? take_delay[SET_LOAD-1+WIDE_LAG] : take_delay[SET_LOAD-1];

  // JOB SIZES
  logic [    E_ADDR_W-1:0] lane_offset   [NSTREAM];  // c Nt
  logic [    E_ADDR_W-1:0] group_entries;
  logic [SCALE_ADDR_W-1:0] group_scales;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_offset   <= '{default: '0};
      group_entries <= '0;
      group_scales  <= '0;
    end else begin
      for (int c = 0; c < NSTREAM; c++) lane_offset[c] <= E_ADDR_W'(c) * E_ADDR_W'(nt);
      group_entries <= E_ADDR_W'(nt) * E_ADDR_W'(k);
      group_scales  <= frobenius ? SCALE_ADDR_W'(1) : SCALE_ADDR_W'(k);
    end
  end

  // LIMIT RECIPROCALS
  // One reciprocal a cycle after the start, from the registered limits. The sixteenth is in 24
  // cycles after the start, well inside T0, so group 0 reads a complete set.
  logic                load_active;
  logic [   ANT_W-1:0] load_count;
  fp_t                 recip_operand;
  logic [FRECIP_LAT:0] recip_valid;
  logic [   ANT_W-1:0] recip_ant                             [FRECIP_LAT+1];
  fp_t                 recip;
  logic                recip_overflow;
  fp_t  [    NANT-1:0] reciprocals;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                reciprocals_valid;  // for the checker
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_active <= 1'b0;
      load_count  <= '0;
    end else if (clear) begin
      load_active <= start;
      load_count  <= '0;
    end else if (load_active) begin
      load_count  <= load_count + 1'b1;
      load_active <= load_count != ANT_W'(NANT - 1);
    end
  end

  always_ff @(posedge clk) begin
    recip_operand <= ant_limit[load_count];
  end

  czf_frecip u_recip (
      .clk     (clk),
      .a       (recip_operand),
      .y       (recip),
      .overflow(recip_overflow)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      recip_valid <= '0;
    end else begin
      recip_valid <= {recip_valid[FRECIP_LAT-1:0], load_active};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recip_ant <= '{default: '0};
    end else begin
      recip_ant[0] <= load_count;
      for (int s = 1; s <= FRECIP_LAT; s++) recip_ant[s] <= recip_ant[s-1];
    end
  end

  always_ff @(posedge clk) begin
    if (recip_valid[FRECIP_LAT]) reciprocals[recip_ant[FRECIP_LAT]] <= recip;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      reciprocals_valid <= 1'b0;
    end else if (recip_valid[FRECIP_LAT] && recip_ant[FRECIP_LAT] == ANT_W'(NANT - 1)) begin
      reciprocals_valid <= 1'b1;
    end
  end

  // POWER RING
  // Entries are written in arrival order, one at most a cycle, so an entry lives at least
  // E_DEPTH cycles, longer than any group keeps it. At Nt = 16 and K = 8 a power is written in
  // every cycle and read up to about 47 + P + 8 cycles later, 183 at P = 128. The ring is a packed
  // vector because synthesis takes an unpacked array of this size for a memory, and eight entries
  // are read a cycle, which no macro serves.
  fp_t  [ E_DEPTH-1:0] e_ring;
  logic [E_ADDR_W-1:0] e_write;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      e_write <= '0;
    end else if (e_valid) begin
      e_write <= e_write + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (e_valid) e_ring[e_write] <= e_data;
  end

  // SCALE AND SQUARE RINGS
  fp_t                     s_ring          [SCALE_DEPTH];
  logic [SCALE_ADDR_W-1:0] s_write;
  fp_t                     square;
  logic                    square_overflow;
  logic [    FMUL_LAT-1:0] square_valid;
  fp_t                     q_ring          [SCALE_DEPTH];
  logic [SCALE_ADDR_W-1:0] q_write;

  czf_fmul u_square (
      .clk     (clk),
      .a       (s_data),
      .b       (s_data),
      .y       (square),
      .overflow(square_overflow)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      s_write      <= '0;
      q_write      <= '0;
      square_valid <= '0;
    end else begin
      square_valid <= {square_valid[FMUL_LAT-2:0], s_valid};
      if (s_valid) s_write <= s_write + 1'b1;
      if (square_valid[FMUL_LAT-1]) q_write <= q_write + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s_valid) s_ring[s_write] <= s_data;
    if (square_valid[FMUL_LAT-1]) q_ring[q_write] <= square;
  end

  // ROW ISSUE
  // Lane c of row a reads entry c Nt + a of the group. A Frobenius group has one q and one s.
  logic                                      row_active;
  logic [       ANT_W-1:0]                   row_count;
  logic [    E_ADDR_W-1:0]                   e_base;
  logic [SCALE_ADDR_W-1:0]                   q_base;
  logic [     NSTREAM-1:0][    E_ADDR_W-1:0] e_index;
  logic [     NSTREAM-1:0][SCALE_ADDR_W-1:0] q_index;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      row_active <= 1'b0;
      row_count  <= '0;
      e_base     <= '0;
      q_base     <= '0;
    end else if (row_load) begin
      row_active <= 1'b1;
      row_count  <= '0;
      e_base     <= e_base + group_entries;
      q_base     <= q_base + group_scales;
    end else if (row_active) begin
      row_count  <= row_count + 1'b1;
      row_active <= ANT_COUNT_W'(row_count) + 1'b1 < nt;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      e_index <= '0;
      q_index <= '0;
    end else if (row_load) begin
      for (int c = 0; c < NSTREAM; c++) begin
        e_index[c] <= e_base + lane_offset[c];
        q_index[c] <= q_base + (frobenius ? '0 : SCALE_ADDR_W'(c));
      end
    end else if (row_active) begin
      for (int c = 0; c < NSTREAM; c++) e_index[c] <= e_index[c] + 1'b1;
    end
  end

  // Both selects are registered before the operands, which mask the lanes at and above K.
  logic             pick_valid;
  logic [ANT_W-1:0] pick_row;
  fp_t              e_pick     [NSTREAM];
  fp_t              q_pick     [NSTREAM];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pick_valid <= 1'b0;
    end else begin
      pick_valid <= row_active;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_row <= '0;
    end else begin
      pick_row <= row_count;
    end
  end

  always_ff @(posedge clk) begin
    if (row_active) begin
      for (int c = 0; c < NSTREAM; c++) e_pick[c] <= e_ring[e_index[c]];
    end
    if (row_active && row_count == '0) begin
      for (int c = 0; c < NSTREAM; c++) q_pick[c] <= q_ring[q_index[c]];
    end
  end

  logic             operand_valid;
  logic [ANT_W-1:0] operand_row;
  logic [ANT_W-1:0] operand_antenna;
  fp_t              e_operand       [NSTREAM];
  fp_t              q_operand       [NSTREAM];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      operand_valid <= 1'b0;
    end else begin
      operand_valid <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operand_row     <= '0;
      operand_antenna <= '0;
    end else begin
      operand_row     <= pick_row;
      operand_antenna <= antenna[pick_row];
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      for (int c = 0; c < NSTREAM; c++) e_operand[c] <= lane_used[c] ? e_pick[c] : FP_ZERO;
    end
    if (pick_valid && pick_row == '0) begin
      for (int c = 0; c < NSTREAM; c++) q_operand[c] <= lane_used[c] ? q_pick[c] : FP_ZERO;
    end
  end

  // ROW DOTS
  fp_t                term          [NSTREAM];
  logic [NSTREAM-1:0] term_overflow;
  fp_t                row_power;
  logic               row_overflow;
  logic [ROW_LAT-1:0] stage_valid;
  logic [  ANT_W-1:0] stage_row     [ROW_LAT];
  logic [  ANT_W-1:0] stage_antenna [ROW_LAT];

  for (genvar c = 0; c < NSTREAM; c++) begin : g_term
    czf_fmul u_term (
        .clk     (clk),
        .a       (e_operand[c]),
        .b       (q_operand[c]),
        .y       (term[c]),
        .overflow(term_overflow[c])
    );
  end

  czf_fsum8 u_row (
      .clk     (clk),
      .x       (term),
      .y       (row_power),
      .overflow(row_overflow)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[ROW_LAT-2:0], operand_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_row     <= '{default: '0};
      stage_antenna <= '{default: '0};
    end else begin
      stage_row[0]     <= operand_row;
      stage_antenna[0] <= operand_antenna;
      for (int s = 1; s < ROW_LAT; s++) begin
        stage_row[s]     <= stage_row[s-1];
        stage_antenna[s] <= stage_antenna[s-1];
      end
    end
  end

  // The reciprocal is read live for every row, never kept from the group's start.
  fp_t  recip_row;
  fp_t  ratio;
  logic ratio_overflow;

  always_ff @(posedge clk) begin
    recip_row <= reciprocals[stage_antenna[DOT_LAT-2]];
  end

  czf_fmul u_ratio (
      .clk     (clk),
      .a       (row_power),
      .b       (recip_row),
      .y       (ratio),
      .overflow(ratio_overflow)
  );

  // MAXIMUM AND ROOT
  fp_t                   peak;
  fp_t                   peak_held;
  fp_t                   root;
  logic                  root_overflow;
  logic [FRSQRT_LAT-1:0] bound_delay;

  always_ff @(posedge clk) begin
    if (stage_valid[ROW_LAT-1]) begin
      if (stage_row[ROW_LAT-1] == '0 || fp_less(peak, ratio)) peak <= ratio;
    end
    if (max_take) peak_held <= peak;
  end

  czf_frsqrt u_root (
      .clk     (clk),
      .a       (peak_held),
      .y       (root),
      .overflow(root_overflow)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      bound_delay <= '0;
    end else begin
      bound_delay <= {
        bound_delay[FRSQRT_LAT-2:0], root_issue && limit && fp_less(FP_ONE, peak_held)
      };
    end
  end

  // SCALE ISSUE
  fp_t                     root_held;
  logic                    group_bound;
  logic                    issue_active;
  logic [    STREAM_W-1:0] issue_count;
  logic [SCALE_ADDR_W-1:0] s_base;
  logic [SCALE_ADDR_W-1:0] s_index;

  always_ff @(posedge clk) begin
    if (root_take) root_held <= root;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      group_bound  <= 1'b0;
      issue_active <= 1'b0;
      issue_count  <= '0;
      s_base       <= '0;
      s_index      <= '0;
    end else begin
      if (root_take) group_bound <= bound_delay[FRSQRT_LAT-1];
      if (scale_issue) begin
        issue_active <= 1'b1;
        issue_count  <= '0;
        s_index      <= s_base;
        s_base       <= s_base + group_scales;
      end else if (issue_active) begin
        issue_count  <= issue_count + 1'b1;
        issue_active <= COUNT8_W'(issue_count) + 1'b1 < k;
        if (!frobenius) s_index <= s_index + 1'b1;
      end
    end
  end

  fp_t                 s_operand;
  logic [  FMUL_LAT:0] bound_valid;
  logic [STREAM_W-1:0] bound_col        [FMUL_LAT+1];
  fp_t                 bound_scale      [  FMUL_LAT];
  fp_t                 bounded;
  logic                bounded_overflow;

  always_ff @(posedge clk) begin
    if (issue_active) s_operand <= s_ring[s_index];
  end

  czf_fmul u_bound (
      .clk     (clk),
      .a       (s_operand),
      .b       (root_held),
      .y       (bounded),
      .overflow(bounded_overflow)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      bound_valid <= '0;
    end else begin
      bound_valid <= {bound_valid[FMUL_LAT-1:0], issue_active};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bound_col <= '{default: '0};
    end else begin
      bound_col[0] <= issue_count;
      for (int s = 1; s <= FMUL_LAT; s++) bound_col[s] <= bound_col[s-1];
    end
  end

  always_ff @(posedge clk) begin
    bound_scale[0] <= s_operand;
    for (int s = 1; s < FMUL_LAT; s++) bound_scale[s] <= bound_scale[s-1];
  end

  // SCALE SET
  // The group's flag is held for a period, past its last scale. The set is complete in the cycle
  // that czf_wprod_out loads it, and the next group writes it only from that cycle's end.
  always_ff @(posedge clk) begin
    if (bound_valid[FMUL_LAT]) begin
      scales[bound_col[FMUL_LAT]] <= group_bound ? bounded : bound_scale[FMUL_LAT-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      limited <= 1'b0;
    end else if (bound_valid[FMUL_LAT] && bound_col[FMUL_LAT] == '0) begin
      limited <= group_bound;
    end
  end

  // OVERFLOW
  // Only a limited job counts, and the root and s' only in a group that the limits scale.
  localparam int TERM_DONE = FMUL_LAT - 1;
  localparam int ROW_DONE = DOT_LAT - 1;

  logic recip_counts;
  logic row_counts;
  logic scale_counts;

  assign recip_counts = recip_valid[FRECIP_LAT] && recip_overflow
      && ant_used[recip_ant[FRECIP_LAT]];
  assign row_counts = (stage_valid[TERM_DONE] && |(term_overflow & lane_used))
      || (stage_valid[ROW_DONE] && row_overflow)
      || (stage_valid[ROW_LAT-1] && ratio_overflow);
  assign scale_counts = (square_valid[FMUL_LAT-1] && square_overflow)
      || (root_take && bound_delay[FRSQRT_LAT-1] && root_overflow)
      || (bound_valid[FMUL_LAT] && group_bound && bounded_overflow);
  assign overflow = limit && (recip_counts || row_counts || scale_counts);

endmodule
