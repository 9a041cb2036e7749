// APB4 register slave: address decode, control and status registers, faults and interrupt.
module czf_regs
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [APB_ADDR_W-1:0] paddr,    // byte lanes are ignored
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    // Every write writes the whole word and protection is not checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pslverr,

    input  logic [TSF_W-1:0] tsf,
    output logic             irq,

    czf_jobq_if.regs   jobq,
    czf_desc_if.regs   desc,
    czf_tmap_if.regs   tmap,
    czf_seqctl_if.regs seqctl,
    czf_seltab_if.regs seltab
);

  localparam int COUNTER_COUNT = 5;
  localparam int COUNTER_W = 32;
  localparam int COUNT_MUTED = 0;
  localparam int COUNT_TONE_SAT = 1;
  localparam int COUNT_TONE_RANGE = 2;
  localparam int COUNT_SLOT_DELAY = 3;
  localparam int COUNT_TXV_REFUSED = 4;

  // Word offsets in page 0
  localparam logic [5:0] OFS_ID = REG_ID[7:2];
  localparam logic [5:0] OFS_VERSION = REG_VERSION[7:2];
  localparam logic [5:0] OFS_CTRL = REG_CTRL[7:2];
  localparam logic [5:0] OFS_STATUS = REG_STATUS[7:2];
  localparam logic [5:0] OFS_IRQ_STATUS = REG_IRQ_STATUS[7:2];
  localparam logic [5:0] OFS_IRQ_ENABLE = REG_IRQ_ENABLE[7:2];
  localparam logic [5:0] OFS_FAULT = REG_FAULT[7:2];
  localparam logic [5:0] OFS_CSI_MAX_AGE = REG_CSI_MAX_AGE[7:2];
  localparam logic [5:0] OFS_TONE_SHIFT = REG_TONE_SHIFT[7:2];
  localparam logic [5:0] OFS_COUNT_LAST = REG_COUNT_TXV_REFUSED[7:2];

  localparam int IRQ_W = 2;
  localparam int TABLE_ADDR_W = 16;  // one tone-map slot window and below

  // The request fields are stable from the setup phase on, so the address is decoded from a copy
  // taken every cycle. This keeps the decode off the input-to-PREADY path.
  logic [APB_ADDR_W-1:2] addr;

  always_ff @(posedge clk) addr <= paddr[APB_ADDR_W-1:2];

  // ADDRESS DECODE
  logic       access;
  logic       access_start;  // first access cycle, where the transfer is decided
  logic       read_busy;
  logic [5:0] offset;
  logic       csr_area;
  logic       job_area;
  logic       layout_area;
  logic       ant_area;
  logic       sel_area;
  logic       desc_area;
  logic       tmap_area;
  logic       csr_hit;
  logic       job_hit;
  logic       sel_hit;
  logic       decode_error;

  assign access = rst_n && psel && penable;
  assign access_start = access && !read_busy;
  assign offset = addr[7:2];
  assign csr_area = (addr[APB_ADDR_W-1:8] == REG_ID[APB_ADDR_W-1:8]);
  assign job_area = (addr[APB_ADDR_W-1:8] == REG_JOB_MODE[APB_ADDR_W-1:8]);
  assign layout_area = (addr[APB_ADDR_W-1:6] == REG_LAYOUT_BASE[APB_ADDR_W-1:6]);
  assign ant_area = (addr[APB_ADDR_W-1:6] == REG_JOB_ANT_HI[APB_ADDR_W-1:6]);
  assign sel_area = (addr[APB_ADDR_W-1:10] == SEL_CAND_BASE[APB_ADDR_W-1:10]);
  assign desc_area = (addr[APB_ADDR_W-1:11] == DESC_WINDOW_BASE[APB_ADDR_W-1:11]);
  assign tmap_area = (addr[APB_ADDR_W-1:16] == TMAP_WINDOW_BASE[APB_ADDR_W-1:16]);
  assign csr_hit = csr_area && (offset <= OFS_COUNT_LAST);

  assign decode_error = !(csr_hit || ((job_area || ant_area) && job_hit) || layout_area ||
                          (sel_area && sel_hit) || desc_area || tmap_area);

  if (REG_JOB_ANT_LIMIT_HI[APB_ADDR_W-1:6] != REG_JOB_ANT_HI[APB_ADDR_W-1:6] ||
      DESC_WINDOW_HI_BASE[APB_ADDR_W-1:11] != DESC_WINDOW_BASE[APB_ADDR_W-1:11])
  begin : g_area_map
    $error("the antenna words and the descriptor windows are decoded as one area each");
  end

  // TABLES, JOBS AND LOCKS
  logic                                locked;
  logic                                table_locked;
  logic                                sel_locked;
  logic                                bad_entry;
  logic                                refused;
  logic                                table_read;
  logic                                table_busy;
  logic                                table_valid;
  logic [APB_DATA_W-1:0]               layout_rdata;
  logic [APB_DATA_W-1:0]               table_rdata;
  logic [APB_DATA_W-1:0]               job_rdata;
  logic [APB_DATA_W-1:0]               sel_rdata;
  logic [           2:0]               queue_count;
  logic [           2:0]               result_count;
  logic [   NLAYOUT-1:0]               queue_layouts;
  logic [     NSLOT-1:0]               queue_slots;
  logic                                queue_sel;
  logic [     NCAND-1:0][LAYOUT_W-1:0] cand_layout;
  logic                                result_pushed;
  logic                                result_failed;
  logic                                flush;

  czf_regs_tables u_tables (
      .clk            (clk),
      .rst_n          (rst_n),
      .sel_layout     (access_start && layout_area),
      .sel_desc       (access_start && desc_area),
      .sel_tmap       (access_start && tmap_area),
      .access         (access),
      .write          (pwrite),
      .addr           (addr[TABLE_ADDR_W-1:2]),
      .wdata          (pwdata),
      .layout_lock    (queue_layouts | jobq.run_layouts),
      .slot_lock      (queue_slots | jobq.run_slots | tmap.slot_ref),
      .locked         (table_locked),
      .bad_entry      (bad_entry),
      .table_read     (table_read),
      .read_busy      (table_busy),
      .read_valid     (table_valid),
      .layout_rdata   (layout_rdata),
      .table_rdata    (table_rdata),
      .layout_overlong(jobq.layout_overlong),
      .desc           (desc),
      .tmap           (tmap)
  );

  czf_regs_jobs u_jobs (
      .clk          (clk),
      .rst_n        (rst_n),
      .tsf          (tsf),
      .sel          (access_start && (job_area || ant_area)),
      .upper        (ant_area),
      .write        (pwrite),
      .offset       (offset),
      .wdata        (pwdata),
      .hit          (job_hit),
      .refused      (refused),
      .rdata        (job_rdata),
      .flush        (flush),
      .cand_layout  (cand_layout),
      .queue_count  (queue_count),
      .result_count (result_count),
      .queue_layouts(queue_layouts),
      .queue_slots  (queue_slots),
      .queue_sel    (queue_sel),
      .result_pushed(result_pushed),
      .result_failed(result_failed),
      .jobq         (jobq)
  );

  // The table is locked from the cycle after a selection job's doorbell through its result push,
  // so the queue covers the wait and czf_jobctl the run.
  czf_regs_sel u_sel (
      .clk        (clk),
      .rst_n      (rst_n),
      .sel        (access_start && sel_area),
      .write      (pwrite),
      .addr       (addr[9:2]),
      .wdata      (pwdata),
      .lock       (queue_sel || jobq.run_sel),
      .hit        (sel_hit),
      .locked     (sel_locked),
      .rdata      (sel_rdata),
      .cand_layout(cand_layout),
      .seltab     (seltab)
  );

  assign locked = table_locked || sel_locked;

  // APB RESPONSE
  // A write completes in its first access cycle. A read is decided in its first access cycle, or
  // when its table data arrive, into the response registers, and completes in the next cycle.
  logic                  error;
  logic                  write_done;
  logic                  register_read;
  logic                  read_decided;
  logic                  read_ready;
  logic                  read_error;
  logic [APB_DATA_W-1:0] read_data;
  logic                  read_done;
  logic                  csr_write;

  assign error         = decode_error || locked || bad_entry || refused;
  assign write_done    = access_start && pwrite;
  assign register_read = access_start && !pwrite && !table_read;
  assign read_decided  = register_read || table_valid;
  assign read_busy     = read_ready || table_busy;
  assign read_done     = access && read_ready;
  assign pready        = write_done || read_done;
  assign pslverr       = (write_done && error) || (read_done && read_error);
  assign csr_write     = write_done && csr_hit;

  // COMMANDS
  // The abort reaches czf_jobctl in the write cycle itself, so an abort written in the cycle of a
  // job's last weight write still ends that job.
  logic             cancel_commit;
  logic [NBANK-1:0] release_bank;
  logic             ctrl_write;

  assign ctrl_write     = csr_write && (offset == OFS_CTRL);
  assign flush          = ctrl_write && pwdata[CTRL_FLUSH];
  assign jobq.abort_job = ctrl_write && pwdata[CTRL_ABORT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cancel_commit <= 1'b0;
      release_bank  <= '0;
    end else begin
      cancel_commit <= ctrl_write && pwdata[CTRL_CANCEL_COMMIT];
      release_bank  <= ctrl_write ? {pwdata[CTRL_RELEASE1], pwdata[CTRL_RELEASE0]} : '0;
    end
  end

  assign seqctl.cancel_commit = cancel_commit;
  assign seqctl.release_bank  = release_bank;

  // SETTINGS
  logic [            31:0] csi_max_age;
  logic [TONE_SHIFT_W-1:0] tone_shift;
  logic [       IRQ_W-1:0] irq_enable;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csi_max_age <= '1;
      tone_shift  <= TONE_SHIFT_W'(TONE_SHIFT_RESET);
      irq_enable  <= '0;
    end else if (csr_write) begin
      if (offset == OFS_CSI_MAX_AGE) csi_max_age <= pwdata;
      if (offset == OFS_TONE_SHIFT) tone_shift <= pwdata[TONE_SHIFT_W-1:0];
      if (offset == OFS_IRQ_ENABLE) irq_enable <= pwdata[IRQ_W-1:0];
    end
  end

  assign seqctl.csi_max_age = csi_max_age;
  assign seqctl.tone_shift  = tone_shift;
  assign jobq.csi_max_age   = csi_max_age;

  // FAULTS AND INTERRUPT
  // A set and a write-one-to-clear in the same cycle leave the bit set, so no event is lost.
  logic [FAULT_W-1:0] fault_event;
  logic [FAULT_W-1:0] fault;
  logic [  IRQ_W-1:0] irq_status;
  logic [  IRQ_W-1:0] irq_set;

  always_comb begin
    fault_event                      = '0;
    fault_event[FAULT_DOORBELL_FULL] = refused;
    fault_event[FAULT_LOCKED_WRITE]  = locked;
    fault_event[FAULT_APB_DECODE]    = access_start && decode_error;
    fault_event[FAULT_ACTIVE_WRITE]  = seqctl.active_write;
    fault_event[FAULT_PPDU_MUTED]    = seqctl.ppdu_muted;
    fault_event[FAULT_TONE_RANGE]    = seqctl.tone_range;
    fault_event[FAULT_TONE_SAT]      = seqctl.tone_sat;
    fault_event[FAULT_WEIGHT_SAT]    = jobq.weight_saturated;
    fault_event[FAULT_SLOT_DELAY]    = jobq.slot_skipped;
    fault_event[FAULT_TXV_REFUSED]   = seqctl.txv_refused;
    fault_event[FAULT_AXI_ERROR]     = jobq.axi_error;
    fault_event[FAULT_JOB_ERROR]     = result_failed;
    fault_event[FAULT_SINGULAR]      = jobq.group_singular;
    fault_event[FAULT_BAD_ENTRY]     = bad_entry;
  end

  assign irq_set[IRQ_JOB_DONE] = result_pushed;
  assign irq_set[IRQ_FAULT]    = |fault_event;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault      <= '0;
      irq_status <= '0;
      irq        <= 1'b0;
    end else begin
      fault      <= (fault & ~((csr_write && (offset == OFS_FAULT)) ? pwdata[FAULT_W-1:0] : '0)) |
          fault_event;
      irq_status <= (irq_status &
                     ~((csr_write && (offset == OFS_IRQ_STATUS)) ? pwdata[IRQ_W-1:0] : '0)) |
          irq_set;
      irq <= |(irq_status & irq_enable);
    end
  end

  // EVENT COUNTERS
  // A write clears a counter. An event in the same cycle still counts, so the counter reads one.
  logic [COUNTER_COUNT-1:0]                counter_event;
  logic [COUNTER_COUNT-1:0]                counter_sel;
  logic [COUNTER_COUNT-1:0][COUNTER_W-1:0] counter;

  assign counter_event[COUNT_MUTED]       = seqctl.ppdu_muted;
  assign counter_event[COUNT_TONE_SAT]    = seqctl.tone_sat;
  assign counter_event[COUNT_TONE_RANGE]  = seqctl.tone_range;
  assign counter_event[COUNT_SLOT_DELAY]  = jobq.slot_skipped;
  assign counter_event[COUNT_TXV_REFUSED] = seqctl.txv_refused;

  assign counter_sel[COUNT_MUTED]         = (offset == REG_COUNT_MUTED[7:2]);
  assign counter_sel[COUNT_TONE_SAT]      = (offset == REG_COUNT_TONE_SAT[7:2]);
  assign counter_sel[COUNT_TONE_RANGE]    = (offset == REG_COUNT_TONE_RANGE[7:2]);
  assign counter_sel[COUNT_SLOT_DELAY]    = (offset == REG_COUNT_SLOT_DELAY[7:2]);
  assign counter_sel[COUNT_TXV_REFUSED]   = (offset == REG_COUNT_TXV_REFUSED[7:2]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counter <= '0;
    end else begin
      for (int i = 0; i < COUNTER_COUNT; i++) begin
        if (csr_write && counter_sel[i]) begin
          counter[i] <= COUNTER_W'(counter_event[i]);
        end else if (counter_event[i] && (counter[i] != '1)) begin
          counter[i] <= counter[i] + 1'b1;
        end
      end
    end
  end

  // READ DATA
  logic [APB_DATA_W-1:0] csr_rdata;
  logic [APB_DATA_W-1:0] status;

  always_comb begin
    status        = '0;
    status[2:0]   = queue_count;
    status[3]     = jobq.busy || jobq.reads_owed;
    status[6:4]   = result_count;
    status[9:8]   = seqctl.bank_state[0];
    status[11:10] = seqctl.bank_state[1];
    status[12]    = seqctl.active_bank;
    status[14:13] = seqctl.pending_count;
    status[15]    = seqctl.current_muted;
    status[16]    = jobq.reads_owed;
  end

  always_comb begin
    csr_rdata = '0;
    unique case (offset)
      OFS_ID: csr_rdata = ID_VALUE;
      OFS_VERSION: csr_rdata = VERSION_VALUE;
      OFS_STATUS: csr_rdata = status;
      OFS_IRQ_STATUS: csr_rdata[IRQ_W-1:0] = irq_status;
      OFS_IRQ_ENABLE: csr_rdata[IRQ_W-1:0] = irq_enable;
      OFS_FAULT: csr_rdata[FAULT_W-1:0] = fault;
      OFS_CSI_MAX_AGE: csr_rdata = csi_max_age;
      OFS_TONE_SHIFT: csr_rdata[TONE_SHIFT_W-1:0] = tone_shift;
      default: begin
        for (int i = 0; i < COUNTER_COUNT; i++) begin
          if (counter_sel[i]) csr_rdata = counter[i];
        end
      end
    endcase
  end

  // The read data are registered and held until the read completes. PRDATA is gated by the
  // completion, so it stays zero while a transfer waits and through a reset.
  logic [APB_DATA_W-1:0] decided_rdata;

  always_comb begin
    if (table_valid) decided_rdata = table_rdata;
    else if (error) decided_rdata = '0;
    else if (csr_area) decided_rdata = csr_rdata;
    else if (job_area || ant_area) decided_rdata = job_rdata;
    else if (sel_area) decided_rdata = sel_rdata;
    else decided_rdata = layout_rdata;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ready <= 1'b0;
      read_error <= 1'b0;
    end else begin
      read_ready <= read_decided;
      read_error <= register_read && error;
    end
  end

  always_ff @(posedge clk) begin
    if (read_decided) read_data <= decided_rdata;
  end

  assign prdata = read_done ? read_data : '0;

endmodule
