// Order, bound and refusal of the job queue and the result FIFO of czf_regs, as concurrent assertions.
module czf_regs_queue_check
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input logic [APB_ADDR_W-1:2] paddr_word,  // bits 1:0 are ignored
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic                  pready,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pslverr,

    // Job queue and result FIFO at czf_jobctl
    input logic                                 head_valid,
    input logic                                 head_flushed,
    input logic     [          7:0]             head_id,
    input logic                                 head_sel,
    input sel_job_t                             head_sel_job,
    input logic                                 pop,
    input logic                                 result_space,
    input logic                                 result_push,
    input logic     [          7:0]             result_id,
    input logic     [NGROUPS_W-1:0]             result_limited,
    input logic     [ COUNT8_W-1:0]             result_sel_users,
    input logic     [ COUNT8_W-1:0]             result_sel_streams,
    input logic     [    NUSER-1:0][CAND_W-1:0] result_sel_order,

    // Queue state
    input logic [           2:0]             queue_count,
    input logic [JOBQ_DEPTH-1:0]             queue_valid,
    input logic [           2:0]             result_count,
    input logic [           7:0]             result_head_id,
    input logic [ NGROUPS_W-1:0]             result_head_limited,
    input logic [  COUNT8_W-1:0]             result_head_sel_users,
    input logic [  COUNT8_W-1:0]             result_head_sel_streams,
    input logic [     NUSER-1:0][CAND_W-1:0] result_head_sel_order
);

  localparam int QUEUE_W = $clog2(JOBQ_DEPTH + 1);
  localparam int TAG_W = 8;
  localparam int SEL_JOB_W = $bits(sel_job_t);
  localparam int JOB_W = 1 + SEL_JOB_W + TAG_W;  // select bit, JOB_SEL fields, then the tag
  localparam int SEL_RESULT_W = 2 * COUNT8_W + NUSER * CAND_W;
  localparam int RESULT_W = SEL_RESULT_W + NGROUPS_W + TAG_W;  // selection, limited count, tag
  localparam int LIMITED_LSB = TAG_W;
  localparam int USERS_LSB = LIMITED_LSB + NGROUPS_W;
  localparam int STREAMS_LSB = USERS_LSB + COUNT8_W;
  localparam int ORDER_LSB = STREAMS_LSB + COUNT8_W;
  localparam int HALF = NUSER / 2;  // candidates in one order word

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
  default disable iff (!judge);

  // COMPLETED TRANSFERS
  logic                  done;
  logic [APB_ADDR_W-1:2] word;
  logic                  write_job_id;
  logic                  write_job_mode;
  logic                  write_job_sel;
  logic                  doorbell;
  logic                  flush;
  logic                  result_pop;
  logic                  read_status;
  logic                  read_result;
  logic                  read_limited;
  logic                  read_sel;
  logic                  read_order0;
  logic                  read_order1;

  assign done           = psel && penable && pready;
  assign word           = paddr_word;
  assign write_job_id   = done && pwrite && word == REG_JOB_ID[APB_ADDR_W-1:2];
  assign write_job_mode = done && pwrite && word == REG_JOB_MODE[APB_ADDR_W-1:2];
  assign write_job_sel  = done && pwrite && word == REG_JOB_SEL[APB_ADDR_W-1:2];
  assign doorbell       = done && pwrite && word == REG_DOORBELL[APB_ADDR_W-1:2];
  assign flush          = done && pwrite && word == REG_CTRL[APB_ADDR_W-1:2] && pwdata[CTRL_FLUSH];
  assign result_pop     = done && pwrite && word == REG_RESULT_POP[APB_ADDR_W-1:2];
  assign read_status    = done && !pwrite && word == REG_STATUS[APB_ADDR_W-1:2];
  assign read_result    = done && !pwrite && word == REG_RESULT_INFO[APB_ADDR_W-1:2];
  assign read_limited   = done && !pwrite && word == REG_RESULT_LIMITED[APB_ADDR_W-1:2];
  assign read_sel       = done && !pwrite && word == REG_RESULT_SEL[APB_ADDR_W-1:2];
  assign read_order0    = done && !pwrite && word == REG_RESULT_SEL_ORDER0[APB_ADDR_W-1:2];
  assign read_order1    = done && !pwrite && word == REG_RESULT_SEL_ORDER1[APB_ADDR_W-1:2];

  logic     [   TAG_W-1:0] job_tag;
  logic                    job_select;
  sel_job_t                job_sel;
  logic     [   JOB_W-1:0] job_entry;
  logic     [RESULT_W-1:0] result_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_tag    <= '0;
      job_select <= 1'b0;
      job_sel    <= '0;
    end else begin
      if (write_job_id) job_tag <= pwdata[TAG_W-1:0];
      if (write_job_mode) job_select <= pwdata[18];
      if (write_job_sel) begin
        job_sel <= {pwdata[24], pwdata[22:20], pwdata[18:16], pwdata[11:8], pwdata[4:0]};
      end
    end
  end

  assign job_entry = {job_select, job_sel, job_tag};
  assign result_entry = {
    result_sel_order, result_sel_streams, result_sel_users, result_limited, result_id
  };

  // REFERENCE QUEUES
  logic [ QUEUE_W-1:0] job_count;
  logic [   JOB_W-1:0] job_head;
  logic                job_head_flushed;
  logic                job_full;
  logic [ QUEUE_W-1:0] result_ref_count;
  logic [RESULT_W-1:0] result_head;
  logic                result_full;
  // Results are never marked.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                result_head_marked;
  /* verilator lint_on UNUSEDSIGNAL */

  czf_fifo_ref #(
      .DEPTH(JOBQ_DEPTH),
      .WIDTH(JOB_W)
  ) u_job_ref (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (doorbell),
      .push_tag   (job_entry),
      .pop        (pop),
      .mark       (flush),
      .count      (job_count),
      .head_tag   (job_head),
      .head_marked(job_head_flushed),
      .full       (job_full)
  );

  czf_fifo_ref #(
      .DEPTH(RESQ_DEPTH),
      .WIDTH(RESULT_W)
  ) u_result_ref (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (result_push),
      .push_tag   (result_entry),
      .pop        (result_pop),
      .mark       (1'b0),
      .count      (result_ref_count),
      .head_tag   (result_head),
      .head_marked(result_head_marked),
      .full       (result_full)
  );

  // FIRST ACCESS CYCLE
  logic                waiting;
  logic                access_start;
  logic [ QUEUE_W-1:0] start_job_count;
  logic [ QUEUE_W-1:0] start_result_count;
  logic [RESULT_W-1:0] start_result_head;

  always_ff @(posedge clk) waiting <= rst_n && psel && penable && !pready;

  assign access_start = rst_n && psel && penable && !waiting;

  always_ff @(posedge clk) begin
    if (access_start) begin
      start_job_count    <= job_count;
      start_result_count <= result_ref_count;
      start_result_head  <= result_head;
    end
  end

  // CZF_JOBCTL CONTRACT
  m_pop_valid :
  assert property (pop |-> head_valid)
  else $error("job taken from an empty queue");

  m_push_space :
  assert property (result_push |-> result_space)
  else $error("result pushed without space");

  // JOB QUEUE ORDER
  a_job_head_present :
  assert property (head_valid == (job_count != '0))
  else $error("queue head valid disagrees with the reference count %0d", job_count);

  a_job_head_tag :
  assert property (job_count != '0 |-> head_id == job_head[TAG_W-1:0])
  else $error("queue head tag %0h, reference %0h", head_id, job_head[TAG_W-1:0]);

  a_job_head_sel_job :
  assert property (job_count != '0 |-> head_sel_job == job_head[TAG_W+:SEL_JOB_W])
  else $error("queue head JOB_SEL %0h, reference %0h", head_sel_job, job_head[TAG_W+:SEL_JOB_W]);

  a_job_head_select :
  assert property (job_count != '0 |-> head_sel == job_head[JOB_W-1])
  else $error("queue head select bit %0b, reference %0b", head_sel, job_head[JOB_W-1]);

  a_job_head_flush :
  assert property (job_count != '0 |-> head_flushed == job_head_flushed)
  else $error("queue head flush mark disagrees with the reference");

  // JOB QUEUE BOUND AND REFUSAL
  a_job_count_bound :
  assert property (queue_count <= QUEUE_W'(JOBQ_DEPTH))
  else $error("job queue holds %0d", queue_count);

  a_job_count_valid :
  assert property ($countones(queue_valid) == queue_count)
  else $error("job queue valid bits disagree with its count");

  a_job_count_ref :
  assert property (queue_count == job_count)
  else $error("job queue count %0d, reference %0d", queue_count, job_count);

  a_job_count_status :
  assert property (read_status |-> prdata[2:0] == start_job_count && !pslverr)
  else $error("STATUS shows %0d queued jobs, reference %0d", prdata[2:0], start_job_count);

  a_job_doorbell_refused :
  assert property (doorbell |-> pslverr == job_full)
  else $error("doorbell with %0d queued answered PSLVERR=%0b", job_count, pslverr);

  // RESULT FIFO
  a_result_head_tag :
  assert property (result_ref_count != '0 |-> result_head_id == result_head[TAG_W-1:0])
  else $error("result head tag %0h, reference %0h", result_head_id, result_head[TAG_W-1:0]);

  a_result_head_limited :
  assert property (result_ref_count != '0 |->
                   result_head_limited == result_head[LIMITED_LSB+:NGROUPS_W])
  else
    $error(
        "result head limited count %0d, reference %0d",
        result_head_limited,
        result_head[LIMITED_LSB+:NGROUPS_W]
    );

  a_result_head_sel :
  assert property (result_ref_count != '0 |->
                   {result_head_sel_order, result_head_sel_streams, result_head_sel_users} ==
                   result_head[RESULT_W-1:USERS_LSB])
  else $error("result head selection fields disagree with the reference");

  a_result_info_valid :
  assert property (read_result |-> prdata[13] == (start_result_count != '0) && !pslverr)
  else $error("RESULT_INFO valid bit disagrees with the reference");

  a_result_info_tag :
  assert property (read_result && start_result_count != '0 |->
                   prdata[7:0] == start_result_head[TAG_W-1:0])
  else $error("RESULT_INFO tag %0h, reference %0h", prdata[7:0], start_result_head[TAG_W-1:0]);

  a_result_info_empty :
  assert property (read_result && start_result_count == '0 |-> prdata == '0)
  else $error("RESULT_INFO not zero with the FIFO empty");

  a_result_limited_read :
  assert property (read_limited && start_result_count != '0 |->
                   prdata == APB_DATA_W'(start_result_head[LIMITED_LSB+:NGROUPS_W]) && !pslverr)
  else
    $error("RESULT_LIMITED %0d, reference %0d", prdata, start_result_head[LIMITED_LSB+:NGROUPS_W]);

  a_result_limited_empty :
  assert property (read_limited && start_result_count == '0 |-> prdata == '0 && !pslverr)
  else $error("RESULT_LIMITED not zero with the FIFO empty");

  // RESULT_SEL and the order words, as the register map places the fields
  logic [APB_DATA_W-1:0] start_sel_word;
  logic [APB_DATA_W-1:0] start_order0_word;
  logic [APB_DATA_W-1:0] start_order1_word;

  always_comb begin
    start_sel_word = '0;
    start_order0_word = '0;
    start_order1_word = '0;
    if (start_result_count != '0) begin
      start_sel_word[3:0]  = start_result_head[USERS_LSB+:COUNT8_W];
      start_sel_word[11:8] = start_result_head[STREAMS_LSB+:COUNT8_W];
      for (int i = 0; i < HALF; i++) begin
        start_order0_word[8*i+:CAND_W] = start_result_head[ORDER_LSB+CAND_W*i+:CAND_W];
        start_order1_word[8*i+:CAND_W] = start_result_head[ORDER_LSB+CAND_W*(HALF+i)+:CAND_W];
      end
    end
  end

  a_result_sel_read :
  assert property (read_sel |-> prdata == start_sel_word && !pslverr)
  else $error("RESULT_SEL %0h, reference %0h", prdata, start_sel_word);

  a_result_order0_read :
  assert property (read_order0 |-> prdata == start_order0_word && !pslverr)
  else $error("RESULT_SEL_ORDER0 %0h, reference %0h", prdata, start_order0_word);

  a_result_order1_read :
  assert property (read_order1 |-> prdata == start_order1_word && !pslverr)
  else $error("RESULT_SEL_ORDER1 %0h, reference %0h", prdata, start_order1_word);

  a_result_count_bound :
  assert property (result_count <= QUEUE_W'(RESQ_DEPTH))
  else $error("result FIFO holds %0d", result_count);

  a_result_count_ref :
  assert property (result_count == result_ref_count)
  else $error("result FIFO count %0d, reference %0d", result_count, result_ref_count);

  a_result_space :
  assert property (result_space == !result_full)
  else $error("result space disagrees with the reference count");

  a_result_count_status :
  assert property (read_status |-> prdata[6:4] == start_result_count)
  else $error("STATUS shows %0d results, reference %0d", prdata[6:4], start_result_count);

endmodule

bind czf_regs czf_regs_queue_check u_regs_queue_check (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .paddr_word             (paddr[APB_ADDR_W-1:2]),
    .psel                   (psel),
    .penable                (penable),
    .pwrite                 (pwrite),
    .pwdata                 (pwdata),
    .pready                 (pready),
    .prdata                 (prdata),
    .pslverr                (pslverr),
    .head_valid             (jobq.head_valid),
    .head_flushed           (jobq.head_flushed),
    .head_id                (jobq.head.id),
    .head_sel               (jobq.head.sel),
    .head_sel_job           (jobq.head.sel_job),
    .pop                    (jobq.pop),
    .result_space           (jobq.result_space),
    .result_push            (jobq.result_push),
    .result_id              (jobq.result_id),
    .result_limited         (jobq.result_limited),
    .result_sel_users       (jobq.result_sel_users),
    .result_sel_streams     (jobq.result_sel_streams),
    .result_sel_order       (jobq.result_sel_order),
    .queue_count            (u_jobs.queue_count),
    .queue_valid            (u_jobs.queue_valid),
    .result_count           (u_jobs.result_count),
    .result_head_id         (u_jobs.result_entry[0].id),
    .result_head_limited    (u_jobs.result_entry[0].limited),
    .result_head_sel_users  (u_jobs.result_entry[0].sel_users),
    .result_head_sel_streams(u_jobs.result_entry[0].sel_streams),
    .result_head_sel_order  (u_jobs.result_entry[0].sel_order)
);
