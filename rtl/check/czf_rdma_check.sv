// Assertions on the report reader: AXI rules, burst bookkeeping and buffer reservation.
module czf_rdma_check
  import czf_pkg::*;
#(
    parameter int REPORT_WORDS  = 512,
    parameter int ROW_W         = 8,
    parameter int RING_W        = 9,
    parameter int SLICE_W       = 10,
    parameter int STREAM_WORD_W = 15,
    parameter int COUNT_W       = 4
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            arvalid,
    input logic                                            arready,
    input logic        [AXI_ADDR_W-1:0]                    araddr,
    input logic        [           7:0]                    arlen,
    input logic                                            rvalid,
    input logic                                            rready,
    input logic                                            rlast,
    input logic                                            start,
    input logic                                            error,
    input logic                                            idle,
    input logic                                            stopped,
    input logic                                            plan_done,
    input logic        [  COUNT8_W-1:0]                    users,
    input logic        [  PERIOD_W-1:0]                    job_period,
    input logic        [     NUSER-1:0][     LAYOUT_W-1:0] job_layout,
    input layout_cfg_t [   NLAYOUT-1:0]                    layout_cfg,
    input logic        [   COUNT_W-1:0]                    outstanding,
    input logic                                            burst_push,
    input logic                                            beat_take,
    input logic                                            beat_last,
    input logic                                            write_now,
    input logic        [    USER_W-1:0]                    write_user,
    input logic        [     NUSER-1:0][STREAM_WORD_W-1:0] resv,
    input logic        [     NUSER-1:0][STREAM_WORD_W-1:0] level,
    input logic        [     NUSER-1:0][STREAM_WORD_W-1:0] freed,
    input logic        [     NUSER-1:0][       RING_W-1:0] write_slot,
    input logic        [     NUSER-1:0][        ROW_W-1:0] base_row,
    input logic        [     NUSER-1:0][      SLICE_W-1:0] size
);

  localparam int PAGE_BEATS = 256;
  localparam int MIN_SLICE = 2 * MAX_BURST;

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

  // ADDRESS CHANNEL
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!judge) arvalid && !arready |=> arvalid && $stable(
      araddr
  ) && $stable(
      arlen
  ));

  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!judge) arvalid |-> araddr[3:0] == '0);

  a_ar_length :
  assert property (@(posedge clk) disable iff (!judge) arvalid |-> arlen < 8'(MAX_BURST));

  a_ar_page :
  assert property (@(posedge clk) disable iff (!judge) arvalid |-> 9'(araddr[11:4]) + 9'(arlen) < 9'(PAGE_BEATS));

  a_no_issue_stopped :
  assert property (@(posedge clk) disable iff (!judge) stopped && !arvalid |=> !arvalid);

  // OUTSTANDING BURSTS
  a_outstanding_limit :
  assert property (@(posedge clk) disable iff (!judge) outstanding <= COUNT_W'(MAX_OUTSTANDING));

  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!judge) burst_push |-> outstanding < COUNT_W'(MAX_OUTSTANDING));

  a_rready_when_owed :
  assert property (@(posedge clk) disable iff (!judge) outstanding != '0 |-> rready);

  a_beat_owed :
  assert property (@(posedge clk) disable iff (!judge) rvalid && rready |-> outstanding != '0 || burst_push);

  // The memory's RLAST must match the beat count kept against ARLEN.
  logic rlast_seen;

  always_ff @(posedge clk) rlast_seen <= rlast;

  a_rlast_count :
  assert property (@(posedge clk) disable iff (!settled[1]) beat_take |-> rlast_seen == beat_last);

  a_idle :
  assert property (@(posedge clk) disable iff (!judge) idle |-> outstanding == '0 && !arvalid);

  a_error_pulse :
  assert property (@(posedge clk) disable iff (!judge) error |=> !error);

  // BUFFER RESERVATION AND SLICES
  for (genvar u = 0; u < NUSER; u++) begin : g_user
    a_reserved_fits :
    assert property (@(posedge clk) disable iff (!judge) plan_done && !stopped &&
        COUNT8_W'(u) < users |-> resv[u] - freed[u] <= STREAM_WORD_W'(size[u]));

    a_level_reserved :
    assert property (@(posedge clk) disable iff (!judge) plan_done && !stopped && COUNT8_W'(u) < users |-> level[u] <= resv[u]);

    a_freed_written :
    assert property (@(posedge clk) disable iff (!judge) plan_done && !stopped && COUNT8_W'(u) < users |-> freed[u] <= level[u]);

    a_slice_min :
    assert property (@(posedge clk) disable iff (!judge) plan_done && COUNT8_W'(u) < users |-> size[u] >= SLICE_W'(MIN_SLICE) && !size[u][0]);

    if (u + 1 < NUSER) begin : g_next
      a_slices_apart :
      assert property (@(posedge clk) disable iff (!judge) plan_done && COUNT8_W'(u + 1) < users |->
          (ROW_W + 1)'(base_row[u]) + (ROW_W + 1)'(size[u] >> 1) <= (ROW_W + 1)'(base_row[u+1]));
    end
  end

  logic [SLICE_W+USER_W-1:0] size_sum;

  always_comb begin
    size_sum = '0;
    for (int u = 0; u < NUSER; u++) begin
      if (COUNT8_W'(u) < users) size_sum = size_sum + (SLICE_W + USER_W)'(size[u]);
    end
  end

  a_slices_fit :
  assert property (@(posedge clk) disable iff (!judge) plan_done |-> size_sum <= (SLICE_W + USER_W)'(REPORT_WORDS));

  // SHARES
  // Each user asks for 32 words and Q(P) groups of its own, Q(P) = ceil((LEAD_CYCLES + P) / P)
  // with P = F K, and the users share the buffer equally when the asks do not fit.
  localparam int LEAD_CYCLES = 600;
  localparam int SHARE_BASE = 2 * MAX_BURST;

  function automatic int lead_groups(int period);
    int groups;
    groups = 1;
    while (groups * period < LEAD_CYCLES + period) groups++;
    return groups;
  endfunction

  int own_share[NUSER];
  int own_total;
  int equal_share;

  always_comb begin
    own_total = 0;
    for (int u = 0; u < NUSER; u++) begin
      own_share[u] = 0;
      if ((COUNT8_W'(u) < users) && (job_period != '0)) begin
        own_share[u] = SHARE_BASE + 2 * ((lead_groups(int'(job_period)) *
                                          int'(layout_cfg[job_layout[u]].group_bits) + 255) >> 8);
      end
      own_total += own_share[u];
    end
    if (users <= COUNT8_W'(1)) equal_share = REPORT_WORDS;
    else if (users == COUNT8_W'(2)) equal_share = REPORT_WORDS / 2;
    else if (users <= COUNT8_W'(4)) equal_share = REPORT_WORDS / 4;
    else equal_share = REPORT_WORDS / 8;
  end

  for (genvar u = 0; u < NUSER; u++) begin : g_share
    a_share_size :
    assert property (@(posedge clk) disable iff (!judge) $rose(
        plan_done
    ) && COUNT8_W'(u) < users |-> int'(size[u]) ==
        ((own_total > REPORT_WORDS) ? equal_share : own_share[u]));
  end

  a_write_in_slice :
  assert property (@(posedge clk) disable iff (!judge) write_now |-> SLICE_W'(write_slot[write_user]) < size[write_user]);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!judge) start |-> idle);

endmodule

bind czf_rdma czf_rdma_check #(
    .REPORT_WORDS (report.REPORT_WORDS),
    .ROW_W        (ROW_W),
    .RING_W       (RING_W),
    .SLICE_W      (SLICE_W),
    .STREAM_WORD_W(STREAM_WORD_W),
    .COUNT_W      (COUNT_W)
) u_rdma_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .arvalid    (m_axi_arvalid),
    .arready    (m_axi_arready),
    .araddr     (m_axi_araddr),
    .arlen      (m_axi_arlen),
    .rvalid     (m_axi_rvalid),
    .rready     (m_axi_rready),
    .rlast      (m_axi_rlast),
    .start      (cfg.start),
    .error      (rd.error),
    .idle       (rd.idle),
    .stopped    (stopped),
    .plan_done  (plan_done),
    .users      (users),
    .job_period (cfg.job.period),
    .job_layout (cfg.job.layout),
    .layout_cfg (report.layout_cfg),
    .outstanding(outstanding),
    .burst_push (burst_push),
    .beat_take  (beat_take),
    .beat_last  (beat_last),
    .write_now  (write_now),
    .write_user (head_burst.user),
    .resv       (u_issue.resv),
    .level      (level),
    .freed      (report.freed),
    .write_slot (write_slot),
    .base_row   (base_row),
    .size       (size)
);
