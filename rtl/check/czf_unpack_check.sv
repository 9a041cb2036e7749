// Assertions on the field extractor: token rules, beat order, buffer reads and releases.
module czf_unpack_check
  import czf_pkg::*;
#(
    parameter int ROW_W         = 8,
    parameter int SLICE_W       = 10,
    parameter int STREAM_WORD_W = 15,
    parameter int HDR_ITEM_LAT  = 4,   // header token to the first item
    parameter int TOKEN_BEAT    = 10   // group token to the group's first beat
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          start,
    input logic                                          flush,
    input logic                                          grp_valid,
    input logic                                          grp_data_ready,
    input logic                                          part_valid,
    input logic                                          job_active,
    input logic                                          seq_valid,
    input logic                                          seq_end,
    input logic        [COUNT8_W-1:0]                    users,
    input logic                                          beat_valid,
    input logic        [         1:0]                    angle_valid,
    input logic        [         1:0]                    is_psi,
    input logic        [         1:0][ANGLE_INDEX_W-1:0] index,
    input logic        [         1:0][   DESC_ROW_W-1:0] row,
    input logic        [         1:0][       LANE_W-1:0] col,
    input logic        [  USER_W-1:0]                    beat_user,
    input logic                                          desc_rd_en,
    input logic        [LAYOUT_W-1:0]                    desc_rd_layout,
    input logic        [ FIELD_W-2:0]                    desc_rd_pair,
    input logic                                          user_last,
    input logic                                          field_valid,
    input field_type_e                                   field_kind0,
    input logic        [         3:0]                    field_width0_m1,
    input field_type_e                                   field_kind1,
    input logic        [         3:0]                    field_width1_m1,
    input logic                                          field_second,
    input logic        [         1:0]                    rd_en,
    input logic        [         1:0][        ROW_W-1:0] rd_row,
    input logic        [  USER_W-1:0]                    read_user,
    input logic        [   NUSER-1:0][        ROW_W-1:0] base_row,
    input logic        [   NUSER-1:0][      SLICE_W-1:0] size,
    input logic        [   NUSER-1:0][STREAM_WORD_W-1:0] level,
    input logic        [   NUSER-1:0][STREAM_WORD_W-1:0] freed,

    // Header step, which reads a few fields of the job and of the layouts
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t                                       job,
    input layout_cfg_t [ NLAYOUT-1:0]                 layout_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                       hdr_valid,
    input logic                                       hdr_done,
    input logic                                       hdr_read,
    input logic        [  USER_W-1:0]                 hdr_user,
    input logic                                       pair_read,
    input logic                                       snr_valid,
    input logic        [STREAM_W-1:0]                 snr_row,
    input logic        [         2:0]                 snr_count,
    input logic        [  MAX_NC-1:0][SNR_CODE_W-1:0] snr_code,
    input logic                                       snr_last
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

  // JOB CUTS
  // A start or flush drops every attempt that has one of its cycles, where a property names it
  // in its disable condition. It is read through $sampled, because a disable condition is
  // otherwise read at its current value, which at the clock edge already belongs to the next
  // cycle.
  logic cut;  // start or flush

  assign cut = start || flush;

  // GROUP TOKENS
  a_token_ready :
  assert property (@(posedge clk) disable iff (!judge) grp_valid && job_active |-> grp_data_ready && part_valid);

  a_token_in_job :
  assert property (@(posedge clk) disable iff (!judge) grp_valid |-> job_active);

  a_token_fits_period :
  assert property (@(posedge clk) disable iff (!judge) grp_valid && job_active |-> !seq_valid || seq_end);

  // Report data only grows, so the flag falls only after a token.
  a_ready_holds :
  assert property (@(posedge clk) disable iff (!judge) grp_data_ready && !grp_valid && !start && !flush |=> grp_data_ready);

  // ANGLE BEATS
  logic [USER_W-1:0] next_user;

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      next_user <= '0;
    end else if (beat_valid && user_last) begin
      next_user <= (COUNT8_W'(beat_user) + 1'b1 == users) ? '0 : beat_user + 1'b1;
    end
  end

  a_beat_order :
  assert property (@(posedge clk) disable iff (!judge) beat_valid |-> beat_user == next_user && COUNT8_W'(beat_user) < users);

  // The givens window opens at a group's first beat, so that beat leaves a fixed time after the
  // token whatever the layouts hold, also when the first fields are skip fields.
  a_first_beat_fixed :
  assert property (@(posedge clk) disable iff (!judge || $sampled(
      cut
  )) grp_valid && job_active |-> ##TOKEN_BEAT beat_valid && beat_user == '0);

  for (genvar s = 0; s < 2; s++) begin : g_slot
    a_index_odd_code :
    assert property (@(posedge clk) disable iff (!judge) beat_valid && angle_valid[s] |-> index[s] != '0);

    a_psi_range :
    assert property (@(posedge clk) disable iff (!judge) beat_valid && angle_valid[s] && is_psi[s] |-> index[s][ANGLE_INDEX_W-1-:2] == '0);

    // The table refuses other rows on write, and the row's bit 3 comes with the angle. A psi row
    // of 15 is the largest that four bits hold.
    a_phi_row :
    assert property (@(posedge clk) disable iff (!judge) beat_valid && angle_valid[s] && !is_psi[s] |->
        row[s] <= DESC_ROW_W'(PHI_MAX_ROW) && DESC_ROW_W'(col[s]) <= row[s]);

    a_psi_row :
    assert property (@(posedge clk) disable iff (!judge) beat_valid && angle_valid[s] && is_psi[s] |->
        DESC_ROW_W'(col[s]) < row[s]);
  end

  // DESCRIPTOR READS
  // A pair read lies inside the field count of its layout, which may reach 128 entries.
  a_desc_pair_in_layout :
  assert property (@(posedge clk) disable iff (!judge) desc_rd_en |-> layout_cfg[desc_rd_layout].num_fields != '0 &&
      (FIELD_W + 1)'({desc_rd_pair, 1'b0}) < layout_cfg[desc_rd_layout].num_fields);

  // Wider angle codes would not fit the index, and the table refuses them on write.
  a_phi_width0 :
  assert property (@(posedge clk) disable iff (!judge) field_valid && field_kind0 == FIELD_PHI |-> field_width0_m1 < 4'(PHI_MAX_WIDTH));

  a_psi_width0 :
  assert property (@(posedge clk) disable iff (!judge) field_valid && field_kind0 == FIELD_PSI |-> field_width0_m1 < 4'(PSI_MAX_WIDTH));

  a_phi_width1 :
  assert property (@(posedge clk) disable iff (!judge) field_valid && field_second &&
      field_kind1 == FIELD_PHI |-> field_width1_m1 < 4'(PHI_MAX_WIDTH));

  a_psi_width1 :
  assert property (@(posedge clk) disable iff (!judge) field_valid && field_second &&
      field_kind1 == FIELD_PSI |-> field_width1_m1 < 4'(PSI_MAX_WIDTH));

  a_no_reserved_type :
  assert property (@(posedge clk) disable iff (!judge) field_valid |-> field_kind0 != FIELD_RSVD && (!field_second || field_kind1 != FIELD_RSVD));

  // BUFFER READS AND RELEASES
  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_read_in_slice :
    assert property (@(posedge clk) disable iff (!judge) rd_en[b] |-> rd_row[b] >= base_row[read_user] && (ROW_W + 1)'(rd_row[b]) <
        (ROW_W + 1)'(base_row[read_user]) + (ROW_W + 1)'(size[read_user] >> 1));
  end

  for (genvar u = 0; u < NUSER; u++) begin : g_user
    a_freed_monotonic :
    assert property (@(posedge clk) disable iff (!judge) job_active && !start && !flush |=> freed[u] >= $past(
        freed[u]
    ) || !job_active);

    a_freed_present :
    assert property (@(posedge clk) disable iff (!judge) job_active && part_valid && COUNT8_W'(u) < users |-> freed[u] <= level[u]);
  end

  // HEADER STEP
  // One step a job, after the setup, and never while pairs are read.
  logic              hdr_seen;
  logic              snr_open;
  logic              snr_closed;
  logic [USER_W-1:0] snr_user;
  logic [STREAM_W:0] snr_next_row;
  logic              hdr_done_before;
  logic              last_left;  // the last item left in the cycle before

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr_done_before <= 1'b0;
      last_left       <= 1'b0;
    end else begin
      hdr_done_before <= hdr_done;
      last_left       <= snr_valid && snr_last && !start && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) begin
      hdr_seen     <= 1'b0;
      snr_open     <= 1'b0;
      snr_closed   <= 1'b0;
      snr_user     <= '0;
      snr_next_row <= '0;
    end else begin
      if (hdr_valid) begin
        hdr_seen <= 1'b1;
        snr_open <= 1'b1;
      end
      if (snr_valid) begin
        snr_user     <= snr_user + 1'b1;
        snr_next_row <= snr_next_row + (STREAM_W + 1)'(snr_count);
        if (snr_last) begin
          snr_open   <= 1'b0;
          snr_closed <= 1'b1;
        end
      end
    end
  end

  a_hdr_in_job :
  assert property (@(posedge clk) disable iff (!judge) hdr_valid |-> job_active && !hdr_seen && !start && !flush);

  a_hdr_apart_from_pairs :
  assert property (@(posedge clk) disable iff (!judge) hdr_read |-> !pair_read);

  a_hdr_before_tokens :
  assert property (@(posedge clk) disable iff (!judge) grp_valid |-> hdr_done);

  // The codes lie in words that are written and not yet released.
  logic               codes_taken;
  logic        [10:0] code_last_bit;
  logic        [10:0] code_first_bit;
  /* verilator lint_off UNUSEDSIGNAL */
  layout_cfg_t        hdr_layout;
  /* verilator lint_on UNUSEDSIGNAL */

  assign codes_taken = job.mmse && !job.su;
  assign hdr_layout = layout_cfg[job.layout[hdr_user]];
  assign code_first_bit = 11'({job.addr[hdr_user][3:0], 3'b000}) + 11'(hdr_layout.snr_pos);
  assign code_last_bit = code_first_bit - 1'b1 + ((hdr_layout.snr_mode == SNR_STREAM) ?
      11'({job.nc[hdr_user], 3'b000}) : 11'(SNR_CODE_W));

  a_hdr_codes_written :
  assert property (@(posedge clk) disable iff (!judge) hdr_read && codes_taken |-> level[hdr_user] > STREAM_WORD_W'(code_last_bit >> 7));

  for (genvar u = 0; u < NUSER; u++) begin : g_header_user
    a_hdr_nothing_released :
    assert property (@(posedge clk) disable iff (!judge) job_active && !hdr_done |-> freed[u] == '0);
  end

  // SNR ITEMS
  // One item a user, back to back in user order, each with the rows of its streams.
  a_snr_in_step :
  assert property (@(posedge clk) disable iff (!judge) snr_valid |-> snr_open && !snr_closed);

  a_snr_first_item :
  assert property (@(posedge clk) disable iff (!judge) hdr_valid && job_active && !start && !flush ##1 (!start && !flush) [* HDR_ITEM_LAT - 1] |=> snr_valid);

  a_snr_back_to_back :
  assert property (@(posedge clk) disable iff (!judge) snr_valid && !snr_last && !start && !flush |=> snr_valid);

  a_snr_row :
  assert property (@(posedge clk) disable iff (!judge) snr_valid |-> (STREAM_W + 1)'(snr_row) == snr_next_row && snr_row == job.first_stream[snr_user]);

  a_snr_count :
  assert property (@(posedge clk) disable iff (!judge) snr_valid |-> snr_count == job.nc[snr_user] && snr_count != '0);

  a_snr_last_user :
  assert property (@(posedge clk) disable iff (!judge) snr_valid |-> snr_last == (COUNT8_W'(snr_user) + 1'b1 == job.users));

  a_snr_every_row :
  assert property (@(posedge clk) disable iff (!judge) snr_valid && snr_last |-> snr_next_row + (STREAM_W + 1)'(snr_count) == (STREAM_W + 1)'(job.k));

  for (genvar n = 0; n < MAX_NC; n++) begin : g_code
    a_snr_code_unused :
    assert property (@(posedge clk) disable iff (!judge) snr_valid && (!codes_taken || 3'(n) >= snr_count) |-> snr_code[n] == '0);
  end

  a_hdr_done_after_last :
  assert property (@(posedge clk) disable iff (!judge) hdr_done && !hdr_done_before |-> last_left);

  a_hdr_done_held :
  assert property (@(posedge clk) disable iff (!judge) hdr_done && !start && !flush |=> hdr_done);

endmodule

bind czf_unpack czf_unpack_check #(
    .ROW_W        (ROW_W),
    .SLICE_W      (SLICE_W),
    .STREAM_WORD_W(STREAM_WORD_W)
) u_unpack_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .start          (cfg.start),
    .flush          (cfg.flush),
    .grp_valid      (cfg.grp_valid),
    .grp_data_ready (cfg.grp_data_ready),
    .part_valid     (report.part_valid),
    .job_active     (job_active),
    .seq_valid      (seq_valid),
    .seq_end        (seq_end),
    .users          (users),
    .beat_valid     (angle.valid),
    .angle_valid    (angle.angle_valid),
    .is_psi         (angle.is_psi),
    .index          (angle.index),
    .row            (angle.row),
    .col            (angle.col),
    .beat_user      (angle.user),
    .desc_rd_en     (desc.rd_en),
    .desc_rd_layout (desc.rd_layout),
    .desc_rd_pair   (desc.rd_pair),
    .user_last      (angle.user_last),
    .field_valid    (u_field.j_valid),
    .field_kind0    (u_field.j_entry0.kind),
    .field_width0_m1(u_field.j_entry0.width_m1),
    .field_kind1    (u_field.j_entry1.kind),
    .field_width1_m1(u_field.j_entry1.width_m1),
    .field_second   (u_field.j_second),
    .rd_en          (report.rd_en),
    .rd_row         (report.rd_row),
    .read_user      (hr_valid ? hr_user : h_tag.user),
    .base_row       (report.base_row),
    .size           (report.size),
    .level          (report.level),
    .freed          (report.freed),
    .job            (cfg.job),
    .layout_cfg     (desc.layout_cfg),
    .hdr_valid      (cfg.hdr_valid),
    .hdr_done       (cfg.hdr_done),
    .hdr_read       (hs_valid),
    .hdr_user       (hs_user),
    .pair_read      (g_valid),
    .snr_valid      (snr.valid),
    .snr_row        (snr.row),
    .snr_count      (snr.count),
    .snr_code       (snr.code),
    .snr_last       (snr.last)
);
