// Rebuilds each user's V from its Givens angles, one column a frame of 8 or 16 cycles.
module czf_givens
  import czf_pkg::*;
  import czf_givens_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          czf_jobcfg_if.givens cfg,
          czf_angle_if.givens  angle,
          czf_vcol_if.givens   vcol
);

  localparam int PHASE_W = STEP_W;
  localparam int AGE_W = $clog2(HISTORY);

  localparam int NARROW_SPAN = schedule_span(FRAME_NARROW);
  localparam int WIDE_SPAN = schedule_span(FRAME_WIDE);

  // Phase p serves op 7p mod F only while 7 is its own inverse modulo both frames.
  if ((STEP_SPACING * STEP_SPACING) % FRAME_NARROW != 1 ||
      (STEP_SPACING * STEP_SPACING) % FRAME_WIDE != 1) begin : g_spacing_error
    $error("czf_givens: op spacing must be its own inverse modulo both frames");
  end

  if (NARROW_SPAN > HISTORY || WIDE_SPAN > HISTORY) begin : g_history_error
    $error("czf_givens: a column's ops outlast the launch history");
  end

  // JOB SHAPE
  logic                   wide;
  logic [ANT_COUNT_W-1:0] job_nt;
  logic [     USER_W-1:0] last_user;
  logic [    STAGE_W-1:0] user_stages[NUSER];

  assign wide = cfg.job.wide;
  assign job_nt = cfg.job.nt;
  assign last_user = USER_W'(cfg.job.users - COUNT8_W'(1));

  for (genvar u = 0; u < NUSER; u++) begin : g_user_stages
    logic [ANT_COUNT_W-1:0] nc;
    logic [ANT_COUNT_W-1:0] nt_less_one;

    assign nc = ANT_COUNT_W'(cfg.job.nc[u]);
    assign nt_less_one = job_nt - ANT_COUNT_W'(1);
    assign user_stages[u] = STAGE_W'(nc < nt_less_one ? nc : nt_less_one);
  end

  // ANGLE STORE
  // One user's angles collect here by (type, row, col), then move to the stage banks when the
  // user's last beat has been seen. Entries the descriptor never names keep whatever the previous
  // user left, which the specification allows.
  logic user_done;
  logic group_done;

  assign user_done  = angle.valid && angle.user_last;
  assign group_done = user_done && angle.user == last_user;

  for (genvar s = 0; s < STAGES; s++) begin : g_store
    logic [NBEAT-1:0][BANK_WIDTH-1:0] word;

    for (genvar h = 0; h < NBEAT; h++) begin : g_half
      for (genvar j = 0; j < BANK_SLOTS; j++) begin : g_slot
        localparam int ROW = NLANE * h + j % NLANE;
        localparam bit PSI = j >= NLANE;
        logic [ANGLE_INDEX_W-1:0] value;

        if (slot_used(s, h, j)) begin : g_used
          always_ff @(posedge clk) begin
            if (angle.valid) begin
              for (int lane = 0; lane < 2; lane++) begin
                if (angle.angle_valid[lane] && angle.col[lane] == LANE_W'(s) &&
                    angle.is_psi[lane] == PSI && angle.row[lane] == DESC_ROW_W'(ROW)) begin
                  value <= angle.index[lane];
                end
              end
            end
          end
        end else begin : g_unused
          assign value = '0;
        end

        assign word[h][j*ANGLE_INDEX_W+:ANGLE_INDEX_W] = value;
      end
    end
  end

  // BANK WRITES
  // Rows 0..7 are written in the cycle after the user's last beat, as one word. At F = 16 rows
  // 8..15 follow from a copy in the next cycle, because the next user may already be changing
  // the store. A user that ends one cycle after the previous one has a single beat, too few for
  // its angles at F = 16, so its rows 0..7 give way to the previous user's rows 8..15.
  logic                   low_write;
  logic                   high_write;
  logic [ANGLE_SET_W-1:0] low_set;
  logic [ANGLE_SET_W-1:0] high_set;
  logic [ANGLE_SET_W-1:0] next_set;
  logic                   bank_we;
  logic [BANK_ADDR_W-1:0] bank_waddr;
  logic [ BANK_WIDTH-1:0] bank_wdata [STAGES];

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start || cfg.flush) begin
      low_write  <= 1'b0;
      high_write <= 1'b0;
      next_set   <= '0;
    end else begin
      low_write  <= user_done;
      high_write <= low_write && wide;
      if (user_done) next_set <= next_set + ANGLE_SET_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (user_done) low_set <= next_set;
    if (low_write) high_set <= low_set;
  end

  assign bank_we    = low_write || high_write;
  assign bank_waddr = high_write ? {high_set, 1'b1} : {low_set, 1'b0};

  for (genvar s = 0; s < STAGES; s++) begin : g_bank_data
    logic [BANK_WIDTH-1:0] high_copy;

    always_ff @(posedge clk) begin
      if (low_write) high_copy <= g_store[s].word[1];
    end

    assign bank_wdata[s] = high_write ? high_copy : g_store[s].word[0];
  end

  // GROUP WINDOW
  // Every beat of a group lies within P cycles of its first beat, so the group launches P + 1
  // cycles after that beat. The launch then keeps the same distance from the group token in
  // every layout, and the job time does not depend on how many fields the users have.
  logic                in_group;
  logic                timing;
  logic                first_beat;
  logic                window_end;
  logic [PERIOD_W-1:0] since_first;

  assign first_beat = angle.valid && !in_group;
  assign window_end = timing && since_first == cfg.job.period;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start || cfg.flush) begin
      in_group    <= 1'b0;
      timing      <= 1'b0;
      since_first <= '0;
    end else begin
      if (angle.valid) in_group <= !group_done;
      if (first_beat) begin
        timing      <= 1'b1;
        since_first <= PERIOD_W'(1);
      end else if (window_end) begin
        timing <= 1'b0;
      end else if (timing) begin
        since_first <= since_first + PERIOD_W'(1);
      end
    end
  end

  // The group's angle sets and tags wait here from its last beat to the end of its window.
  logic                   pending;
  logic [ANGLE_SET_W-1:0] pending_base;
  logic [    GROUP_W-1:0] pending_grp;
  logic                   pending_grp_first;
  logic                   pending_grp_last;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start || cfg.flush) pending <= 1'b0;
    else if (group_done) pending <= 1'b1;
    else if (window_end) pending <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (group_done) begin
      pending_base      <= next_set - ANGLE_SET_W'(last_user);
      pending_grp       <= angle.grp;
      pending_grp_first <= angle.grp_first;
      pending_grp_last  <= angle.grp_last;
    end
  end

  // LAUNCH
  // Column k of the group leaves in frame k. Windows end a whole number of periods apart, so the
  // phase is already 0 when a window end clears it.
  logic                   launching;
  logic [    PHASE_W-1:0] phase;
  logic                   frame_end;
  logic [   STREAM_W-1:0] launch_stream;
  logic [     USER_W-1:0] launch_user;
  logic [   COLUMN_W-1:0] launch_column;
  logic [   LAUNCH_W-1:0] launch_count;
  logic [ANGLE_SET_W-1:0] launch_base;
  logic [    GROUP_W-1:0] launch_grp;
  logic                   launch_grp_first;
  logic                   launch_grp_last;
  logic                   launch_now;
  logic                   stream_last;
  logic                   column_last;
  logic [   COUNT8_W-1:0] user_nc;

  assign frame_end = phase == (wide ? PHASE_W'(FRAME_WIDE - 1) : PHASE_W'(FRAME_NARROW - 1));
  assign launch_now = launching && phase == '0;
  assign stream_last = COUNT8_W'(launch_stream) == cfg.job.k - COUNT8_W'(1);
  assign user_nc = COUNT8_W'(cfg.job.nc[launch_user]);
  assign column_last = COUNT8_W'(launch_column) == user_nc - COUNT8_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush) begin
      launching     <= 1'b0;
      phase         <= '0;
      launch_stream <= '0;
      launch_user   <= '0;
      launch_column <= '0;
      launch_count  <= '0;
    end else if (window_end) begin
      launching     <= pending;
      phase         <= '0;
      launch_stream <= '0;
      launch_user   <= '0;
      launch_column <= '0;
    end else begin
      phase <= frame_end ? '0 : phase + PHASE_W'(1);
      if (launch_now) begin
        launch_count  <= launch_count + LAUNCH_W'(1);
        launch_stream <= launch_stream + STREAM_W'(1);
        if (stream_last) launching <= 1'b0;
        if (column_last) begin
          launch_user   <= launch_user + USER_W'(1);
          launch_column <= '0;
        end else begin
          launch_column <= launch_column + COLUMN_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (window_end) begin
      launch_base      <= pending_base;
      launch_grp       <= pending_grp;
      launch_grp_first <= pending_grp_first;
      launch_grp_last  <= pending_grp_last;
    end
  end

  op_token_t launch_token;

  always_comb begin
    launch_token.valid     = launch_now;
    launch_token.wide      = wide;
    launch_token.step      = '0;
    launch_token.nt        = job_nt;
    launch_token.stages    = user_stages[launch_user];
    launch_token.column    = launch_column;
    launch_token.angle_set = launch_base + ANGLE_SET_W'(launch_user);
    launch_token.launch    = launch_count;
  end

  column_tag_t launch_tag;

  always_comb begin
    launch_tag.grp       = launch_grp;
    launch_tag.grp_first = launch_grp_first;
    launch_tag.grp_last  = launch_grp_last;
    launch_tag.user      = launch_user;
    launch_tag.stream    = launch_stream;
    launch_tag.first     = launch_stream == '0;
    launch_tag.last      = stream_last;
  end

  // OP SCHEDULE
  // history[d] is the column launched d frames ago, counting the one launched at this frame's
  // phase 0 as d = 0 from phase 1 on. Each phase serves one op of one column, so none collide.
  logic [FRAME_WIDE-1:0][STEP_W-1:0] narrow_step;
  logic [FRAME_WIDE-1:0][STEP_W-1:0] wide_step;
  logic [FRAME_WIDE-1:0][ AGE_W-1:0] narrow_age;
  logic [FRAME_WIDE-1:0][ AGE_W-1:0] wide_age;

  for (genvar p = 0; p < FRAME_WIDE; p++) begin : g_schedule
    assign narrow_step[p] = STEP_W'(schedule_step(FRAME_NARROW, p % FRAME_NARROW));
    assign narrow_age[p]  = AGE_W'(schedule_age(FRAME_NARROW, p % FRAME_NARROW));
    assign wide_step[p]   = STEP_W'(schedule_step(FRAME_WIDE, p));
    assign wide_age[p]    = AGE_W'(schedule_age(FRAME_WIDE, p));
  end

  logic      [HISTORY-1:0] history_valid;
  op_token_t               history       [HISTORY];  // valid and step unused
  logic      [ STEP_W-1:0] phase_step;
  logic      [  AGE_W-1:0] phase_age;
  op_token_t               scheduled;
  op_token_t               top_token;
  logic                    top_valid;

  assign phase_step = wide ? wide_step[phase] : narrow_step[phase];
  assign phase_age  = wide ? wide_age[phase] : narrow_age[phase];

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush) history_valid <= '0;
    else if (phase == '0) history_valid <= {history_valid[HISTORY-2:0], launch_now};
  end

  always_ff @(posedge clk) begin
    if (phase == '0) begin
      history[0] <= launch_token;
      for (int d = 1; d < HISTORY; d++) history[d] <= history[d-1];
    end
  end

  always_comb begin
    scheduled = launch_token;
    for (int d = 0; d < HISTORY; d++) begin
      if (phase != '0 && phase_age == AGE_W'(d)) begin
        scheduled       = history[d];
        scheduled.valid = history_valid[d];
        scheduled.step  = phase_step;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush) top_valid <= 1'b0;
    else top_valid <= scheduled.valid;
  end

  always_ff @(posedge clk) begin
    top_token <= scheduled;
  end

  // ARRAY
  // Rows flow from stage 3 down to stage 0. Rows 4..15 of the starting identity are zero.
  op_token_t              stage_token    [STAGES+1];
  cfp_t                   stage_row      [STAGES+1];
  logic      [STAGES-1:0] stage_overflow;

  always_comb begin
    stage_token[STAGES]       = top_token;
    stage_token[STAGES].valid = top_valid;
  end

  assign stage_row[STAGES] = '0;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    czf_givens_pe #(
        .STAGE(s)
    ) u_pe (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (cfg.flush),
        .bank_we   (bank_we),
        .bank_waddr(bank_waddr),
        .bank_wdata(bank_wdata[s]),
        .token_in  (stage_token[s+1]),
        .token_out (stage_token[s]),
        .row_in    (stage_row[s+1]),
        .row_out   (stage_row[s]),
        .overflow  (stage_overflow[s])
    );
  end

  // OUTPUT
  czf_givens_collect u_collect (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (cfg.flush),
      .tag_we   (launch_now),
      .tag_waddr(launch_count),
      .tag_wdata(launch_tag),
      .token    (stage_token[0]),
      .row      (stage_row[0]),
      .vcol     (vcol)
  );

  // FLOAT OVERFLOW
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start) cfg.givens_overflow <= 1'b0;
    else if (|stage_overflow) cfg.givens_overflow <= 1'b1;
  end

endmodule
