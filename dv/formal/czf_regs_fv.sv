// Formal harness of czf_regs: free ports, the APB and czf_jobctl contracts, and queue properties.
module czf_regs_fv
  import czf_pkg::*;
#(
    parameter string PROOF = "all"  // property group to assert, the rest are left out
) (
    input logic clk,
    input logic rst_n,

    // APB4 requester
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [           2:0] pprot,

    input logic [TSF_W-1:0] tsf,

    // czf_jobctl
    input logic                                    pop,
    input logic                                    result_push,
    input logic        [          7:0]             result_id,
    input job_status_e                             result_status,
    input logic                                    result_bank,
    input logic                                    result_overflow,
    input logic        [NGROUPS_W-1:0]             result_singular,
    input logic        [         31:0]             result_weight_sat,
    input logic        [         31:0]             result_cycles_doorbell,
    input logic        [         31:0]             result_cycles_dispatch,
    input logic        [         31:0]             result_slot_delay,
    input logic        [NGROUPS_W-1:0]             result_limited,
    input logic        [ COUNT8_W-1:0]             result_sel_users,
    input logic        [ COUNT8_W-1:0]             result_sel_streams,
    input logic        [    NUSER-1:0][CAND_W-1:0] result_sel_order,
    input logic                                    busy,
    input logic                                    reads_owed,
    input logic        [  NLAYOUT-1:0]             run_layouts,
    input logic        [    NSLOT-1:0]             run_slots,
    input logic                                    run_sel,
    input logic                                    slot_skipped,
    input logic                                    weight_saturated,
    input logic                                    group_singular,
    input logic                                    axi_error,

    // czf_unpack and czf_seq
    input logic                       desc_rd_en,
    input logic        [LAYOUT_W-1:0] desc_rd_layout,
    input logic        [ FIELD_W-2:0] desc_rd_pair,
    input logic                       tmap_rd_en,
    input logic        [  SLOT_W-1:0] tmap_rd_slot,
    input logic        [  TONE_W-1:0] tmap_rd_tone,
    input logic        [   NSLOT-1:0] slot_ref,
    input bank_state_e [   NBANK-1:0] bank_state,
    input logic                       active_bank,
    input logic        [         1:0] pending_count,
    input logic                       current_muted,
    input logic                       ppdu_muted,
    input logic                       tone_range,
    input logic                       tone_sat,
    input logic                       txv_refused,
    input logic                       active_write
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

  localparam bit CHECK_ALL = PROOF == "all";
  localparam bit CHECK_JOB_ORDER = CHECK_ALL || PROOF == "job_order";
  localparam bit CHECK_JOB_BOUND = CHECK_ALL || PROOF == "job_bound";
  localparam bit CHECK_JOB_FULL = CHECK_ALL || PROOF == "job_full";
  localparam bit CHECK_RESULT_ORDER = CHECK_ALL || PROOF == "result_order";
  localparam bit CHECK_RESULT_BOUND = CHECK_ALL || PROOF == "result_bound";
  localparam bit CHECK_APB = CHECK_ALL || PROOF == "apb";
  localparam bit CHECK_SEL_LOCK = CHECK_ALL || PROOF == "sel_lock";
  localparam bit CHECK_SEL_HELD = CHECK_ALL || PROOF == "sel_held";
  localparam bit EARLY_DROP = PROOF == "apb";  // requester may leave an access phase early
  localparam bit CHECK_COVER = PROOF == "cover";

  // DESIGN
  czf_jobq_if jobq ();
  czf_desc_if desc ();
  czf_tmap_if tmap ();
  czf_seqctl_if seqctl ();
  czf_seltab_if seltab ();

  logic                  pready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pslverr;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  irq;  // no property on the interrupt
  /* verilator lint_on UNUSEDSIGNAL */

  assign jobq.pop                    = pop;
  assign jobq.result_push            = result_push;
  assign jobq.result_id              = result_id;
  assign jobq.result_status          = result_status;
  assign jobq.result_bank            = result_bank;
  assign jobq.result_overflow        = result_overflow;
  assign jobq.result_singular        = result_singular;
  assign jobq.result_weight_sat      = result_weight_sat;
  assign jobq.result_cycles_doorbell = result_cycles_doorbell;
  assign jobq.result_cycles_dispatch = result_cycles_dispatch;
  assign jobq.result_slot_delay      = result_slot_delay;
  assign jobq.result_limited         = result_limited;
  assign jobq.result_sel_users       = result_sel_users;
  assign jobq.result_sel_streams     = result_sel_streams;
  assign jobq.result_sel_order       = result_sel_order;
  assign jobq.busy                   = busy;
  assign jobq.reads_owed             = reads_owed;
  assign jobq.run_layouts            = run_layouts;
  assign jobq.run_slots              = run_slots;
  assign jobq.run_sel                = run_sel;
  assign jobq.slot_skipped           = slot_skipped;
  assign jobq.weight_saturated       = weight_saturated;
  assign jobq.group_singular         = group_singular;
  assign jobq.axi_error              = axi_error;
  assign desc.rd_en                  = desc_rd_en;
  assign desc.rd_layout              = desc_rd_layout;
  assign desc.rd_pair                = desc_rd_pair;
  assign tmap.rd_en                  = tmap_rd_en;
  assign tmap.rd_slot                = tmap_rd_slot;
  assign tmap.rd_tone                = tmap_rd_tone;
  assign tmap.slot_ref               = slot_ref;
  assign seqctl.bank_state           = bank_state;
  assign seqctl.active_bank          = active_bank;
  assign seqctl.pending_count        = pending_count;
  assign seqctl.current_muted        = current_muted;
  assign seqctl.ppdu_muted           = ppdu_muted;
  assign seqctl.tone_range           = tone_range;
  assign seqctl.tone_sat             = tone_sat;
  assign seqctl.txv_refused          = txv_refused;
  assign seqctl.active_write         = active_write;

  czf_regs dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr),
      .tsf    (tsf),
      .irq    (irq),
      .jobq   (jobq),
      .desc   (desc),
      .tmap   (tmap),
      .seqctl (seqctl),
      .seltab (seltab)
  );

  // FIRST CYCLE
  // The harness alone has an initial value, so that every proof starts in reset with the bus idle.
  /* verilator lint_off PROCASSINIT */
  logic started = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) started <= 1'b1;

  always @(posedge clk) begin
    if (!started) assume (!rst_n && !psel);
  end

  // APB REQUESTER
  // A transfer is a setup cycle, then access cycles with the same request until PREADY. In the APB
  // proof the requester may also drop PSEL or PENABLE before PREADY, which APB does not allow, so
  // that an abandoned read is covered.
  logic                  last_sel;
  logic                  last_enable;
  logic                  last_ready;
  logic [APB_ADDR_W-1:0] last_addr;
  logic                  last_write;
  logic [APB_DATA_W-1:0] last_wdata;
  logic                  transfer_open;

  always_ff @(posedge clk) begin
    last_sel    <= psel;
    last_enable <= penable;
    last_ready  <= pready;
    last_addr   <= paddr;
    last_write  <= pwrite;
    last_wdata  <= pwdata;
  end

  assign transfer_open = last_sel && !(last_enable && last_ready);

  always @(posedge clk) begin
    if (started) begin
      assume (!penable || (psel && transfer_open));
      if (transfer_open && (!EARLY_DROP || (psel && penable))) begin
        assume (psel && penable);
        assume (paddr == last_addr && pwrite == last_write && pwdata == last_wdata);
      end
    end
  end

  // CZF_JOBCTL CONTRACT
  // The head is taken only when valid, and a result is pushed only into a free entry.
  always @(posedge clk) begin
    if (started) begin
      assume (!pop || jobq.head_valid);
      assume (!result_push || jobq.result_space);
    end
  end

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
  assign word           = paddr[APB_ADDR_W-1:2];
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

  // Tag of the next doorbell, as firmware last wrote JOB_ID, the JOB_MODE select bit and JOB_SEL.
  logic     [TAG_W-1:0] job_tag;
  logic                 job_select;
  sel_job_t             job_sel;
  logic     [JOB_W-1:0] job_entry;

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

  // A result as its registers read: RESULT_SEL, the candidates of both order words, the limited
  // count and the tag.
  logic [RESULT_W-1:0] result_entry;

  assign result_entry = {
    result_sel_order, result_sel_streams, result_sel_users, result_limited, result_id
  };

  // REFERENCE QUEUES
  logic [ QUEUE_W-1:0] job_count;
  logic [   JOB_W-1:0] job_head;
  logic                job_head_flushed;
  logic                job_full;
  logic [ QUEUE_W-1:0] result_count;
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
      .count      (result_count),
      .head_tag   (result_head),
      .head_marked(result_head_marked),
      .full       (result_full)
  );

  // FIRST ACCESS CYCLE
  // A read returns what its register held in its first access cycle, so the reference is kept
  // from that cycle. A transfer held through reset starts again in the first cycle out of reset.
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
      start_result_count <= result_count;
      start_result_head  <= result_head;
    end
  end

  // PROPERTIES
  logic check;

  assign check = started && rst_n;

  // Jobs leave in doorbell order with the tag and flush mark they had, none lost or repeated.
  if (CHECK_JOB_ORDER) begin : g_job_order
    always @(posedge clk) begin
      if (check) begin
        job_head_present : assert (jobq.head_valid == (job_count != '0));
        if (job_count != '0) begin
          job_head_tag : assert (jobq.head.id == job_head[TAG_W-1:0]);
          job_head_sel_job : assert (jobq.head.sel_job == job_head[TAG_W+:SEL_JOB_W]);
          job_head_select : assert (jobq.head.sel == job_head[JOB_W-1]);
          job_head_flush : assert (jobq.head_flushed == job_head_flushed);
        end
      end
    end
  end

  // The queue holds at most four jobs, and STATUS counts them.
  if (CHECK_JOB_BOUND) begin : g_job_bound
    always @(posedge clk) begin
      if (check) begin
        job_count_bound : assert (dut.u_jobs.queue_count <= QUEUE_W'(JOBQ_DEPTH));
        job_count_valid : assert ($countones(dut.u_jobs.queue_valid) == dut.u_jobs.queue_count);
        job_count_ref : assert (dut.u_jobs.queue_count == job_count);
      end
      if (check && read_status) begin
        job_count_status : assert (prdata[2:0] == start_job_count && !pslverr);
      end
    end
  end

  // A doorbell is refused exactly when four jobs are queued at the start of its cycle.
  if (CHECK_JOB_FULL) begin : g_job_full
    always @(posedge clk) begin
      if (check && doorbell) begin
        job_doorbell_refused : assert (pslverr == job_full);
      end
    end
  end

  // Results leave in push order, none lost or repeated, and RESULT_INFO, RESULT_LIMITED and the
  // selection registers show the head.
  function automatic logic [APB_DATA_W-1:0] sel_word(input logic [RESULT_W-1:0] entry);
    logic [APB_DATA_W-1:0] value;
    value       = '0;
    value[3:0]  = entry[USERS_LSB+:COUNT8_W];
    value[11:8] = entry[STREAMS_LSB+:COUNT8_W];
    return value;
  endfunction

  function automatic logic [APB_DATA_W-1:0] order_word(input logic [RESULT_W-1:0] entry,
                                                       input int half);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    for (int i = 0; i < HALF; i++) begin
      value[8*i+:CAND_W] = entry[ORDER_LSB+CAND_W*(HALF*half+i)+:CAND_W];
    end
    return value;
  endfunction

  if (CHECK_RESULT_ORDER) begin : g_result_order
    always @(posedge clk) begin
      if (check && result_count != '0) begin
        result_head_tag : assert (dut.u_jobs.result_entry[0].id == result_head[TAG_W-1:0]);
        result_head_limited :
        assert (dut.u_jobs.result_entry[0].limited == result_head[LIMITED_LSB+:NGROUPS_W]);
        result_head_sel :
        assert (dut.u_jobs.result_entry[0].sel_users == result_head[USERS_LSB+:COUNT8_W] &&
                dut.u_jobs.result_entry[0].sel_streams == result_head[STREAMS_LSB+:COUNT8_W] &&
                dut.u_jobs.result_entry[0].sel_order == result_head[ORDER_LSB+:NUSER*CAND_W]);
      end
      if (check && read_result) begin
        result_info_valid : assert (prdata[13] == (start_result_count != '0) && !pslverr);
        if (start_result_count != '0)
          result_info_tag :
          assert (prdata[7:0] == start_result_head[TAG_W-1:0]);
          else result_info_empty : assert (prdata == '0);
      end
      if (check && read_limited) begin
        if (start_result_count != '0)
          result_limited_read :
          assert (prdata == APB_DATA_W'(start_result_head[LIMITED_LSB+:NGROUPS_W]) && !pslverr);
          else result_limited_empty : assert (prdata == '0 && !pslverr);
      end
      if (check && read_sel) begin
        if (start_result_count != '0)
          result_sel_read :
          assert (prdata == sel_word(start_result_head) && !pslverr);
          else result_sel_empty : assert (prdata == '0 && !pslverr);
      end
      if (check && read_order0) begin
        if (start_result_count != '0)
          result_order0_read :
          assert (prdata == order_word(start_result_head, 0) && !pslverr);
          else result_order0_empty : assert (prdata == '0 && !pslverr);
      end
      if (check && read_order1) begin
        if (start_result_count != '0)
          result_order1_read :
          assert (prdata == order_word(start_result_head, 1) && !pslverr);
          else result_order1_empty : assert (prdata == '0 && !pslverr);
      end
    end
  end

  // The result FIFO holds at most four, offers space exactly when it has a free entry, and
  // STATUS counts it.
  if (CHECK_RESULT_BOUND) begin : g_result_bound
    always @(posedge clk) begin
      if (check) begin
        result_count_bound : assert (dut.u_jobs.result_count <= QUEUE_W'(RESQ_DEPTH));
        result_count_ref : assert (dut.u_jobs.result_count == result_count);
        result_space : assert (jobq.result_space == !result_full);
      end
      if (check && read_status) begin
        result_count_status : assert (prdata[6:4] == start_result_count);
      end
    end
  end

  // APB TIMING
  // Reads are classed from the bus and the lock inputs. A register, unmapped or locked tone-map
  // read completes one cycle after its first access cycle, a table read three cycles after, and
  // either only while the access phase lasts.
  localparam int TABLE_WAITS = 3;

  logic                 desc_window;
  logic                 tmap_window;
  logic                 slot_locked;
  logic                 table_class;
  logic                 register_due;
  logic [TABLE_WAITS:1] table_due;
  logic                 ready_due;
  logic                 bus_fault;
  logic                 read_refused;
  logic                 refused_last;
  logic                 locked_read_last;
  logic                 sel_window;
  logic                 sel_mapped;
  logic                 sel_locked;

  assign desc_window = (paddr[APB_ADDR_W-1:10] == DESC_WINDOW_BASE[APB_ADDR_W-1:10]) ||
      (paddr[APB_ADDR_W-1:10] == DESC_WINDOW_HI_BASE[APB_ADDR_W-1:10]);
  assign tmap_window = (paddr[APB_ADDR_W-1:16] == TMAP_WINDOW_BASE[APB_ADDR_W-1:16]);
  assign slot_locked = dut.u_tables.slot_lock[paddr[15:14]];
  assign table_class = desc_window || (tmap_window && !slot_locked);
  assign sel_window = (paddr[APB_ADDR_W-1:10] == SEL_CAND_BASE[APB_ADDR_W-1:10]);
  assign sel_mapped = sel_window && (!paddr[9] || paddr[9:6] == SEL_SAMPLE_BASE[9:6] ||
                                     paddr[9:3] == REG_SEL_ALPHA2[9:3]);
  assign sel_locked = dut.u_sel.lock;
  assign ready_due = (access_start && pwrite) ||
      (rst_n && psel && penable && (register_due || table_due[TABLE_WAITS]));
  assign bus_fault = dut.fault_event[FAULT_DOORBELL_FULL] || dut.fault_event[FAULT_LOCKED_WRITE] ||
      dut.fault_event[FAULT_APB_DECODE] || dut.fault_event[FAULT_BAD_ENTRY];
  assign read_refused = dut.fault_event[FAULT_LOCKED_WRITE] || dut.fault_event[FAULT_APB_DECODE];

  always_ff @(posedge clk) begin
    register_due     <= access_start && !pwrite && !table_class;
    table_due[1]     <= access_start && !pwrite && table_class;
    table_due[2]     <= table_due[1] && rst_n && psel && penable;
    table_due[3]     <= table_due[2] && rst_n && psel && penable;
    refused_last     <= access_start && !pwrite && read_refused;
    locked_read_last <= access_start && !pwrite && tmap_window && slot_locked;
  end

  if (CHECK_APB) begin : g_apb
    always @(posedge clk) begin
      if (started && !rst_n) begin
        no_ready_in_reset : assert (!pready && !pslverr);
      end
      if (check) begin
        first_cycle : assert (dut.access_start == access_start);
        ready_owed : assert (pready == ready_due);
        error_with_ready : assert (!pslverr || pready);
        read_data_zero : assert ((pready && !pwrite && !pslverr) || prdata == '0);
        bus_fault_first_cycle : assert (!bus_fault || access_start);
        if (refused_last && psel && penable) read_refused : assert (pready && pslverr);
        if (pready && pslverr && !pwrite) read_error_raised : assert (refused_last);
        if (access_start && pwrite && tmap_window && slot_locked)
          locked_tmap_write_refused : assert (pready && pslverr);
        if (locked_read_last && psel && penable)
          locked_tmap_read_refused : assert (pready && pslverr);
        if (access_start && pwrite && sel_mapped && sel_locked)
          locked_sel_write_refused :
          assert (pready && pslverr && dut.fault_event[FAULT_LOCKED_WRITE]);
        if (access_start && pwrite && sel_mapped && !sel_locked)
          sel_write_taken : assert (pready && !pslverr);
        if (access_start && !pwrite && sel_mapped)
          sel_read_unlocked : assert (!dut.fault_event[FAULT_LOCKED_WRITE]);
      end
    end
  end

  // SELECTION TABLE LOCK
  // The reference counts the selection jobs in its queue, each from its doorbell to the pop of its
  // head. The table is locked exactly while it holds one or czf_jobctl runs one, and a table
  // locked in one cycle, the shared part and every candidate, is unchanged in the next.
  logic      [QUEUE_W-1:0]              sel_queued;
  logic                                 lock_before;
  logic                                 reset_before;
  logic      [  NCAND-1:0][        2:0] nc_before;
  logic      [NSAMPLE-1:0][GROUP_W-1:0] sample_before;
  fp_t                                  alpha2_before;
  fp_t                                  min_metric_before;
  sel_cand_t [  NCAND-1:0]              cands_before;
  logic      [  NCAND-1:0][        2:0] nc_shared;

  always_comb begin
    for (int c = 0; c < NCAND; c++) nc_shared[c] = seltab.entries.cand[c].nc;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_queued <= '0;
    end else begin
      sel_queued <= sel_queued + QUEUE_W'(doorbell && !job_full && job_select) -
          QUEUE_W'(pop && job_count != '0 && job_head[JOB_W-1]);
    end
  end

  always_ff @(posedge clk) begin
    lock_before       <= dut.u_sel.lock;
    reset_before      <= !rst_n;
    nc_before         <= nc_shared;
    sample_before     <= seltab.entries.sample;
    alpha2_before     <= seltab.entries.alpha2;
    min_metric_before <= seltab.entries.min_metric;
    cands_before      <= dut.u_sel.cand;
  end

  if (CHECK_SEL_LOCK) begin : g_sel_lock
    always @(posedge clk) begin
      if (check) begin
        sel_lock_window : assert (dut.u_sel.lock == (sel_queued != '0 || run_sel));
      end
    end
  end

  // One cycle back is all this property looks at, so it is proved by induction instead.
  if (CHECK_SEL_HELD) begin : g_sel_held
    always @(posedge clk) begin
      if (check && lock_before && !reset_before) begin
        sel_table_held :
        assert (nc_shared == nc_before && seltab.entries.sample == sample_before &&
                seltab.entries.alpha2 == alpha2_before &&
                seltab.entries.min_metric == min_metric_before);
        sel_cands_held : assert (dut.u_sel.cand == cands_before);
      end
    end
  end

  // REACHABILITY
  if (CHECK_COVER) begin : g_cover
    always @(posedge clk) begin
      if (check) begin
        cover_queue_full : cover (job_full);
        cover_doorbell_refused : cover (doorbell && pslverr);
        cover_pop_full : cover (pop && job_full);
        cover_doorbell_pop : cover (doorbell && pop && !pslverr);
        cover_flushed_head : cover (job_head_flushed && pop && job_count == QUEUE_W'(2));
        cover_result_full : cover (result_full);
        cover_result_pop_full : cover (result_pop && result_full);
        cover_result_read : cover (read_result && start_result_count == QUEUE_W'(2));
        cover_sel_head : cover (jobq.head_valid && jobq.head.sel && job_count == QUEUE_W'(2));
        cover_sel_write_refused :
        cover (access_start && pwrite && sel_mapped && sel_locked && !run_sel);
        cover_sel_order_read : cover (read_order1 && prdata[8*(HALF-1)+:CAND_W] != '0);
      end
    end
  end

endmodule
