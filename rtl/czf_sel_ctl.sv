// Step sequencer of the selection: row reads of each step, candidate flags, argmax and result.
module czf_sel_ctl
  import czf_pkg::*;
  import czf_fp_pkg::*;
#(
    parameter int NORM_READ_GAP = 44  // first read of a sample to its second in a normalization
) (
    input logic clk,
    input logic rst_n,

    // Job
    input  logic                            start,
    input  logic                            flush,
    input  logic                            iterate,
    input  logic                            wide,            // F = 16, two reads a row
    input  logic [  CAND_W-1:0]             cands_m1,
    input  logic [SAMPLE_W-1:0]             samples_m1,
    input  logic [  USER_W-1:0]             users_m1,
    input  logic [STREAM_W-1:0]             streams_m1,
    input  logic [   NCAND-1:0][       2:0] nc,
    input  fp_t                             min_metric,
    output logic                            done,
    output logic [COUNT8_W-1:0]             chosen_users,
    output logic [COUNT8_W-1:0]             chosen_streams,
    output logic [   NUSER-1:0][CAND_W-1:0] order,

    // Streams of the candidates
    output logic [SEL_STREAMS-1:0][CAND_W-1:0] stream_cand,
    output logic [SEL_STREAMS-1:0][       1:0] stream_index,
    output logic [SEL_STREAMS-1:0]             stream_last,

    // Row reads
    output logic                    rd_en,
    output logic [SEL_STREAM_W-1:0] rd_stream,
    output logic [    SAMPLE_W-1:0] rd_sample,
    output logic                    rd_beat,
    output logic                    rd_last_sample,
    output logic                    rd_project,
    output logic                    rd_energy,
    output logic                    rd_metric,
    output logic                    rd_e0,
    output logic                    rd_drop,
    output logic                    rd_norm,
    output logic                    rd_scale,

    // Candidate metrics and drop tests
    input  logic              cand_valid,
    input  logic [CAND_W-1:0] cand,
    input  fp_t               cand_metric,
    input  logic              cand_tested,
    input  logic              cand_drop_any,
    input  logic              cand_drop_all,
    input  logic              cand_overflow,
    output logic              overflow,       // of an active candidate's M(c) at an argmax

    input logic floor_event  // a normalization gave q = +0
);

  localparam int STEP_W = 11;  // longest step, 2 S N + 72 at F = 16, is 1,096 cycles
  localparam int ROWS_W = SEL_STREAM_W + 1;

  // At F = 16 a pass drains through both beat sums, of the dot product and of the energy, and the
  // second read of a normalization waits for both.
  localparam int BEAT_SUM_LAT = 1 + FADD_LAT;
  localparam int PASS_BASE_WIDE = SEL_PASS_BASE + 2 * BEAT_SUM_LAT;
  localparam int NORM_READ_GAP_WIDE = NORM_READ_GAP + 2 * BEAT_SUM_LAT;

  // Argmax, in cycles from its start
  localparam int DECIDE = 1;  // after the last compare
  localparam int STOP_TEST = DECIDE + 2;  // after the active set has seen the choice

  typedef enum logic [2:0] {
    STEP_IDLE,
    STEP_LOAD,
    STEP_METRIC,
    STEP_ARGMAX,
    STEP_NORM,
    STEP_PROJECT
  } step_e;

  typedef enum logic [1:0] {
    STOP_NO_ACTIVE  = 2'd0,
    STOP_MIN_METRIC = 2'd1,
    STOP_U_LIMIT    = 2'd2,
    STOP_NONE_LEFT  = 2'd3
  } stop_e;

  function automatic logic [SEL_STREAM_W-1:0] lowest(input logic [SEL_STREAMS-1:0] mask);
    logic [SEL_STREAM_W-1:0] index;
    index = '0;
    for (int g = SEL_STREAMS - 1; g >= 0; g--) begin
      if (mask[g]) index = SEL_STREAM_W'(g);
    end
    return index;
  endfunction

  // The sign of a metric is always clear and its low fraction bits are cut.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [FP_W-2:0] cut(input fp_t value);
    return {value[FP_W-2:SEL_METRIC_CUT], SEL_METRIC_CUT'(0)};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // EVENTS
  // Only the checker and the cover points read these.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [             1:0] stop_reason;  // with done
  logic                    event_floor;
  logic                    event_tie;
  logic                    event_cut_tie;
  logic                    event_drop;
  logic                    event_drop_partial;
  /* verilator lint_on UNUSEDSIGNAL */

  // JOB
  logic [CAND_COUNT_W-1:0] cands;
  logic [      SAMPLE_W:0] samples;
  logic [    COUNT8_W-1:0] user_limit;
  logic [    COUNT8_W-1:0] stream_limit;

  assign cands        = CAND_COUNT_W'(cands_m1) + CAND_COUNT_W'(1);
  assign samples      = (SAMPLE_W + 1)'(samples_m1) + (SAMPLE_W + 1)'(1);
  assign user_limit   = COUNT8_W'(users_m1) + COUNT8_W'(1);
  assign stream_limit = COUNT8_W'(streams_m1) + COUNT8_W'(1);

  // STREAM WALK
  // Global streams are numbered over the candidates in order, one stream a cycle from the start.
  logic                    walking;
  logic [      CAND_W-1:0] walk_cand;
  logic [             1:0] walk_index;
  logic [SEL_STREAM_W-1:0] walk_stream;
  logic [             2:0] walk_nc;
  logic                    walk_last;
  logic [      CAND_W-1:0] cand_first    [NCAND];
  logic [      ROWS_W-1:0] streams_total;

  assign walk_nc   = nc[walk_cand];
  assign walk_last = {1'b0, walk_index} == walk_nc - 3'd1;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      walking <= 1'b0;
    end else if (start) begin
      walking <= 1'b1;
    end else if (walking && (walk_stream == '1 || (walk_last && walk_cand == cands_m1))) begin
      walking <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      walk_cand     <= '0;
      walk_index    <= '0;
      walk_stream   <= '0;
      streams_total <= '0;
    end else if (walking) begin
      stream_cand[walk_stream]  <= walk_cand;
      stream_index[walk_stream] <= walk_index;
      stream_last[walk_stream]  <= walk_last;
      if (walk_index == '0) cand_first[walk_cand] <= walk_stream;
      if (walk_last) begin
        walk_cand  <= walk_cand + CAND_W'(1);
        walk_index <= '0;
      end else begin
        walk_index <= walk_index + 2'd1;
      end
      walk_stream   <= walk_stream + SEL_STREAM_W'(1);
      streams_total <= ROWS_W'(walk_stream) + ROWS_W'(1);
    end
  end

  // CANDIDATE FLAGS
  logic [   NCAND-1:0] chosen;
  logic [   NCAND-1:0] dropped;
  logic [   NCAND-1:0] active;
  fp_t                 metric          [NCAND];
  logic [   NCAND-1:0] metric_overflow;
  logic [COUNT8_W-1:0] users;
  logic [COUNT8_W-1:0] streams;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NCAND; c++) begin
      active[c] <= CAND_COUNT_W'(c) < cands && !chosen[c] && !dropped[c]
          && {1'b0, COUNT8_W'(nc[c])} + {1'b0, streams} <= {1'b0, stream_limit};
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      for (int c = 0; c < NCAND; c++) metric[c] <= FP_ZERO;
      metric_overflow <= '0;
    end else if (cand_valid) begin
      metric[cand]          <= cand_metric;
      metric_overflow[cand] <= cand_overflow;
    end
  end

  // STEPS
  step_e              step;
  logic  [STEP_W-1:0] count;
  logic  [STEP_W-1:0] step_end;
  logic               step_last;
  logic  [STEP_W-1:0] metric_end;
  logic  [STEP_W-1:0] argmax_end;
  logic  [STEP_W-1:0] norm_end;
  logic  [STEP_W-1:0] project_end;
  logic               stop;
  logic  [CAND_W-1:0] star;
  logic  [       2:0] star_nc;
  logic  [CAND_W-1:0] star_first;
  logic  [       1:0] star_index;  // j of the normalization and pass in progress
  logic               star_last;

  assign step_last  = count == step_end;
  assign argmax_end = STEP_W'(cands) + STEP_W'(SEL_ARGMAX_BASE - 1);
  assign norm_end   = (STEP_W'(samples) << wide) + STEP_W'(SEL_NORM_BASE - 1);
  assign star_last  = {1'b0, star_index} == star_nc - 3'd1;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      step     <= STEP_IDLE;
      count    <= '0;
      step_end <= '0;
    end else if (start) begin
      step  <= STEP_LOAD;
      count <= '0;
    end else begin
      unique case (step)
        STEP_LOAD: begin
          // The cycle of iterate is the first of the metric pass.
          if (iterate) begin
            step     <= STEP_METRIC;
            count    <= STEP_W'(1);
            step_end <= metric_end;
          end
        end
        STEP_METRIC, STEP_ARGMAX, STEP_NORM, STEP_PROJECT: begin
          count <= step_last ? '0 : count + STEP_W'(1);
          if (step_last) begin
            unique case (step)
              STEP_METRIC: begin
                step     <= STEP_ARGMAX;
                step_end <= argmax_end;
              end
              STEP_ARGMAX: begin
                step     <= stop ? STEP_IDLE : STEP_NORM;
                step_end <= norm_end;
              end
              STEP_NORM: begin
                step     <= STEP_PROJECT;
                step_end <= project_end;
              end
              default: begin
                step     <= star_last ? STEP_ARGMAX : STEP_NORM;
                step_end <= star_last ? argmax_end : norm_end;
              end
            endcase
          end
        end
        default: ;
      endcase
    end
  end

  // PASS ROWS
  // The streams that a pass reads, and the length of the pass, are kept ready for its start.
  logic [SEL_STREAMS-1:0] metric_mask;
  logic [SEL_STREAMS-1:0] project_mask;
  logic [     ROWS_W-1:0] project_rows;
  logic [     STEP_W-1:0] pass_base_m1;

  assign pass_base_m1 = wide ? STEP_W'(PASS_BASE_WIDE - 1) : STEP_W'(SEL_PASS_BASE - 1);

  always_ff @(posedge clk) begin
    for (int g = 0; g < SEL_STREAMS; g++) begin
      metric_mask[g] <= ROWS_W'(g) < streams_total;
      project_mask[g] <= ROWS_W'(g) < streams_total && (active[stream_cand[g]]
          || (stream_cand[g] == star && stream_index[g] > star_index));
    end
    project_rows <= ROWS_W'($countones(project_mask));
    metric_end   <= (STEP_W'(samples) * STEP_W'(streams_total) << wide) + pass_base_m1;
    project_end  <= (STEP_W'(samples) * STEP_W'(project_rows) << wide) + pass_base_m1;
  end

  // ROW READS
  logic                    load_metric;
  logic                    load_project;
  logic                    iterating;
  logic [ SEL_STREAMS-1:0] load_mask;
  logic [ SEL_STREAMS-1:0] remaining;
  logic [SEL_STREAM_W-1:0] load_first;
  logic [SEL_STREAM_W-1:0] next_stream;
  logic                    row_end;
  logic [      STEP_W-1:0] norm_reads;
  logic [      STEP_W-1:0] norm_gap;
  logic                    norm_first;
  logic                    norm_second;
  logic [      STEP_W-1:0] norm_count;
  logic [    SAMPLE_W-1:0] norm_sample;
  logic                    norm_beat;

  assign load_metric = step == STEP_LOAD && iterate;
  assign load_project = step == STEP_PROJECT && count == '0;
  assign iterating    = (step == STEP_METRIC || step == STEP_PROJECT) && rd_en && !rd_norm && !rd_scale;
  assign load_mask = load_metric ? metric_mask : project_mask;
  assign load_first = lowest(load_mask);
  assign next_stream = lowest(remaining);
  assign row_end = !wide || rd_beat;
  assign norm_reads = STEP_W'(samples) << wide;
  assign norm_gap = wide ? STEP_W'(NORM_READ_GAP_WIDE) : STEP_W'(NORM_READ_GAP);
  assign norm_first = step == STEP_NORM && count < norm_reads;
  assign norm_second = step == STEP_NORM && count >= norm_gap && count < norm_gap + norm_reads;
  assign norm_count = norm_first ? count : count - norm_gap;
  assign norm_sample = SAMPLE_W'(norm_count >> wide);
  assign norm_beat = wide && norm_count[0];

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      rd_en <= 1'b0;
    end else if (load_metric || load_project) begin
      rd_en <= |load_mask;
    end else if (norm_first || norm_second) begin
      rd_en <= 1'b1;
    end else if (iterating && row_end && rd_sample == samples_m1 && remaining == '0) begin
      rd_en <= 1'b0;
    end else if (!iterating) begin
      rd_en <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load_metric || load_project) begin
      remaining      <= load_mask & ~(SEL_STREAMS'(1) << load_first);
      rd_stream      <= load_first;
      rd_sample      <= '0;
      rd_beat        <= 1'b0;
      rd_last_sample <= samples_m1 == '0;
      rd_project     <= load_project;
      rd_energy      <= load_metric || star_last;
      rd_metric      <= load_metric || star_last;
      rd_e0          <= load_metric;
      rd_drop        <= load_project && star_last;
      rd_norm        <= 1'b0;
      rd_scale       <= 1'b0;
    end else if (norm_first || norm_second) begin
      rd_stream      <= star_first + SEL_STREAM_W'(star_index);
      rd_sample      <= norm_sample;
      rd_beat        <= norm_beat;
      rd_last_sample <= norm_sample == samples_m1;
      rd_project     <= 1'b0;
      rd_energy      <= norm_first;
      rd_metric      <= 1'b0;
      rd_e0          <= 1'b0;
      rd_drop        <= 1'b0;
      rd_norm        <= norm_first;
      rd_scale       <= norm_second;
    end else if (iterating) begin
      rd_beat <= wide && !rd_beat;
      if (row_end && rd_sample == samples_m1) begin
        remaining      <= remaining & ~(SEL_STREAMS'(1) << next_stream);
        rd_stream      <= next_stream;
        rd_sample      <= '0;
        rd_last_sample <= samples_m1 == '0;
      end else if (row_end) begin
        rd_sample      <= rd_sample + SAMPLE_W'(1);
        rd_last_sample <= rd_sample + SAMPLE_W'(1) == samples_m1;
      end
    end
  end

  // ARGMAX
  // One candidate a cycle is read and then compared with the best so far, so that a later
  // candidate wins only with a larger truncated metric.
  logic              scan_valid;
  logic [CAND_W-1:0] scan_cand;
  fp_t               scan_metric;
  logic              scan_overflow;
  logic              scan_active;
  logic              best_valid;
  logic [CAND_W-1:0] best;
  fp_t               best_metric;
  logic              chose;
  logic              decide;
  logic              stop_test;

  assign decide    = step == STEP_ARGMAX && count == STEP_W'(cands) + STEP_W'(DECIDE);
  assign stop_test = step == STEP_ARGMAX && count == STEP_W'(cands) + STEP_W'(STOP_TEST);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      scan_valid <= 1'b0;
    end else begin
      scan_valid <= step == STEP_ARGMAX && count < STEP_W'(cands);
    end
  end

  always_ff @(posedge clk) begin
    scan_cand <= CAND_W'(count);
    scan_metric <= metric[CAND_W'(count)];
    scan_overflow <= metric_overflow[CAND_W'(count)];
    scan_active <= active[CAND_W'(count)];
  end

  // Ties are kept against the best so far and forgotten when it is replaced, so that at the
  // decision they are the ties of the chosen best, one event an argmax.
  logic tied;
  logic cut_tied;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      best_valid    <= 1'b0;
      tied          <= 1'b0;
      cut_tied      <= 1'b0;
      event_tie     <= 1'b0;
      event_cut_tie <= 1'b0;
    end else begin
      event_tie     <= decide && best_valid && tied;
      event_cut_tie <= decide && best_valid && cut_tied;
      if (step == STEP_ARGMAX && count == '0) begin
        best_valid <= 1'b0;
        tied       <= 1'b0;
        cut_tied   <= 1'b0;
      end else if (scan_valid && scan_active) begin
        if (!best_valid || cut(scan_metric) > cut(best_metric)) begin
          best_valid <= 1'b1;
          tied       <= 1'b0;
          cut_tied   <= 1'b0;
        end else if (cut(scan_metric) == cut(best_metric)) begin
          tied     <= 1'b1;
          cut_tied <= cut_tied || scan_metric != best_metric;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (scan_valid && scan_active && (!best_valid || cut(scan_metric) > cut(best_metric))) begin
      best        <= scan_cand;
      best_metric <= scan_metric;
    end
  end

  // The model forms M(c) of the active candidates at every argmax, so its overflow counts there.
  always_ff @(posedge clk) begin
    if (!rst_n || start) overflow <= 1'b0;
    else if (scan_valid && scan_active && scan_overflow) overflow <= 1'b1;
  end

  // CHOICE AND STOP
  logic [COUNT8_W-1:0] users_next;

  assign users_next = users + COUNT8_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      chosen      <= '0;
      users       <= '0;
      streams     <= '0;
      order       <= '0;
      chose       <= 1'b0;
      stop        <= 1'b0;
      stop_reason <= STOP_NO_ACTIVE;
      star        <= '0;
      star_nc     <= 3'd1;
      star_first  <= '0;
      star_index  <= '0;
    end else begin
      if (step == STEP_ARGMAX && count == '0) begin
        chose <= 1'b0;
        stop  <= 1'b0;
      end
      if (decide) begin
        if (!best_valid) begin
          stop        <= 1'b1;
          stop_reason <= STOP_NO_ACTIVE;
        end else if (!fp_less(min_metric, {1'b0, cut(best_metric)})) begin
          stop        <= 1'b1;
          stop_reason <= STOP_MIN_METRIC;
        end else begin
          chose                    <= 1'b1;
          chosen[best]             <= 1'b1;
          order[users[USER_W-1:0]] <= best;
          users                    <= users_next;
          streams                  <= streams + COUNT8_W'(nc[best]);
          star                     <= best;
          star_nc                  <= nc[best];
          star_first               <= cand_first[best];
          star_index               <= '0;
        end
      end
      if (stop_test && chose) begin
        if (users == user_limit) begin
          stop        <= 1'b1;
          stop_reason <= STOP_U_LIMIT;
        end else if (active == '0) begin
          stop        <= 1'b1;
          stop_reason <= STOP_NONE_LEFT;
        end
      end
      if (step == STEP_PROJECT && step_last && !star_last) begin
        star_index <= star_index + 2'd1;
      end
    end
  end

  // DROPS
  always_ff @(posedge clk) begin
    if (!rst_n || flush || start) begin
      dropped            <= '0;
      event_drop         <= 1'b0;
      event_drop_partial <= 1'b0;
    end else begin
      event_drop         <= cand_valid && cand_tested && cand_drop_any;
      event_drop_partial <= cand_valid && cand_tested && cand_drop_any && !cand_drop_all;
      if (cand_valid && cand_tested && cand_drop_any) dropped[cand] <= 1'b1;
    end
  end

  // RESULT
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      done        <= 1'b0;
      event_floor <= 1'b0;
    end else begin
      done        <= step == STEP_ARGMAX && count == step_end - STEP_W'(1) && stop;
      event_floor <= floor_event;
    end
  end

  assign chosen_users   = users;
  assign chosen_streams = streams;

endmodule
