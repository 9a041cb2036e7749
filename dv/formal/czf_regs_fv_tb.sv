// Random stimulus for the czf_regs formal harness, so that its checkers also run in simulation.
module czf_regs_fv_tb;
  import czf_pkg::*;

  logic                              clk;
  logic                              rst_n;
  logic [APB_ADDR_W-1:0]             paddr;
  logic                              psel;
  logic                              penable;
  logic                              pwrite;
  logic [APB_DATA_W-1:0]             pwdata;
  logic [     TSF_W-1:0]             tsf;
  logic                              pop;
  logic                              result_push;
  logic [           7:0]             result_id;
  logic [ NGROUPS_W-1:0]             result_limited;
  logic [  COUNT8_W-1:0]             result_sel_users;
  logic [  COUNT8_W-1:0]             result_sel_streams;
  logic [     NUSER-1:0][CAND_W-1:0] result_sel_order;
  logic                              run_sel;

  czf_regs_fv u_fv (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .paddr                 (paddr),
      .psel                  (psel),
      .penable               (penable),
      .pwrite                (pwrite),
      .pwdata                (pwdata),
      .pstrb                 (4'hf),
      .pprot                 (3'd0),
      .tsf                   (tsf),
      .pop                   (pop),
      .result_push           (result_push),
      .result_id             (result_id),
      .result_status         (JOB_OK),
      .result_bank           (1'b0),
      .result_overflow       (1'b0),
      .result_singular       ('0),
      .result_weight_sat     ('0),
      .result_cycles_doorbell('0),
      .result_cycles_dispatch('0),
      .result_slot_delay     ('0),
      .result_limited        (result_limited),
      .result_sel_users      (result_sel_users),
      .result_sel_streams    (result_sel_streams),
      .result_sel_order      (result_sel_order),
      .busy                  (1'b0),
      .reads_owed            (1'b0),
      .run_layouts           ('0),
      .run_slots             ('0),
      .run_sel               (run_sel),
      .slot_skipped          (1'b0),
      .weight_saturated      (1'b0),
      .group_singular        (1'b0),
      .axi_error             (1'b0),
      .desc_rd_en            (1'b0),
      .desc_rd_layout        ('0),
      .desc_rd_pair          ('0),
      .tmap_rd_en            (1'b0),
      .tmap_rd_slot          ('0),
      .tmap_rd_tone          ('0),
      .slot_ref              ('0),
      .bank_state            ({NBANK{BANK_EMPTY}}),
      .active_bank           (1'b0),
      .pending_count         ('0),
      .current_muted         (1'b1),
      .ppdu_muted            (1'b0),
      .tone_range            (1'b0),
      .tone_sat              (1'b0),
      .txv_refused           (1'b0),
      .active_write          (1'b0)
  );

  always #5 clk = ~clk;

  // APB REQUESTER
  // One transfer at a time, with an idle gap of zero to three cycles, mostly to the queue and
  // result registers.
  typedef enum logic [1:0] {
    BUS_IDLE,
    BUS_SETUP,
    BUS_ACCESS
  } bus_e;

  bus_e bus;
  int   gap;

  task automatic pick_transfer();
    int choice;
    int antenna;
    choice = $urandom_range(0, 99);
    pwrite <= 1'b1;
    pwdata <= $urandom();
    if (choice < 14) begin
      paddr <= REG_JOB_ID;
    end else if (choice < 17) begin
      paddr <= REG_JOB_MODE;
    end else if (choice < 20) begin
      paddr <= REG_JOB_SEL;
    end else if (choice < 45) begin
      paddr <= REG_DOORBELL;
    end else if (choice < 50) begin
      paddr  <= REG_CTRL;
      pwdata <= 32'(1) << CTRL_FLUSH;
    end else if (choice < 65) begin
      paddr <= REG_RESULT_POP;
    end else if (choice < 75) begin
      paddr  <= REG_STATUS;
      pwrite <= 1'b0;
    end else if (choice < 82) begin
      paddr  <= REG_RESULT_INFO;
      pwrite <= 1'b0;
    end else if (choice < 85) begin
      paddr  <= REG_RESULT_LIMITED;
      pwrite <= 1'b0;
    end else if (choice < 87) begin
      paddr  <= REG_RESULT_SEL + APB_ADDR_W'(4 * $urandom_range(0, 2));
      pwrite <= 1'b0;
    end else if (choice < 89) begin
      paddr  <= SEL_CAND_BASE + APB_ADDR_W'(4 * $urandom_range(0, 4 * NCAND + NSAMPLE + 3));
      pwrite <= 1'($urandom_range(0, 1));
    end else if (choice < 90) begin
      // JOB_ANT_HI or the limit of one antenna
      antenna = $urandom_range(-1, NANT - 1);
      if (antenna < 0) paddr <= REG_JOB_ANT_HI;
      else if (antenna < NANT / 2) paddr <= REG_JOB_ANT_LIMIT + APB_ADDR_W'(4 * antenna);
      else paddr <= REG_JOB_ANT_LIMIT_HI + APB_ADDR_W'(4 * (antenna - NANT / 2));
      pwrite <= 1'($urandom_range(0, 1));
    end else if (choice < 93) begin
      // both descriptor windows, entries 0 to 127 of every layout
      paddr  <= DESC_WINDOW_BASE + APB_ADDR_W'(4 * $urandom_range(0, 511));
      pwrite <= 1'($urandom_range(0, 1));
    end else begin
      paddr  <= APB_ADDR_W'($urandom_range(0, 32'h3ffff));
      pwrite <= 1'($urandom_range(0, 1));
    end
  endtask

  always @(posedge clk) begin
    unique case (bus)
      BUS_IDLE: begin
        if (gap == 0) begin
          pick_transfer();
          psel <= 1'b1;
          bus  <= BUS_SETUP;
        end else begin
          gap <= gap - 1;
        end
      end
      BUS_SETUP: begin
        penable <= 1'b1;
        bus     <= BUS_ACCESS;
      end
      default: begin
        if (u_fv.pready) begin
          psel    <= 1'b0;
          penable <= 1'b0;
          gap     <= $urandom_range(0, 3);
          bus     <= BUS_IDLE;
        end
      end
    endcase
  end

  // RESET, TSF AND CZF_JOBCTL
  int cycles;
  int cycle;
  int reset_left;

  always @(negedge clk) begin
    cycle <= cycle + 1;
    tsf   <= tsf + 1'b1;
    if (reset_left > 0) begin
      rst_n      <= 1'b0;
      reset_left <= reset_left - 1;
    end else begin
      rst_n <= 1'b1;
      if ($urandom_range(0, 1999) == 0) reset_left <= $urandom_range(1, 3);
    end
    pop                <= u_fv.jobq.head_valid && $urandom_range(0, 5) == 0;
    result_push        <= u_fv.jobq.result_space && $urandom_range(0, 4) == 0;
    result_id          <= 8'($urandom());
    result_limited     <= NGROUPS_W'($urandom());
    result_sel_users   <= COUNT8_W'($urandom());
    result_sel_streams <= COUNT8_W'($urandom());
    result_sel_order   <= {$urandom(), $urandom()};
    if ($urandom_range(0, 49) == 0) run_sel <= !run_sel;
  end

  // EVENTS SEEN
  int doorbells;
  int refused;
  int pops;
  int result_reads;
  int limited_reads;
  int table_reads;
  int refused_reads;
  int sel_reads;
  int sel_refused;
  int sel_heads;

  always @(posedge clk) begin
    if (u_fv.check) begin
      if (u_fv.doorbell && !u_fv.pslverr) doorbells <= doorbells + 1;
      if (u_fv.doorbell && u_fv.pslverr) refused <= refused + 1;
      if (pop) pops <= pops + 1;
      if (u_fv.read_result && u_fv.start_result_count != '0) result_reads <= result_reads + 1;
      if (u_fv.read_limited && u_fv.start_result_count != '0) limited_reads <= limited_reads + 1;
      if (u_fv.pready && !pwrite && u_fv.table_due[u_fv.TABLE_WAITS]) begin
        table_reads <= table_reads + 1;
      end
      if (u_fv.pready && !pwrite && u_fv.pslverr) refused_reads <= refused_reads + 1;
      if ((u_fv.read_sel || u_fv.read_order0 || u_fv.read_order1) &&
          u_fv.start_result_count != '0) begin
        sel_reads <= sel_reads + 1;
      end
      if (u_fv.access_start && pwrite && u_fv.sel_mapped && u_fv.sel_locked) begin
        sel_refused <= sel_refused + 1;
      end
      if (pop && u_fv.jobq.head.sel) sel_heads <= sel_heads + 1;
    end
  end

  initial begin
    clk                = 1'b0;
    rst_n              = 1'b0;
    paddr              = '0;
    psel               = 1'b0;
    penable            = 1'b0;
    pwrite             = 1'b0;
    pwdata             = '0;
    tsf                = '0;
    pop                = 1'b0;
    result_push        = 1'b0;
    result_id          = '0;
    result_limited     = '0;
    result_sel_users   = '0;
    result_sel_streams = '0;
    result_sel_order   = '0;
    run_sel            = 1'b0;
    bus                = BUS_IDLE;
    gap                = 2;
    cycle              = 0;
    reset_left         = 3;
    doorbells          = 0;
    refused            = 0;
    pops               = 0;
    result_reads       = 0;
    limited_reads      = 0;
    table_reads        = 0;
    refused_reads      = 0;
    sel_reads          = 0;
    sel_refused        = 0;
    sel_heads          = 0;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 200000;
    wait (cycle == cycles);
    $display("czf_regs_fv_tb: %0d cycles, %0d doorbells, %0d refused, %0d pops, %0d result reads",
             cycles, doorbells, refused, pops, result_reads);
    $display("czf_regs_fv_tb: %0d table reads, %0d refused reads, %0d RESULT_LIMITED reads",
             table_reads, refused_reads, limited_reads);
    $display(
        "czf_regs_fv_tb: %0d selection result reads, %0d refused table writes, %0d selection jobs taken",
        sel_reads, sel_refused, sel_heads);
    if (doorbells == 0 || refused == 0 || pops == 0 || result_reads == 0 || table_reads == 0 ||
        refused_reads == 0 || limited_reads == 0 || sel_reads == 0 || sel_refused == 0 ||
        sel_heads == 0) begin
      $error("stimulus left an event unexercised");
    end
    $finish;
  end

endmodule
