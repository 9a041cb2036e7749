// Job staging registers, the job queue with flush marking, and the result FIFO.
module czf_regs_jobs
  import czf_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic [TSF_W-1:0] tsf,

    // Register access, page 0x100 and the antenna words from 0x240
    input  logic                  sel,
    input  logic                  upper,    // access to 0x240 to 0x27F
    input  logic                  write,
    input  logic [           5:0] offset,
    input  logic [APB_DATA_W-1:0] wdata,
    output logic                  hit,
    output logic                  refused,  // doorbell with the queue full
    output logic [APB_DATA_W-1:0] rdata,

    input logic flush,  // CTRL.FLUSH written

    // Candidate layouts of the selection table, for the locks of a queued selection job
    input logic [NCAND-1:0][LAYOUT_W-1:0] cand_layout,

    // Queue and FIFO state
    output logic [        2:0] queue_count,
    output logic [        2:0] result_count,
    output logic [NLAYOUT-1:0] queue_layouts,
    output logic [  NSLOT-1:0] queue_slots,
    output logic               queue_sel,      // a selection job is queued
    output logic               result_pushed,
    output logic               result_failed,

    czf_jobq_if.regs jobq
);

  localparam int COUNT_W = 32;
  localparam int SINGULAR_W = NGROUPS_W;
  localparam int QUEUE_W = $clog2(JOBQ_DEPTH + 1);
  localparam int STREAM_SUM_W = $clog2(NUSER * MAX_NC + 1);
  localparam logic [STREAM_SUM_W-1:0] K_SATURATE = STREAM_SUM_W'(15);

  // Word offsets in the page
  localparam logic [5:0] OFS_MODE = REG_JOB_MODE[7:2];
  localparam logic [5:0] OFS_GROUPS = REG_JOB_GROUPS[7:2];
  localparam logic [5:0] OFS_LAMBDA = REG_JOB_LAMBDA[7:2];
  localparam logic [5:0] OFS_THRESHOLD = REG_JOB_THRESHOLD[7:2];
  localparam logic [5:0] OFS_GAIN = REG_JOB_GAIN[7:2];
  localparam logic [5:0] OFS_ID = REG_JOB_ID[7:2];
  localparam logic [5:0] OFS_DOORBELL = REG_DOORBELL[7:2];
  localparam logic [5:0] OFS_SEL = REG_JOB_SEL[7:2];
  localparam logic [5:0] OFS_ANT_LIMIT = REG_JOB_ANT_LIMIT[7:2];
  localparam logic [5:0] OFS_ANT_HI = REG_JOB_ANT_HI[7:2];
  localparam logic [5:0] OFS_ANT_LIMIT_HI = REG_JOB_ANT_LIMIT_HI[7:2];
  localparam logic [5:0] OFS_USER_BASE = REG_USER_BASE[7:2];
  localparam logic [5:0] OFS_RESULT_INFO = REG_RESULT_INFO[7:2];
  localparam logic [5:0] OFS_RESULT_WEIGHT_SAT = REG_RESULT_WEIGHT_SAT[7:2];
  localparam logic [5:0] OFS_RESULT_CYCLES_DOORBELL = REG_RESULT_CYCLES_DOORBELL[7:2];
  localparam logic [5:0] OFS_RESULT_CYCLES_DISPATCH = REG_RESULT_CYCLES_DISPATCH[7:2];
  localparam logic [5:0] OFS_RESULT_SLOT_DELAY = REG_RESULT_SLOT_DELAY[7:2];
  localparam logic [5:0] OFS_RESULT_POP = REG_RESULT_POP[7:2];
  localparam logic [5:0] OFS_RESULT_LIMITED = REG_RESULT_LIMITED[7:2];
  localparam logic [5:0] OFS_RESULT_SEL = REG_RESULT_SEL[7:2];
  localparam logic [5:0] OFS_RESULT_SEL_ORDER0 = REG_RESULT_SEL_ORDER0[7:2];
  localparam logic [5:0] OFS_RESULT_SEL_ORDER1 = REG_RESULT_SEL_ORDER1[7:2];

  localparam int USER_LO = 0;
  localparam int USER_HI = 1;
  localparam int USER_LEN = 2;
  localparam int USER_CFG = 3;

  // ACCESS DECODE
  // Result registers take precedence over the user window where the two overlap.
  localparam int RESULT_COUNT = 10;
  localparam logic [5:0] USER_WORDS = 6'(4 * NUSER);
  localparam int HALF_ANT = NANT / 2;  // antennas a mask byte and a limit window
  localparam logic [5:0] LIMIT_WORDS = 6'(HALF_ANT);

  logic [RESULT_COUNT-1:0] result_sel;
  logic                    job_sel;
  logic [             5:0] user_offset;
  logic                    user_sel;
  logic [      USER_W-1:0] user_index;
  logic [             1:0] user_reg;
  logic [             5:0] limit_offset;
  logic                    limit_sel;
  logic [       ANT_W-1:0] limit_index;
  logic                    ant_hi_sel;
  logic [             5:0] limit_hi_offset;
  logic                    limit_hi_sel;
  logic                    write_en;
  logic                    doorbell;
  logic                    result_pop;

  assign result_sel = {
    offset == OFS_RESULT_SEL_ORDER1,
    offset == OFS_RESULT_SEL_ORDER0,
    offset == OFS_RESULT_SEL,
    offset == OFS_RESULT_LIMITED,
    offset == OFS_RESULT_POP,
    offset == OFS_RESULT_SLOT_DELAY,
    offset == OFS_RESULT_CYCLES_DISPATCH,
    offset == OFS_RESULT_CYCLES_DOORBELL,
    offset == OFS_RESULT_WEIGHT_SAT,
    offset == OFS_RESULT_INFO
  };

  assign job_sel = !upper && ((offset == OFS_MODE) || (offset == OFS_GROUPS) ||
                              (offset == OFS_LAMBDA) || (offset == OFS_THRESHOLD) ||
                              (offset == OFS_GAIN) || (offset == OFS_ID) ||
                              (offset == OFS_DOORBELL) || (offset == OFS_SEL));

  assign user_offset = offset - OFS_USER_BASE;
  assign user_sel = !upper && (offset >= OFS_USER_BASE) && (user_offset < USER_WORDS) &&
      !(|result_sel);
  assign user_index = user_offset[4:2];
  assign user_reg = user_offset[1:0];

  // Antennas 0 to 7 take their limits from 0x120, and 8 to 15 from 0x260.
  assign limit_offset = offset - OFS_ANT_LIMIT;
  assign limit_hi_offset = offset - OFS_ANT_LIMIT_HI;
  assign limit_hi_sel = upper && (offset >= OFS_ANT_LIMIT_HI) && (limit_hi_offset < LIMIT_WORDS);
  assign limit_sel = limit_hi_sel ||
      (!upper && (offset >= OFS_ANT_LIMIT) && (limit_offset < LIMIT_WORDS));
  assign limit_index = limit_hi_sel ? {1'b1, limit_hi_offset[ANT_W-2:0]} :
      {1'b0, limit_offset[ANT_W-2:0]};
  assign ant_hi_sel = upper && (offset == OFS_ANT_HI);

  assign hit = job_sel || limit_sel || ant_hi_sel || user_sel || (|result_sel);
  assign write_en = sel && write && hit;
  assign doorbell = write_en && (offset == OFS_DOORBELL);
  assign refused = doorbell && (queue_count == QUEUE_W'(JOBQ_DEPTH));
  assign result_pop = write_en && (offset == OFS_RESULT_POP) && (result_count != '0);

  // STAGING REGISTERS
  typedef struct packed {
    logic [NANT-1:0]   ant_mask;
    logic [2:0]        users_m1;
    logic              su;
    logic              frobenius;
    logic              mmse;
    logic              limit;
    logic [SLOT_W-1:0] tmap_slot;
    logic              select;
    logic [2:0]        nfft;
    logic [2:0]        ng;
  } mode_t;

  mode_t                                      mode;
  logic     [NGROUPS_W-1:0]                   ngroups;
  fp_t                                        lambda;
  fp_t                                        threshold;
  fp_t                                        gain;
  logic     [          7:0]                   job_id;
  sel_job_t                                   sel_job;
  logic     [     NANT-1:0][        FP_W-1:0] ant_limit;
  logic     [    NUSER-1:0][  AXI_ADDR_W-1:0] user_addr;
  logic     [    NUSER-1:0][REPORT_LEN_W-1:0] user_len;
  logic     [    NUSER-1:0][    LAYOUT_W-1:0] user_layout;
  logic     [    NUSER-1:0][             1:0] user_nc_m1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode        <= '0;
      ngroups     <= '0;
      lambda      <= FP_ZERO;
      threshold   <= FP_ZERO;
      gain        <= FP_ONE;
      job_id      <= '0;
      sel_job     <= '0;
      ant_limit   <= {NANT{FP_ONE}};
      user_addr   <= '0;
      user_len    <= '0;
      user_layout <= '0;
      user_nc_m1  <= '0;
    end else if (write_en) begin
      if (user_sel) begin
        unique case (user_reg)
          2'(USER_LO):  user_addr[user_index][31:0] <= wdata;
          2'(USER_HI):  user_addr[user_index][AXI_ADDR_W-1:32] <= wdata[AXI_ADDR_W-33:0];
          2'(USER_LEN): user_len[user_index] <= wdata[REPORT_LEN_W-1:0];
          2'(USER_CFG): begin
            user_layout[user_index] <= wdata[LAYOUT_W-1:0];
            user_nc_m1[user_index]  <= wdata[5:4];
          end
        endcase
      end else if (limit_sel) begin
        ant_limit[limit_index] <= wdata[FP_W-1:0];
      end else if (ant_hi_sel) begin
        mode.ant_mask[NANT-1:HALF_ANT] <= wdata[HALF_ANT-1:0];
      end else begin
        unique case (offset)
          OFS_MODE: begin
            mode.ant_mask[HALF_ANT-1:0] <= wdata[HALF_ANT-1:0];
            mode.users_m1               <= wdata[10:8];
            mode.su                     <= wdata[12];
            mode.frobenius              <= wdata[13];
            mode.mmse                   <= wdata[14];
            mode.limit                  <= wdata[15];
            mode.tmap_slot              <= wdata[17:16];
            mode.select                 <= wdata[18];
            mode.nfft                   <= wdata[22:20];
            mode.ng                     <= wdata[26:24];
          end
          OFS_GROUPS:    ngroups <= wdata[NGROUPS_W-1:0];
          OFS_LAMBDA:    lambda <= wdata[FP_W-1:0];
          OFS_THRESHOLD: threshold <= wdata[FP_W-1:0];
          OFS_GAIN:      gain <= wdata[FP_W-1:0];
          OFS_ID:        job_id <= wdata[7:0];
          OFS_SEL: begin
            sel_job.cands_m1   <= wdata[4:0];
            sel_job.samples_m1 <= wdata[11:8];
            sel_job.users_m1   <= wdata[18:16];
            sel_job.streams_m1 <= wdata[22:20];
            sel_job.snr        <= wdata[24];
          end
          default:       ;
        endcase
      end
    end
  end

  // DERIVED JOB FIELDS
  // Registered one cycle behind the staging registers. A doorbell is at least two cycles after
  // the last staging write, so it always sees settled values. During reset the derivation reads
  // the reset values, so a doorbell in the first cycle out of reset queues the reset job.
  mode_t                                      mode_in;
  logic     [NGROUPS_W-1:0]                   ngroups_in;
  fp_t                                        lambda_in;
  fp_t                                        threshold_in;
  fp_t                                        gain_in;
  logic     [          7:0]                   job_id_in;
  sel_job_t                                   sel_job_in;
  logic     [     NANT-1:0][        FP_W-1:0] ant_limit_in;
  logic     [    NUSER-1:0][  AXI_ADDR_W-1:0] user_addr_in;
  logic     [    NUSER-1:0][REPORT_LEN_W-1:0] user_len_in;
  logic     [    NUSER-1:0][    LAYOUT_W-1:0] user_layout_in;
  logic     [    NUSER-1:0][             1:0] user_nc_m1_in;

  assign mode_in        = rst_n ? mode : '0;
  assign ngroups_in     = rst_n ? ngroups : '0;
  assign lambda_in      = rst_n ? lambda : FP_ZERO;
  assign threshold_in   = rst_n ? threshold : FP_ZERO;
  assign gain_in        = rst_n ? gain : FP_ONE;
  assign job_id_in      = rst_n ? job_id : '0;
  assign sel_job_in     = rst_n ? sel_job : '0;
  assign ant_limit_in   = rst_n ? ant_limit : {NANT{FP_ONE}};
  assign user_addr_in   = rst_n ? user_addr : '0;
  assign user_len_in    = rst_n ? user_len : '0;
  assign user_layout_in = rst_n ? user_layout : '0;
  assign user_nc_m1_in  = rst_n ? user_nc_m1 : '0;

  logic [    COUNT8_W-1:0]                   users;
  logic [       NUSER-1:0][             2:0] user_nc;
  logic [       NUSER-1:0][STREAM_SUM_W-1:0] streams_before;
  logic [STREAM_SUM_W-1:0]                   stream_total;
  logic [     NLAYOUT-1:0]                   layouts_named;

  assign users = COUNT8_W'(mode_in.users_m1) + 1'b1;

  always_comb begin
    logic [STREAM_SUM_W-1:0] running;
    running = '0;
    for (int u = 0; u < NUSER; u++) begin
      user_nc[u] = 3'(user_nc_m1_in[u]) + 3'd1;
      streams_before[u] = running;
      if (COUNT8_W'(u) < users) running = running + STREAM_SUM_W'(user_nc[u]);
    end
    stream_total  = running;
    layouts_named = '0;
    for (int u = 0; u < NUSER; u++) begin
      if (COUNT8_W'(u) < users) layouts_named[user_layout_in[u]] = 1'b1;
    end
  end

  // A selection job names the layouts of its candidates instead. The table is locked from its
  // doorbell on, so the mask taken here stays that of the table the job reads, and czf_jobctl takes
  // it from the queue head for the lock of the job it runs.
  logic [  NCAND-1:0][LAYOUT_W-1:0] cand_layout_in;
  logic [NLAYOUT-1:0]               cand_layouts_named;

  assign cand_layout_in = rst_n ? cand_layout : '0;

  always_comb begin
    cand_layouts_named = '0;
    for (int c = 0; c < NCAND; c++) begin
      if (CAND_W'(c) <= sel_job_in.cands_m1) cand_layouts_named[cand_layout_in[c]] = 1'b1;
    end
  end

  job_t               staged_job;
  logic [NLAYOUT-1:0] staged_layouts;

  logic               frame_wide;

  assign frame_wide = popcount_ant(mode_in.ant_mask) > ANT_COUNT_W'(NLANE);

  // K above 15 saturates so that the dispatch check still sees it above eight.
  always_ff @(posedge clk) begin
    staged_job.wide <= frame_wide;
    staged_job.sel <= mode_in.select;
    staged_job.sel_job <= sel_job_in;
    staged_job.limit <= mode_in.limit;
    staged_job.ant_limit <= ant_limit_in;
    staged_job.id <= job_id_in;
    staged_job.tsf <= '0;  // stamped at the doorbell
    staged_job.ant_mask <= mode_in.ant_mask;
    staged_job.nt <= popcount_ant(mode_in.ant_mask);
    staged_job.users <= users;
    staged_job.k <= (stream_total > K_SATURATE) ? COUNT8_W'(K_SATURATE) : COUNT8_W'(stream_total);
    staged_job.period <= frame_wide ? PERIOD_W'({stream_total, 4'b0000}) : PERIOD_W'({stream_total, 3'b000});
    staged_job.nc <= user_nc;
    for (int u = 0; u < NUSER; u++) begin
      staged_job.first_stream[u] <= STREAM_W'(streams_before[u]);
    end
    staged_job.layout    <= user_layout_in;
    staged_job.addr      <= user_addr_in;
    staged_job.len       <= user_len_in;
    staged_job.su        <= mode_in.su;
    staged_job.frobenius <= mode_in.frobenius;
    staged_job.mmse      <= mode_in.mmse;
    staged_job.tmap_slot <= mode_in.tmap_slot;
    staged_job.nfft      <= nfft_e'(mode_in.nfft);
    staged_job.ng        <= ng_e'(mode_in.ng);
    staged_job.ngroups   <= ngroups_in;
    staged_job.lambda    <= lambda_in;
    staged_job.threshold <= threshold_in;
    staged_job.gain      <= gain_in;
    staged_job.bank      <= 1'b0;
    staged_layouts       <= mode_in.select ? cand_layouts_named : layouts_named;
  end

  // CYCLE COUNT
  logic [COUNT_W-1:0] cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle <= '0;
    else cycle <= cycle + 1'b1;
  end

  assign jobq.cycle = cycle;

  // JOB QUEUE
  // A ring with read and write pointers, so a pop moves two pointer bits and no payload.
  localparam int QUEUE_PTR_W = $clog2(JOBQ_DEPTH);

  job_t [ JOBQ_DEPTH-1:0]              queue_job;
  logic [ JOBQ_DEPTH-1:0][COUNT_W-1:0] queue_stamp;
  logic [ JOBQ_DEPTH-1:0][NLAYOUT-1:0] queue_layout_mask;
  logic [ JOBQ_DEPTH-1:0][  NSLOT-1:0] queue_slot_mask;
  logic [ JOBQ_DEPTH-1:0]              queue_valid;
  logic [ JOBQ_DEPTH-1:0]              queue_flushed;
  logic [QUEUE_PTR_W-1:0]              read_ptr;
  logic [QUEUE_PTR_W-1:0]              write_ptr;
  logic                                push;

  assign push = doorbell && !refused;

  always_ff @(posedge clk) begin
    if (push) begin
      queue_job[write_ptr]         <= staged_job;
      queue_job[write_ptr].tsf     <= tsf;
      queue_stamp[write_ptr]       <= cycle;
      queue_layout_mask[write_ptr] <= staged_layouts;
      queue_slot_mask[write_ptr]   <= staged_job.sel ? '0 : NSLOT'(1) << staged_job.tmap_slot;
    end
  end

  // A flush and a doorbell are both APB writes, so they never meet.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_count   <= '0;
      queue_valid   <= '0;
      queue_flushed <= '0;
      read_ptr      <= '0;
      write_ptr     <= '0;
    end else begin
      queue_count <= queue_count - QUEUE_W'(jobq.pop) + QUEUE_W'(push);
      if (jobq.pop) begin
        read_ptr              <= read_ptr + 1'b1;
        queue_valid[read_ptr] <= 1'b0;
      end
      if (push) begin
        write_ptr                <= write_ptr + 1'b1;
        queue_valid[write_ptr]   <= 1'b1;
        queue_flushed[write_ptr] <= 1'b0;
      end
      if (flush) queue_flushed <= queue_flushed | queue_valid;
    end
  end

  assign jobq.head_valid   = (queue_count != '0);
  assign jobq.head_flushed = queue_flushed[read_ptr];
  assign jobq.head         = queue_job[read_ptr];
  assign jobq.head_stamp   = queue_stamp[read_ptr];
  assign jobq.head_layouts = queue_layout_mask[read_ptr];

  always_comb begin
    queue_layouts = '0;
    queue_slots   = '0;
    queue_sel     = 1'b0;
    for (int i = 0; i < JOBQ_DEPTH; i++) begin
      if (queue_valid[i]) begin
        queue_layouts = queue_layouts | queue_layout_mask[i];
        queue_slots   = queue_slots | queue_slot_mask[i];
        queue_sel     = queue_sel | queue_job[i].sel;
      end
    end
  end

  // RESULT FIFO
  typedef struct packed {
    logic [7:0]                   id;
    job_status_e                  status;
    logic                         bank;
    logic                         overflow;
    logic [SINGULAR_W-1:0]        singular;
    logic [COUNT_W-1:0]           weight_sat;
    logic [COUNT_W-1:0]           cycles_doorbell;
    logic [COUNT_W-1:0]           cycles_dispatch;
    logic [COUNT_W-1:0]           slot_delay;
    logic [SINGULAR_W-1:0]        limited;
    logic [COUNT8_W-1:0]          sel_users;
    logic [COUNT8_W-1:0]          sel_streams;
    logic [NUSER-1:0][CAND_W-1:0] sel_order;
  } result_t;

  result_t [RESQ_DEPTH-1:0] result_entry;
  result_t                  result_in;
  logic    [   QUEUE_W-1:0] result_kept;
  logic                     result_push;

  assign result_in.id              = jobq.result_id;
  assign result_in.status          = jobq.result_status;
  assign result_in.bank            = jobq.result_bank;
  assign result_in.overflow        = jobq.result_overflow;
  assign result_in.singular        = jobq.result_singular;
  assign result_in.weight_sat      = jobq.result_weight_sat;
  assign result_in.cycles_doorbell = jobq.result_cycles_doorbell;
  assign result_in.cycles_dispatch = jobq.result_cycles_dispatch;
  assign result_in.slot_delay      = jobq.result_slot_delay;
  assign result_in.limited         = jobq.result_limited;
  assign result_in.sel_users       = jobq.result_sel_users;
  assign result_in.sel_streams     = jobq.result_sel_streams;
  assign result_in.sel_order       = jobq.result_sel_order;

  assign result_push               = jobq.result_push;
  assign result_kept               = result_count - QUEUE_W'(result_pop);
  assign jobq.result_space         = (result_count != QUEUE_W'(RESQ_DEPTH));

  always_ff @(posedge clk) begin
    for (int i = 0; i < RESQ_DEPTH; i++) begin
      if (result_push && (result_kept == QUEUE_W'(i))) begin
        result_entry[i] <= result_in;
      end else if (result_pop && (i < RESQ_DEPTH - 1)) begin
        result_entry[i] <= result_entry[i+1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) result_count <= '0;
    else result_count <= result_kept + QUEUE_W'(result_push);
  end

  assign result_pushed = result_push;
  assign result_failed = result_push && (jobq.result_status != JOB_OK);

  // READ DATA
  result_t head_result;
  assign head_result = (result_count != '0) ? result_entry[0] : '0;

  always_comb begin
    rdata = '0;
    if (user_sel) begin
      unique case (user_reg)
        2'(USER_LO):  rdata = user_addr[user_index][31:0];
        2'(USER_HI):  rdata[AXI_ADDR_W-33:0] = user_addr[user_index][AXI_ADDR_W-1:32];
        2'(USER_LEN): rdata[REPORT_LEN_W-1:0] = user_len[user_index];
        2'(USER_CFG): begin
          rdata[LAYOUT_W-1:0] = user_layout[user_index];
          rdata[5:4] = user_nc_m1[user_index];
        end
      endcase
    end else if (limit_sel) begin
      rdata[FP_W-1:0] = ant_limit[limit_index];
    end else if (ant_hi_sel) begin
      rdata[HALF_ANT-1:0] = mode.ant_mask[NANT-1:HALF_ANT];
    end else begin
      unique case (offset)
        OFS_MODE: begin
          rdata[HALF_ANT-1:0] = mode.ant_mask[HALF_ANT-1:0];
          rdata[10:8]  = mode.users_m1;
          rdata[12]    = mode.su;
          rdata[13]    = mode.frobenius;
          rdata[14]    = mode.mmse;
          rdata[15]    = mode.limit;
          rdata[17:16] = mode.tmap_slot;
          rdata[18]    = mode.select;
          rdata[22:20] = mode.nfft;
          rdata[26:24] = mode.ng;
        end
        OFS_GROUPS: rdata[NGROUPS_W-1:0] = ngroups;
        OFS_LAMBDA: rdata[FP_W-1:0] = lambda;
        OFS_THRESHOLD: rdata[FP_W-1:0] = threshold;
        OFS_GAIN: rdata[FP_W-1:0] = gain;
        OFS_ID: rdata[7:0] = job_id;
        OFS_SEL: begin
          rdata[4:0]   = sel_job.cands_m1;
          rdata[11:8]  = sel_job.samples_m1;
          rdata[18:16] = sel_job.users_m1;
          rdata[22:20] = sel_job.streams_m1;
          rdata[24]    = sel_job.snr;
        end
        OFS_RESULT_INFO: begin
          rdata[7:0]   = head_result.id;
          rdata[11:8]  = head_result.status;
          rdata[12]    = head_result.bank;
          rdata[13]    = (result_count != '0);
          rdata[14]    = head_result.overflow;
          rdata[26:16] = head_result.singular;
        end
        OFS_RESULT_WEIGHT_SAT: rdata = head_result.weight_sat;
        OFS_RESULT_CYCLES_DOORBELL: rdata = head_result.cycles_doorbell;
        OFS_RESULT_CYCLES_DISPATCH: rdata = head_result.cycles_dispatch;
        OFS_RESULT_SLOT_DELAY: rdata = head_result.slot_delay;
        OFS_RESULT_LIMITED: rdata[SINGULAR_W-1:0] = head_result.limited;
        OFS_RESULT_SEL: begin
          rdata[3:0]  = head_result.sel_users;
          rdata[11:8] = head_result.sel_streams;
        end
        OFS_RESULT_SEL_ORDER0: begin
          for (int i = 0; i < NUSER / 2; i++) rdata[8*i+:CAND_W] = head_result.sel_order[i];
        end
        OFS_RESULT_SEL_ORDER1: begin
          for (int i = 0; i < NUSER / 2; i++) begin
            rdata[8*i+:CAND_W] = head_result.sel_order[NUSER/2+i];
          end
        end
        default: rdata = '0;
      endcase
    end
  end

endmodule
