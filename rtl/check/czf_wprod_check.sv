// Assertions on the czf_wprod handshakes, group records, stores, limit step and half-word writes.
module czf_wprod_check
  import czf_pkg::*;
#(
    parameter  int STORE_DEPTH     = 64,
    parameter  int COLUMN_SLOTS    = 4,
    parameter  int W_ROWS          = 64,
    parameter  int DELAY_DEPTH     = 256,
    parameter  int RECORDS         = 32,
    parameter  int WORD_WRITE      = 112 + LIMIT_LAT,
    parameter  int WORD_WRITE_WIDE = WORD_WRITE + FADD_LAT + NANT - NLANE,
    parameter  int X_READ_LAG      = 12,
    parameter  int X_READ_LAG_WIDE = X_READ_LAG + FADD_LAT,
    parameter  int E_DEPTH         = 256,
    parameter  int SCALE_DEPTH     = 16,
    localparam int WORD_PARTS      = 2 * NANT * NSTREAM
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        clear,
    input logic                                        start,
    input logic   [           COUNT8_W-1:0]            k,
    input logic   [        ANT_COUNT_W-1:0]            nt,
    input logic                                        wide,
    input logic   [           PERIOD_W-1:0]            period,
    input logic                                        bank,
    input logic   [               NANT-1:0]            ant_mask,
    // X rows and H reads
    input logic                                        ginv_valid,
    input logic                                        flush,
    input logic   [           STREAM_W-1:0]            ginv_row,
    input logic                                        ginv_last,
    input logic   [            GROUP_W-1:0]            ginv_grp,
    input logic                                        hrow_rd_en,
    input logic                                        hrow_rd_beat,
    input logic   [           STREAM_W-1:0]            hrow_rd_row,
    // Records and stages
    input logic                                        record_new,
    input logic   [            RECORDS-1:0]            record_valid,
    input logic   [    $clog2(RECORDS)-1:0]            record_write,
    input logic                                        w_start,
    input logic                                        w_busy,
    input logic                                        resid_start,
    input logic                                        resid_busy,
    input logic                                        fix_start,
    input logic                                        fix_busy,
    input logic                                        w_done,
    input logic                                        resid_done,
    input logic                                        w_first,
    input logic                                        e_first,
    input logic                                        w_row_write,
    input logic                                        w_row_free,
    input logic                                        fix_done,
    input logic   [$clog2(DELAY_DEPTH)-1:0]            scale_delay,
    // Row lambda, taken by the residual
    input logic                                        lambda_use,
    input logic                                        lambda_valid,
    // Limit step
    input logic                                        limit,
    input fp_t    [               NANT-1:0]            ant_limit,
    input logic   [               NANT-1:0][ANT_W-1:0] antenna,
    input logic                                        recip_issue,
    input logic   [              ANT_W-1:0]            recip_issue_ant,
    input fp_t                                         recip_operand,
    input logic                                        recip_write,
    input logic   [              ANT_W-1:0]            recip_write_ant,
    input fp_t    [               NANT-1:0]            reciprocals,
    input logic                                        recip_valid,
    input logic                                        recip_use,
    input logic                                        ratio_valid,
    input logic   [              ANT_W-1:0]            ratio_row,
    input fp_t                                         ratio_recip,
    input logic                                        power_write,
    input logic   [              ANT_W-1:0]            power_row,
    input logic   [           STREAM_W-1:0]            power_col,
    input logic   [    $clog2(E_DEPTH)-1:0]            power_pointer,
    input logic                                        row_load,
    input logic                                        row_active,
    input logic   [              ANT_W-1:0]            row_count,
    input logic                                        issue_active,
    input logic   [           STREAM_W-1:0]            issue_count,
    input logic   [    $clog2(E_DEPTH)-1:0]            power_base,
    input logic   [    $clog2(E_DEPTH)-1:0]            group_entries,
    input logic                                        s_write,
    input logic                                        q_write,
    input logic   [$clog2(SCALE_DEPTH)-1:0]            group_scales,
    // Words
    input logic                                        wwrite_valid,
    input logic                                        wwrite_last,
    input logic                                        wwrite_bank,
    input logic   [              GROUP_W:0]            wwrite_addr,       // {half, group}
    input whalf_t                                      wwrite_data,
    input logic                                        weight_sat_valid,
    input logic   [         WORD_SAT_W-1:0]            weight_sat,
    input logic                                        weight_limited,
    input logic                                        overflow
);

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

  default clocking cb @(posedge clk);
  endclocking

  // A start or flush (clear) drops every attempt that has one of its cycles. It is read through
  // $sampled, because a disable condition is otherwise read at its current value, which at
  // the clock edge already belongs to the next cycle.
  default disable iff (!judge || $sampled(
      clear
  ));

  // JOB
  // The frame is 16 exactly when the mask has more antennas than the lanes.
  a_frame_of_mask :
  assert property (ginv_valid |-> $isunknown(
      ant_mask
  ) || wide == (popcount_ant(
      ant_mask
  ) > ANT_COUNT_W'(NLANE)));

  // X ROWS
  a_row_range :
  assert property (ginv_valid && !flush |-> COUNT8_W'(ginv_row) < k);

  a_rows_in_order :
  assert property (ginv_valid && !flush && !ginv_last |=> ginv_valid && ginv_row == $past(
      ginv_row
  ) + 1'b1 && ginv_grp == $past(
      ginv_grp
  ));

  // Beat 0 of an H row is read with its X row, and beat 1 only at F = 16, between X rows.
  a_h_read_with_row :
  assert property (hrow_rd_en && !hrow_rd_beat |-> ginv_valid && !flush);
  a_upper_read_wide :
  assert property (hrow_rd_en && hrow_rd_beat |-> wide && !ginv_valid);
  a_upper_reads_follow :
  assert property (ginv_valid && !flush && ginv_last && wide |=> hrow_rd_en && hrow_rd_beat
                   && hrow_rd_row == '0);
  a_upper_reads_in_order :
  assert property (hrow_rd_en && hrow_rd_beat && COUNT8_W'(hrow_rd_row) + 1'b1 < k |=> hrow_rd_en
                   && hrow_rd_beat && hrow_rd_row == $past(
      hrow_rd_row
  ) + 1'b1);
  a_upper_reads_end :
  assert property (hrow_rd_en && hrow_rd_beat && COUNT8_W'(hrow_rd_row) + 1'b1 == k |=> !(hrow_rd_en
                   && hrow_rd_beat));

  // RECORDS AND STAGES
  a_record_free :
  assert property (record_new |-> !record_valid[record_write]);

  a_w_not_busy :
  assert property (w_start |-> !w_busy);
  a_resid_not_busy :
  assert property (resid_start |-> !resid_busy);
  a_fix_not_busy :
  assert property (fix_start |-> !fix_busy);

  // ROW LAMBDA
  // Lambda is taken live from czf_gram, so its register must be complete at every residual entry.
  a_lambda_valid_at_use :
  assert property (lambda_use |-> lambda_valid);

  a_delay_in_range :
  assert property ($isunknown(scale_delay) || scale_delay < $clog2(DELAY_DEPTH)'(DELAY_DEPTH - 1));

  // STORE OCCUPANCY
  // Groups hold K rows of the X ring and F/8 K rows of the H ring from row 0 to the last X read of
  // the residual, F/8 K rows of the W column ring from their first entry to the residual's end, and
  // K rows of the E ring from their first entry to the end of the correction. The W row ring
  // counts rows from their write to their last read, and the column stores hold whole groups in
  // slots.
  localparam int COUNT_W = $clog2(STORE_DEPTH) + 2;
  localparam int LAG_W = X_READ_LAG_WIDE;

  logic [COUNT_W-1:0] in_groups;
  logic [  LAG_W-1:0] resid_done_delay;
  logic               in_free;
  logic [COUNT_W-1:0] group_beats;

  // The residual reads X once more, X_READ_LAG cycles after its last H read, or later at F = 16.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      resid_done_delay <= '0;
    end else begin
      resid_done_delay <= {resid_done_delay[LAG_W-2:0], resid_done};
    end
  end

  assign in_free = wide ? resid_done_delay[X_READ_LAG_WIDE-1] : resid_done_delay[X_READ_LAG-1];
  assign group_beats = wide ? COUNT_W'(2) : COUNT_W'(1);

  logic [COUNT_W-1:0] column_groups;
  logic [COUNT_W-1:0] w_groups;
  logic [COUNT_W-1:0] e_groups;
  logic [COUNT_W-1:0] w_rows_live;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      in_groups     <= '0;
      column_groups <= '0;
      w_groups      <= '0;
      e_groups      <= '0;
      w_rows_live   <= '0;
    end else begin
      in_groups     <= in_groups + COUNT_W'(record_new) - COUNT_W'(in_free);
      column_groups <= column_groups + COUNT_W'(record_new) - COUNT_W'(w_done);
      w_groups      <= w_groups + COUNT_W'(w_first) - COUNT_W'(resid_done);
      e_groups      <= e_groups + COUNT_W'(e_first) - COUNT_W'(fix_done);
      w_rows_live   <= w_rows_live + COUNT_W'(w_row_write) - COUNT_W'(w_row_free);
    end
  end

  a_column_slots :
  assert property (column_groups <= COUNT_W'(COLUMN_SLOTS));
  a_w_row_ring :
  assert property (w_rows_live <= COUNT_W'(W_ROWS));

  // The job's K and period are unknown before the first job of a four-state run.
  a_x_store_capacity :
  assert property ($isunknown(k) || in_groups * k <= STORE_DEPTH);
  a_h_store_capacity :
  assert property ($isunknown(k) || in_groups * k * group_beats <= STORE_DEPTH);
  a_w_store_capacity :
  assert property ($isunknown(k) || w_groups * k * group_beats <= STORE_DEPTH);
  a_e_store_capacity :
  assert property ($isunknown(k) || e_groups * k <= STORE_DEPTH);

  // HALF-WORD PAIRS
  // Every group is written as two half-words in consecutive cycles, to one bank and group, each
  // half once. The half of the job's highest masked antenna, which holds the last entry, is second.
  // A flush in the cycle of a first half-word ends the job without the second, and the pair is
  // closed by the clear.
  logic               pair_open;
  logic               first_bank;
  logic [GROUP_W-1:0] first_grp;
  logic               first_half;
  logic               last_half;
  logic               second_beat;

  assign last_half   = |ant_mask[NANT-1:NANT/NHALF];
  assign second_beat = wwrite_valid && pair_open;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pair_open <= 1'b0;
    end else if (wwrite_valid) begin
      pair_open <= !pair_open;
    end
  end

  always_ff @(posedge clk) begin
    if (wwrite_valid && !pair_open) begin
      first_bank <= wwrite_bank;
      first_grp  <= wwrite_addr[GROUP_W-1:0];
      first_half <= wwrite_addr[GROUP_W];
    end
  end

  a_pair_consecutive :
  assert property (wwrite_valid && !pair_open |=> wwrite_valid);
  a_pair_same_group :
  assert property (second_beat |-> wwrite_bank == first_bank && wwrite_addr[GROUP_W-1:0] == first_grp);
  a_pair_both_halves :
  assert property (second_beat |-> wwrite_addr[GROUP_W] != first_half);
  a_pair_last_entry_second :
  assert property (second_beat |-> wwrite_addr[GROUP_W] == last_half);
  a_pair_last_on_second :
  assert property (wwrite_valid && wwrite_last |-> pair_open);

  // Each half-word holds the coefficients of its eight physical antennas, column c of antenna p at
  // 24 (8 (p mod 8) + c). Rows of antennas outside the mask and columns at or above K are zero.
  localparam int HALF_ANT = NANT / NHALF;

  for (genvar p = 0; p < HALF_ANT; p++) begin : g_half_row
    for (genvar c = 0; c < NSTREAM; c++) begin : g_half_col
      a_half_unused_zero :
      assert property (wwrite_valid && !(ant_mask[HALF_ANT*wwrite_addr[GROUP_W]+p] &&
                                         (COUNT8_W'(c) < k)) |->
                       wwrite_data[WCOEF_W*(NSTREAM*p+c)+:WCOEF_W] == '0);
    end
  end

  // FIXED LATENCY
  // The second half-word of every group is written a fixed time after its first X row, and the
  // first half-word one cycle before it.
  localparam int TIME_W = 12;

  logic [TIME_W-1:0] now;
  logic [TIME_W-1:0] row_time[RECORDS];
  logic [GROUP_W-1:0] row_grp[RECORDS];
  logic [$clog2(RECORDS)-1:0] time_write;
  logic [$clog2(RECORDS)-1:0] time_read;
  logic [TIME_W-1:0] latency;

  assign latency = TIME_W'(wide ? WORD_WRITE_WIDE + 2 : WORD_WRITE + 2) + TIME_W'(period) * 4;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      now        <= '0;
      time_write <= '0;
      time_read  <= '0;
    end else begin
      now <= now + 1'b1;
      if (ginv_valid && !flush && ginv_row == '0) time_write <= time_write + 1'b1;
      if (second_beat) time_read <= time_read + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (ginv_valid && !flush && ginv_row == '0) begin
      row_time[time_write] <= now;
      row_grp[time_write]  <= ginv_grp;
    end
  end

  a_word_latency :
  assert property (second_beat |-> now - row_time[time_read] == latency);
  a_first_half_latency :
  assert property (wwrite_valid && !pair_open |-> now - row_time[time_read] == latency - 1'b1);
  a_word_address :
  assert property (wwrite_valid |-> wwrite_addr[GROUP_W-1:0] == row_grp[time_read]);
  a_word_order :
  assert property (wwrite_valid |-> time_read != time_write);

  // WORDS
  a_word_bank :
  assert property (wwrite_valid |-> wwrite_bank == bank);
  a_sat_with_word :
  assert property (weight_sat_valid == second_beat);
  // Every I and Q part of the job's Nt rows and K columns may saturate, 256 at 16 antennas and 8
  // streams.
  a_sat_range :
  assert property (weight_sat_valid |-> weight_sat <= WORD_SAT_W'(WORD_PARTS));
  a_sat_job_parts :
  assert property (weight_sat_valid |-> 32'(weight_sat) <= 32'(nt) * 32'(k) * 2);

  a_limited_with_word :
  assert property (weight_limited |-> weight_sat_valid && limit);

  // LIMIT STEP
  // The reciprocals are read live at every row, so they must be complete and unchanged from their
  // load to the job's last word.
  logic recip_loaded;
  logic recip_live;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      recip_loaded <= 1'b0;
      recip_live   <= 1'b0;
    end else begin
      recip_loaded <= recip_valid;
      if (wwrite_valid && wwrite_last) recip_live <= 1'b0;
      else if (recip_valid && !recip_loaded) recip_live <= 1'b1;
    end
  end

  a_recip_held :
  assert property (disable iff (!settled[1] || $sampled(
      clear
  )) recip_live |-> recip_valid && $stable(
      reciprocals
  ));
  a_recip_valid_at_use :
  assert property (recip_use |-> recip_valid);

  // Sixteen reciprocals a job, one for each physical antenna from that antenna's own limit, all of
  // them written before the set counts as valid.
  logic [NANT-1:0] recip_written;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) recip_written <= '0;
    else if (recip_write) recip_written[recip_write_ant] <= 1'b1;
  end

  a_recip_operand :
  assert property (recip_issue |-> recip_operand == ant_limit[recip_issue_ant]);
  a_recip_all_antennas :
  assert property (recip_valid |-> recip_written == '1);
  a_recip_written_once :
  assert property (recip_write |-> !recip_written[recip_write_ant]);

  // Lane a takes the a-th set bit of the mask, and its row power is divided by the limit of that
  // physical antenna.
  function automatic logic [ANT_W-1:0] lane_antenna(input logic [NANT-1:0] mask, input int lane);
    int seen;
    seen = 0;
    for (int p = 0; p < NANT; p++) begin
      if (mask[p]) begin
        if (seen == lane) return ANT_W'(p);
        seen++;
      end
    end
    return '0;
  endfunction

  for (genvar a = 0; a < NANT; a++) begin : g_lane
    a_lane_antenna :
    assert property (ginv_valid && (ANT_COUNT_W'(a) < nt) |-> antenna[a] == lane_antenna(
        ant_mask, a
    ));
  end

  a_ratio_recip :
  assert property (ratio_valid |-> ratio_recip == reciprocals[lane_antenna(
      ant_mask, int'(ratio_row)
  )]);

  // A ring entry is released at the last read of its group. More live entries than the ring holds
  // would mean that one was overwritten before that read.
  localparam int E_COUNT_W = $clog2(E_DEPTH) + 2;
  localparam int SCALE_COUNT_W = $clog2(SCALE_DEPTH) + 2;
  localparam int BASES = 16;

  logic [    E_COUNT_W-1:0] power_live;
  logic [SCALE_COUNT_W-1:0] s_live;
  logic [SCALE_COUNT_W-1:0] q_live;
  logic [    E_COUNT_W-1:0] power_free;
  logic [SCALE_COUNT_W-1:0] s_free;
  logic [SCALE_COUNT_W-1:0] q_free;

  // The last row read frees the powers, the first row the squares, the last issue the scales.
  always_comb begin
    power_free = '0;
    s_free     = '0;
    q_free     = '0;
    if (row_active && ANT_COUNT_W'(row_count) == nt - 1'b1) power_free = E_COUNT_W'(group_entries);
    if (row_active && row_count == '0) q_free = SCALE_COUNT_W'(group_scales);
    if (issue_active && COUNT8_W'(issue_count) == k - 1'b1) s_free = SCALE_COUNT_W'(group_scales);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      power_live <= '0;
      s_live <= '0;
      q_live <= '0;
    end else begin
      power_live <= power_live + E_COUNT_W'(power_write) - power_free;
      s_live     <= s_live + SCALE_COUNT_W'(s_write) - s_free;
      q_live     <= q_live + SCALE_COUNT_W'(q_write) - q_free;
    end
  end

  a_power_ring_capacity :
  assert property (power_live <= E_COUNT_W'(E_DEPTH));
  a_s_ring_capacity :
  assert property (s_live <= SCALE_COUNT_W'(SCALE_DEPTH));
  a_q_ring_capacity :
  assert property (q_live <= SCALE_COUNT_W'(SCALE_DEPTH));

  // Each group's rows are read from where its first power was written.
  logic [$clog2(E_DEPTH)-1:0] base_fifo   [BASES];
  logic [  $clog2(BASES)-1:0] base_write;
  logic [  $clog2(BASES)-1:0] base_read;
  logic                       power_first;

  assign power_first = power_write && power_row == '0 && power_col == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      base_write <= '0;
      base_read  <= '0;
    end else begin
      if (power_first) base_write <= base_write + 1'b1;
      if (row_load) base_read <= base_read + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (power_first) base_fifo[base_write] <= power_pointer;
  end

  a_power_base :
  assert property (row_load |-> base_read != base_write && power_base == base_fifo[base_read]);

  a_overflow_cleared :
  assert property (@(posedge clk) disable iff (!judge) start |=> !overflow);

endmodule

bind czf_wprod czf_wprod_check #(
    .STORE_DEPTH    (STORE_DEPTH),
    .COLUMN_SLOTS   (COLUMN_SLOTS),
    .W_ROWS         (W_ROWS),
    .DELAY_DEPTH    (DELAY_DEPTH),
    .RECORDS        (RECORDS),
    .WORD_WRITE     (WORD_WRITE),
    .WORD_WRITE_WIDE(WORD_WRITE_WIDE),
    .E_DEPTH        (POWER_DEPTH),
    .SCALE_DEPTH    (SCALE_DEPTH)
) u_czf_wprod_check (
    .clk(clk),
    .rst_n(rst_n),
    .clear(clear),
    .start(cfg.start),
    .k(k),
    .nt(nt),
    .wide(wide),
    .period(cfg.job.period),
    .bank(cfg.job.bank),
    .ant_mask(cfg.job.ant_mask),
    .ginv_valid(ginv.valid),
    .flush(cfg.flush),
    .ginv_row(ginv.row),
    .ginv_last(ginv.last),
    .ginv_grp(ginv.grp),
    .hrow_rd_en(hrow.rd_en),
    .hrow_rd_beat(hrow.rd_beat),
    .hrow_rd_row(hrow.rd_row),
    .record_new(u_ctl.record_new),
    .record_valid(u_ctl.record_valid),
    .record_write(u_ctl.record_write),
    .w_start(w_start),
    .w_busy(u_w.active),
    .resid_start(resid_start),
    .resid_busy(u_resid.active),
    .fix_start(fix_start),
    .fix_busy(u_fix.active),
    .w_done(w_read && u_w.final_entry),
    .resid_done(resid_read && u_resid.final_entry),
    .w_first(w_valid && w_row_index == '0 && w_col_index == '0),
    .e_first         (e_valid && e_row_index == '0 && (wide ? u_resid.stage[u_resid.PIPE_LAT-1].col
        : u_resid.stage[u_resid.STAGE_LAT-1].col) == '0),
    .w_row_write(u_w_rows.we),
    .w_row_free(fix_read && COUNT8_W'(u_fix.col) == k - 1'b1),
    .fix_done(fix_read && u_fix.final_entry),
    .scale_delay(scale_delay),
    .lambda_use      (wide ? u_resid.stage_valid[u_resid.X_TAKE_TAP+u_resid.WIDE_LAG]
        && u_resid.stage[u_resid.X_TAKE_TAP+u_resid.WIDE_LAG].beat
        : u_resid.stage_valid[u_resid.X_TAKE_TAP]),
    .lambda_valid(lambda.valid),
    .limit(limit),
    .ant_limit(ant_limit),
    .antenna(antenna),
    .recip_issue(u_limit.recip_valid[0]),
    .recip_issue_ant(u_limit.recip_ant[0]),
    .recip_operand(u_limit.recip_operand),
    .recip_write(u_limit.recip_valid[czf_pkg::FRECIP_LAT]),
    .recip_write_ant(u_limit.recip_ant[czf_pkg::FRECIP_LAT]),
    .reciprocals(u_limit.reciprocals),
    .recip_valid(u_limit.reciprocals_valid),
    .recip_use(u_limit.stage_valid[u_limit.DOT_LAT-2]),
    .ratio_valid(u_limit.stage_valid[u_limit.DOT_LAT-1]),
    .ratio_row(u_limit.stage_row[u_limit.DOT_LAT-1]),
    .ratio_recip(u_limit.recip_row),
    .power_write(e_valid_norm),
    .power_row(u_norm.power_row[u_norm.POWER_LAT-1]),
    .power_col(u_norm.power_col[u_norm.POWER_LAT-1]),
    .power_pointer(u_limit.e_write),
    .row_load(u_limit.row_load),
    .row_active(u_limit.row_active),
    .row_count(u_limit.row_count),
    .issue_active(u_limit.issue_active),
    .issue_count(u_limit.issue_count),
    .power_base(u_limit.e_base),
    .group_entries(u_limit.group_entries),
    .s_write(s_valid_norm),
    .q_write(u_limit.square_valid[czf_pkg::FMUL_LAT-1]),
    .group_scales(u_limit.group_scales),
    .wwrite_valid(wwrite.valid),
    .wwrite_last(wwrite.last),
    .wwrite_bank(wwrite.bank),
    .wwrite_addr(wwrite.addr),
    .wwrite_data(wwrite.data),
    .weight_sat_valid(cfg.weight_sat_valid),
    .weight_sat(cfg.weight_sat),
    .weight_limited(cfg.weight_limited),
    .overflow(cfg.wprod_overflow)
);
