// Assertions on the angle beats, the column launch and the column output of czf_givens.
module czf_givens_check
  import czf_pkg::*;
  import czf_givens_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job
    input logic                   start,
    input logic                   flush,
    input logic [   COUNT8_W-1:0] users,
    input logic [   COUNT8_W-1:0] k,
    input logic [ANT_COUNT_W-1:0] nt,
    input logic [   PERIOD_W-1:0] period,
    input logic                   overflow,

    // Angle beats
    input logic              angle_valid,
    input logic [       1:0] angle_lanes,
    input logic [USER_W-1:0] angle_user,

    // Columns out
    input logic                vcol_valid,
    input logic [ GROUP_W-1:0] vcol_grp,
    input logic [STREAM_W-1:0] vcol_stream,
    input logic                vcol_first,
    input logic                vcol_last,
    input cfp_t [   NLANE-1:0] vcol_data,

    // Internal
    input logic user_done,
    input logic group_done,
    input logic first_beat,
    input logic timing,
    input logic window_end,
    input logic pending,
    input logic launching,
    input logic launch_first
);

  localparam int FIRST_COLUMN_LAT = 97;  // launch of stream 0 to its column on czf_vcol_if
  localparam int COLUMN_SPACING = STEPS;
  localparam int COUNT_W = 16;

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

  // ANGLE BEATS
  logic lanes_known;

  assign lanes_known = !$isunknown(angle_lanes);

  a_lanes_known :
  assert property (@(posedge clk) disable iff (!judge) angle_valid |-> lanes_known)
  else $error("czf_givens: unknown angle lanes in a beat");

  a_user_in_job :
  assert property (@(posedge clk) disable iff (!judge) angle_valid |-> COUNT8_W'(angle_user) < users)
  else $error("czf_givens: beat of user %0d in a job of %0d users", angle_user, users);

  // czf_jobctl refuses a job of more antennas than the lanes.
  a_nt_in_lanes :
  assert property (@(posedge clk) disable iff (!judge) angle_valid |-> nt <= ANT_COUNT_W'(NLANE))
  else $error("czf_givens: beat of a job of %0d antennas", nt);

  // Users come in order within a group, and every group starts again at user 0.
  logic [USER_W-1:0] next_user;

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) next_user <= '0;
    else if (group_done) next_user <= '0;
    else if (user_done) next_user <= angle_user + USER_W'(1);
  end

  a_user_order :
  assert property (@(posedge clk) disable iff (!judge || start || flush) angle_valid |-> angle_user == next_user)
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
  assert property (@(posedge clk) disable iff (!judge || start || flush) group_done && seen_group |-> since_group >= COUNT_W'(period))
  else $error("czf_givens: group ended %0d cycles after the previous one", since_group);

  // A group's beats all come within P cycles of its first one, and the next group starts no
  // earlier than the end of that window.
  a_group_in_window :
  assert property (@(posedge clk) disable iff (!judge || start || flush) window_end |-> pending)
  else $error("czf_givens: group not complete %0d cycles after its first beat", period);

  a_window_closed :
  assert property (@(posedge clk) disable iff (!judge || start || flush) first_beat |-> !timing || window_end)
  else $error("czf_givens: group started inside the previous group's window");

  a_launch_free :
  assert property (@(posedge clk) disable iff (!judge || flush) window_end |-> !launching)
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

  // COLUMNS
  a_first_latency :
  assert property (@(posedge clk) disable iff (!judge || start || flush) launch_first |-> ##FIRST_COLUMN_LAT(vcol_valid && vcol_first))
  else $error("czf_givens: stream 0 not %0d cycles after its launch", FIRST_COLUMN_LAT);

  logic [FIRST_COLUMN_LAT-1:0] launch_history;

  always_ff @(posedge clk) begin
    if (!rst_n) launch_history <= '0;
    else launch_history <= {launch_history[FIRST_COLUMN_LAT-2:0], launch_first};
  end

  a_first_cause :
  assert property (@(posedge clk) disable iff (!judge) vcol_valid && vcol_first |-> launch_history[FIRST_COLUMN_LAT-1])
  else $error("czf_givens: stream 0 without a launch %0d cycles earlier", FIRST_COLUMN_LAT);

  a_first_stream :
  assert property (@(posedge clk) disable iff (!judge) vcol_valid |-> vcol_first == (vcol_stream == '0))
  else $error("czf_givens: first flag on stream %0d", vcol_stream);

  a_last_stream :
  assert property (@(posedge clk) disable iff (!judge) vcol_valid |-> vcol_last == (COUNT8_W'(vcol_stream) == k - COUNT8_W'(1)))
  else $error("czf_givens: last flag on stream %0d of %0d", vcol_stream, k);

  a_column_spacing :
  assert property (@(posedge clk) disable iff (!judge || flush) vcol_valid &&
      !vcol_last |-> ##COLUMN_SPACING(vcol_valid && COUNT8_W'(vcol_stream) == COUNT8_W'($past(
      vcol_stream, COLUMN_SPACING
  )) + COUNT8_W'(1) && vcol_grp == $past(
      vcol_grp, COLUMN_SPACING
  )))
  else
    $error(
        "czf_givens: stream after %0d of group %0d not %0d cycles later",
        $past(
            vcol_stream, COLUMN_SPACING
        ),
        $past(
            vcol_grp, COLUMN_SPACING
        ),
        COLUMN_SPACING
    );

  for (genvar a = 0; a < NLANE; a++) begin : g_unused_rows
    a_row_zero :
    assert property (@(posedge clk) disable iff (!judge) vcol_valid && ANT_COUNT_W'(a) >= nt |-> vcol_data[a] == '0)
    else $error("czf_givens: antenna row %0d not zero at Nt %0d", a, nt);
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
    .users       (cfg.job.users),
    .k           (cfg.job.k),
    .nt          (cfg.job.nt),
    .period      (cfg.job.period),
    .overflow    (cfg.givens_overflow),
    .angle_valid (angle.valid),
    .angle_lanes (angle.angle_valid),
    .angle_user  (angle.user),
    .vcol_valid  (vcol.valid),
    .vcol_grp    (vcol.grp),
    .vcol_stream (vcol.stream),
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
    .launch_first(launch_now && launch_stream == '0)
);
