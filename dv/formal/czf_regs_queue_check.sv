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
    input logic                 head_valid,
    input logic                 head_flushed,
    input logic [          7:0] head_id,
    input logic                 pop,
    input logic                 result_space,
    input logic                 result_push,
    input logic [          7:0] result_id,
    input logic [NGROUPS_W-1:0] result_limited,

    // Queue state
    input logic [           2:0] queue_count,
    input logic [JOBQ_DEPTH-1:0] queue_valid,
    input logic [           2:0] result_count,
    input logic [           7:0] result_head_id,
    input logic [ NGROUPS_W-1:0] result_head_limited
);

  localparam int QUEUE_W = $clog2(JOBQ_DEPTH + 1);
  localparam int TAG_W = 8;
  localparam int RESULT_W = NGROUPS_W + TAG_W;  // limited count, then the tag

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
  logic                  doorbell;
  logic                  flush;
  logic                  result_pop;
  logic                  read_status;
  logic                  read_result;
  logic                  read_limited;

  assign done         = psel && penable && pready;
  assign word         = paddr_word;
  assign write_job_id = done && pwrite && word == REG_JOB_ID[APB_ADDR_W-1:2];
  assign doorbell     = done && pwrite && word == REG_DOORBELL[APB_ADDR_W-1:2];
  assign flush        = done && pwrite && word == REG_CTRL[APB_ADDR_W-1:2] && pwdata[CTRL_FLUSH];
  assign result_pop   = done && pwrite && word == REG_RESULT_POP[APB_ADDR_W-1:2];
  assign read_status  = done && !pwrite && word == REG_STATUS[APB_ADDR_W-1:2];
  assign read_result  = done && !pwrite && word == REG_RESULT_INFO[APB_ADDR_W-1:2];
  assign read_limited = done && !pwrite && word == REG_RESULT_LIMITED[APB_ADDR_W-1:2];

  logic [TAG_W-1:0] job_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) job_tag <= '0;
    else if (write_job_id) job_tag <= pwdata[TAG_W-1:0];
  end

  // REFERENCE QUEUES
  logic [ QUEUE_W-1:0] job_count;
  logic [   TAG_W-1:0] job_head;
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
      .WIDTH(TAG_W)
  ) u_job_ref (
      .clk        (clk),
      .rst_n      (rst_n),
      .push       (doorbell),
      .push_tag   (job_tag),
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
      .push_tag   ({result_limited, result_id}),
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
  assert property (job_count != '0 |-> head_id == job_head)
  else $error("queue head tag %0h, reference %0h", head_id, job_head);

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
  assert property (result_ref_count != '0 |-> result_head_limited == result_head[RESULT_W-1:TAG_W])
  else
    $error(
        "result head limited count %0d, reference %0d",
        result_head_limited,
        result_head[RESULT_W-1:TAG_W]
    );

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
                   prdata == APB_DATA_W'(start_result_head[RESULT_W-1:TAG_W]) && !pslverr)
  else $error("RESULT_LIMITED %0d, reference %0d", prdata, start_result_head[RESULT_W-1:TAG_W]);

  a_result_limited_empty :
  assert property (read_limited && start_result_count == '0 |-> prdata == '0 && !pslverr)
  else $error("RESULT_LIMITED not zero with the FIFO empty");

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
    .clk                (clk),
    .rst_n              (rst_n),
    .paddr_word         (paddr[APB_ADDR_W-1:2]),
    .psel               (psel),
    .penable            (penable),
    .pwrite             (pwrite),
    .pwdata             (pwdata),
    .pready             (pready),
    .prdata             (prdata),
    .pslverr            (pslverr),
    .head_valid         (jobq.head_valid),
    .head_flushed       (jobq.head_flushed),
    .head_id            (jobq.head.id),
    .pop                (jobq.pop),
    .result_space       (jobq.result_space),
    .result_push        (jobq.result_push),
    .result_id          (jobq.result_id),
    .result_limited     (jobq.result_limited),
    .queue_count        (u_jobs.queue_count),
    .queue_valid        (u_jobs.queue_valid),
    .result_count       (u_jobs.result_count),
    .result_head_id     (u_jobs.result_entry[0].id),
    .result_head_limited(u_jobs.result_entry[0].limited)
);
