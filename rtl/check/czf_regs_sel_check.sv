// Assertions on JOB_SEL, the selection table, its lock and its read port, bound into czf_regs.
module czf_regs_sel_check
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB
    input logic [APB_ADDR_W-1:2] paddr,       // bits 1:0 are ignored
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic [APB_DATA_W-1:0] prdata,
    input logic [   FAULT_W-1:0] fault_event,

    // Job queue
    input logic                               doorbell,
    input logic [           1:0]              write_ptr,
    input job_t [JOBQ_DEPTH-1:0]              queue_job,
    input logic [JOBQ_DEPTH-1:0]              queue_valid,
    input logic [JOBQ_DEPTH-1:0][NLAYOUT-1:0] queue_layout_mask,
    input logic [JOBQ_DEPTH-1:0][  NSLOT-1:0] queue_slot_mask,
    input logic [   NLAYOUT-1:0]              layout_lock,
    input logic                               pop,
    input logic                               head_valid,
    // Only the select bit and the candidate count of the head are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input job_t                               head,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                               result_push,

    // Selection table, as held and as given to czf_sel
    input logic                                                        run_sel,
    input logic                                                        sel_lock,
    input sel_cand_t [                         NCAND-1:0]              sel_cands,
    input logic      [                       NSAMPLE-1:0][GROUP_W-1:0] sel_samples,
    input fp_t                                                         sel_alpha2,
    input fp_t                                                         sel_min_metric,
    input logic      [NCAND*3+NSAMPLE*GROUP_W+2*FP_W-1:0]              shared_entries,

    // Read port of czf_jobctl
    input logic                     rd_en,
    input logic      [  CAND_W-1:0] rd_cand,
    input sel_cand_t                rd_data,
    input logic      [SAMPLE_W-1:0] last_index,
    input logic      [ GROUP_W-1:0] last_sample,
    input logic                     table_bad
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
  default disable iff (!judge);

  // APB TRANSFERS
  logic       bus_access;
  logic       waiting;
  logic       start;  // first access cycle
  logic       bus_done;
  logic [1:0] pushed_slot;

  assign bus_access = rst_n && psel && penable;
  assign start      = bus_access && !waiting;
  assign bus_done   = psel && penable && pready && !pslverr;

  always_ff @(posedge clk) begin
    waiting     <= bus_access && !pready;
    pushed_slot <= write_ptr;
  end

  // JOB_SEL
  // Staged like JOB_MODE, and queued with the select bit by the doorbell.
  localparam int MODE_SELECT = 18;
  localparam logic [APB_DATA_W-1:0] JOB_SEL_BITS = 32'h0177_0f1f;

  logic                      job_sel_word;
  logic                      mode_word;
  logic                      select_shadow;
  logic     [APB_DATA_W-1:0] job_sel_shadow;
  sel_job_t                  job_sel_before;
  logic                      select_before;
  sel_job_t                  queued_sel_job;

  assign job_sel_word   = (paddr[APB_ADDR_W-1:2] == REG_JOB_SEL[APB_ADDR_W-1:2]);
  assign mode_word      = (paddr[APB_ADDR_W-1:2] == REG_JOB_MODE[APB_ADDR_W-1:2]);
  assign queued_sel_job = queue_job[pushed_slot].sel_job;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_sel_shadow <= '0;
      select_shadow  <= 1'b0;
    end else if (bus_done && pwrite) begin
      if (job_sel_word) job_sel_shadow <= pwdata & JOB_SEL_BITS;
      if (mode_word) select_shadow <= pwdata[MODE_SELECT];
    end
  end

  always_ff @(posedge clk) begin
    job_sel_before <= {
      job_sel_shadow[24],
      job_sel_shadow[22:20],
      job_sel_shadow[18:16],
      job_sel_shadow[11:8],
      job_sel_shadow[4:0]
    };
    select_before <= select_shadow;
  end

  a_job_sel_read_back :
  assert property (bus_done && !pwrite && job_sel_word |-> prdata == job_sel_shadow);

  a_doorbell_select :
  assert property (doorbell && !pslverr |=> queue_job[pushed_slot].sel == select_before);

  a_doorbell_sel_job :
  assert property (doorbell && !pslverr |=> queued_sel_job == job_sel_before);

  // SELECTION TABLE
  // The checker keeps every word of the table from the accepted writes, masked to its fields.
  // Reads and the table given to the units must match it, it changes under no lock, and the lock
  // is held exactly while a selection job is queued or in czf_jobctl.
  localparam int SEL_WORDS = 4 * NCAND + NSAMPLE + 2;
  localparam int ALPHA2_WORD = 4 * NCAND + NSAMPLE;
  localparam logic [APB_DATA_W-1:0] CAND_BITS[4] = '{
      32'hffff_ffff,
      32'h0000_00ff,
      32'h000f_ffff,
      32'h0000_0037
  };
  localparam logic [APB_DATA_W-1:0] SAMPLE_BITS = 32'h0000_03ff;
  localparam logic [APB_DATA_W-1:0] FLOAT_BITS = 32'h01ff_ffff;
  localparam logic [APB_DATA_W-1:0] ALPHA2_RESET = 32'h007e_0000;  // 0.5

  logic                        sel_window;
  logic       [           9:2] sel_offset;
  logic                        sel_mapped;
  logic       [           7:0] sel_word;
  logic       [APB_DATA_W-1:0] sel_word_bits;
  logic       [APB_DATA_W-1:0] sel_shadow            [SEL_WORDS];
  sel_table_t                  sel_expected;
  logic       [   NLAYOUT-1:0] cand_layouts_expected;
  logic       [   NLAYOUT-1:0] cand_layouts_before;
  logic       [JOBQ_DEPTH-1:0] queued_sel;

  assign sel_window = (paddr[APB_ADDR_W-1:10] == SEL_CAND_BASE[APB_ADDR_W-1:10]);
  assign sel_offset = paddr[9:2];

  always_comb begin
    sel_mapped = 1'b0;
    sel_word = '0;
    sel_word_bits = '0;
    if (sel_offset < 8'(4 * NCAND)) begin
      sel_mapped = 1'b1;
      sel_word = sel_offset;
      sel_word_bits = CAND_BITS[sel_offset[3:2]];
    end else if (sel_offset < 8'(4 * NCAND + NSAMPLE)) begin
      sel_mapped = 1'b1;
      sel_word = sel_offset;
      sel_word_bits = SAMPLE_BITS;
    end else if (sel_offset < 8'(SEL_WORDS)) begin
      sel_mapped = 1'b1;
      sel_word = sel_offset;
      sel_word_bits = FLOAT_BITS;
    end
    sel_mapped = sel_mapped && sel_window;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < SEL_WORDS; w++) sel_shadow[w] <= (w == ALPHA2_WORD) ? ALPHA2_RESET : '0;
    end else if (bus_done && pwrite && sel_mapped) begin
      sel_shadow[sel_word] <= pwdata & sel_word_bits;
    end
  end

  always_comb begin
    for (int c = 0; c < NCAND; c++) begin
      sel_expected.cand[c].addr = {sel_shadow[4*c+1][7:0], sel_shadow[4*c]};
      sel_expected.cand[c].len = sel_shadow[4*c+2][REPORT_LEN_W-1:0];
      sel_expected.cand[c].layout = sel_shadow[4*c+3][LAYOUT_W-1:0];
      sel_expected.cand[c].nc = 3'(sel_shadow[4*c+3][5:4]) + 3'd1;
    end
    for (int i = 0; i < NSAMPLE; i++) sel_expected.sample[i] = sel_shadow[4*NCAND+i][GROUP_W-1:0];
    sel_expected.alpha2 = sel_shadow[ALPHA2_WORD][FP_W-1:0];
    sel_expected.min_metric = sel_shadow[ALPHA2_WORD+1][FP_W-1:0];
    cand_layouts_expected = '0;
    for (int c = 0; c < NCAND; c++) begin
      if (c <= int'(job_sel_shadow[4:0])) begin
        cand_layouts_expected[sel_shadow[4*c+3][LAYOUT_W-1:0]] = 1'b1;
      end
    end
    for (int i = 0; i < JOBQ_DEPTH; i++) queued_sel[i] = queue_valid[i] && queue_job[i].sel;
  end

  always_ff @(posedge clk) cand_layouts_before <= cand_layouts_expected;

  a_sel_read_back :
  assert property (bus_done && !pwrite && sel_mapped |-> prdata == sel_shadow[sel_word]);

  sel_table_t                                      sel_held;
  logic       [NCAND*3+NSAMPLE*GROUP_W+2*FP_W-1:0] shared_expected;

  always_comb begin
    sel_held.cand = sel_cands;
    sel_held.sample = sel_samples;
    sel_held.alpha2 = sel_alpha2;
    sel_held.min_metric = sel_min_metric;
    shared_expected = '0;
    for (int c = 0; c < NCAND; c++) begin
      shared_expected[NSAMPLE*GROUP_W+2*FP_W+3*c+:3] = sel_expected.cand[c].nc;
    end
    shared_expected[2*FP_W+:NSAMPLE*GROUP_W] = sel_expected.sample;
    shared_expected[FP_W+:FP_W] = sel_expected.alpha2;
    shared_expected[0+:FP_W] = sel_expected.min_metric;
  end

  a_sel_entries :
  assert property (sel_held == sel_expected);

  a_sel_shared :
  assert property (shared_entries == shared_expected);

  a_sel_lock :
  assert property (sel_lock == ((queued_sel != '0) || run_sel));

  a_sel_locked_unchanged :
  assert property (disable iff (!settled[1]) $past(sel_lock) |-> $stable(sel_held));

  a_sel_locked_write_refused :
  assert property (start && pwrite && sel_mapped && sel_lock |->
                   pready && pslverr && fault_event[FAULT_LOCKED_WRITE]);

  a_sel_write_taken :
  assert property (start && pwrite && sel_mapped && !sel_lock |-> pready && !pslverr);

  a_sel_read_taken :
  assert property (start && !pwrite && sel_mapped ##1 psel && penable |-> pready && !pslverr);

  a_sel_unmapped :
  assert property (start && sel_window && !sel_mapped |-> fault_event[FAULT_APB_DECODE]);

  // A queued selection job locks the layouts of its candidates and no tone-map slot.
  a_doorbell_sel_layouts :
  assert property (doorbell && !pslverr && select_shadow |=>
                   queue_layout_mask[pushed_slot] == cand_layouts_before &&
                   queue_slot_mask[pushed_slot] == '0);

  for (genvar i = 0; i < JOBQ_DEPTH; i++) begin : g_sel_layout_lock
    a_queued_sel_layouts :
    assert property (queue_valid[i] |-> (queue_layout_mask[i] & ~layout_lock) == '0);
  end

  // A selection job that czf_jobctl has taken keeps the layouts of its candidates locked through
  // its result push, flushed or failing alike.
  logic               engine_sel;
  logic [ CAND_W-1:0] engine_cands_m1;
  logic [NLAYOUT-1:0] engine_layouts;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine_sel <= 1'b0;
    end else if (pop) begin
      engine_sel      <= head_valid && head.sel;
      engine_cands_m1 <= head.sel_job.cands_m1;
    end else if (result_push) begin
      engine_sel <= 1'b0;
    end
  end

  always_comb begin
    engine_layouts = '0;
    for (int c = 0; c < NCAND; c++) begin
      if (CAND_W'(c) <= engine_cands_m1) engine_layouts[sel_expected.cand[c].layout] = 1'b1;
    end
  end

  a_engine_sel_layouts :
  assert property (engine_sel |-> (engine_layouts & ~layout_lock) == '0);

  // READ PORT
  // A candidate read returns the entry of the table in the read cycle, registered, and the data
  // hold until the next read. Reads come only from a selection job, so under the lock. The last
  // sample and the flag of the sample order and thresholds follow the index one cycle later.
  localparam logic [FP_EXP_W-1:0] EXP_ONE = FP_EXP_W'(FP_BIAS);

  logic                    expected_bad;
  sel_cand_t               expected_read;
  logic      [GROUP_W-1:0] expected_last;

  assign expected_read = sel_expected.cand[rd_cand];
  assign expected_last = sel_expected.sample[last_index];

  always_comb begin
    expected_bad = sel_expected.alpha2[FP_W-1] || (sel_expected.alpha2[FP_W-2-:FP_EXP_W] == '0) ||
        (sel_expected.alpha2[FP_W-2-:FP_EXP_W] >= EXP_ONE) ||
        (sel_expected.min_metric[FP_W-1] && (sel_expected.min_metric[FP_W-2-:FP_EXP_W] != '0));
    for (int i = 0; i + 1 < NSAMPLE; i++) begin
      if ((i < int'(last_index)) && (sel_expected.sample[i] >= sel_expected.sample[i+1])) begin
        expected_bad = 1'b1;
      end
    end
  end

  a_cand_index_known :
  assert property (rd_en |-> !$isunknown(rd_cand) && (int'(rd_cand) < NCAND));

  a_cand_read :
  assert property (rd_en |=> rd_data == $past(expected_read));

  a_cand_read_held :
  assert property (disable iff (!settled[1]) !$past(rd_en) |-> $stable(rd_data));

  a_cand_read_locked :
  assert property (rd_en |-> sel_lock);

  a_last_index_known :
  assert property (!$isunknown(last_index));

  a_last_sample :
  assert property (disable iff (!settled[1]) last_sample == $past(expected_last));

  a_table_bad :
  assert property (disable iff (!settled[1]) table_bad == $past(expected_bad));

endmodule

bind czf_regs czf_regs_sel_check u_regs_sel_check (
    .clk              (clk),
    .rst_n            (rst_n),
    .paddr            (paddr[APB_ADDR_W-1:2]),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .pwdata           (pwdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .prdata           (prdata),
    .fault_event      (fault_event),
    .doorbell         (u_jobs.doorbell),
    .write_ptr        (u_jobs.write_ptr),
    .queue_job        (u_jobs.queue_job),
    .queue_valid      (u_jobs.queue_valid),
    .queue_layout_mask(u_jobs.queue_layout_mask),
    .queue_slot_mask  (u_jobs.queue_slot_mask),
    .layout_lock      (u_tables.layout_lock),
    .pop              (jobq.pop),
    .head_valid       (jobq.head_valid),
    .head             (jobq.head),
    .result_push      (jobq.result_push),
    .run_sel          (jobq.run_sel),
    .sel_lock         (u_sel.lock),
    .sel_cands        (u_sel.cand),
    .sel_samples      (u_sel.sample),
    .sel_alpha2       (u_sel.alpha2),
    .sel_min_metric   (u_sel.min_metric),
    .shared_entries   (seltab.entries),
    .rd_en            (seltab.rd_en),
    .rd_cand          (seltab.rd_cand),
    .rd_data          (seltab.rd_data),
    .last_index       (seltab.last_index),
    .last_sample      (seltab.last_sample),
    .table_bad        (seltab.table_bad)
);
