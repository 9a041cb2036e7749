// Unit testbench of czf_sel against the selection rule of the reference model.
module czf_sel_tb;
  import czf_pkg::*;

  localparam int MAX_CYCLES = 4_000_000;
  localparam longint STORE_LAT = 3;  // last item of the last sample group to pass_stored
  localparam int ITEM_GAP = 8;  // items of one group at F = 8, twice that at F = 16
  localparam longint EVENT_SLACK = 4;  // registered events still taken after done or a flush
  localparam longint QUIET_CYCLES = 64;  // watched after an abort in a pass
  localparam int RESET_CYCLES = 4;
  localparam int MAX_MESSAGES = 60;

  localparam int ABORT_NONE = 0;
  localparam int ABORT_FLUSH = 1;
  localparam int ABORT_RESET = 2;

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
  czf_sel_if ctl ();
  czf_seltab_if tab ();
  czf_vcol_if vcol ();
  czf_snr_if snr ();

  czf_sel dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl.sel),
      .tab  (tab.sel),
      .vcol (vcol.sel),
      .snr  (snr.sel)
  );

  // Event signals of the control part
  logic       event_floor;
  logic       event_tie;
  logic       event_cut_tie;
  logic       event_drop;
  logic       event_drop_partial;
  logic [1:0] stop_reason;

  assign event_floor        = dut.u_ctl.event_floor;
  assign event_tie          = dut.u_ctl.event_tie;
  assign event_cut_tie      = dut.u_ctl.event_cut_tie;
  assign event_drop         = dut.u_ctl.event_drop;
  assign event_drop_partial = dut.u_ctl.event_drop_partial;
  assign stop_reason        = dut.u_ctl.stop_reason;

  // VECTORS
  class job_c;
    string kind;
    int cands;
    int samples;
    int u_limit;
    int k_limit;
    bit weighted;  // SNR weighting
    int nt;
    int beats;  // F / 8
    fp_t alpha2;
    fp_t min_metric;
    int abort_kind;
    int abort_pass;  // -1 in the iterations
    int abort_at;  // item of the pass, or cycles from iterate
    int passes;
    int sample[NSAMPLE];
    int nc[NCAND];
    int code[NCAND][MAX_NC];
    int pass_first[MAX_PASSES];
    int pass_cands[MAX_PASSES];
    int pass_stream[MAX_PASSES];
    int pass_streams[MAX_PASSES];
    int col_base;
    int users;
    int streams;
    int order[NUSER];
    bit overflow;
    int stop;
    int cycles;  // iterate to done, plus one
    int events[5];  // floor, tie, cut tie, drop, partial drop
  endclass

  localparam int EV_FLOOR = 0;
  localparam int EV_TIE = 1;
  localparam int EV_CUT_TIE = 2;
  localparam int EV_DROP = 3;
  localparam int EV_PARTIAL = 4;

  function automatic string event_name(input int index);
    case (index)
      EV_FLOOR: return "event_floor";
      EV_TIE: return "event_tie";
      EV_CUT_TIE: return "event_cut_tie";
      EV_DROP: return "event_drop";
      default: return "event_drop_partial";
    endcase
  endfunction

  job_c             jobs   [$];
  cfp_t [NLANE-1:0] columns[$];  // beat 0 of a column, then at F = 16 its beat 1

  task automatic read_vectors(input string path);
    int                fd;
    string             word;
    string             kind;
    job_c              job;
    int                v      [18];
    fp_t               a2;
    fp_t               mm;
    fp_t               re;
    fp_t               im;
    cfp_t  [NLANE-1:0] column;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        fd, "%s", word
    ) == 1) begin
      case (word)
        "job": begin
          job = new();
          if ($fscanf(
                  fd,
                  "%s %d %d %d %d %d %d %h %h %d %d %d %d",
                  kind,
                  v[0],
                  v[1],
                  v[2],
                  v[3],
                  v[4],
                  v[5],
                  a2,
                  mm,
                  v[6],
                  v[7],
                  v[8],
                  v[9]
              ) != 13)
            $fatal(1, "malformed job line in %s", path);
          job.kind = kind;
          job.cands = v[0];
          job.samples = v[1];
          job.u_limit = v[2];
          job.k_limit = v[3];
          job.weighted = v[4] != 0;
          job.nt = v[5];
          job.beats = v[5] > NLANE ? NBEAT : 1;
          job.alpha2 = a2;
          job.min_metric = mm;
          job.abort_kind = v[6];
          job.abort_pass = v[7];
          job.abort_at = v[8];
          job.passes = v[9];
          job.col_base = columns.size();
          if (job.passes < 1 || job.passes > MAX_PASSES || job.samples < 1 || job.nt < 1
              || job.nt > NANT
              || job.samples > NSAMPLE || job.cands < 1 || job.cands > NCAND)
            $fatal(1, "job out of range in %s", path);
        end
        "samples": begin
          for (int i = 0; i < job.samples; i++) begin
            if ($fscanf(fd, "%d", v[0]) != 1) $fatal(1, "malformed samples in %s", path);
            job.sample[i] = v[0];
          end
        end
        "cand": begin
          if ($fscanf(fd, "%d %d %d %d %d %d", v[0], v[1], v[2], v[3], v[4], v[5]) != 6)
            $fatal(1, "malformed cand line in %s", path);
          job.nc[v[0]] = v[1];
          for (int j = 0; j < MAX_NC; j++) job.code[v[0]][j] = v[2+j];
        end
        "pass": begin
          if ($fscanf(fd, "%d %d %d %d", v[0], v[1], v[2], v[3]) != 4)
            $fatal(1, "malformed pass line in %s", path);
          for (int p = 0; p < MAX_PASSES; p++) begin
            if (job.pass_cands[p] == 0) begin
              job.pass_first[p]   = v[0];
              job.pass_cands[p]   = v[1];
              job.pass_stream[p]  = v[2];
              job.pass_streams[p] = v[3];
              break;
            end
          end
        end
        "col": begin
          if ($fscanf(fd, "%d %d", v[0], v[1]) != 2) $fatal(1, "malformed col line in %s", path);
          if (columns.size() != job.col_base + (v[0] * job.samples + v[1]) * job.beats)
            $fatal(1, "column %0d %0d out of order in %s", v[0], v[1], path);
          for (int b = 0; b < job.beats; b++) begin
            for (int a = 0; a < NLANE; a++) begin
              if ($fscanf(fd, "%h %h", re, im) != 2) $fatal(1, "malformed col line in %s", path);
              column[a] = '{re: re, im: im};
            end
            columns.push_back(column);
          end
        end
        "expect": begin
          if ($fscanf(
                  fd,
                  "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
                  v[0],
                  v[1],
                  v[2],
                  v[3],
                  v[4],
                  v[5],
                  v[6],
                  v[7],
                  v[8],
                  v[9],
                  v[10],
                  v[11],
                  v[12],
                  v[13],
                  v[14],
                  v[15],
                  v[16],
                  v[17]
              ) != 18)
            $fatal(1, "malformed expect line in %s", path);
          job.users   = v[0];
          job.streams = v[1];
          for (int u = 0; u < NUSER; u++) job.order[u] = v[2+u];
          job.overflow = v[10] != 0;
          job.stop = v[11];
          job.cycles = v[12];
          for (int e = 0; e < 5; e++) job.events[e] = v[13+e];
        end
        "end": begin
          if (job.pass_cands[job.passes-1] == 0) $fatal(1, "passes missing in %s", path);
          jobs.push_back(job);
        end
        default: $fatal(1, "unexpected token %s in %s", word, path);
      endcase
    end
    $fclose(fd);
  endtask

  // SCOREBOARD
  int passed;
  int failed;
  int job_failures;
  job_c current;
  int current_index;
  longint start_cycle;  // -1 outside a job's passes
  longint iterate_cycle;
  longint done_due;
  longint event_end;  // last cycle of the event window
  longint hold_from;  // results held from this cycle until the next start
  longint stored_due[$];
  int s_last;
  int seen[5];
  int total_seen[5];
  int stops_seen[4];
  int reset_wait;
  int trace_job;  // +trace_job=N prints the control pulses of job N
  bit checking;
  bit overflow_wrong;
  bit hold_wrong;
  logic [COUNT8_W-1:0] held_users;
  logic [COUNT8_W-1:0] held_streams;
  logic [NUSER-1:0][CAND_W-1:0] held_order;

  function automatic void fail(input string what);
    if (failed < MAX_MESSAGES) begin
      $display("FAIL cycle %0d job %0d (%s): %s", cycle, current_index,
               current == null ? "none" : current.kind, what);
    end
    failed++;
    job_failures++;
  endfunction

  function automatic void check_results();
    job_c job;
    int   expected;
    job = current;
    if ($isunknown({ctl.chosen_users, ctl.chosen_streams, ctl.order, ctl.overflow, stop_reason}))
      fail("unknown bits in the results at done");
    if (int'(ctl.chosen_users) != job.users || int'(ctl.chosen_streams) != job.streams) begin
      fail($sformatf(
           "chosen_users %0d chosen_streams %0d, expected %0d and %0d",
           ctl.chosen_users,
           ctl.chosen_streams,
           job.users,
           job.streams
           ));
    end
    for (int u = 0; u < NUSER; u++) begin
      expected = u < job.users ? job.order[u] : 0;
      if (int'(ctl.order[u]) != expected)
        fail($sformatf("order[%0d] %0d, expected %0d", u, ctl.order[u], expected));
    end
    if (ctl.overflow !== job.overflow)
      fail($sformatf("overflow %0b at done, expected %0b", ctl.overflow, job.overflow));
    if (int'(stop_reason) != job.stop)
      fail($sformatf("stop_reason %0d, expected %0d", stop_reason, job.stop));
    if (!$isunknown(stop_reason)) stops_seen[stop_reason]++;
    held_users   = ctl.chosen_users;
    held_streams = ctl.chosen_streams;
    held_order   = ctl.order;
  endfunction

  function automatic void count_event(input int index, input logic pulse);
    if (pulse !== 1'b1) return;
    if (iterate_cycle >= 0 && longint'(cycle) >= iterate_cycle && longint'(cycle) <= event_end)
    begin
      seen[index]++;
      total_seen[index]++;
    end else begin
      fail($sformatf("%s pulses outside the iterations of a job", event_name(index)));
    end
  endfunction

  // pass_stored, done, results, overflow and events, every cycle
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        reset_wait = 2;
      end else if (reset_wait > 0) begin
        reset_wait--;
      end else if (checking) begin
        if (current_index == trace_job) begin
          if (ctl.start || ctl.pass_start || ctl.pass_stored || ctl.iterate || ctl.done || ctl.flush)
            $display(
                "trace cycle %0d: start %0b pass_start %0b pass_stored %0b iterate %0b done %0b flush %0b",
                cycle,
                ctl.start,
                ctl.pass_start,
                ctl.pass_stored,
                ctl.iterate,
                ctl.done,
                ctl.flush
            );
          if (vcol.valid && vcol.last)
            $display("trace cycle %0d: last column of group %0d", cycle, vcol.grp);
        end

        // pass_stored
        if (vcol.valid && vcol.last && !ctl.flush && current != null && int'(vcol.grp) == s_last)
          stored_due.push_back(longint'(cycle) + STORE_LAT);
        if (ctl.pass_stored === 1'b1) begin
          if (stored_due.size() == 0 || stored_due[0] != longint'(cycle)) begin
            fail(stored_due.size() == 0 ? "pass_stored with none due" : $sformatf(
                 "pass_stored, due at cycle %0d", stored_due[0]));
          end
          if (stored_due.size() > 0 && stored_due[0] <= longint'(cycle))
            void'(stored_due.pop_front());
        end else if (stored_due.size() > 0 && stored_due[0] <= longint'(cycle)) begin
          fail($sformatf("no pass_stored at cycle %0d", stored_due[0]));
          void'(stored_due.pop_front());
        end else if (ctl.pass_stored !== 1'b0) begin
          fail("pass_stored unknown");
        end

        // done and the results
        if (ctl.done === 1'b1) begin
          if (done_due != longint'(cycle)) begin
            fail(done_due < 0 ? "done with none due" : $sformatf("done, due at cycle %0d", done_due
                 ));
          end else begin
            check_results();
            hold_from  = longint'(cycle) + 1;
            hold_wrong = 1'b0;
          end
          done_due = -1;
        end else begin
          if (done_due >= 0 && done_due < longint'(cycle)) begin
            fail($sformatf("no done at cycle %0d", done_due));
            done_due = -1;
          end
          if (ctl.done !== 1'b0) fail("done unknown");
        end
        if (hold_from >= 0 && longint'(cycle) >= hold_from && !hold_wrong) begin
          if (ctl.chosen_users !== held_users || ctl.chosen_streams !== held_streams
              || ctl.order !== held_order) begin
            fail("results changed after done, before the next start");
            hold_wrong = 1'b1;
          end
        end

        // nothing is computed in the passes
        if (start_cycle >= 0 && longint'(cycle) > start_cycle && !overflow_wrong
            && ctl.overflow !== 1'b0) begin
          fail("overflow high before the iterations");
          overflow_wrong = 1'b1;
        end

        count_event(EV_FLOOR, event_floor);
        count_event(EV_TIE, event_tie);
        count_event(EV_CUT_TIE, event_cut_tie);
        count_event(EV_DROP, event_drop);
        count_event(EV_PARTIAL, event_drop && event_drop_partial);
        if (event_drop_partial === 1'b1 && event_drop !== 1'b1)
          fail("event_drop_partial without event_drop");
        if (event_cut_tie === 1'b1 && event_tie !== 1'b1) fail("event_cut_tie without event_tie");
      end
    end
  end

  // DRIVER
  longint drive_cycle;  // the cycle that the driver's assignments land in

  function automatic fp_t junk_float();
    return {1'($urandom), 8'($urandom_range(90, 180)), 16'($urandom)};
  endfunction

  // A beat of a column as the front end gives it for a group that is not sampled, zero at and
  // above Nt.
  function automatic logic [NLANE-1:0][2*FP_W-1:0] junk_column(input int nt, input int beat);
    logic [NLANE-1:0][2*FP_W-1:0] column;
    for (int a = 0; a < NLANE; a++) begin
      column[a] = NLANE * beat + a < nt ? {junk_float(), junk_float()} : '0;
    end
    return column;
  endfunction

  // The shared part of the selection table, every field noise.
  task automatic random_table();
    for (int c = 0; c < NCAND; c++) tab.entries.cand[c].nc = 3'($urandom_range(1, MAX_NC));
    for (int i = 0; i < NSAMPLE; i++) tab.entries.sample[i] = GROUP_W'($urandom);
    tab.entries.alpha2 = junk_float();
    tab.entries.min_metric = junk_float();
  endtask

  // Pulses low and every field that is not valid in the cycle filled with noise. The driver
  // assigns one time unit after the edge, so it reads the unit's outputs of the cycle it drives.
  task automatic step();
    @(posedge clk);
    #1;
    drive_cycle = longint'(cycle);
    ctl.start = 1'b0;
    ctl.pass_start = 1'b0;
    ctl.iterate = 1'b0;
    ctl.flush = 1'b0;
    ctl.pass_first_cand = CAND_W'($urandom);
    ctl.pass_cands = COUNT8_W'($urandom);
    ctl.pass_first_stream = SEL_STREAM_W'($urandom);
    vcol.valid = 1'b0;
    vcol.grp = GROUP_W'($urandom);
    vcol.grp_first = 1'($urandom);
    vcol.grp_last = 1'($urandom);
    vcol.user = USER_W'($urandom);
    vcol.stream = STREAM_W'($urandom);
    vcol.beat = 1'($urandom);
    vcol.first = 1'($urandom);
    vcol.last = 1'($urandom);
    vcol.data = junk_column(NANT, int'($urandom_range(0, 1)));
    snr.valid = 1'b0;
    snr.row = STREAM_W'($urandom);
    snr.count = 3'($urandom);
    snr.code = 32'($urandom);
    snr.last = 1'($urandom);
  endtask

  task automatic wait_until(input longint target);
    while (drive_cycle < target) step();
  endtask

  function automatic sel_job_t job_word(input job_c job);
    sel_job_t word;
    word.snr = job.weighted;
    word.streams_m1 = STREAM_W'(job.k_limit - 1);
    word.users_m1 = USER_W'(job.u_limit - 1);
    word.samples_m1 = SAMPLE_W'(job.samples - 1);
    word.cands_m1 = CAND_W'(job.cands - 1);
    return word;
  endfunction

  // The job's candidates, samples and thresholds, noise past them.
  task automatic job_table(input job_c job);
    random_table();
    for (int c = 0; c < job.cands; c++) tab.entries.cand[c].nc = 3'(job.nc[c]);
    for (int i = 0; i < job.samples; i++) tab.entries.sample[i] = GROUP_W'(job.sample[i]);
    tab.entries.alpha2 = job.alpha2;
    tab.entries.min_metric = job.min_metric;
  endtask

  // The flush or reset of an aborted job, in the current cycle. Nothing more is due from it.
  task automatic abort_job(input int kind);
    stored_due.delete();
    done_due = -1;
    start_cycle = -1;
    if (iterate_cycle >= 0) event_end = drive_cycle + EVENT_SLACK;
    if (kind == ABORT_FLUSH) begin
      ctl.flush = 1'b1;
    end else begin
      rst_n = 1'b0;
      repeat (RESET_CYCLES) step();
      rst_n = 1'b1;
      hold_from = -1;
    end
  endtask

  task automatic send_item(input job_c job, input int p, input int grp, input int k, input int user,
                           input int beat);
    int gs;
    int sample_index;
    gs = job.pass_stream[p] + k;
    sample_index = -1;
    for (int i = 0; i < job.samples; i++) if (job.sample[i] == grp) sample_index = i;
    vcol.valid = 1'b1;
    vcol.grp = GROUP_W'(grp);
    vcol.grp_first = grp == 0;
    vcol.grp_last = grp == job.sample[job.samples-1];
    vcol.user = USER_W'(user);
    vcol.stream = STREAM_W'(k);
    vcol.beat = beat == 1;
    vcol.first = k == 0 && beat == 0;
    vcol.last = k == job.pass_streams[p] - 1 && beat == job.beats - 1;
    vcol.data = sample_index >= 0 ?
        columns[job.col_base+(gs*job.samples+sample_index)*job.beats+beat] :
        junk_column(job.nt, beat);
  endtask

  // One pass from its pass_start, driven in the current cycle, to its pass_stored. On return the
  // current cycle is the one after pass_stored.
  task automatic run_pass(input job_c job, input int p, output bit aborted);
    longint pass_cycle;
    longint slot;
    longint last_item;
    int     gap;
    int     period;
    int     span;
    int     item;
    int     user_of    [NSTREAM];
    int     user_stream[  NUSER];
    int     c;
    int     k;

    aborted = 1'b0;
    pass_cycle = drive_cycle;
    gap = ITEM_GAP * job.beats;
    period = gap * job.pass_streams[p];
    k = 0;
    for (int u = 0; u < job.pass_cands[p]; u++) begin
      c = job.pass_first[p] + u;
      user_stream[u] = k;
      for (int j = 0; j < job.nc[c]; j++) user_of[k+j] = u;
      k += job.nc[c];
    end

    ctl.pass_start = 1'b1;
    ctl.pass_first_cand = CAND_W'(job.pass_first[p]);
    ctl.pass_cands = COUNT8_W'(job.pass_cands[p]);
    ctl.pass_first_stream = SEL_STREAM_W'(job.pass_stream[p]);
    if (p == 0) begin
      ctl.start = 1'b1;
      ctl.job = job_word(job);
      start_cycle = drive_cycle;
      hold_from = -1;
    end

    // header step
    slot = pass_cycle + longint'($urandom_range(1, 12));
    if (job.weighted) begin
      for (int u = 0; u < job.pass_cands[p]; u++) begin
        wait_until(slot);
        c = job.pass_first[p] + u;
        snr.valid = 1'b1;
        snr.row = STREAM_W'(user_stream[u]);
        snr.count = 3'(job.nc[c]);
        for (int j = 0; j < MAX_NC; j++) begin
          if (j < job.nc[c]) snr.code[j] = SNR_CODE_W'(job.code[c][j]);
        end
        snr.last = u == job.pass_cands[p] - 1;
        slot += $urandom_range(0, 3) == 0 ? longint'($urandom_range(2, 5)) : 1;
      end
    end

    // groups, now and then a slot skipped, and once in a while the front end's full lead
    slot += $urandom_range(0, 9) == 0 ? longint'(T0) : longint'($urandom_range(2, 40));
    item = 0;
    for (int grp = 0; grp <= job.sample[job.samples-1]; grp++) begin
      if (grp > 0 && $urandom_range(0, 7) == 0) slot += longint'(period);
      for (int kk = 0; kk < job.pass_streams[p]; kk++) begin
        for (int b = 0; b < job.beats; b++) begin
          wait_until(slot + longint'(gap * kk) + longint'(b));
          if (job.abort_kind != ABORT_NONE && job.abort_pass == p && job.abort_at == item) begin
            // The front end is flushed in the same cycle, so its column may still be on the bus.
            if (job.abort_kind == ABORT_FLUSH && $urandom_range(0, 1) == 1)
              send_item(job, p, grp, kk, user_of[kk], b);
            abort_job(job.abort_kind);
            aborted = 1'b1;
            return;
          end
          send_item(job, p, grp, kk, user_of[kk], b);
          item++;
        end
      end
      slot += longint'(period);
    end
    span = gap * (job.pass_streams[p] - 1) + job.beats - 1;
    last_item = slot - longint'(period) + longint'(span);

    // pass_stored, which the monitor times, and the next pass in the cycle after it
    forever begin
      step();
      if (ctl.pass_stored === 1'b1) begin
        step();
        break;
      end
      if (drive_cycle > last_item + STORE_LAT) begin
        abort_job(ABORT_FLUSH);
        aborted = 1'b1;
        return;
      end
    end
  endtask

  task automatic run_job(input int n);
    job_c   job;
    bit     aborted;
    longint quiet_end;

    job = jobs[n];
    current = job;
    current_index = n;
    job_failures = 0;
    for (int e = 0; e < 5; e++) seen[e] = 0;
    s_last = job.sample[job.samples-1];
    iterate_cycle = -1;
    event_end = -1;
    overflow_wrong = 1'b0;

    // the table from the doorbell on
    job_table(job);
    repeat ($urandom_range(2, 10)) step();

    aborted = 1'b0;
    for (int p = 0; p < job.passes && !aborted; p++) run_pass(job, p, aborted);

    if (!aborted) begin
      ctl.iterate = 1'b1;
      iterate_cycle = drive_cycle;
      start_cycle = -1;
      done_due = iterate_cycle + longint'(job.cycles) - 1;
      event_end = done_due + EVENT_SLACK;
      if (job.abort_kind != ABORT_NONE && job.abort_pass < 0) begin
        wait_until(iterate_cycle + longint'(job.abort_at));
        abort_job(job.abort_kind);
        aborted = 1'b1;
      end else begin
        // done, which the monitor times and checks
        forever begin
          step();
          if (ctl.done === 1'b1 || done_due < 0) break;
        end
      end
    end

    // A flushed or reset job must give nothing more, so watch past the time it would have taken.
    if (aborted) begin
      quiet_end = drive_cycle + QUIET_CYCLES;
      if (iterate_cycle >= 0 && iterate_cycle + longint'(job.cycles) + 16 > quiet_end)
        quiet_end = iterate_cycle + longint'(job.cycles) + 16;
      wait_until(quiet_end);
    end else begin
      wait_until(drive_cycle + EVENT_SLACK + 1);
    end

    // events where the model has them, and none where it has none
    if (!aborted) begin
      for (int e = 0; e < 5; e++) begin
        if (job.events[e] > 0 && seen[e] == 0) begin
          fail($sformatf("%s never pulses, the model has %0d", event_name(e), job.events[e]));
        end else if (job.events[e] == 0 && seen[e] > 0) begin
          fail($sformatf("%s pulses %0d times, the model has none", event_name(e), seen[e]));
        end
      end
    end
    iterate_cycle = -1;
    event_end = -1;

    // the table and the job word change once the result is pushed
    random_table();
    ctl.job = $bits(sel_job_t)'($urandom);
    repeat ($urandom_range(1, 12)) step();
    if (job_failures == 0) passed++;
  endtask

  // MAIN
  initial begin
    string path;
    int    seed;
    int    aborts;

    passed = 0;
    failed = 0;
    checking = 1'b0;
    current = null;
    current_index = -1;
    start_cycle = -1;
    iterate_cycle = -1;
    done_due = -1;
    event_end = -1;
    hold_from = -1;
    reset_wait = 0;
    for (int e = 0; e < 5; e++) total_seen[e] = 0;
    for (int s = 0; s < 4; s++) stops_seen[s] = 0;
    rst_n = 1'b0;
    ctl.job = '0;
    tab.entries = '0;
    drive_cycle = 0;

    if (!$value$plusargs("vectors=%s", path)) path = "build/sel/vectors/sel.txt";
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("trace_job=%d", trace_job)) trace_job = -1;
    read_vectors(path);
    $display("%0d jobs and %0d columns read from %s", jobs.size(), columns.size(), path);
    if (jobs.size() == 0) $fatal(1, "no jobs in %s", path);

    repeat (4) step();
    rst_n = 1'b1;
    repeat (4) step();
    checking = 1'b1;

    aborts   = 0;
    foreach (jobs[n]) begin
      run_job(n);
      if (jobs[n].abort_kind != ABORT_NONE) aborts++;
    end
    current = null;

    $display("%0d jobs, %0d of them flushed or reset, in %0d cycles", jobs.size(), aborts, cycle);
    $display(
        "stop reasons seen at done: %0d none active, %0d metric, %0d users, %0d after a choice",
        stops_seen[0], stops_seen[1], stops_seen[2], stops_seen[3]);
    $display("event pulses: %0d floor, %0d tie, %0d cut tie, %0d drop, %0d partial drop",
             total_seen[EV_FLOOR], total_seen[EV_TIE], total_seen[EV_CUT_TIE], total_seen[EV_DROP],
             total_seen[EV_PARTIAL]);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "czf_sel unit test failed");
    $finish;
  end

  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("FAIL: timeout");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "czf_sel unit test timed out");
  end

endmodule
