// Unit testbench of czf_givens against V from the reference model.
module czf_givens_tb;
  import czf_pkg::*;

  // Latency of the architecture notes: stream k of a group leaves P + 98 + 8k cycles after the
  // group's first angle beat at F = 8. At F = 16 stream 0 waits for op 15 of stage 0, eight ops
  // of 7 cycles later than op 7, and beat 1 follows beat 0.
  localparam int NARROW_FRAME = 8;
  localparam int WIDE_FRAME = 16;
  localparam int NARROW_COLUMN_LAT = 98;
  localparam int WIDE_COLUMN_LAT = NARROW_COLUMN_LAT + 7 * (WIDE_FRAME - NARROW_FRAME);
  localparam int MAX_GROUPS_A_JOB = 12;
  localparam int DRAIN_CYCLES = 400;

  // VECTORS
  typedef struct {
    bit is_psi;
    int row;
    int col;
    int index;
  } angle_t;

  class case_c;
    int                nt;
    int                nc;
    bit                paired;  // sent two angles a beat, so the leading two share one
    bit                partial;  // angles left out, so V is undefined and not compared
    angle_t            angles[   $];
    bit     [FP_W-1:0] v_re  [NANT]  [MAX_NC];
    bit     [FP_W-1:0] v_im  [NANT]  [MAX_NC];
  endclass

  case_c cases[$];

  task automatic read_vectors(input string path);
    int     file;
    string  line;
    string  word;
    case_c  current;
    angle_t angle_entry;
    int     row;
    int     col;
    int     re;
    int     im;
    int     fields;

    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, file
    ) > 0) begin
      fields = $sscanf(line, "%s", word);
      if (fields < 1) continue;
      if (word == "case") begin
        current = new();
        void'($sscanf(line, "case %d %d %d", current.nt, current.nc, current.paired));
      end else if (word == "angle") begin
        void'($sscanf(
            line,
            "angle %d %d %d %d",
            angle_entry.is_psi,
            angle_entry.row,
            angle_entry.col,
            angle_entry.index
        ));
        current.angles.push_back(angle_entry);
      end else if (word == "v") begin
        void'($sscanf(line, "v %d %d %h %h", row, col, re, im));
        current.v_re[row][col] = FP_W'(re);
        current.v_im[row][col] = FP_W'(im);
      end else if (word == "end") begin
        cases.push_back(current);
      end
    end
    $fclose(file);
    if (cases.size() == 0) $fatal(1, "no cases in %s", path);
  endtask

  // DUT
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  czf_jobcfg_if cfg ();
  czf_angle_if angle ();
  czf_vcol_if vcol ();

  czf_givens dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg.givens),
      .angle(angle.givens),
      .vcol (vcol.givens)
  );

  // JOBS
  // A job has one Nt and a user list. Group g of user u takes the next unused case of that
  // user's shape, or repeats the user's first case once that shape is used up.
  typedef struct {
    int nt;
    int users;
    int nc[NUSER];
    int first_stream[NUSER];
    int k;
    int groups;
    int group_case[MAX_GROUPS_A_JOB][NUSER];
  } job_plan_t;

  typedef struct {
    int due;         // edge count at which the monitor must see the beat
    int beat;
    bit wide;
    int grp;
    bit grp_first;
    bit grp_last;
    int user;
    int stream;
    int column;
    int nt;
    int case_index;
  } expect_t;

  expect_t expected[$];
  int      passed;
  int      failed;
  int      edges;

  initial begin
    passed = 0;
    failed = 0;
    edges  = 0;
    forever @(posedge clk) edges <= edges + 1;
  end

  function automatic int min_int(input int a, input int b);
    return a < b ? a : b;
  endfunction

  function automatic job_plan_t plan_job(input int nt, ref int pool[$]);
    job_plan_t plan;
    int        limit;
    bit        fresh;
    plan = '{default: 0};
    plan.nt = nt;
    limit = min_int(NSTREAM, nt);

    // users of group 0, taken in pool order where they fit
    for (int i = 0; i < pool.size() && plan.users < NUSER; i++) begin
      if (plan.k + cases[pool[i]].nc <= limit) begin
        plan.nc[plan.users] = cases[pool[i]].nc;
        plan.first_stream[plan.users] = plan.k;
        plan.group_case[0][plan.users] = pool[i];
        plan.k += cases[pool[i]].nc;
        plan.users++;
        pool.delete(i);
        i--;
      end
    end
    plan.groups = 1;

    // later groups while any user still finds a fresh case
    while (plan.groups < MAX_GROUPS_A_JOB) begin
      fresh = 1'b0;
      for (int u = 0; u < plan.users; u++) begin
        plan.group_case[plan.groups][u] = plan.group_case[0][u];
        for (int i = 0; i < pool.size(); i++) begin
          if (cases[pool[i]].nc == plan.nc[u]) begin
            plan.group_case[plan.groups][u] = pool[i];
            pool.delete(i);
            fresh = 1'b1;
            break;
          end
        end
      end
      if (!fresh) break;
      plan.groups++;
    end
    return plan;
  endfunction

  // Every user of one shape, cycling through that shape's cases, for the densest modes.
  function automatic job_plan_t plan_uniform(input int nt, input int nc, input int users,
                                             input int groups);
    job_plan_t plan;
    int        shape_cases[$];
    int        next;
    plan = '{default: 0};
    foreach (cases[i]) if (cases[i].nt == nt && cases[i].nc == nc) shape_cases.push_back(i);
    if (shape_cases.size() == 0) return plan;
    plan.nt = nt;
    plan.users = users;
    plan.k = users * nc;
    plan.groups = groups;
    next = 0;
    for (int u = 0; u < users; u++) begin
      plan.nc[u] = nc;
      plan.first_stream[u] = u * nc;
    end
    for (int g = 0; g < groups; g++) begin
      for (int u = 0; u < users; u++) begin
        plan.group_case[g][u] = shape_cases[next%shape_cases.size()];
        next++;
      end
    end
    return plan;
  endfunction

  // Users of one stream at 16 antennas, the middle one with only its first two angles, so its
  // one beat follows the previous user's last beat and its rows 0..7 give way to the previous
  // user's rows 8..15. The users around it must still get exact columns.
  function automatic job_plan_t plan_partial(input int groups);
    job_plan_t plan;
    int        shape_cases[$];
    case_c     short_case;
    plan = '{default: 0};
    foreach (cases[i]) if (cases[i].nt == NANT && cases[i].nc == 1) shape_cases.push_back(i);
    if (shape_cases.size() < 3) return plan;
    short_case = new();
    short_case.nt = NANT;
    short_case.nc = 1;
    short_case.partial = 1'b1;
    for (int a = 0; a < 2; a++) short_case.angles.push_back(cases[shape_cases[0]].angles[a]);
    cases.push_back(short_case);
    plan.nt = NANT;
    plan.users = 3;
    plan.k = 3;
    plan.groups = groups;
    for (int u = 0; u < plan.users; u++) begin
      plan.nc[u] = 1;
      plan.first_stream[u] = u;
    end
    for (int g = 0; g < groups; g++) begin
      plan.group_case[g][0] = shape_cases[(2*g+1)%shape_cases.size()];
      plan.group_case[g][1] = cases.size() - 1;
      plan.group_case[g][2] = shape_cases[(2*g+2)%shape_cases.size()];
    end
    return plan;
  endfunction

  // BEATS
  typedef struct {
    bit       valid;
    bit [1:0] angle_valid;
    bit [1:0] is_psi;
    int       row[2];
    int       col[2];
    int       index[2];
    int       user;
    bit       user_last;
  } beat_t;

  // The beats of one group, one entry a cycle, idle cycles included. The pattern is drawn once
  // a job, as czf_unpack's timing depends only on the layouts.
  typedef struct {
    int user;
    int angle_count;  // angles in this beat
    bit user_last;
    bit idle;
  } slot_t;

  function automatic int frame_of(input int nt);
    return nt > NLANE ? WIDE_FRAME : NARROW_FRAME;
  endfunction

  // A dense pattern sends two angles in every beat with no idle cycle.
  function automatic void draw_pattern(input job_plan_t plan, input bit dense,
                                       output slot_t pattern[$]);
    int period;
    int budget;
    int angles;
    int taken;
    slot_t slot;
    period = frame_of(plan.nt) * plan.k;
    pattern.delete();
    for (int attempt = dense ? 1 : 0; attempt < 2; attempt++) begin
      pattern.delete();
      for (int u = 0; u < plan.users; u++) begin
        angles = cases[plan.group_case[0][u]].angles.size();
        while (1) begin
          if (attempt == 0 && $urandom_range(3) == 0) begin
            slot = '{user: u, angle_count: 0, user_last: 1'b0, idle: 1'b1};
            pattern.push_back(slot);
          end
          taken = angles >= 2 ? 2 : angles;
          if (attempt == 0 && taken == 2 && $urandom_range(3) == 0) taken = 1;
          angles -= taken;
          slot = '{user: u, angle_count: taken, user_last: 1'b0, idle: 1'b0};
          if (angles == 0) begin
            if (attempt == 0 && $urandom_range(2) == 0) begin
              pattern.push_back(slot);
              slot = '{user: u, angle_count: 0, user_last: 1'b1, idle: 1'b0};
            end else begin
              slot.user_last = 1'b1;
            end
            pattern.push_back(slot);
            break;
          end
          pattern.push_back(slot);
        end
      end
      budget = period;
      if (pattern.size() <= budget) break;
    end
    if (pattern.size() > period) $fatal(1, "angle beats do not fit the group period");
  endfunction

  task automatic drive_idle();
    @(posedge clk);
    angle.valid       <= 1'b0;
    angle.angle_valid <= '0;
    angle.user_last   <= 1'b0;
  endtask

  task automatic run_job(input job_plan_t plan, input int flush_group, input bit dense = 1'b0);
    slot_t                            pattern     [    $];
    int                               period;
    int                               next_angle  [NUSER];
    int                               case_index;
    int                               slot_count;
    int                               skip;
    int                               first_edge;
    expect_t                          entry;
    job_t                             job;
    logic    [1:0]                    lanes_valid;
    logic    [1:0]                    lanes_psi;
    logic    [1:0][    DESC_ROW_W-1:0] lanes_row;
    logic    [1:0][        LANE_W-1:0] lanes_col;
    logic    [1:0][ANGLE_INDEX_W-1:0] lanes_index;
    int                               frame;
    int                               column_lat;

    frame = frame_of(plan.nt);
    column_lat = frame == WIDE_FRAME ? WIDE_COLUMN_LAT : NARROW_COLUMN_LAT;
    period = frame * plan.k;
    draw_pattern(plan, dense, pattern);

    job = '0;
    job.wide = frame == WIDE_FRAME;
    job.nt = ANT_COUNT_W'(plan.nt);
    job.users = COUNT8_W'(plan.users);
    job.k = COUNT8_W'(plan.k);
    job.period = PERIOD_W'(period);
    job.ant_mask = NANT'((1 << plan.nt) - 1);
    for (int u = 0; u < plan.users; u++) begin
      job.nc[u] = 3'(plan.nc[u]);
      job.first_stream[u] = STREAM_W'(plan.first_stream[u]);
    end

    @(posedge clk);
    cfg.start <= 1'b1;
    @(posedge clk);
    cfg.start <= 1'b0;
    cfg.job   <= job;
    repeat (20) drive_idle();

    for (int g = 0; g < plan.groups; g++) begin
      if (g == flush_group) repeat (DRAIN_CYCLES) drive_idle();
      for (int u = 0; u < plan.users; u++) next_angle[u] = 0;
      slot_count = 0;
      first_edge = -1;
      foreach (pattern[p]) begin
        @(posedge clk);
        slot_count++;
        if (first_edge < 0 && !pattern[p].idle) first_edge = edges;
        case_index  = plan.group_case[g][pattern[p].user];
        lanes_valid = '0;
        lanes_psi   = '0;
        lanes_row   = '0;
        lanes_col   = '0;
        lanes_index = '0;
        for (int lane = 0; lane < pattern[p].angle_count; lane++) begin
          angle_t a;
          a = cases[case_index].angles[next_angle[pattern[p].user]];
          next_angle[pattern[p].user]++;
          lanes_valid[lane] = 1'b1;
          lanes_psi[lane]   = a.is_psi;
          lanes_row[lane]   = DESC_ROW_W'(a.row);
          lanes_col[lane]   = LANE_W'(a.col);
          lanes_index[lane] = ANGLE_INDEX_W'(a.index);
        end
        angle.valid       <= !pattern[p].idle;
        angle.user        <= USER_W'(pattern[p].user);
        angle.grp         <= GROUP_W'(g);
        angle.grp_first   <= g == 0;
        angle.grp_last    <= g == plan.groups - 1;
        angle.user_last   <= pattern[p].user_last && !pattern[p].idle;
        angle.angle_valid <= lanes_valid;
        angle.is_psi      <= lanes_psi;
        angle.row         <= lanes_row;
        angle.col         <= lanes_col;
        angle.index       <= lanes_index;
        if (pattern[p].user_last && pattern[p].user == plan.users - 1 && g != flush_group) begin
          for (int u = 0; u < plan.users; u++) begin
            for (int c = 0; c < plan.nc[u]; c++) begin
              for (int b = 0; b < frame / NLANE; b++) begin
                entry.stream = plan.first_stream[u] + c;
                entry.beat = b;
                entry.wide = frame == WIDE_FRAME;
                entry.due = first_edge + 1 + period + column_lat + frame * entry.stream + b;
                entry.grp = g;
                entry.grp_first = g == 0;
                entry.grp_last = g == plan.groups - 1;
                entry.user = u;
                entry.column = c;
                entry.nt = plan.nt;
                entry.case_index = plan.group_case[g][u];
                expected.push_back(entry);
              end
            end
          end
        end
      end

      // A flush right after the last beat catches the group in the array.
      if (g == flush_group) begin
        drive_idle();
        cfg.flush <= 1'b1;
        drive_idle();
        cfg.flush <= 1'b0;
        repeat (DRAIN_CYCLES) drive_idle();
        return;
      end

      // rest of the period, and now and then a skipped slot
      skip = $urandom_range(7) == 0 ? period : 0;
      repeat (period - slot_count + skip) drive_idle();
    end
    repeat (DRAIN_CYCLES) drive_idle();
  endtask

  // MONITOR
  int column_checks;

  initial begin
    column_checks = 0;
    forever begin
      @(posedge clk);
      if (rst_n && vcol.valid) check_column();
    end
  end

  task automatic check_column();
    begin
      expect_t e;
      bit      ok;
      ok = 1'b1;
      if (expected.size() == 0) begin
        $display("ERROR: beat %0d of group %0d stream %0d not expected", vcol.beat, vcol.grp,
                 vcol.stream);
        failed++;
      end else begin
        e = expected.pop_front();
        if (edges != e.due) begin
          $display("ERROR: group %0d stream %0d beat %0d at edge %0d, expected %0d", e.grp,
                   e.stream, e.beat, edges, e.due);
          ok = 1'b0;
        end
        if (vcol.grp != GROUP_W'(e.grp) || vcol.grp_first != e.grp_first
            || vcol.grp_last != e.grp_last || vcol.user != USER_W'(e.user)
            || vcol.stream != STREAM_W'(e.stream) || vcol.beat != 1'(e.beat)
            || vcol.first != (e.stream == 0 && e.beat == 0)
            || vcol.last != (e.stream == 32'(cfg.job.k) - 1 && (e.beat == 1 || !e.wide))) begin
          $display("ERROR: group %0d stream %0d beat %0d: wrong tags", e.grp, e.stream, e.beat);
          ok = 1'b0;
        end
        for (int lane = 0; lane < NLANE && !cases[e.case_index].partial; lane++) begin
          int            r;
          bit [FP_W-1:0] want_re;
          bit [FP_W-1:0] want_im;
          r = NLANE * e.beat + lane;
          want_re = r < e.nt ? cases[e.case_index].v_re[r][e.column] : '0;
          want_im = r < e.nt ? cases[e.case_index].v_im[r][e.column] : '0;
          if (vcol.data[lane].re !== want_re || vcol.data[lane].im !== want_im) begin
            $display(
                "ERROR: group %0d stream %0d (Nt %0d Nc %0d) row %0d: %07h %07h, want %07h %07h",
                e.grp, e.stream, e.nt, cases[e.case_index].nc, r, vcol.data[lane].re,
                vcol.data[lane].im, want_re, want_im);
            ok = 1'b0;
          end
        end
        if (ok) passed++;
        else failed++;
        column_checks++;
      end
    end
  endtask

  // SEQUENCE
  initial begin
    string     path;
    int        seed;
    int        pool [$];
    job_plan_t plan;
    int        jobs;

    if (!$value$plusargs("VECTORS=%s", path)) $fatal(1, "+VECTORS=FILE is required");
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    read_vectors(path);

    cfg.job = '0;
    cfg.start = 1'b0;
    cfg.flush = 1'b0;
    angle.valid = 1'b0;
    angle.angle_valid = '0;
    angle.user_last = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    // A job flushed with its third group in the array must leave nothing behind.
    for (int i = 0; i < cases.size(); i++) if (cases[i].nt == 8) pool.push_back(i);
    plan = plan_job(8, pool);
    if (plan.groups > 3) run_job(plan, 2);
    pool.delete();

    // Densest modes: eight users of one stream, two of four, and one user alone.
    jobs = 0;
    plan = plan_uniform(8, 1, 8, MAX_GROUPS_A_JOB);
    if (plan.users != 0) run_job(plan, MAX_GROUPS_A_JOB + 1);
    plan = plan_uniform(8, 4, 2, MAX_GROUPS_A_JOB);
    if (plan.users != 0) run_job(plan, MAX_GROUPS_A_JOB + 1);
    plan = plan_uniform(8, 1, 1, MAX_GROUPS_A_JOB);
    if (plan.users != 0) run_job(plan, MAX_GROUPS_A_JOB + 1);
    jobs += 3;

    for (int nt = 2; nt <= NLANE; nt++) begin
      for (int i = 0; i < cases.size(); i++) if (cases[i].nt == nt) pool.push_back(i);
      while (pool.size() > 0) begin
        plan = plan_job(nt, pool);
        run_job(plan, MAX_GROUPS_A_JOB + 1);
        jobs++;
      end
    end

    // F = 16: a flush with a group in the array, then the densest modes at 16 antennas, eight
    // users of one stream, two of four, one of four and one of one.
    for (int i = 0; i < cases.size(); i++) if (cases[i].nt == NANT) pool.push_back(i);
    plan = plan_job(NANT, pool);
    if (plan.groups > 3) run_job(plan, 2);
    pool.delete();

    plan = plan_uniform(NANT, 1, 8, MAX_GROUPS_A_JOB);
    if (plan.users != 0) run_job(plan, MAX_GROUPS_A_JOB + 1);
    plan = plan_uniform(NANT, 4, 2, MAX_GROUPS_A_JOB);
    if (plan.users != 0) run_job(plan, MAX_GROUPS_A_JOB + 1);
    plan = plan_uniform(NANT, 4, 1, MAX_GROUPS_A_JOB);
    if (plan.users != 0) run_job(plan, MAX_GROUPS_A_JOB + 1);
    plan = plan_uniform(NANT, 1, 1, MAX_GROUPS_A_JOB);
    if (plan.users != 0) run_job(plan, MAX_GROUPS_A_JOB + 1);
    jobs += 4;

    plan = plan_partial(4);
    if (plan.users != 0) run_job(plan, MAX_GROUPS_A_JOB + 1, 1'b1);
    jobs++;

    // Paired cases alone, two angles a beat, so phi(14, 3) and psi(15, 3) arrive together.
    foreach (cases[i]) begin
      if (cases[i].paired) begin
        pool.push_back(i);
        plan = plan_job(cases[i].nt, pool);
        run_job(plan, MAX_GROUPS_A_JOB + 1, 1'b1);
        pool.delete();
        jobs++;
      end
    end

    for (int nt = NLANE + 1; nt <= NANT; nt++) begin
      for (int i = 0; i < cases.size(); i++) if (cases[i].nt == nt) pool.push_back(i);
      while (pool.size() > 0) begin
        plan = plan_job(nt, pool);
        run_job(plan, MAX_GROUPS_A_JOB + 1);
        jobs++;
      end
    end

    // Back to F = 8 after the wide jobs.
    plan = plan_uniform(NLANE, 1, 8, MAX_GROUPS_A_JOB);
    if (plan.users != 0) run_job(plan, MAX_GROUPS_A_JOB + 1);
    jobs++;

    if (expected.size() != 0) begin
      $display("ERROR: %0d columns never came out", expected.size());
      failed += expected.size();
    end
    if (cfg.givens_overflow !== 1'b0) begin
      $display("ERROR: float overflow flagged");
      failed++;
    end
    $display("%0d jobs, %0d columns compared", jobs, column_checks);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "czf_givens_tb failed");
    $finish;
  end

endmodule
