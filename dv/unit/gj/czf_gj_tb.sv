// Unit testbench of czf_gj against reference-model vectors.
module czf_gj_tb;
  import czf_pkg::*;

  localparam int MAX_JOB_GROUPS = 48;
  localparam int TIMEOUT_CYCLES = 12_000_000;
  localparam int FRAMES[2] = '{8, 16};

  // CLOCK AND RESET
  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
    end
  end

  // DUT
  czf_jobcfg_if cfg ();
  czf_gmat_if gmat ();
  czf_ginv_if ginv ();

  czf_gj dut (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg.gj),
      .gmat (gmat.gj),
      .ginv (ginv.gj)
  );

  // VECTORS
  typedef struct {
    int                              k;
    bit                              su;
    fp_t                             threshold;
    cfp_t [NSTREAM-1:0][NSTREAM-1:0] g;
    cfp_t [NSTREAM-1:0][NSTREAM-1:0] x;
    bit                              flag;
  } case_t;

  case_t cases[$];

  task automatic read_vectors(input string path);
    int    fd;
    string word;
    int    row;
    int    col;
    int    value;
    fp_t   re;
    fp_t   im;
    case_t current;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        fd, "%s", word
    ) == 1) begin
      case (word)
        "case": begin
          current = '{default: '0};
          void'($fscanf(fd, "%d %d %h", current.k, value, current.threshold));
          current.su = value != 0;
        end
        "g": begin
          void'($fscanf(fd, "%d %d %h %h", row, col, re, im));
          current.g[row][col] = '{re: re, im: im};
        end
        "x": begin
          void'($fscanf(fd, "%d %d %h %h", row, col, re, im));
          current.x[row][col] = '{re: re, im: im};
        end
        "flag": begin
          void'($fscanf(fd, "%d", value));
          current.flag = value != 0;
        end
        "end":   cases.push_back(current);
        default: $fatal(1, "unexpected token %s in %s", word, path);
      endcase
    end
    $fclose(fd);
  endtask

  // DRIVER
  // The job tasks queue one beat a cycle, and this process alone drives the interface.
  typedef struct {
    bit   valid;
    int   case_index;
    int   grp;
    bit   first;
    bit   last_grp;
    int   row;
    int   col;
    bit   last;
    cfp_t data;
  } beat_t;

  typedef struct {
    int              case_index;
    int              grp;
    bit              first;
    bit              last_grp;
    longint unsigned last_cycle;
    int              latency;
  } group_t;

  beat_t  beats       [$];
  group_t sent        [$];
  int     job_latency;

  initial begin
    beat_t beat;
    gmat.valid = 1'b0;
    gmat.last  = 1'b0;
    forever begin
      @(posedge clk);
      if (beats.size() > 0) begin
        beat = beats.pop_front();
        gmat.valid     <= beat.valid;
        gmat.grp       <= GROUP_W'(beat.grp);
        gmat.grp_first <= beat.first;
        gmat.grp_last  <= beat.last_grp;
        gmat.row       <= STREAM_W'(beat.row);
        gmat.col       <= STREAM_W'(beat.col);
        gmat.last      <= beat.valid && beat.last;
        gmat.data      <= beat.data;
        if (beat.valid && beat.last) begin
          sent.push_back('{case_index: beat.case_index, grp: beat.grp, first: beat.first,
                         last_grp: beat.last_grp, last_cycle: 0, latency: job_latency});
        end
      end else begin
        gmat.valid <= 1'b0;
        gmat.last  <= 1'b0;
      end
    end
  end

  task automatic idle_beats(input int count);
    repeat (count) beats.push_back('{valid: 1'b0, default: '0});
  endtask

  task automatic wait_beats();
    while (beats.size() > 0) @(posedge clk);
  endtask

  // Entries of one group in row-major order at random cycles of the rest of its slot, the last
  // entry on the slot's final cycle.
  task automatic queue_group(input int index, input int window, input bit first, input bit last,
                             input int grp);
    case_t c;
    int    entries;
    int    gaps;
    int    count;
    int    pause;
    c = cases[index];
    entries = c.k * (c.k + 1) / 2;
    gaps = window - entries;
    count = 0;
    for (int r = 0; r < c.k; r++) begin
      for (int col = r; col < c.k; col++) begin
        pause = count == entries - 1 ? gaps : $urandom_range(0, gaps);
        gaps -= pause;
        idle_beats(pause);
        beats.push_back('{valid: 1'b1, case_index: index, grp: grp, first: first,
                        last_grp: last, row: r, col: col, last: count == entries - 1,
                        data: c.g[r][col]});
        count++;
      end
    end
  endtask

  // SCOREBOARD
  group_t expected       [$];
  int     passed;
  int     failed;
  bit     case_failed    [int];
  int     group_singular;

  function automatic void fail(input int index, input string what);
    $display("FAIL case %0d: %s", index, what);
    case_failed[index] = 1'b1;
  endfunction

  // A group is expected from the cycle its last entry is on the interface.
  initial begin
    group_t group;
    forever begin
      @(posedge clk);
      if (rst_n && gmat.valid && gmat.last) begin
        group = sent.pop_front();
        group.last_cycle = cycle;
        expected.push_back(group);
      end
    end
  end

  function automatic void check_group_start(input group_t group);
    case_t c;
    c = cases[group.case_index];
    if (cycle - group.last_cycle != longint'(group.latency)) begin
      fail(group.case_index, $sformatf(
           "first X row %0d cycles after the last G entry, expected %0d",
           cycle - group.last_cycle,
           group.latency
           ));
    end
    if (ginv.identity !== (c.su || c.flag)) begin
      fail(group.case_index, $sformatf("identity %0b, expected %0b", ginv.identity, c.su || c.flag
           ));
    end
  endfunction

  function automatic void check_row(input group_t group, input int row);
    case_t c;
    cfp_t  want;
    c = cases[group.case_index];
    if (int'(ginv.row) != row) begin
      fail(group.case_index, $sformatf("row %0d, expected %0d", ginv.row, row));
    end
    if (ginv.last !== (row == c.k - 1)) begin
      fail(group.case_index, $sformatf("last flag %0b at row %0d", ginv.last, row));
    end
    if (int'(ginv.grp) != group.grp || ginv.grp_last !== group.last_grp) begin
      fail(group.case_index, $sformatf(
           "group tag %0d last %0b, expected %0d %0b",
           ginv.grp,
           ginv.grp_last,
           group.grp,
           group.last_grp
           ));
    end
    for (int j = 0; j < NSTREAM; j++) begin
      want = j < c.k ? c.x[row][j] : '0;
      if (ginv.data[j] !== want) begin
        fail(group.case_index, $sformatf(
             "X[%0d][%0d] = %07h %07h, expected %07h %07h",
             row,
             j,
             ginv.data[j].re,
             ginv.data[j].im,
             want.re,
             want.im
             ));
      end
    end
  endfunction

  function automatic void finish_group(input group_t group);
    case_t c;
    c = cases[group.case_index];
    if (group_singular != int'(c.flag)) begin
      fail(group.case_index, $sformatf("%0d singular pulses, expected %0d", group_singular, c.flag
           ));
    end
    if (case_failed.exists(group.case_index)) failed++;
    else passed++;
    case_failed.delete(group.case_index);
  endfunction

  // A flush drops every group in flight, and a row in the flush cycle belongs to them. The
  // singular pulse comes with the first row of its group.
  initial begin
    group_t group;
    int     row;
    bit     in_group;
    in_group = 1'b0;
    row = 0;
    forever begin
      @(posedge clk);
      if (rst_n && cfg.flush) begin
        expected.delete();
        in_group = 1'b0;
      end
      if (rst_n && !cfg.flush && cfg.singular && !(ginv.valid && ginv.row == '0)) begin
        $display("FAIL: singular pulse without a first X row at cycle %0d", cycle);
        failed++;
      end
      if (rst_n && !cfg.flush && ginv.valid) begin
        if (!in_group) begin
          if (expected.size() == 0) begin
            $display("FAIL: X row with no group outstanding at cycle %0d", cycle);
            failed++;
          end else begin
            group = expected.pop_front();
            in_group = 1'b1;
            row = 0;
            group_singular = int'(cfg.singular);
            check_group_start(group);
          end
        end
        if (in_group) begin
          check_row(group, row);
          row++;
          if (ginv.last) begin
            in_group = 1'b0;
            finish_group(group);
          end
        end
      end
    end
  end

  // JOBS
  task automatic start_job(input case_t c, input int frame);
    cfg.job           <= '0;
    cfg.job.k         <= COUNT8_W'(c.k);
    cfg.job.wide      <= frame == 16;
    cfg.job.period    <= PERIOD_W'(frame * c.k);
    cfg.job.su        <= c.su;
    cfg.job.threshold <= c.threshold;
    cfg.start         <= 1'b1;
    @(posedge clk);
    cfg.start <= 1'b0;
    repeat ($urandom_range(2, 20)) @(posedge clk);
  endtask

  // Groups go out one a slot at the full rate, with an empty slot now and then as when the memory
  // is slow. An aborted run is flushed after a random number of groups.
  task automatic run_job(input int indices[$], input bit abort, input int frame);
    case_t c;
    int    period;
    int    entries;
    int    stop_after;
    int    lead;
    c = cases[indices[0]];
    period = frame * c.k;
    entries = c.k * (c.k + 1) / 2;
    // The latency in cycles is that of F = 8 at both frames.
    job_latency = ginv.GINV_LAT_CYCLES + ginv.GINV_LAT_PERIODS * 8 * c.k;
    start_job(c, frame);
    stop_after = abort ? $urandom_range(1, indices.size()) : indices.size();
    for (int n = 0; n < stop_after; n++) begin
      if (n > 0 && $urandom_range(0, 9) == 0) idle_beats(period);
      lead = $urandom_range(0, period - entries);
      idle_beats(lead);
      queue_group(indices[n], period - lead, n == 0, n == indices.size() - 1, n);
    end
    wait_beats();
    if (abort) begin
      repeat ($urandom_range(1, 4 * period)) @(posedge clk);
      cfg.flush <= 1'b1;
      @(posedge clk);
      cfg.flush <= 1'b0;
      repeat (8) @(posedge clk);
      sent.delete();
    end else begin
      repeat (job_latency + period + 16) @(posedge clk);
    end
  endtask

  // MAIN
  initial begin
    string path;
    int    seed;
    int    buckets[string][$];
    string key;
    int    pending[$];
    int    job[$];

    passed = 0;
    failed = 0;
    group_singular = 0;
    job_latency = 0;
    rst_n = 1'b0;
    cfg.job = '0;
    cfg.start = 1'b0;
    cfg.flush = 1'b0;

    if (!$value$plusargs("vectors=%s", path)) path = "build/gj/vectors/gj.txt";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    read_vectors(path);
    $display("%0d cases read from %s", cases.size(), path);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // Cases that share K, SU and the threshold run in one job at the full group rate, once at
    // each frame.
    foreach (cases[n]) begin
      key = $sformatf("%0d_%0d_%07h", cases[n].k, cases[n].su, cases[n].threshold);
      buckets[key].push_back(n);
    end

    foreach (buckets[name]) begin
      pending = buckets[name];
      while (pending.size() > 0) begin
        job.delete();
        repeat ($urandom_range(
            1, MAX_JOB_GROUPS
        )) begin
          if (pending.size() > 0) job.push_back(pending.pop_front());
        end
        foreach (FRAMES[f]) begin
          if ($urandom_range(0, 5) == 0) run_job(job, 1'b1, FRAMES[f]);
          run_job(job, 1'b0, FRAMES[f]);
        end
      end
    end

    repeat (16) @(posedge clk);
    if (expected.size() != 0) begin
      $display("FAIL: %0d groups never left", expected.size());
      failed += expected.size();
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "czf_gj unit test failed");
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $display("FAIL: timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "czf_gj unit test timed out");
  end

endmodule
