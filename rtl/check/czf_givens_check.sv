// Assertions on the angle beats, the op schedule, the column launch and the column output of czf_givens.
module czf_givens_check
  import czf_pkg::*;
  import czf_givens_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job
    input logic                   start,
    input logic                   flush,
    input logic                   wide,
    input logic [   COUNT8_W-1:0] users,
    input logic [   COUNT8_W-1:0] k,
    input logic [ANT_COUNT_W-1:0] nt,
    input logic [   PERIOD_W-1:0] period,
    input logic                   overflow,

    // Angle beats
    input logic                              angle_valid,
    input logic [       1:0]                 angle_lanes,
    input logic [       1:0]                 angle_psi,
    input logic [       1:0][DESC_ROW_W-1:0] angle_row,
    input logic [       1:0][    LANE_W-1:0] angle_col,
    input logic [USER_W-1:0]                 angle_user,

    // Columns out
    input logic                vcol_valid,
    input logic [ GROUP_W-1:0] vcol_grp,
    input logic [  USER_W-1:0] vcol_user,
    input logic [STREAM_W-1:0] vcol_stream,
    input logic                vcol_beat,
    input logic                vcol_first,
    input logic                vcol_last,
    input cfp_t [   NLANE-1:0] vcol_data,

    // Internal
    input logic                user_done,
    input logic                group_done,
    input logic                first_beat,
    input logic                timing,
    input logic                window_end,
    input logic                pending,
    input logic                launching,
    input logic                launch_now,
    input logic                launch_first,
    input logic [LAUNCH_W-1:0] launch_count,
    input logic                op_valid,
    input logic                op_wide,
    input logic [  STEP_W-1:0] op_step,
    input logic [LAUNCH_W-1:0] op_launch
);

  localparam int NARROW_COLUMN_LAT = 97;  // launch of stream 0 to its column on czf_vcol_if
  localparam int WIDE_COLUMN_LAT = NARROW_COLUMN_LAT + STEP_SPACING * (FRAME_WIDE - FRAME_NARROW);
  localparam int COUNT_W = 16;
  localparam int TIME_W = 32;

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

  // ANGLE BEATS
  logic lanes_known;

  assign lanes_known = !$isunknown(angle_lanes);

  a_lanes_known :
  assert property (@(posedge clk) disable iff (!judge) angle_valid |-> lanes_known)
  else $error("czf_givens: unknown angle lanes in a beat");

  a_user_in_job :
  assert property (@(posedge clk) disable iff (!judge) angle_valid |-> COUNT8_W'(angle_user) < users)
  else $error("czf_givens: beat of user %0d in a job of %0d users", angle_user, users);

  // The frame follows from Nt, and czf_jobctl refuses more antennas than the chains.
  a_nt_in_frame :
  assert property (@(posedge clk) disable iff (!judge) angle_valid |-> nt != '0 && nt <= ANT_COUNT_W'(NANT) &&
      wide == (nt > ANT_COUNT_W'(NLANE)))
  else $error("czf_givens: beat of a job of %0d antennas with wide %0d", nt, wide);

  // Rows are those that the descriptor write check lets through. A row at or above Nt is legal
  // and leaves only its own user's weights undefined, so it is not asserted against.
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    logic angle_used;

    assign angle_used = angle_valid && angle_lanes[lane];

    a_phi_row_valid :
    assert property (@(posedge clk) disable iff (!judge) angle_used && !angle_psi[lane] |->
        angle_row[lane] <= DESC_ROW_W'(PHI_MAX_ROW) && DESC_ROW_W'(angle_col[lane]) <= angle_row[lane])
    else $error("czf_givens: phi(%0d, %0d)", angle_row[lane], angle_col[lane]);

    a_psi_row_valid :
    assert property (@(posedge clk) disable iff (!judge) angle_used && angle_psi[lane] |->
        DESC_ROW_W'(angle_col[lane]) < angle_row[lane])
    else $error("czf_givens: psi(%0d, %0d)", angle_row[lane], angle_col[lane]);
  end

  // Users come in order within a group, and every group starts again at user 0.
  logic [USER_W-1:0] next_user;

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) next_user <= '0;
    else if (group_done) next_user <= '0;
    else if (user_done) next_user <= angle_user + USER_W'(1);
  end

  a_user_order :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      cut
  )) angle_valid |-> angle_user == next_user)
  else $error("czf_givens: beat of user %0d, expected user %0d", angle_user, next_user);

  // Groups end at least one period apart, which keeps one group launching at a time.
  logic [COUNT_W-1:0] since_group;
  logic               seen_group;

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      since_group <= '0;
      seen_group  <= 1'b0;
    end else if (group_done) begin
      since_group <= COUNT_W'(1);
      seen_group  <= 1'b1;
    end else if (since_group != '1) begin
      since_group <= since_group + COUNT_W'(1);
    end
  end

  a_group_spacing :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      cut
  )) group_done && seen_group |-> since_group >= COUNT_W'(period))
  else $error("czf_givens: group ended %0d cycles after the previous one", since_group);

  a_period_frames :
  assert property (@(posedge clk) disable iff (!judge) angle_valid |->
      COUNT_W'(period) == COUNT_W'(k) * (wide ? COUNT_W'(FRAME_WIDE) : COUNT_W'(FRAME_NARROW)))
  else $error("czf_givens: period %0d at K %0d and wide %0d", period, k, wide);

  // A group's beats all come within P cycles of its first one, and the next group starts no
  // earlier than the end of that window.
  a_group_in_window :
  assert property (@(posedge clk) disable iff (!judge || $sampled(cut)) window_end |-> pending)
  else $error("czf_givens: group not complete %0d cycles after its first beat", period);

  a_window_closed :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      cut
  )) first_beat |-> !timing || window_end)
  else $error("czf_givens: group started inside the previous group's window");

  a_launch_free :
  assert property (@(posedge clk) disable iff (!judge || $sampled(flush)) window_end |-> !launching)
  else $error("czf_givens: group launch while the previous one was still launching");

  // ANGLE SETS
  // A set is taken at each user's last beat and given back, for the whole group, when the
  // group's last column leaves, which is later than its last read.
  logic [COUNT_W-1:0] sets_live;

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      sets_live <= '0;
    end else begin
      sets_live <= sets_live + COUNT_W'(user_done)
          - ((vcol_valid && vcol_last) ? COUNT_W'(users) : COUNT_W'(0));
    end
  end

  a_angle_sets :
  assert property (@(posedge clk) disable iff (!judge) sets_live <= COUNT_W'(ANGLE_SETS))
  else $error("czf_givens: %0d users' angles held, the store has %0d sets", sets_live, ANGLE_SETS);

  // OP SCHEDULE
  // Op n of a column reaches the top stage 1 + 7n cycles after its launch, each of the F ops in
  // turn. At most one live column has an op due in a cycle, and that op is the one presented.
  logic [  TIME_W-1:0]             now;
  logic [  TIME_W-1:0]             launch_time[LAUNCHES];
  logic [LAUNCHES-1:0]             live;
  logic [LAUNCHES-1:0]             live_wide;
  logic [LAUNCHES-1:0][STEP_W-1:0] next_step;
  logic [LAUNCHES-1:0]             due;
  logic [LAUNCHES-1:0][STEP_W-1:0] due_step;
  logic                            op_last;

  assign op_last = op_step == (op_wide ? STEP_W'(FRAME_WIDE - 1) : STEP_W'(FRAME_NARROW - 1));

  always_comb begin
    for (int l = 0; l < LAUNCHES; l++) begin
      logic [TIME_W-1:0] age;
      age = now - launch_time[l] - TIME_W'(1);
      due[l] = live[l] && (now - launch_time[l]) >= TIME_W'(1) && age % TIME_W'(STEP_SPACING) == '0 &&
          age / TIME_W'(STEP_SPACING) < (live_wide[l] ? TIME_W'(FRAME_WIDE) : TIME_W'(FRAME_NARROW));
      due_step[l] = STEP_W'(age / TIME_W'(STEP_SPACING));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) now <= '0;
    else now <= now + TIME_W'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      live      <= '0;
      next_step <= '0;
    end else begin
      if (op_valid) begin
        next_step[op_launch] <= op_step + STEP_W'(1);
        if (op_last) live[op_launch] <= 1'b0;
      end
      if (launch_now) begin
        live[launch_count]        <= 1'b1;
        live_wide[launch_count]   <= wide;
        launch_time[launch_count] <= now;
        next_step[launch_count]   <= '0;
      end
    end
  end

  a_launch_slot_free :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      cut
  )) launch_now |-> !live[launch_count])
  else $error("czf_givens: launch %0d reused before its ops ended", launch_count);

  a_ops_apart :
  assert property (@(posedge clk) disable iff (!judge || $sampled(cut)) $countones(due) <= 1)
  else $error("czf_givens: ops of %0d columns due in one cycle", $countones(due));

  a_op_when_due :
  assert property (@(posedge clk) disable iff (!judge || $sampled(cut)) op_valid == (due != '0))
  else $error("czf_givens: op presented %0d with %0d columns due", op_valid, $countones(due));

  a_op_in_turn :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      cut
  )) op_valid |-> live[op_launch] && due[op_launch] && op_step == due_step[op_launch] &&
      op_step == next_step[op_launch] && op_wide == live_wide[op_launch])
  else $error("czf_givens: op %0d of launch %0d out of turn", op_step, op_launch);

  // COLUMNS
  a_first_latency_narrow :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      cut
  )) launch_first && !wide |-> ##NARROW_COLUMN_LAT(vcol_valid && vcol_first))
  else $error("czf_givens: stream 0 not %0d cycles after its launch", NARROW_COLUMN_LAT);

  a_first_latency_wide :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      cut
  )) launch_first && wide |-> ##WIDE_COLUMN_LAT(vcol_valid && vcol_first))
  else $error("czf_givens: stream 0 not %0d cycles after its launch", WIDE_COLUMN_LAT);

  logic [WIDE_COLUMN_LAT-1:0] launch_history;
  logic                       first_cause;

  always_ff @(posedge clk) begin
    if (!rst_n) launch_history <= '0;
    else launch_history <= {launch_history[WIDE_COLUMN_LAT-2:0], launch_first};
  end

  assign first_cause = wide ? launch_history[WIDE_COLUMN_LAT-1] : launch_history[NARROW_COLUMN_LAT-1];

  a_first_cause :
  assert property (@(posedge clk) disable iff (!judge) vcol_valid && vcol_first |-> first_cause)
  else $error("czf_givens: stream 0 without a launch in time");

  a_first_stream :
  assert property (@(posedge clk) disable iff (!judge) vcol_valid |-> vcol_first == (vcol_stream == '0 && !vcol_beat))
  else $error("czf_givens: first flag on stream %0d beat %0d", vcol_stream, vcol_beat);

  a_last_stream :
  assert property (@(posedge clk) disable iff (!judge) vcol_valid |->
      vcol_last == (COUNT8_W'(vcol_stream) == k - COUNT8_W'(1) && (vcol_beat || !wide)))
  else $error("czf_givens: last flag on stream %0d beat %0d of %0d", vcol_stream, vcol_beat, k);

  // BEATS
  // At F = 16 a column is beat 0 and then beat 1 of the same stream, at F = 8 beat 0 alone.
  a_beat_one_wide :
  assert property (@(posedge clk) disable iff (!judge) vcol_valid && vcol_beat |-> wide)
  else $error("czf_givens: beat 1 at F = 8");

  a_beat_one_follows :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      flush
  )) vcol_valid && !vcol_beat && wide |=> vcol_valid && vcol_beat && $stable(
      vcol_stream
  ) && $stable(
      vcol_grp
  ) && $stable(
      vcol_user
  ))
  else $error("czf_givens: beat 0 of stream %0d not followed by its beat 1", $past(vcol_stream));

  a_beat_one_after_zero :
  assert property (@(posedge clk) disable iff (!settled[1]) vcol_valid && vcol_beat |-> $past(
      vcol_valid && !vcol_beat
  ))
  else $error("czf_givens: beat 1 of stream %0d without its beat 0", vcol_stream);

  a_column_spacing_narrow :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      flush
  )) vcol_valid && !vcol_last && !wide |->
      ##FRAME_NARROW(vcol_valid && !vcol_beat && COUNT8_W'(vcol_stream) == COUNT8_W'($past(
      vcol_stream, FRAME_NARROW
  )) + COUNT8_W'(1) && vcol_grp == $past(
      vcol_grp, FRAME_NARROW
  )))
  else
    $error(
        "czf_givens: stream after %0d not %0d cycles later",
        $past(
            vcol_stream, FRAME_NARROW
        ),
        FRAME_NARROW
    );

  // The next stream's beat 0 is due one frame after this one's.
  logic                next_due;
  logic [  TIME_W-1:0] next_time;
  logic [STREAM_W-1:0] next_stream;
  logic [ GROUP_W-1:0] next_grp;

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      next_due <= 1'b0;
    end else if (vcol_valid && !vcol_beat && wide && COUNT8_W'(vcol_stream) != k - COUNT8_W'(1)) begin
      next_due    <= 1'b1;
      next_time   <= now + TIME_W'(FRAME_WIDE);
      next_stream <= vcol_stream + STREAM_W'(1);
      next_grp    <= vcol_grp;
    end else if (next_due && now == next_time) begin
      next_due <= 1'b0;
    end
  end

  a_column_spacing_wide :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      cut
  )) next_due && now == next_time |-> vcol_valid && !vcol_beat && vcol_stream == next_stream &&
      vcol_grp == next_grp)
  else
    $error(
        "czf_givens: stream %0d of group %0d not one frame after the stream before",
        next_stream,
        next_grp
    );

  for (genvar a = 0; a < NLANE; a++) begin : g_unused_rows
    a_row_zero :
    assert property (@(posedge clk) disable iff (!judge) vcol_valid &&
        ANT_COUNT_W'({vcol_beat, LANE_W'(a)}) >= nt |-> vcol_data[a] == '0)
    else $error("czf_givens: row %0d of beat %0d not zero at Nt %0d", a, vcol_beat, nt);
  end

  // OVERFLOW
  a_overflow_cleared :
  assert property (@(posedge clk) disable iff (!judge) start |=> !overflow)
  else $error("czf_givens: overflow flag not cleared at job start");

endmodule

bind czf_givens czf_givens_check u_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .start       (cfg.start),
    .flush       (cfg.flush),
    .wide        (cfg.job.wide),
    .users       (cfg.job.users),
    .k           (cfg.job.k),
    .nt          (cfg.job.nt),
    .period      (cfg.job.period),
    .overflow    (cfg.givens_overflow),
    .angle_valid (angle.valid),
    .angle_lanes (angle.angle_valid),
    .angle_psi   (angle.is_psi),
    .angle_row   (angle.row),
    .angle_col   (angle.col),
    .angle_user  (angle.user),
    .vcol_valid  (vcol.valid),
    .vcol_grp    (vcol.grp),
    .vcol_user   (vcol.user),
    .vcol_stream (vcol.stream),
    .vcol_beat   (vcol.beat),
    .vcol_first  (vcol.first),
    .vcol_last   (vcol.last),
    .vcol_data   (vcol.data),
    .user_done   (user_done),
    .group_done  (group_done),
    .first_beat  (first_beat),
    .timing      (timing),
    .window_end  (window_end),
    .pending     (pending),
    .launching   (launching),
    .launch_now  (launch_now),
    .launch_first(launch_now && launch_stream == '0),
    .launch_count(launch_count),
    .op_valid    (top_valid),
    .op_wide     (top_token.wide),
    .op_step     (top_token.step),
    .op_launch   (top_token.launch)
);
