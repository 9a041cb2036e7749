// Assertions on the passes, the row store and its beats, the steps and the result of czf_sel.
module czf_sel_check
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job
    input logic                             start,
    input logic                             flush,
    input logic [  CAND_W-1:0]              cands_m1,
    input logic [SAMPLE_W-1:0]              samples_m1,
    input logic [  USER_W-1:0]              users_m1,
    input logic [STREAM_W-1:0]              streams_m1,
    input logic [   NCAND-1:0][        2:0] nc,
    input logic [ NSAMPLE-1:0][GROUP_W-1:0] sample,
    input logic                             overflow,

    // Passes
    input logic                    pass_start,
    input logic [      CAND_W-1:0] pass_first_cand,
    input logic [    COUNT8_W-1:0] pass_cands,
    input logic [SEL_STREAM_W-1:0] pass_first_stream,
    input logic                    pass_stored,
    input logic                    vcol_valid,
    input logic [     GROUP_W-1:0] vcol_grp,
    input logic [    STREAM_W-1:0] vcol_stream,
    input logic                    vcol_beat,
    input logic                    vcol_last,
    input logic                    wide,

    // Iterations and result
    input logic                            iterate,
    input logic                            done,
    input logic [COUNT8_W-1:0]             chosen_users,
    input logic [COUNT8_W-1:0]             chosen_streams,
    input logic [   NUSER-1:0][CAND_W-1:0] order,
    input logic [         1:0]             stop_reason,

    // Row store, by half-row of a beat
    input logic               store_re,
    input logic [SEL_ROW_W:0] store_raddr,
    input logic               store_we,
    input logic [SEL_ROW_W:0] store_waddr,
    input logic               load_we,
    input logic               proj_we,

    // Internal
    input logic [      2:0] step,
    input logic [NCAND-1:0] active,
    input logic [      2:0] star_nc,
    input logic [      1:0] star_index
);

  localparam int PASS_STORED_LAT = 3;  // last sample's last item to pass_stored
  localparam int RUN_W = 12;
  localparam int HALF_ROWS = SEL_ROWS * NBEAT;
  localparam int PASS_BASE_WIDE = SEL_PASS_BASE + 2 * (1 + FADD_LAT);  // and both beat sums

  // Step codes of czf_sel_ctl
  localparam logic [2:0] STEP_IDLE = 3'd0;
  localparam logic [2:0] STEP_LOAD = 3'd1;
  localparam logic [2:0] STEP_METRIC = 3'd2;
  localparam logic [2:0] STEP_ARGMAX = 3'd3;
  localparam logic [2:0] STEP_NORM = 3'd4;
  localparam logic [2:0] STEP_PROJECT = 3'd5;

  // START
  /* verilator lint_off UNUSEDSIGNAL */
  logic       started;
  logic       judge;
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
  // A flush or start acts from the next cycle, so a property that reads only its own cycle and
  // earlier ones holds in the cycle of the pulse and has no cut in its disable condition. Where a
  // pulse of an earlier cycle ends what a property guards, the property names it through the
  // registered flags below. The beat pair of a row read looks one cycle ahead, and a flush in
  // either cycle drops it. That flush is read through $sampled, because a disable condition is
  // otherwise read at its current value, which at the clock edge already belongs to the next cycle.

  // JOB SIZES
  int cands;
  int samples;
  int beats;
  int pass_base;
  int streams_total;
  int first_stream_of_pass;

  always_comb begin
    cands                = int'(cands_m1) + 1;
    samples              = int'(samples_m1) + 1;
    beats                = wide ? NBEAT : 1;
    pass_base            = wide ? PASS_BASE_WIDE : SEL_PASS_BASE;
    streams_total        = 0;
    first_stream_of_pass = 0;
    for (int c = 0; c < NCAND; c++) begin
      if (c < cands) streams_total += int'(nc[c]);
      if (c < int'(pass_first_cand)) first_stream_of_pass += int'(nc[c]);
    end
  end

  // JOB STATE
  // Between a flush or reset and the next start nothing may leave the unit.
  logic in_job;
  logic in_pass;
  logic quiet;
  logic iterating;
  int   done_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_job     <= 1'b0;
      in_pass    <= 1'b0;
      quiet      <= 1'b1;
      iterating  <= 1'b0;
      done_count <= 0;
    end else if (flush) begin
      in_job    <= 1'b0;
      in_pass   <= 1'b0;
      quiet     <= 1'b1;
      iterating <= 1'b0;
    end else begin
      if (start) begin
        in_job     <= 1'b1;
        quiet      <= 1'b0;
        iterating  <= 1'b0;
        done_count <= 0;
      end
      if (pass_start) in_pass <= 1'b1;
      else if (pass_stored) in_pass <= 1'b0;
      if (iterate) iterating <= 1'b1;
      if (done) begin
        iterating  <= 1'b0;
        in_job     <= 1'b0;
        done_count <= done_count + 1;
      end
    end
  end

  a_start_with_pass :
  assert property (@(posedge clk) disable iff (!judge) start |-> pass_start)
  else $error("czf_sel: start without the first pass");

  a_pass_first_stream :
  assert property (@(posedge clk) disable iff (!judge) pass_start |-> (int'(pass_first_stream)
      == first_stream_of_pass && pass_cands >= COUNT8_W'(1) && pass_cands <= COUNT8_W'(NUSER)))
  else
    $error(
        "czf_sel: pass of candidate %0d starts at stream %0d, expected %0d",
        pass_first_cand,
        pass_first_stream,
        first_stream_of_pass
    );

  a_pass_after_stored :
  assert property (@(posedge clk) disable iff (!judge) pass_start && !start |-> $past(pass_stored))
  else $error("czf_sel: a pass starts other than in the cycle after pass_stored");

  a_iterate_after_stored :
  assert property (@(posedge clk) disable iff (!judge) iterate |-> $past(
      pass_stored
  ) && in_job && !in_pass)
  else $error("czf_sel: iterate other than in the cycle after the last pass_stored");

  // A flush, a reset or a start sends the sequencer to a step of its own in the next cycle. These
  // flags are registers, so they go into the antecedents, where every simulator samples them.
  logic [PASS_STORED_LAT:1] abort_before;
  logic                     start_before;
  logic                     abort_recent;

  always_ff @(posedge clk) begin
    abort_before <= {abort_before[PASS_STORED_LAT-1:1], flush || !rst_n};
    start_before <= start;
  end

  assign abort_recent = flush || (abort_before != '0);

  // PASS STORED
  logic last_item;

  assign last_item = vcol_valid && in_pass && vcol_last && vcol_grp == sample[samples_m1];

  a_stored_after_item :
  assert property (@(posedge clk) disable iff (!judge) last_item |-> ##PASS_STORED_LAT
      pass_stored || abort_recent)
  else
    $error("czf_sel: no pass_stored %0d cycles after the last sample's last item", PASS_STORED_LAT);

  a_stored_only_after_item :
  assert property (@(posedge clk) disable iff (!judge) pass_stored |-> $past(
      last_item, PASS_STORED_LAT
  ))
  else $error("czf_sel: pass_stored without the last sample's last item");

  // BEATS OF THE COLUMNS
  // At F = 16 a column is beat 0 and then beat 1 of the same stream and group, in consecutive
  // cycles. At F = 8 no column has a beat 1. Both hold for the whole job, and the frame that the
  // unit takes from them is fixed from the first pass to done.
  int beat0_columns;
  int beat1_columns;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      beat0_columns <= 0;
      beat1_columns <= 0;
    end else if (vcol_valid && in_pass) begin
      if (vcol_beat) beat1_columns <= beat1_columns + 1;
      else beat0_columns <= beat0_columns + 1;
    end
  end

  a_column_beat_order :
  assert property (@(posedge clk) disable iff (!judge) vcol_valid && in_pass && vcol_beat |-> $past(
      vcol_valid && !vcol_beat
  ) && $past(
      vcol_stream
  ) == vcol_stream && $past(
      vcol_grp
  ) == vcol_grp)
  else $error("czf_sel: beat 1 of stream %0d not after its beat 0", vcol_stream);

  a_column_beats_whole :
  assert property (@(posedge clk) disable iff (!judge) iterate |-> (wide ? beat1_columns
      == beat0_columns : beat1_columns == 0))
  else
    $error(
        "czf_sel: %0d columns of beat 0 and %0d of beat 1 at F = %0d",
        beat0_columns,
        beat1_columns,
        wide ? 16 : 8
    );

  a_frame_stable :
  assert property (@(posedge clk) disable iff (!judge) (iterating || iterate) |-> $stable(wide))
  else $error("czf_sel: frame changed in the iterations");

  // ROW STORE
  logic [HALF_ROWS-1:0] written;
  logic                 rows_whole;

  always_ff @(posedge clk) begin
    if (!rst_n || start) written <= '0;
    else if (store_we) written[store_waddr] <= 1'b1;
  end

  always_comb begin
    rows_whole = 1'b1;
    for (int r = 0; r < SEL_ROWS; r++) begin
      if (wide ? written[2*r] != written[2*r+1] : written[2*r+1]) rows_whole = 1'b0;
    end
  end

  a_read_written :
  assert property (@(posedge clk) disable iff (!judge) store_re |-> written[store_raddr])
  else $error("czf_sel: row %0d read before this job wrote it", store_raddr);

  // The store's one write port is shared by the passes and the write-back without arbitration.
  a_one_writer :
  assert property (@(posedge clk) disable iff (!judge) !(load_we && proj_we))
  else $error("czf_sel: pass row and projected row written in one cycle");

  a_no_read_write_collision :
  assert property (@(posedge clk) disable iff (!judge) store_re && store_we |-> store_raddr != store_waddr)
  else $error("czf_sel: row %0d read and written in one cycle", store_raddr);

  // A half-row of beat 1 is written, and read, in the cycle after beat 0 of the same row.
  a_write_beat_order :
  assert property (@(posedge clk) disable iff (!judge) store_we && store_waddr[0] |-> $past(
      store_we && !store_waddr[0]
  ) && $past(
      store_waddr[SEL_ROW_W:1]
  ) == store_waddr[SEL_ROW_W:1])
  else $error("czf_sel: beat 1 of row %0d written other than after its beat 0", store_waddr >> 1);

  a_rows_whole :
  assert property (@(posedge clk) disable iff (!judge) iterate |-> rows_whole)
  else $error("czf_sel: a row stored with one beat only, or with a beat 1 at F = 8");

  a_read_beat_order :
  assert property (@(posedge clk) disable iff (!judge) store_re && store_raddr[0] |-> wide && $past(
      store_re && !store_raddr[0]
  ) && $past(
      store_raddr[SEL_ROW_W:1]
  ) == store_raddr[SEL_ROW_W:1])
  else $error("czf_sel: beat 1 of row %0d read other than after its beat 0", store_raddr >> 1);

  // A flush clears the read enable, so the beat 1 read of the next cycle never comes.
  a_read_beat_pair :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      flush
  )) store_re && !store_raddr[0] && wide |=> store_re && store_raddr[0])
  else $error("czf_sel: beat 0 of a row read without its beat 1");

  a_reads_in_iterations :
  assert property (@(posedge clk) disable iff (!judge) store_re |-> iterating)
  else $error("czf_sel: row read outside the iterations");

  a_nothing_when_quiet :
  assert property (@(posedge clk) disable iff (!judge) quiet |-> !store_we && !store_re
      && !pass_stored && !done)
  else $error("czf_sel: activity after a flush or reset");

  // STEP ORDER AND TIMES
  // The metric pass counts from the cycle of iterate, which the sequencer spends in LOAD.
  logic [      2:0] step_before;
  logic [RUN_W-1:0] run;
  int               reads;
  int               rows_expected;
  int               length_expected;

  always_ff @(posedge clk) begin
    step_before <= step;
    if (!rst_n || step != step_before) run <= RUN_W'(1);
    else run <= run + RUN_W'(1);
  end

  always_ff @(posedge clk) begin
    if (step != STEP_PROJECT) reads <= 0;
    else if (store_re) reads <= reads + 1;
  end

  int active_streams;

  always_comb begin
    active_streams = 0;
    for (int c = 0; c < NCAND; c++) begin
      if (active[c]) active_streams += int'(nc[c]);
    end
  end

  always_ff @(posedge clk) begin
    if (step == STEP_PROJECT && step_before != STEP_PROJECT) begin
      rows_expected <= active_streams + int'(star_nc) - 1 - int'(star_index);
    end
  end

  always_comb begin
    unique case (step_before)
      STEP_METRIC: length_expected = samples * streams_total * beats + pass_base - 1;
      STEP_ARGMAX: length_expected = cands + SEL_ARGMAX_BASE;
      STEP_NORM: length_expected = samples * beats + SEL_NORM_BASE;
      STEP_PROJECT: length_expected = reads + pass_base;
      default: length_expected = 0;
    endcase
  end

  a_step_order :
  assert property (@(posedge clk) disable iff (!judge) step != step_before && !abort_before[1] && !start_before |->
      (step_before == STEP_LOAD && step == STEP_METRIC && $past(
      iterate
  )) || (step_before == STEP_METRIC && step == STEP_ARGMAX) ||
      (step_before == STEP_ARGMAX && (step == STEP_NORM || step == STEP_IDLE)) ||
      (step_before == STEP_NORM && step == STEP_PROJECT) ||
      (step_before == STEP_PROJECT && (step == STEP_NORM || step == STEP_ARGMAX)))
  else $error("czf_sel: step %0d follows step %0d", step, step_before);

  a_step_time :
  assert property (@(posedge clk) disable iff (!judge) step != step_before && !abort_before[1] && !start_before
      && step_before != STEP_LOAD && step_before != STEP_IDLE |-> int'(run) == length_expected)
  else $error("czf_sel: step %0d took %0d cycles, expected %0d", step_before, run, length_expected);

  a_pass_rows :
  assert property (@(posedge clk) disable iff (!judge) !abort_before[1] && !start_before && step_before
      == STEP_PROJECT && step != STEP_PROJECT |-> reads == samples * rows_expected * beats)
  else
    $error(
        "czf_sel: projection pass read %0d half-rows, expected %0d",
        reads,
        samples * rows_expected * beats
    );

  a_done_ends_argmax :
  assert property (@(posedge clk) disable iff (!judge) done |-> step == STEP_ARGMAX ##1 step
      == STEP_IDLE)
  else $error("czf_sel: done other than in the last cycle of an argmax");

  a_argmax_stop_done :
  assert property (@(posedge clk) disable iff (!judge) !abort_before[1] && step == STEP_IDLE && step_before
      == STEP_ARGMAX |-> $past(
      done
  ))
  else $error("czf_sel: the iterations stopped without done");

  a_done_once :
  assert property (@(posedge clk) disable iff (!judge) done |-> done_count == 0 && in_job)
  else $error("czf_sel: done twice in a job, or outside one");

  // RESULT
  a_result_limits :
  assert property (@(posedge clk) disable iff (!judge) done |-> chosen_users <= COUNT8_W'(users_m1)
      + COUNT8_W'(1) && chosen_streams <= COUNT8_W'(streams_m1) + COUNT8_W'(1))
  else $error("czf_sel: %0d users and %0d streams chosen", chosen_users, chosen_streams);

  a_result_order :
  assert property (@(posedge clk) disable iff (!judge) done |-> (
      (order & ~({NUSER * CAND_W{1'b1}} >> (CAND_W * (NUSER - int'(chosen_users))))) == '0))
  else $error("czf_sel: order not zero past the %0d users chosen", chosen_users);

  a_stop_u_limit :
  assert property (@(posedge clk) disable iff (!judge) done && stop_reason == 2'd2 |-> chosen_users
      == COUNT8_W'(users_m1) + COUNT8_W'(1))
  else $error("czf_sel: U_LIMIT stop with %0d users", chosen_users);

  a_overflow_cleared :
  assert property (@(posedge clk) disable iff (!judge) start |=> !overflow)
  else $error("czf_sel: overflow flag not cleared at job start");

endmodule

bind czf_sel czf_sel_check u_check (
    .clk              (clk),
    .rst_n            (rst_n),
    .start            (ctl.start),
    .flush            (ctl.flush),
    .cands_m1         (ctl.job.cands_m1),
    .samples_m1       (ctl.job.samples_m1),
    .users_m1         (ctl.job.users_m1),
    .streams_m1       (ctl.job.streams_m1),
    .nc               (nc),
    .sample           (tab.entries.sample),
    .overflow         (ctl.overflow),
    .pass_start       (ctl.pass_start),
    .pass_first_cand  (ctl.pass_first_cand),
    .pass_cands       (ctl.pass_cands),
    .pass_first_stream(ctl.pass_first_stream),
    .pass_stored      (ctl.pass_stored),
    .vcol_valid       (vcol.valid),
    .vcol_grp         (vcol.grp),
    .vcol_stream      (vcol.stream),
    .vcol_beat        (vcol.beat),
    .vcol_last        (vcol.last),
    .wide             (wide),
    .iterate          (ctl.iterate),
    .done             (ctl.done),
    .chosen_users     (ctl.chosen_users),
    .chosen_streams   (ctl.chosen_streams),
    .order            (ctl.order),
    .stop_reason      (u_ctl.stop_reason),
    .store_re         (rd_en),
    .store_raddr      ({rd_stream, rd_sample, rd_beat}),
    .store_we         (u_rows.we),
    .store_waddr      (u_rows.waddr),
    .load_we          (load_we),
    .proj_we          (proj_we),
    .step             (u_ctl.step),
    .active           (u_ctl.active),
    .star_nc          (u_ctl.star_nc),
    .star_index       (u_ctl.star_index)
);
