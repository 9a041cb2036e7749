// Assertions on the field extractor: token rules, beat order, buffer reads and releases.
module czf_unpack_check
  import czf_pkg::*;
#(
    parameter int ROW_W         = 8,
    parameter int SLICE_W       = 10,
    parameter int STREAM_WORD_W = 15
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
    input logic        [  USER_W-1:0]                    beat_user,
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
    input logic        [   NUSER-1:0][STREAM_WORD_W-1:0] freed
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

  for (genvar s = 0; s < 2; s++) begin : g_slot
    a_index_odd_code :
    assert property (@(posedge clk) disable iff (!judge) beat_valid && angle_valid[s] |-> index[s] != '0);

    a_psi_range :
    assert property (@(posedge clk) disable iff (!judge) beat_valid && angle_valid[s] && is_psi[s] |-> index[s][ANGLE_INDEX_W-1-:2] == '0);
  end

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
    .beat_user      (angle.user),
    .user_last      (angle.user_last),
    .field_valid    (u_field.j_valid),
    .field_kind0    (u_field.j_entry0.kind),
    .field_width0_m1(u_field.j_entry0.width_m1),
    .field_kind1    (u_field.j_entry1.kind),
    .field_width1_m1(u_field.j_entry1.width_m1),
    .field_second   (u_field.j_second),
    .rd_en          (report.rd_en),
    .rd_row         (report.rd_row),
    .read_user      (h_tag.user),
    .base_row       (report.base_row),
    .size           (report.size),
    .level          (report.level),
    .freed          (report.freed)
);
