// Unit testbench of czf_wprod against reference-model vectors.
module czf_wprod_tb;
  import czf_pkg::*;

  localparam int MAX_CYCLES = 2_000_000;
  localparam int START_GAP = 16;  // cycles from a start to the first X row, at least
  localparam int STORE_LAG = 2;  // X row on the interface to its write into the stores
  localparam int WORD_LAT_CYCLES = 112 + LIMIT_LAT;  // store write to the second half-word, plus 4P
  localparam int WIDE_LAG = FADD_LAT + NANT - NLANE;  // added at F = 16
  localparam int WORD_LAT_PERIODS = 4;
  localparam int H_READ_LAT = 2;
  localparam int LAMBDA_LOAD = 12;  // start to the lambda register's valid, below START_GAP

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
  czf_ginv_if ginv ();
  czf_hrow_if hrow ();
  czf_wwrite_if wwrite ();
  czf_lambda_if row_lambda ();

  czf_wprod dut (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg.wprod),
      .ginv  (ginv.wprod),
      .hrow  (hrow.wprod),
      .lambda(row_lambda.wprod),
      .wwrite(wwrite.wprod)
  );

  // VECTORS
  typedef struct {
    bit                              identity;
    int                              rise;       // first cycle of the flag after the store write
    int                              saturated;
    bit                              limited;
    cfp_t [NSTREAM-1:0][NANT-1:0]    h;
    cfp_t [NSTREAM-1:0][NSTREAM-1:0] x;
    int                              halves;     // half-words read
    bit                              half[2];    // half of each write, in write order
    whalf_t                          data[2];
  } group_t;

  typedef struct {
    int              k;
    int              nt;
    int              frame;             // F, 8 or 16
    logic [NANT-1:0] mask;
    bit              su;
    bit              frobenius;
    bit              mmse;
    bit              limit;
    fp_t             lambda;            // the MMSE scale with the MMSE bit
    fp_t             gain;
    bit              bank;
    int              flush_group;
    int              flush_row;
    fp_t             lambdas[NSTREAM];  // by row
    fp_t             limits[NANT];      // by physical antenna
    int              first;             // index of its first group
    int              count;
  } job_t;

  job_t   jobs  [$];
  group_t groups[$];

  function automatic void push_group(input group_t group, input string path);
    if (group.halves != 2 || group.half[0] == group.half[1])
      $fatal(1, "a group without its two half-words in %s", path);
    groups.push_back(group);
  endfunction

  task automatic read_vectors(input string path);
    int     fd;
    string  word;
    int     row;
    int     col;
    int     value;
    fp_t    re;
    fp_t    im;
    job_t   job;
    group_t group;
    bit     in_group;
    int     mmse;
    int     limit;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    in_group = 1'b0;
    while ($fscanf(
        fd, "%s", word
    ) == 1) begin
      case (word)
        "job": begin
          job = '{default: 0};
          if ($fscanf(
                  fd,
                  "%d %d %h %d %d %h %h %d %d %d %d %d",
                  job.k,
                  job.nt,
                  job.mask,
                  value,
                  row,
                  job.lambda,
                  job.gain,
                  col,
                  job.flush_group,
                  job.flush_row,
                  mmse,
                  limit
              ) != 12)
            $fatal(1, "malformed job line in %s", path);
          job.frame = job.nt > NLANE ? 16 : 8;
          job.su = value != 0;
          job.frobenius = row != 0;
          job.bank = col != 0;
          job.mmse = mmse != 0;
          job.limit = limit != 0;
          job.first = groups.size();
        end
        "lambdas": begin
          for (int r = 0; r < NSTREAM; r++) begin
            if ($fscanf(fd, "%h", job.lambdas[r]) != 1) $fatal(1, "malformed lambdas in %s", path);
          end
        end
        "limits": begin
          for (int p = 0; p < NANT; p++) begin
            if ($fscanf(fd, "%h", job.limits[p]) != 1) $fatal(1, "malformed limits in %s", path);
          end
        end
        "group": begin
          if (in_group) push_group(group, path);
          group = '{default: '0};
          if ($fscanf(fd, "%d %d %d %d", value, group.rise, group.saturated, limit) != 4)
            $fatal(1, "malformed group line in %s", path);
          group.identity = value != 0;
          group.limited = limit != 0;
          in_group = 1'b1;
          job.count++;
        end
        "h": begin
          if ($fscanf(fd, "%d %d %h %h", row, col, re, im) != 4)
            $fatal(1, "malformed h line in %s", path);
          group.h[row][col] = '{re: re, im: im};
        end
        "x": begin
          if ($fscanf(fd, "%d %d %h %h", row, col, re, im) != 4)
            $fatal(1, "malformed x line in %s", path);
          group.x[row][col] = '{re: re, im: im};
        end
        "half": begin
          if (group.halves == 2) $fatal(1, "more than two half-words of a group in %s", path);
          if ($fscanf(fd, "%d %h", value, group.data[group.halves]) != 2)
            $fatal(1, "malformed half line in %s", path);
          group.half[group.halves] = value != 0;
          group.halves++;
        end
        "end": begin
          if (in_group) push_group(group, path);
          in_group = 1'b0;
          jobs.push_back(job);
        end
        default: $fatal(1, "unexpected token %s in %s", word, path);
      endcase
    end
    $fclose(fd);
  endtask

  // SCOREBOARD
  // One half-word write. Beat 1 is the group's second, with its last flag, saturation count and
  // limited flag.
  typedef struct {
    int              index;
    int              job_index;
    int              grp;
    int              beat;
    bit              last;
    bit              bank;
    longint unsigned due;
  } write_t;

  write_t          writes             [$];
  int              passed;
  int              failed;
  int              job_failures;
  bit              checking;
  longint unsigned start_cycle;
  longint          overflow_due;
  bit              overflow_wrong;
  int              words_checked;
  int              wide_words_checked;
  int              words_dropped;
  int              saturating_words;
  int              limited_words;

  function automatic void fail(input string what);
    $display("FAIL cycle %0d: %s", cycle, what);
    failed++;
    job_failures++;
  endfunction

  function automatic void check_write(input write_t expected);
    group_t g;
    bit     half;
    whalf_t data;
    g    = groups[expected.index];
    half = g.half[expected.beat];
    data = g.data[expected.beat];
    if (wwrite.addr !== {half, GROUP_W'(expected.grp)} || wwrite.bank !== expected.bank
        || wwrite.last !== expected.last) begin
      fail($sformatf(
           "job %0d group %0d beat %0d written at half %0b address %0d bank %0b last %0b, expected %0b %0d %0b %0b",
           expected.job_index,
           expected.grp,
           expected.beat,
           wwrite.addr[GROUP_W],
           wwrite.addr[GROUP_W-1:0],
           wwrite.bank,
           wwrite.last,
           half,
           expected.grp,
           expected.bank,
           expected.last
           ));
    end
    for (int p = 0; p < NLANE; p++) begin
      for (int c = 0; c < NSTREAM; c++) begin
        if (wwrite.data[WCOEF_W*(8*p+c)+:WCOEF_W] !== data[WCOEF_W*(8*p+c)+:WCOEF_W]) begin
          fail($sformatf(
               "job %0d group %0d antenna %0d column %0d: %06h, expected %06h",
               expected.job_index,
               expected.grp,
               8 * half + p,
               c,
               wwrite.data[WCOEF_W*(8*p+c)+:WCOEF_W],
               data[WCOEF_W*(8*p+c)+:WCOEF_W]
               ));
        end
      end
    end
    if (expected.beat == 0) begin
      if (cfg.weight_sat_valid !== 1'b0 || cfg.weight_limited !== 1'b0) begin
        fail($sformatf(
             "job %0d group %0d: saturation pulse %0b or limited flag %0b on the first half-word",
             expected.job_index,
             expected.grp,
             cfg.weight_sat_valid,
             cfg.weight_limited
             ));
      end
      return;
    end
    if (cfg.weight_sat_valid !== 1'b1 || int'(cfg.weight_sat) != g.saturated) begin
      fail($sformatf(
           "job %0d group %0d: saturation pulse %0b count %0d, expected 1 and %0d",
           expected.job_index,
           expected.grp,
           cfg.weight_sat_valid,
           cfg.weight_sat,
           g.saturated
           ));
    end
    if (cfg.weight_limited !== g.limited) begin
      fail($sformatf(
           "job %0d group %0d: limited %0b, expected %0b",
           expected.job_index,
           expected.grp,
           cfg.weight_limited,
           g.limited
           ));
    end
    if (g.saturated != 0) saturating_words++;
    if (g.limited) limited_words++;
  endfunction

  // Words, saturation counts, limited flags and the overflow flag, every cycle.
  initial begin
    write_t expected;
    int     failures_before;
    forever begin
      @(posedge clk);
      if (rst_n && checking) begin
        failures_before = failed;
        if (wwrite.valid) begin
          if (writes.size() == 0) begin
            fail($sformatf("half-word written at address %0h with none due", wwrite.addr));
          end else begin
            expected = writes.pop_front();
            if (expected.due != cycle) begin
              fail($sformatf(
                   "job %0d group %0d beat %0d written at cycle %0d, due at %0d",
                   expected.job_index,
                   expected.grp,
                   expected.beat,
                   cycle,
                   expected.due
                   ));
            end
            check_write(expected);
            words_checked++;
            if (jobs[expected.job_index].frame == 16) wide_words_checked++;
            if (failed == failures_before) passed++;
          end
        end else begin
          if (cfg.weight_sat_valid) fail("saturation pulse without a word");
          if (cfg.weight_limited !== 1'b0) fail("limited flag without a word");
          if (writes.size() > 0 && writes[0].due < cycle) begin
            expected = writes.pop_front();
            fail($sformatf(
                 "job %0d group %0d beat %0d never written (due at cycle %0d)",
                 expected.job_index,
                 expected.grp,
                 expected.beat,
                 expected.due
                 ));
          end
        end

        // The flag is low from the cycle after a start until the first overflow is due, and
        // the first wrong cycle of a job is reported.
        if (cycle > start_cycle && !overflow_wrong) begin
          if (overflow_due >= 0 && longint'(cycle) >= overflow_due) begin
            if (cfg.wprod_overflow !== 1'b1) begin
              fail($sformatf("wprod_overflow low, due high from cycle %0d", overflow_due));
              overflow_wrong = 1'b1;
            end
          end else if (cfg.wprod_overflow !== 1'b0) begin
            fail(overflow_due >= 0 ? $sformatf(
                 "wprod_overflow high, due from cycle %0d", overflow_due
                 ) : "wprod_overflow high, no overflow in the job");
            overflow_wrong = 1'b1;
          end
        end
      end
    end
  end

  // H BUFFER
  // czf_gram's skew buffer as czf_wprod sees it: H rows by group, each as two beats of eight
  // antennas, read data two cycles after the read. A read of beat 0 must come with the X row of
  // the same group and row, except in a flush cycle. At F = 16 the K reads of beat 1 must follow
  // in the K cycles after the group's last X row, rows in order.
  typedef struct {
    int              grp;
    int              row;
    longint unsigned due;
  } upper_read_t;

  cfp_t        [ NANT-1:0] h_store    [  MAX_GROUPS] [NSTREAM];
  cfp_t        [NLANE-1:0] h_pipe     [H_READ_LAT-1];
  upper_read_t             upper_reads[           $];

  initial begin
    upper_read_t expected;
    for (int n = 0; n < H_READ_LAT - 1; n++) h_pipe[n] = '0;
    hrow.rd_data = '0;
    forever begin
      @(posedge clk);
      hrow.rd_data <= h_pipe[H_READ_LAT-2];
      for (int n = H_READ_LAT - 2; n > 0; n--) h_pipe[n] = h_pipe[n-1];
      h_pipe[0] = '0;
      if (rst_n && hrow.rd_en) begin
        for (int a = 0; a < NLANE; a++) begin
          h_pipe[0][a] = h_store[hrow.rd_grp][hrow.rd_row][NLANE*hrow.rd_beat+a];
        end
      end
      if (!rst_n || cfg.flush) upper_reads.delete();
      if (rst_n && checking && !cfg.flush) begin
        if ((hrow.rd_en && !hrow.rd_beat) !== ginv.valid) begin
          fail($sformatf(
               "H read %0b of beat %0b with X row valid %0b", hrow.rd_en, hrow.rd_beat, ginv.valid
               ));
        end else if (ginv.valid && (hrow.rd_grp != ginv.grp || hrow.rd_row != ginv.row)) begin
          fail($sformatf(
               "H read of group %0d row %0d with X row of group %0d row %0d",
               hrow.rd_grp,
               hrow.rd_row,
               ginv.grp,
               ginv.row
               ));
        end
        if (upper_reads.size() > 0 && upper_reads[0].due == cycle) begin
          expected = upper_reads.pop_front();
          if (!(hrow.rd_en && hrow.rd_beat) || int'(hrow.rd_grp) != expected.grp
              || int'(hrow.rd_row) != expected.row) begin
            fail($sformatf(
                 "beat 1 of group %0d row %0d not read (read %0b beat %0b group %0d row %0d)",
                 expected.grp,
                 expected.row,
                 hrow.rd_en,
                 hrow.rd_beat,
                 hrow.rd_grp,
                 hrow.rd_row
                 ));
          end
        end else if (hrow.rd_en && hrow.rd_beat) begin
          fail($sformatf("beat 1 of group %0d row %0d read with none due", hrow.rd_grp, hrow.rd_row
               ));
        end
      end
    end
  end

  // LAMBDA REGISTER
  // czf_gram's register as czf_wprod sees it: each row takes its own lambda LAMBDA_LOAD cycles
  // after the start and is valid until the job's last word or a flush. Until then the rows hold
  // the bit inverse of their lambda, so a lambda taken at the start gives wrong words.
  int   lambda_wait;
  job_t lambda_job;

  initial begin
    lambda_wait = 0;
    row_lambda.valid = 1'b0;
    row_lambda.lambda = '0;
    forever begin
      @(posedge clk);
      if (!rst_n || cfg.flush || (wwrite.valid && wwrite.last)) begin
        row_lambda.valid <= 1'b0;
        lambda_wait = 0;
      end else if (cfg.start) begin
        lambda_job = jobs[job_running];
        row_lambda.valid <= 1'b0;
        for (int r = 0; r < NSTREAM; r++) row_lambda.lambda[r] <= ~lambda_job.lambdas[r];
        lambda_wait = LAMBDA_LOAD;
      end else if (lambda_wait > 0) begin
        lambda_wait--;
        if (lambda_wait == 0) begin
          for (int r = 0; r < NSTREAM; r++) row_lambda.lambda[r] <= lambda_job.lambdas[r];
          row_lambda.valid <= 1'b1;
        end
      end
    end
  end

  // DRIVER
  int job_running;

  task automatic idle();
    ginv.valid <= 1'b0;
    ginv.last  <= 1'b0;
    ginv.data  <= '0;
  endtask

  task automatic start_job(input int job_index);
    job_t job;
    job = jobs[job_index];
    job_running = job_index;
    cfg.job           <= '0;
    cfg.job.ant_mask  <= job.mask;
    cfg.job.nt        <= ANT_COUNT_W'(job.nt);
    cfg.job.users     <= COUNT8_W'(1);
    cfg.job.k         <= COUNT8_W'(job.k);
    cfg.job.period    <= PERIOD_W'(job.frame * job.k);
    cfg.job.wide      <= job.frame == 16;
    cfg.job.su        <= job.su;
    cfg.job.frobenius <= job.frobenius;
    cfg.job.mmse      <= job.mmse;
    cfg.job.ngroups   <= NGROUPS_W'(job.count);
    cfg.job.lambda    <= job.lambda;
    cfg.job.threshold <= FP_ONE;
    cfg.job.gain      <= job.gain;
    cfg.job.bank      <= job.bank;
    cfg.job.nc[0]     <= 3'(job.k > MAX_NC ? MAX_NC : job.k);
    cfg.job.limit     <= job.limit;
    for (int p = 0; p < NANT; p++) cfg.job.ant_limit[p] <= job.limits[p];
    cfg.start <= 1'b1;
    @(posedge clk);
    cfg.start <= 1'b0;
    start_cycle = cycle;
    overflow_due = -1;
    overflow_wrong = 1'b0;
  endtask

  // One group's rows on consecutive cycles from the next one, which is row0.
  task automatic send_group(input int job_index, input int n);
    job_t   job;
    group_t g;
    int     index;
    longint row0;
    longint rise;
    int     word_lag;
    int     rise_lag;
    job = jobs[job_index];
    index = job.first + n;
    g = groups[index];
    word_lag = STORE_LAG + WORD_LAT_CYCLES + (job.frame == 16 ? WIDE_LAG : 0)
        + WORD_LAT_PERIODS * job.frame * job.k;
    rise_lag = STORE_LAG + g.rise;
    for (int r = 0; r < job.k; r++) h_store[n][r] = g.h[r];
    row0 = longint'(cycle) + 1;
    for (int r = 0; r < job.k; r++) begin
      ginv.valid    <= 1'b1;
      ginv.grp      <= GROUP_W'(n);
      ginv.grp_last <= n == job.count - 1;
      ginv.row      <= STREAM_W'(r);
      ginv.last     <= r == job.k - 1;
      ginv.identity <= g.identity;
      for (int c = 0; c < NSTREAM; c++) ginv.data[c] <= c < job.k ? g.x[r][c] : '0;
      if (n == job.flush_group && r == job.flush_row) begin
        // The row in the flush cycle is dropped, and so is every group in flight.
        // A word due in the flush cycle itself is still written.
        cfg.flush <= 1'b1;
        @(posedge clk);
        cfg.flush <= 1'b0;
        idle();
        while (writes.size() > 0 && writes[writes.size()-1].due > cycle) begin
          void'(writes.pop_back());
          words_dropped++;
        end

        // An overflow that is not yet on the flag never sets it. The cycle right after the flush
        // is left open by the unit note, so the vectors must avoid it.
        if (overflow_due == longint'(cycle) + 1) begin
          fail("an overflow is due in the cycle after the flush");
        end else if (overflow_due > longint'(cycle)) begin
          overflow_due = -1;
        end
        return;
      end
      @(posedge clk);
    end
    idle();
    if (job.frame == 16) begin
      for (int r = 0; r < job.k; r++) begin
        upper_reads.push_back('{grp: n, row: r, due: row0 + longint'(job.k) + longint'(r)});
      end
    end
    // The half without the last entry goes one cycle ahead of the group's write time.
    writes.push_back('{index: index, job_index: job_index, grp: n, beat: 0, last: 1'b0,
                     bank: job.bank, due: row0 + longint'(word_lag) - 1});
    writes.push_back('{index: index, job_index: job_index, grp: n, beat: 1,
                     last: n == job.count - 1, bank: job.bank, due: row0 + longint'(word_lag)});
    rise = row0 + longint'(rise_lag);
    if (g.rise >= 0 && (overflow_due < 0 || rise < overflow_due)) overflow_due = rise;
  endtask

  // Groups go out one a slot of P cycles, the shortest period, with an empty slot now and then as
  // when czf_jobctl skips one. A job that is flushed skips none, so that the vectors know where
  // the flush falls.
  task automatic run_job(input int job_index);
    job_t   job;
    int     period;
    longint slot;
    job = jobs[job_index];
    period = job.frame * job.k;
    job_failures = 0;
    start_job(job_index);
    repeat (START_GAP + $urandom_range(0, 16)) @(posedge clk);
    slot = longint'(cycle);
    for (int n = 0; n < job.count; n++) begin
      if (n > 0 && job.flush_group < 0 && $urandom_range(0, 7) == 0) slot += longint'(period);
      while (longint'(cycle) < slot) @(posedge clk);
      send_group(job_index, n);
      if (n == job.flush_group) break;
      slot += longint'(period);
    end
    while (writes.size() > 0) @(posedge clk);
    // A flushed job must write nothing more, so wait past its last possible word.
    repeat (job.flush_group >= 0 ? WORD_LAT_CYCLES + WIDE_LAG + WORD_LAT_PERIODS * period + 8 : 4)
      @(posedge clk);
    if (overflow_due >= 0 || job.flush_group >= 0) begin
      if (job_failures == 0) passed++;
    end
  endtask

  // MAIN
  initial begin
    string path;
    int    seed;
    int    overflow_jobs;
    int    limit_jobs;

    passed = 0;
    failed = 0;
    checking = 1'b0;
    start_cycle = 0;
    overflow_due = -1;
    overflow_wrong = 1'b0;
    saturating_words = 0;
    limited_words = 0;
    job_running = 0;
    words_checked = 0;
    wide_words_checked = 0;
    words_dropped = 0;
    rst_n = 1'b0;
    cfg.job = '0;
    cfg.start = 1'b0;
    cfg.flush = 1'b0;
    ginv.grp = '0;
    ginv.grp_last = 1'b0;
    ginv.row = '0;
    ginv.identity = 1'b0;
    idle();

    if (!$value$plusargs("vectors=%s", path)) path = "build/wprod/vectors/wprod.txt";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    read_vectors(path);
    $display("%0d jobs and %0d groups read from %s", jobs.size(), groups.size(), path);
    if (groups.size() == 0) $fatal(1, "no groups in %s", path);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);
    checking = 1'b1;

    overflow_jobs = 0;
    limit_jobs = 0;
    foreach (jobs[n]) begin
      run_job(n);
      if (overflow_due >= 0) overflow_jobs++;
      if (jobs[n].limit) limit_jobs++;
    end

    $display(
        "%0d half-words checked, %0d groups with saturated parts, %0d half-words dropped by flushes",
        words_checked, saturating_words, words_dropped);
    $display("%0d jobs, %0d with an overflow, %0d with the limit bit, %0d limited words",
             jobs.size(), overflow_jobs, limit_jobs, limited_words);
    $display("%0d half-words checked of jobs at F = 16", wide_words_checked);
    if (writes.size() != 0) fail($sformatf("%0d half-words never written", writes.size()));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "czf_wprod unit test failed");
    $finish;
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("FAIL: timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "czf_wprod unit test timed out");
  end

endmodule
