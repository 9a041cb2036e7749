// Assertions on the APB slave, job queue, result FIFO, tables, locks and irq, bound into czf_regs.
module czf_regs_check
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB
    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic [APB_DATA_W-1:0] prdata,
    input logic [APB_ADDR_W-1:2] addr,
    input logic                  access_start,

    // Job queue
    input logic [           2:0]       queue_count,
    input logic [JOBQ_DEPTH-1:0][31:0] queue_stamp,
    input logic [JOBQ_DEPTH-1:0]       queue_valid,
    input logic [JOBQ_DEPTH-1:0]       queue_flushed,
    input logic [           1:0]       read_ptr,
    input logic [           1:0]       write_ptr,
    input job_t [JOBQ_DEPTH-1:0]       queue_job,
    input job_t                        head,
    input logic [          31:0]       head_stamp,
    input logic                        doorbell,
    input logic                        flush,
    input logic                        pop,
    input logic                        head_valid,

    // Result FIFO
    input logic [          2:0]             result_count,
    input logic                             result_space,
    input logic                             result_push,
    input logic [NGROUPS_W-1:0]             result_limited,
    input logic [ COUNT8_W-1:0]             result_sel_users,
    input logic [ COUNT8_W-1:0]             result_sel_streams,
    input logic [    NUSER-1:0][CAND_W-1:0] result_sel_order,
    input logic                             result_pop,

    // Tables
    input logic        [ NLAYOUT-1:0]             layout_lock,
    input logic        [   NSLOT-1:0]             slot_lock,
    input layout_cfg_t [ NLAYOUT-1:0]             layout_cfg,
    input logic                                   desc_write,
    input logic        [LAYOUT_W-1:0]             desc_wlayout,
    input logic                                   desc_read,
    input logic        [         8:0]             desc_raddr,
    input logic                                   desc_rd_en,
    input logic        [LAYOUT_W-1:0]             desc_rd_layout,
    input logic        [ FIELD_W-2:0]             desc_rd_pair,
    input logic        [         1:0][      15:0] desc_rd_data,
    input logic        [   NSLOT-1:0]             slot_en,
    input logic        [   NSLOT-1:0]             slot_we,
    input logic        [   NSLOT-1:0][TONE_W-1:0] slot_addr,
    input logic                                   tmap_apb,
    input logic        [  SLOT_W-1:0]             tmap_slot,
    input logic                                   tmap_rd_en,
    input logic        [  SLOT_W-1:0]             tmap_rd_slot,
    input logic        [  TONE_W-1:0]             tmap_rd_tone,
    input tmap_entry_t                            tmap_rd_data,

    // Field bits of the layouts
    input logic [ NLAYOUT-1:0][NFIELD-1:0][3:0] field_width_m1,
    input logic [ NLAYOUT-1:0][      11:0]      field_bits,
    input logic [ NLAYOUT-1:0]                  layout_overlong,
    input logic                                 sum_changed,
    input logic [LAYOUT_W-1:0]                  sum_changed_layout,
    input logic                                 sum_valid,
    input logic [LAYOUT_W-1:0]                  sum_layout,
    input logic                                 part_valid,
    input logic [LAYOUT_W-1:0]                  part_layout,

    // Faults and interrupt
    input logic [FAULT_W-1:0] fault_event,
    input logic [FAULT_W-1:0] fault,
    input logic [        1:0] irq_status,
    input logic [        1:0] irq_enable,
    input logic               irq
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

  localparam int QUEUE_W = 3;

  // APB TRANSFERS
  // The first access cycle and the class of a read are taken from the bus and the lock inputs,
  // not from the decode of the design. A transfer that leaves its access phase owes nothing, and
  // neither does one cut by reset, which starts again in the first cycle out of reset.
  localparam int TABLE_WAITS = 3;

  logic                 bus_access;
  logic                 waiting;
  logic                 start;
  logic                 desc_window;
  logic                 tmap_window;
  logic                 table_class;
  logic                 register_start;
  logic                 table_start;
  logic                 register_due;
  logic [TABLE_WAITS:1] table_due;
  logic                 ready_due;
  logic                 bus_fault;
  logic                 read_refused;

  assign bus_access = rst_n && psel && penable;
  assign start = bus_access && !waiting;
  // Both descriptor windows, entries 0 to 63 from 0x1000 and 64 to 127 from 0x1400
  assign desc_window = (paddr[APB_ADDR_W-1:10] == DESC_WINDOW_BASE[APB_ADDR_W-1:10]) ||
      (paddr[APB_ADDR_W-1:10] == DESC_WINDOW_HI_BASE[APB_ADDR_W-1:10]);
  assign tmap_window = (paddr[APB_ADDR_W-1:16] == TMAP_WINDOW_BASE[APB_ADDR_W-1:16]);
  assign table_class = desc_window || (tmap_window && !slot_lock[paddr[15:14]]);
  assign register_start = start && !pwrite && !table_class;
  assign table_start = start && !pwrite && table_class;
  assign ready_due = (start && pwrite) || (bus_access && (register_due || table_due[TABLE_WAITS]));

  always_ff @(posedge clk) begin
    waiting      <= bus_access && !pready;
    register_due <= register_start;
    table_due[1] <= table_start;
    for (int k = 2; k <= TABLE_WAITS; k++) table_due[k] <= table_due[k-1] && bus_access;
  end

  assign bus_fault = fault_event[FAULT_DOORBELL_FULL] || fault_event[FAULT_LOCKED_WRITE] ||
      fault_event[FAULT_APB_DECODE] || fault_event[FAULT_BAD_ENTRY];
  assign read_refused = fault_event[FAULT_LOCKED_WRITE] || fault_event[FAULT_APB_DECODE];

  a_no_ready_in_reset :
  assert property (disable iff (!started) !rst_n |-> !pready && !pslverr);

  a_ready_in_access :
  assert property (pready |-> psel && penable);

  a_error_with_ready :
  assert property (pslverr |-> pready);

  a_read_data_zero :
  assert property (!(pready && !pwrite && !pslverr) |-> (prdata == '0));

  a_setup_before_access :
  assert property (disable iff (!settled[1]) psel && penable |-> $past(psel));

  a_request_stable :
  assert property (psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ));

  a_decode_copy :
  assert property (psel && penable |-> addr == paddr[APB_ADDR_W-1:2]);

  a_first_cycle :
  assert property (disable iff (!settled[1]) access_start == start);

  // Wait states by class, and PREADY exactly where a transfer is owed it
  a_write_no_wait :
  assert property (start && pwrite |-> pready);

  a_register_read_wait :
  assert property (register_start |-> !pready ##1 pready);

  a_table_read_wait :
  assert property (table_start |-> !pready ##1 !pready ##1 !pready ##1 pready);

  a_ready_owed :
  assert property (disable iff (!settled[1]) pready == ready_due);

  a_ready_once :
  assert property (pready |=> !pready);

  // A refused read raises its fault once, in its first access cycle, and ends with PSLVERR.
  a_bus_fault_first_cycle :
  assert property (disable iff (!settled[1]) bus_fault |-> start);

  a_read_refused :
  assert property (start && !pwrite && read_refused ##1 psel && penable |-> pready && pslverr);

  a_read_error_raised :
  assert property (disable iff (!settled[1]) pready && pslverr && !pwrite |-> $past(read_refused));

  // Register values are those of the first access cycle.
  a_status_first_cycle :
  assert property (disable iff (!settled[1]) pready && !pwrite &&
                   (paddr[APB_ADDR_W-1:2] == REG_STATUS[APB_ADDR_W-1:2]) |-> (prdata[2:0] == $past(
      queue_count
  )) && (prdata[6:4] == $past(
      result_count
  )));

  // JOB QUEUE
  a_queue_bound :
  assert property (queue_count <= QUEUE_W'(JOBQ_DEPTH));

  a_head_valid :
  assert property (head_valid == (queue_count != '0));

  a_pop_valid :
  assert property (pop |-> head_valid);

  a_doorbell_refused :
  assert property (doorbell && (queue_count == QUEUE_W'(JOBQ_DEPTH)) |->
                   pslverr ##1 queue_count == $past(
      queue_count
  ) - QUEUE_W'($past(
      pop
  )));

  a_doorbell_queued :
  assert property (doorbell && (queue_count < QUEUE_W'(JOBQ_DEPTH)) |->
                   !pslverr ##1 queue_count == $past(
      queue_count
  ) - QUEUE_W'($past(
      pop
  )) + 1'b1);

  a_count_without_doorbell :
  assert property (!doorbell |=> queue_count == $past(queue_count) - QUEUE_W'($past(pop)));

  a_valid_count :
  assert property ($countones(queue_valid) == queue_count);

  a_write_behind_read :
  assert property (write_ptr == read_ptr + 2'(queue_count));

  logic [31:0] next_stamp;
  logic [31:0] next_stamp_before;
  assign next_stamp = queue_stamp[read_ptr+1'b1];
  always_ff @(posedge clk) next_stamp_before <= next_stamp;

  a_pop_advances :
  assert property (pop && (queue_count > 1) |=> head_stamp == next_stamp_before);

  a_head_held :
  assert property (head_valid && !pop |=> $stable(head) && $stable(head_stamp));

  for (genvar k = 0; k + 1 < JOBQ_DEPTH; k++) begin : g_order
    a_queue_order :
    assert property (QUEUE_W'(k + 1) < queue_count |-> $signed(
        queue_stamp[read_ptr+2'(k+1)] - queue_stamp[read_ptr+2'(k)]
    ) > 0);
  end

  a_flush_marks :
  assert property (flush |=> (queue_flushed & queue_valid) == queue_valid);

  logic [1:0] pushed_slot;
  always_ff @(posedge clk) pushed_slot <= write_ptr;

  a_doorbell_unflushed :
  assert property (doorbell && !pslverr |=>
                   queue_valid[pushed_slot] && !queue_flushed[pushed_slot]);

  a_flushed_stays :
  assert property (head_valid && !pop && queue_flushed[read_ptr] |=> queue_flushed[read_ptr]);

  // RESULT FIFO
  a_result_bound :
  assert property (result_count <= QUEUE_W'(RESQ_DEPTH));

  a_result_space :
  assert property (result_space == (result_count < QUEUE_W'(RESQ_DEPTH)));

  a_result_push_space :
  assert property (result_push |-> result_space);

  a_result_count :
  assert property (1'b1 |=> result_count == $past(
      result_count
  ) + QUEUE_W'($past(
      result_push
  )) - QUEUE_W'($past(
      result_pop
  )));

  // TABLE LOCKS
  for (genvar s = 0; s < NSLOT; s++) begin : g_slot
    a_locked_slot_unwritten :
    assert property (disable iff (!settled[1]) slot_en[s] && slot_we[s] |-> !$past(slot_lock[s]));
  end

  for (genvar l = 0; l < NLAYOUT; l++) begin : g_layout
    a_locked_layout_unchanged :
    assert property (disable iff (!settled[1]) $past(layout_lock[l]) |-> $stable(layout_cfg[l]));
  end

  logic [NLAYOUT-1:0] layout_lock_before;
  always_ff @(posedge clk) layout_lock_before <= layout_lock;

  a_locked_desc_unwritten :
  assert property (disable iff (!settled[1]) desc_write |-> !layout_lock_before[desc_wlayout]);

  a_locked_tmap_write_refused :
  assert property (start && pwrite && tmap_window && slot_lock[paddr[15:14]] |-> pready && pslverr);

  a_locked_tmap_read_refused :
  assert property (start && !pwrite && tmap_window && slot_lock[paddr[15:14]] ##1 psel && penable
                   |-> pready && pslverr);

  // LAYOUT AND MODE REGISTERS
  // The checker keeps the stored bits of JOB_MODE and of every layout register from the accepted
  // writes, with the field masks of the register map. Reads, the layout fields given to the units
  // and the mode bits of a queued job must all match that copy.
  localparam logic [APB_DATA_W-1:0] JOB_MODE_BITS = 32'h0777_f7ff;
  localparam logic [APB_DATA_W-1:0] LAYOUT_CFG_BITS = 32'h07ff_00ff;  // fields, header bits
  localparam logic [APB_DATA_W-1:0] GROUP_BITS_BITS = 32'h33ff_07ff;  // group bits, SNR fields
  localparam logic [APB_DATA_W-1:0] VERSION_RELEASE = 32'h0002_0001;  // release 2.0.1
  localparam int MODE_SU = 12;  // then Frobenius, MMSE and limit
  localparam int MODE_LIMIT = 15;

  logic                  bus_done;
  logic                  mode_word;
  logic                  layout_word;
  logic [  LAYOUT_W-1:0] bus_layout;
  logic                  bus_group_bits;
  logic [APB_DATA_W-1:0] mode_shadow;
  logic [APB_DATA_W-1:0] layout_shadow  [NLAYOUT][2];
  logic [APB_DATA_W-1:0] layout_mask;

  assign bus_done = psel && penable && pready && !pslverr;
  assign mode_word = (paddr[APB_ADDR_W-1:2] == REG_JOB_MODE[APB_ADDR_W-1:2]);
  assign layout_word = (paddr[APB_ADDR_W-1:6] == REG_LAYOUT_BASE[APB_ADDR_W-1:6]);
  assign bus_layout = paddr[5:3];
  assign bus_group_bits = paddr[2];
  assign layout_mask = bus_group_bits ? GROUP_BITS_BITS : LAYOUT_CFG_BITS;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_shadow <= '0;
      for (int l = 0; l < NLAYOUT; l++) begin
        layout_shadow[l][0] <= '0;
        layout_shadow[l][1] <= '0;
      end
    end else if (bus_done && pwrite) begin
      if (mode_word) mode_shadow <= pwdata & JOB_MODE_BITS;
      if (layout_word) layout_shadow[bus_layout][bus_group_bits] <= pwdata & layout_mask;
    end
  end

  a_mode_read_back :
  assert property (bus_done && !pwrite && mode_word |-> prdata == mode_shadow);

  a_layout_read_back :
  assert property (bus_done && !pwrite && layout_word |->
                   prdata == layout_shadow[bus_layout][bus_group_bits]);

  a_version_read :
  assert property (bus_done && !pwrite && (paddr[APB_ADDR_W-1:2] == REG_VERSION[APB_ADDR_W-1:2])
                   |-> prdata == VERSION_RELEASE);

  for (genvar l = 0; l < NLAYOUT; l++) begin : g_layout_fields
    a_layout_fields :
    assert property (layout_cfg[l] == {
      layout_shadow[l][0][7:0],
      layout_shadow[l][0][26:16],
      layout_shadow[l][1][10:0],
      layout_shadow[l][1][25:16],
      layout_shadow[l][1][29:28]
    });
  end

  logic [3:0] queued_mode;
  logic [3:0] mode_flags_before;

  assign queued_mode = {
    queue_job[pushed_slot].limit,
    queue_job[pushed_slot].mmse,
    queue_job[pushed_slot].frobenius,
    queue_job[pushed_slot].su
  };

  always_ff @(posedge clk) mode_flags_before <= mode_shadow[MODE_LIMIT:MODE_SU];

  a_doorbell_mode :
  assert property (doorbell && !pslverr |=> queued_mode == mode_flags_before);

  // POWER LIMITS AND UPPER ANTENNAS
  // Sixteen staging words that reset to 1.0, antennas 0 to 7 from 0x120 and 8 to 15 from 0x260,
  // and JOB_ANT_HI. They read back and go with every job the doorbell queues, the mask as
  // JOB_ANT_HI (7:0) above JOB_MODE (7:0).
  localparam logic [APB_DATA_W-1:0] LIMIT_BITS = 32'h01ff_ffff;
  localparam logic [APB_DATA_W-1:0] LIMIT_RESET = 32'h007f_0000;  // 1.0
  localparam logic [APB_DATA_W-1:0] ANT_HI_BITS = 32'h0000_00ff;
  localparam int HALF_ANT = NANT / 2;

  logic                                  limit_word;
  logic                                  limit_low_word;
  logic                                  limit_high_word;
  logic                                  ant_hi_word;
  logic [     ANT_W-1:0]                 bus_antenna;
  logic [      NANT-1:0][APB_DATA_W-1:0] limit_shadow;
  logic [      NANT-1:0][APB_DATA_W-1:0] limit_shadow_before;
  logic [APB_ADDR_W-1:0]                 limit_offset;
  logic [APB_ADDR_W-1:0]                 limit_high_offset;
  logic [APB_DATA_W-1:0]                 ant_hi_shadow;
  logic [      NANT-1:0]                 mask_before;

  assign limit_offset = paddr - REG_JOB_ANT_LIMIT;
  assign limit_high_offset = paddr - REG_JOB_ANT_LIMIT_HI;
  assign limit_low_word = (paddr >= REG_JOB_ANT_LIMIT) &&
      (limit_offset < APB_ADDR_W'(4 * HALF_ANT));
  assign limit_high_word = (paddr >= REG_JOB_ANT_LIMIT_HI) &&
      (limit_high_offset < APB_ADDR_W'(4 * HALF_ANT));
  assign limit_word = limit_low_word || limit_high_word;
  assign bus_antenna = limit_high_word ?
      ANT_W'(HALF_ANT) + ANT_W'(limit_high_offset[APB_ADDR_W-1:2]) :
      ANT_W'(limit_offset[APB_ADDR_W-1:2]);
  assign ant_hi_word = (paddr[APB_ADDR_W-1:2] == REG_JOB_ANT_HI[APB_ADDR_W-1:2]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_shadow  <= {NANT{LIMIT_RESET}};
      ant_hi_shadow <= '0;
    end else if (bus_done && pwrite) begin
      if (limit_word) limit_shadow[bus_antenna] <= pwdata & LIMIT_BITS;
      if (ant_hi_word) ant_hi_shadow <= pwdata & ANT_HI_BITS;
    end
  end

  always_ff @(posedge clk) begin
    limit_shadow_before <= limit_shadow;
    mask_before <= {ant_hi_shadow[HALF_ANT-1:0], mode_shadow[HALF_ANT-1:0]};
  end

  a_limit_read_back :
  assert property (bus_done && !pwrite && limit_word |-> prdata == limit_shadow[bus_antenna]);

  a_ant_hi_read_back :
  assert property (bus_done && !pwrite && ant_hi_word |-> prdata == ant_hi_shadow);

  a_ant_words_mapped :
  assert property (start && (limit_word || ant_hi_word) |-> !fault_event[FAULT_APB_DECODE]);

  a_ant_gap_unmapped :
  assert property (start && (paddr[APB_ADDR_W-1:6] == REG_JOB_ANT_HI[APB_ADDR_W-1:6]) &&
                   !limit_word && !ant_hi_word |-> fault_event[FAULT_APB_DECODE]);

  a_doorbell_mask :
  assert property (doorbell && !pslverr |=> queue_job[pushed_slot].ant_mask == mask_before &&
                   queue_job[pushed_slot].nt == ANT_COUNT_W'($countones(
      mask_before
  )));

  for (genvar p = 0; p < NANT; p++) begin : g_limit
    a_doorbell_limit :
    assert property (doorbell && !pslverr |=>
                     APB_DATA_W'(queue_job[pushed_slot].ant_limit[p]) == limit_shadow_before[p]);
  end

  // RESULT_LIMITED AND THE SELECTION RESULT
  // The checker keeps the limited count and the selection fields of every pushed result in push
  // order, each as its register reads. A read returns the head in its first access cycle, or zero
  // with no result held.
  typedef struct packed {
    logic [APB_DATA_W-1:0] order1;
    logic [APB_DATA_W-1:0] order0;
    logic [APB_DATA_W-1:0] sel;
    logic [APB_DATA_W-1:0] limited;
  } result_words_t;

  result_words_t [RESQ_DEPTH-1:0] limited_fifo;
  result_words_t                  pushed_words;
  logic          [   QUEUE_W-1:0] limited_held;
  logic          [   QUEUE_W-1:0] limited_kept;
  result_words_t                  start_limited;
  logic                           limited_word;
  logic                           result_sel_word;
  logic                           order0_word;
  logic                           order1_word;

  always_comb begin
    pushed_words = '0;
    pushed_words.limited[NGROUPS_W-1:0] = result_limited;
    pushed_words.sel[3:0] = result_sel_users;
    pushed_words.sel[11:8] = result_sel_streams;
    for (int i = 0; i < NUSER / 2; i++) begin
      pushed_words.order0[8*i+:CAND_W] = result_sel_order[i];
      pushed_words.order1[8*i+:CAND_W] = result_sel_order[NUSER/2+i];
    end
  end

  assign limited_kept = limited_held - QUEUE_W'(result_pop && (limited_held != '0));
  assign limited_word = (paddr[APB_ADDR_W-1:2] == REG_RESULT_LIMITED[APB_ADDR_W-1:2]);
  assign result_sel_word = (paddr[APB_ADDR_W-1:2] == REG_RESULT_SEL[APB_ADDR_W-1:2]);
  assign order0_word = (paddr[APB_ADDR_W-1:2] == REG_RESULT_SEL_ORDER0[APB_ADDR_W-1:2]);
  assign order1_word = (paddr[APB_ADDR_W-1:2] == REG_RESULT_SEL_ORDER1[APB_ADDR_W-1:2]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limited_held <= '0;
    end else begin
      limited_held <= limited_kept + QUEUE_W'(result_push);
    end
  end

  always_ff @(posedge clk) begin
    if (result_pop && (limited_held != '0)) begin
      for (int i = 0; i + 1 < RESQ_DEPTH; i++) limited_fifo[i] <= limited_fifo[i+1];
    end
    if (result_push) limited_fifo[limited_kept[1:0]] <= pushed_words;
  end

  always_ff @(posedge clk) begin
    if (start) start_limited <= (limited_held != '0) ? limited_fifo[0] : '0;
  end

  a_limited_read :
  assert property (bus_done && !pwrite && limited_word |-> prdata == start_limited.limited);

  a_result_sel_read :
  assert property (bus_done && !pwrite && result_sel_word |-> prdata == start_limited.sel);

  a_result_order0_read :
  assert property (bus_done && !pwrite && order0_word |-> prdata == start_limited.order0);

  a_result_order1_read :
  assert property (bus_done && !pwrite && order1_word |-> prdata == start_limited.order1);

  // FIELD BITS
  // The reference sum is taken straight from the register copy of the widths, in 32-bit
  // arithmetic. Entries never written since power-up are unknown in a four-state simulator, so
  // the comparison waits until the sum is known.
  logic [NLAYOUT-1:0][31:0] expected_field_bits;
  logic [NLAYOUT-1:0]       sum_pending;

  always_comb begin
    for (int l = 0; l < NLAYOUT; l++) begin
      expected_field_bits[l] = 0;
      for (int e = 0; e < NFIELD; e++) begin
        if (e < int'(layout_cfg[l].num_fields)) begin
          expected_field_bits[l] = expected_field_bits[l] + 32'(field_width_m1[l][e]) + 1;
        end
      end
      sum_pending[l] = (sum_changed && (sum_changed_layout == LAYOUT_W'(l))) ||
          (sum_valid && (sum_layout == LAYOUT_W'(l))) ||
          (part_valid && (part_layout == LAYOUT_W'(l)));
    end
  end

  for (genvar l = 0; l < NLAYOUT; l++) begin : g_field_bits
    a_field_bits_settled :
    assert property (!sum_pending[l] && !$isunknown(
        expected_field_bits[l]
    ) |-> 32'(field_bits[l]) == expected_field_bits[l]);

    a_field_bits_before_check :
    assert property (disable iff (!settled[1]) layout_lock[l] && $past(
        layout_lock[l]
    ) |-> !sum_pending[l]);

    a_overlong_flag :
    assert property (!$isunknown(
        field_bits[l]
    ) |-> layout_overlong[l] == (field_bits[l] > 12'(layout_cfg[l].group_bits)));
  end

  // TABLE READ PORTS
  logic [SLOT_W-1:0] seq_slot;
  logic [TONE_W-1:0] seq_tone;

  always_ff @(posedge clk) begin
    seq_slot <= tmap_rd_slot;
    seq_tone <= tmap_rd_tone;
  end

  a_desc_request :
  assert property (desc_rd_en |=> desc_read && (desc_raddr == $past(
      {desc_rd_layout, desc_rd_pair}
  )));

  a_tmap_request :
  assert property (tmap_rd_en && !(tmap_apb && (tmap_slot == tmap_rd_slot)) |=>
                   slot_en[seq_slot] && !slot_we[seq_slot] && (slot_addr[seq_slot] == seq_tone));

  // DESCRIPTOR ENTRIES
  // The reference keeps every word of both windows from the accepted writes, by layout and pair:
  // word j of the first window holds pair j, and word j of the second pair 32 + j. Each entry of a
  // write is judged by the rule of the register map, with the 4-bit row of bits 3 and 9:7. The
  // table keeps its contents through reset, so a word is compared only once it has been written.
  localparam int DESC_PAIRS = NFIELD / 2;
  localparam int WINDOW_PAIRS = DESC_PAIRS / 2;
  localparam int DESC_LAT = 2;

  // The reserved bits 2:0 are not judged.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic spec_entry_valid(input logic [15:0] entry);
    logic [3:0] row;
    logic [3:0] col;
    logic [4:0] width;
    row   = {entry[3], entry[9:7]};
    col   = {1'b0, entry[6:4]};
    width = 5'(entry[13:10]) + 5'd1;
    unique case (entry[15:14])
      2'd0: return (col <= row) && (row <= 4'd14) && (width <= 5'd9);
      2'd1: return (col < row) && (width <= 5'd7);
      2'd2: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [APB_DATA_W-1:0] desc_shadow     [NLAYOUT][DESC_PAIRS];
  logic                  desc_written    [NLAYOUT][DESC_PAIRS];
  logic                  desc_transfer;
  logic [  LAYOUT_W-1:0] bus_desc_layout;
  logic [   FIELD_W-2:0] bus_desc_pair;
  logic                  entries_valid;
  logic [APB_DATA_W-1:0] unit_expected;

  initial begin
    for (int l = 0; l < NLAYOUT; l++) begin
      for (int j = 0; j < DESC_PAIRS; j++) desc_written[l][j] = 1'b0;
    end
  end

  assign desc_transfer = psel && penable && pready && !pslverr && desc_window;
  assign bus_desc_layout = paddr[9:7];
  assign bus_desc_pair = (FIELD_W - 1)'(paddr[6:2]) +
      ((paddr[APB_ADDR_W-1:10] == DESC_WINDOW_HI_BASE[APB_ADDR_W-1:10]) ?
       (FIELD_W - 1)'(WINDOW_PAIRS) : '0);
  assign entries_valid = spec_entry_valid(pwdata[15:0]) && spec_entry_valid(pwdata[31:16]);
  assign unit_expected = desc_shadow[desc_rd_layout][desc_rd_pair];

  always @(posedge clk) begin
    if (judge && desc_transfer && pwrite) begin
      desc_shadow[bus_desc_layout][bus_desc_pair]  <= pwdata;
      desc_written[bus_desc_layout][bus_desc_pair] <= 1'b1;
    end
  end

  a_desc_entry_check :
  assert property (start && pwrite && desc_window && !layout_lock[bus_desc_layout] |->
                   pready && (pslverr == !entries_valid) &&
                   (fault_event[FAULT_BAD_ENTRY] == !entries_valid));

  a_desc_locked_write_refused :
  assert property (start && pwrite && desc_window && layout_lock[bus_desc_layout] |->
                   pready && pslverr && fault_event[FAULT_LOCKED_WRITE] &&
                   !fault_event[FAULT_BAD_ENTRY]);

  a_desc_read_back :
  assert property (desc_transfer && !pwrite && desc_written[bus_desc_layout][bus_desc_pair] |->
                   prdata == desc_shadow[bus_desc_layout][bus_desc_pair]);

  // czf_unpack reads only layouts that a job names, which stay locked through its reads.
  a_desc_read_locked :
  assert property (desc_rd_en |-> layout_lock[desc_rd_layout]);

  a_desc_unit_data :
  assert property (desc_rd_en && desc_written[desc_rd_layout][desc_rd_pair] |->
                   ##DESC_LAT desc_rd_data == $past(
      unit_expected, DESC_LAT
  ));

  // TONE-MAP ENTRIES
  // The reference keeps every slot in the APB layout from the accepted writes. The slots are RAM
  // that keeps its contents through reset and powers up with any value, so an entry is compared
  // only once it has been written.
  localparam logic [APB_DATA_W-1:0] TMAP_STORED_BITS = 32'h00ff_0bff;  // group, occupied, alpha
  localparam int TMAP_LAT = 2;

  logic        [APB_DATA_W-1:0] tmap_shadow   [NSLOT][NTONE];
  logic                         tmap_written  [NSLOT][NTONE];
  logic                         tmap_transfer;
  logic        [    SLOT_W-1:0] bus_slot;
  logic        [    TONE_W-1:0] bus_tone;
  logic        [APB_DATA_W-1:0] seq_word;
  tmap_entry_t                  seq_expected;

  initial begin
    for (int s = 0; s < NSLOT; s++) begin
      for (int t = 0; t < NTONE; t++) tmap_written[s][t] = 1'b0;
    end
  end

  assign tmap_transfer = psel && penable && pready && !pslverr &&
      (paddr[APB_ADDR_W-1:16] == TMAP_WINDOW_BASE[APB_ADDR_W-1:16]);
  assign bus_slot = paddr[15:14];
  assign bus_tone = paddr[TONE_W+1:2];

  always @(posedge clk) begin
    if (judge && tmap_transfer && pwrite) begin
      tmap_shadow[bus_slot][bus_tone]  <= pwdata & TMAP_STORED_BITS;
      tmap_written[bus_slot][bus_tone] <= 1'b1;
    end
  end

  always_comb begin
    seq_word              = tmap_shadow[tmap_rd_slot][tmap_rd_tone];
    seq_expected.group    = seq_word[TMAP_GROUP_LSB+:GROUP_W];
    seq_expected.occupied = seq_word[TMAP_OCCUPIED_BIT];
    seq_expected.alpha    = seq_word[TMAP_ALPHA_LSB+:ALPHA_W];
  end

  a_tmap_reserved_zero :
  assert property (tmap_transfer && !pwrite |-> (prdata & ~TMAP_STORED_BITS) == '0);

  a_tmap_read_back :
  assert property (tmap_transfer && !pwrite && tmap_written[bus_slot][bus_tone] |->
                   prdata == tmap_shadow[bus_slot][bus_tone]);

  // A czf_seq read in the cycle that APB takes the same slot returns data no tone uses.
  a_tmap_seq_data :
  assert property (tmap_rd_en && !(tmap_apb && (tmap_slot == tmap_rd_slot)) &&
                   tmap_written[tmap_rd_slot][tmap_rd_tone] |->
                   ##TMAP_LAT tmap_rd_data == $past(
      seq_expected, TMAP_LAT
  ));

  // FAULTS AND INTERRUPT
  a_fault_sticky :
  assert property (fault_event != '0 |=> ((fault & $past(
      fault_event
  )) == $past(
      fault_event
  )) && irq_status[IRQ_FAULT]);

  a_job_done :
  assert property (result_push |=> irq_status[IRQ_JOB_DONE]);

  a_irq_level :
  assert property (1'b1 |=> irq == |($past(irq_status) & $past(irq_enable)));

endmodule

bind czf_regs czf_regs_check u_regs_check (
    .clk               (clk),
    .rst_n             (rst_n),
    .paddr             (paddr),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .pwdata            (pwdata),
    .pready            (pready),
    .pslverr           (pslverr),
    .prdata            (prdata),
    .addr              (addr),
    .access_start      (access_start),
    .queue_count       (u_jobs.queue_count),
    .queue_stamp       (u_jobs.queue_stamp),
    .queue_valid       (u_jobs.queue_valid),
    .queue_flushed     (u_jobs.queue_flushed),
    .read_ptr          (u_jobs.read_ptr),
    .write_ptr         (u_jobs.write_ptr),
    .queue_job         (u_jobs.queue_job),
    .head              (jobq.head),
    .head_stamp        (jobq.head_stamp),
    .doorbell          (u_jobs.doorbell),
    .flush             (u_jobs.flush),
    .pop               (jobq.pop),
    .head_valid        (jobq.head_valid),
    .result_count      (u_jobs.result_count),
    .result_space      (jobq.result_space),
    .result_push       (jobq.result_push),
    .result_limited    (jobq.result_limited),
    .result_sel_users  (jobq.result_sel_users),
    .result_sel_streams(jobq.result_sel_streams),
    .result_sel_order  (jobq.result_sel_order),
    .result_pop        (u_jobs.result_pop),
    .layout_lock       (u_tables.layout_lock),
    .slot_lock         (u_tables.slot_lock),
    .layout_cfg        (u_tables.layout_cfg),
    .desc_write        (u_tables.desc_write),
    .desc_wlayout      (u_tables.desc_waddr[8:6]),
    .desc_read         (u_tables.desc_read),
    .desc_raddr        (u_tables.desc_raddr),
    .desc_rd_en        (desc.rd_en),
    .desc_rd_layout    (desc.rd_layout),
    .desc_rd_pair      (desc.rd_pair),
    .desc_rd_data      (desc.rd_data),
    .slot_en           (u_tables.slot_en),
    .slot_we           (u_tables.slot_we),
    .slot_addr         (u_tables.slot_addr),
    .tmap_apb          (u_tables.tmap_apb),
    .tmap_slot         (u_tables.tmap_slot),
    .tmap_rd_en        (tmap.rd_en),
    .tmap_rd_slot      (tmap.rd_slot),
    .tmap_rd_tone      (tmap.rd_tone),
    .tmap_rd_data      (tmap.rd_data),
    .field_width_m1    (u_tables.field_width_m1),
    .field_bits        (u_tables.field_bits),
    .layout_overlong   (jobq.layout_overlong),
    .sum_changed       (u_tables.changed),
    .sum_changed_layout(u_tables.changed_layout),
    .sum_valid         (u_tables.sum_valid),
    .sum_layout        (u_tables.sum_layout),
    .part_valid        (u_tables.part_valid),
    .part_layout       (u_tables.part_layout),
    .fault_event       (fault_event),
    .fault             (fault),
    .irq_status        (irq_status),
    .irq_enable        (irq_enable),
    .irq               (irq)
);
