// AXI4 report reader that prefetches every user's report into the shared report buffer.
module czf_rdma
  import czf_pkg::*;
(
    input  logic                               clk,
    input  logic                               rst_n,
    output logic              [  AXI_ID_W-1:0] m_axi_arid,
    output logic              [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic              [           7:0] m_axi_arlen,
    output logic              [           2:0] m_axi_arsize,
    output logic              [           1:0] m_axi_arburst,
    output logic              [           3:0] m_axi_arcache,
    output logic              [           2:0] m_axi_arprot,
    output logic                               m_axi_arvalid,
    input  logic                               m_axi_arready,
    // Reads use one ID, and beats are counted against ARLEN, so RID and RLAST are not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic              [  AXI_ID_W-1:0] m_axi_rid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic              [           1:0] m_axi_rresp,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                               m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                               m_axi_rvalid,
    output logic                               m_axi_rready,
           czf_jobcfg_if.rdma                  cfg,
           czf_rd_if.rdma                      rd,
           czf_report_if.rdma                  report
);

  localparam int REPORT_ROWS = report.REPORT_ROWS;
  localparam int ROW_W = report.ROW_W;
  localparam int RING_W = report.RING_W;
  localparam int SLICE_W = report.SLICE_W;
  localparam int STREAM_WORD_W = report.STREAM_WORD_W;
  localparam int STREAM_BIT_W = report.STREAM_BIT_W;
  localparam int LAYOUT_BITS_W = 11;
  localparam int BURST_LEN_W = $clog2(MAX_BURST);
  localparam int FIFO_PTR_W = $clog2(MAX_OUTSTANDING);
  localparam int COUNT_W = FIFO_PTR_W + 1;
  localparam int BANKS = 2;

  localparam logic [2:0] ARSIZE_16B = 3'd4;
  localparam logic [1:0] ARBURST_INCR = 2'b01;
  localparam logic [3:0] ARCACHE_MODIFIABLE = 4'b0011;
  localparam int RRESP_ERROR_BIT = 1;  // set by SLVERR and DECERR

  // FIXED ADDRESS FIELDS
  assign m_axi_arid    = '0;
  assign m_axi_arsize  = ARSIZE_16B;
  assign m_axi_arburst = ARBURST_INCR;
  assign m_axi_arcache = ARCACHE_MODIFIABLE;
  assign m_axi_arprot  = '0;

  // Every burst has its buffer space reserved before it is issued, so beats are never refused.
  always_ff @(posedge clk) begin
    if (!rst_n) m_axi_rready <= 1'b0;
    else m_axi_rready <= 1'b1;
  end

  // READ DATA INPUT
  logic                  r_valid;
  logic [AXI_DATA_W-1:0] r_data;
  logic [           1:0] r_resp;

  always_ff @(posedge clk) begin
    if (!rst_n) r_valid <= 1'b0;
    else r_valid <= m_axi_rvalid && m_axi_rready;
  end

  always_ff @(posedge clk) begin
    r_data <= m_axi_rdata;
    r_resp <= m_axi_rresp;
  end

  // JOB STATE
  logic stopped;
  logic error_now;
  logic stop_now;
  logic plan_done;

  assign stop_now = cfg.flush || cfg.start || error_now;

  always_ff @(posedge clk) begin
    if (!rst_n) stopped <= 1'b1;
    else if (cfg.flush || error_now) stopped <= 1'b1;
    else if (cfg.start) stopped <= 1'b0;
  end

  // PLAN
  logic [ COUNT8_W-1:0]                    users;
  logic [NGROUPS_W-1:0]                    ngroups;
  logic [    NUSER-1:0][   AXI_ADDR_W-1:4] beat_base;
  logic [    NUSER-1:0][STREAM_WORD_W-1:0] total_words;
  logic [    NUSER-1:0][STREAM_WORD_W-1:0] first_words;
  logic [    NUSER-1:0][ STREAM_BIT_W-1:0] first_end;
  logic [    NUSER-1:0][LAYOUT_BITS_W-1:0] group_bits;
  logic [    NUSER-1:0][        ROW_W-1:0] base_row;
  logic [    NUSER-1:0][      SLICE_W-1:0] size;

  czf_rdma_plan #(
      .REPORT_ROWS  (REPORT_ROWS),
      .ROW_W        (ROW_W),
      .SLICE_W      (SLICE_W),
      .STREAM_WORD_W(STREAM_WORD_W),
      .STREAM_BIT_W (STREAM_BIT_W),
      .LAYOUT_BITS_W(LAYOUT_BITS_W)
  ) u_plan (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (cfg.start),
      .flush      (cfg.flush),
      .job_users  (cfg.job.users),
      .job_period (cfg.job.period),
      .job_ngroups(cfg.job.ngroups),
      .job_addr   (cfg.job.addr),
      .job_layout (cfg.job.layout),
      .layout_cfg (report.layout_cfg),
      .done       (plan_done),
      .users      (users),
      .ngroups    (ngroups),
      .beat_base  (beat_base),
      .total_words(total_words),
      .first_words(first_words),
      .first_end  (first_end),
      .group_bits (group_bits),
      .base_row   (base_row),
      .size       (size)
  );

  assign report.part_valid = plan_done;
  assign report.base_row   = base_row;
  assign report.size       = size;

  // ISSUE
  logic                   burst_push;
  logic [     USER_W-1:0] burst_user;
  logic [BURST_LEN_W-1:0] burst_len_m1;
  logic                   burst_discard;
  logic                   issue_busy;
  logic [    COUNT_W-1:0] outstanding;

  czf_rdma_issue #(
      .SLICE_W      (SLICE_W),
      .STREAM_WORD_W(STREAM_WORD_W),
      .STREAM_BIT_W (STREAM_BIT_W),
      .LAYOUT_BITS_W(LAYOUT_BITS_W),
      .BURST_LEN_W  (BURST_LEN_W),
      .COUNT_W      (COUNT_W)
  ) u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (plan_done && !stopped),
      .drop         (stop_now),
      .users        (users),
      .ngroups      (ngroups),
      .beat_base    (beat_base),
      .total_words  (total_words),
      .first_words  (first_words),
      .first_end    (first_end),
      .group_bits   (group_bits),
      .size         (size),
      .freed        (report.freed),
      .outstanding  (outstanding),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .burst_push   (burst_push),
      .burst_user   (burst_user),
      .burst_len_m1 (burst_len_m1),
      .burst_discard(burst_discard),
      .busy         (issue_busy)
  );

  // OUTSTANDING BURSTS
  // One entry for every accepted burst, in address-handshake order, which is also beat order.
  typedef struct packed {
    logic                   discard;
    logic [USER_W-1:0]      user;
    logic [BURST_LEN_W-1:0] len_m1;
  } burst_t;

  burst_t [MAX_OUTSTANDING-1:0] burst;
  logic   [     FIFO_PTR_W-1:0] head;
  logic   [     FIFO_PTR_W-1:0] tail;
  logic   [    BURST_LEN_W-1:0] beat;
  burst_t                       head_burst;
  logic                         beat_take;
  logic                         beat_last;
  logic                         live;
  logic                         write_now;

  assign head_burst = burst[head];
  assign beat_take  = r_valid && outstanding != '0;
  assign beat_last  = beat_take && beat == head_burst.len_m1;
  assign live       = beat_take && !head_burst.discard;
  assign error_now  = live && r_resp[RRESP_ERROR_BIT];
  assign write_now  = live && !r_resp[RRESP_ERROR_BIT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst       <= '0;
      head        <= '0;
      tail        <= '0;
      outstanding <= '0;
      beat        <= '0;
    end else begin
      if (stop_now) begin
        for (int i = 0; i < MAX_OUTSTANDING; i++) burst[i].discard <= 1'b1;
      end
      if (burst_push) begin
        burst[tail] <= '{discard: burst_discard, user: burst_user, len_m1: burst_len_m1};
        tail        <= tail + 1'b1;
      end
      if (beat_take) begin
        beat <= beat_last ? '0 : beat + 1'b1;
        if (beat_last) head <= head + 1'b1;
      end
      outstanding <= outstanding + COUNT_W'(burst_push) - COUNT_W'(beat_last);
    end
  end

  // ERROR REPORT
  always_ff @(posedge clk) begin
    if (!rst_n) rd.error <= 1'b0;
    else rd.error <= error_now;
  end

  assign rd.idle = outstanding == '0 && !issue_busy;

  // BUFFER WRITE
  logic [ NUSER-1:0][       RING_W-1:0] write_slot;
  logic [ NUSER-1:0][STREAM_WORD_W-1:0] level;
  logic [RING_W-1:0]                    slot;
  logic [RING_W-1:0]                    slot_next;
  logic [ ROW_W-1:0]                    write_row;

  assign slot      = write_slot[head_burst.user];
  assign slot_next = RING_W'(slot + 1'b1);
  assign write_row = base_row[head_burst.user] + slot[RING_W-1:1];

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start || cfg.flush) begin
      write_slot <= '0;
      level      <= '0;
    end else if (write_now) begin
      write_slot[head_burst.user] <=
          (SLICE_W'(slot) + 1'b1 == size[head_burst.user]) ? '0 : slot_next;
      level[head_burst.user] <= level[head_burst.user] + 1'b1;
    end
  end

  assign report.level = level;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    czf_ram_1r1w #(
        .DEPTH(REPORT_ROWS),
        .WIDTH(AXI_DATA_W)
    ) u_ram (
        .clk  (clk),
        .rst_n(rst_n),
        .re   (report.rd_en[b]),
        .raddr(report.rd_row[b]),
        .rdata(report.rd_data[b]),
        .we   (write_now && slot[0] == 1'(b)),
        .waddr(write_row),
        .wdata(r_data)
    );
  end

endmodule
