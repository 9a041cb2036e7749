// Sounding-job dispatch, group-slot schedule, error drain and job results.
module czf_jobctl
  import czf_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                [TSF_W-1:0] tsf,
          czf_jobq_if.jobctl               jobq,
          czf_jobcfg_if.ctl                cfg,
          czf_rd_if.jobctl                 rd,
          czf_bank_if.jobctl               bank,
          czf_desc_if.mon                  desc,
          czf_wwrite_if.mon                wwrite,
          czf_seltab_if.jobctl             tab,
          czf_sel_if.ctl                   sel
);

  localparam int TIMER_W = 10;
  localparam int CHECK_STEPS = 5;  // take to status decision
  localparam int CHECK_STEP_W = 3;
  localparam int COUNT_W = jobq.COUNT_W;
  localparam int SINGULAR_W = jobq.SINGULAR_W;
  localparam int REPORT_BITS_W = 2 * NGROUPS_W + 1;  // header plus Ngroups times group bits
  localparam int FIELD_COUNT_W = FIELD_W + 1;
  localparam int PAIR_SUM_W = FIELD_COUNT_W + 3;
  localparam logic [NGROUPS_W-1:0] GROUPS_MAX = NGROUPS_W'(MAX_GROUPS);
  localparam logic [FIELD_COUNT_W-1:0] FIELDS_MAX = FIELD_COUNT_W'(NFIELD);
  localparam logic [10:0] BITS_MAX = 11'd1024;  // header and group bits of a layout
  localparam int SNR_END_W = SNR_POS_W + 2;  // header bit after the last SNR code
  localparam logic [COUNT_W-1:0] IRQ_DELAY = COUNT_W'(2);  // push to the first cycle of irq
  // czf_rdma registers the R channel and then its error pulse, so rd.error comes two cycles after
  // the beat. An abort arrives in its write cycle and holds its push as long, which gives the beat
  // and the abort write one latency to the push.
  localparam int ABORT_HOLD = 2;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_CHECK,
    ST_GRANT,
    ST_RUN,
    ST_END
  } state_e;

  state_e state;
  job_t   job;

  // TAKE
  // A job taken in the cycle of an abort write is running and ends at once, so nothing starts for
  // it, flushed or not.
  logic   take;
  logic   aborted_take;
  logic   flushed_take;
  logic   sel_take;

  assign take         = (state == ST_IDLE) && jobq.head_valid && rd.idle;
  assign aborted_take = take && jobq.abort_job;
  assign flushed_take = take && jobq.head_flushed;
  assign sel_take     = take && !jobq.abort_job && !jobq.head_flushed && jobq.head.sel;
  assign jobq.pop     = take;

  // SELECTION JOBS
  // A pass of a selection job runs as a granted sounding job with its own job word, and the first
  // pass starts in ST_GRANT without a request.
  logic                      sel_first_pass;
  logic                      sel_pass_begin;
  job_t                      sel_pass_job;
  logic                      sel_check_done;
  job_status_e               sel_status;
  logic        [GROUP_W-1:0] sel_last_sample;
  logic                      sel_done;
  logic                      stale;
  logic                      flush;

  // The job registers follow the queue head for as long as the engine is idle, so the take decision
  // (late, through rd.idle) steers no load enable. The job itself is only taken from a valid head,
  // because the slots of an empty queue are never written and the units read cfg.job between jobs.
  logic        [  TSF_W-1:0] tsf_taken;
  logic        [       31:0] max_age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job <= '0;
    end else if (state == ST_IDLE) begin
      if (jobq.head_valid) job <= jobq.head;
    end else if (bank.disp_grant && (state == ST_GRANT)) begin
      job.bank <= bank.grant_bank;
    end else if (sel_pass_begin) begin
      job <= sel_pass_job;
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_IDLE) begin
      tsf_taken <= tsf;
      max_age   <= jobq.csi_max_age;
    end
  end

  // CHECK PIPELINE
  // Every stage recomputes from the held job and the locked layout registers, so the values settle
  // one stage a cycle and the decision is read after a fixed count.
  logic [NUSER-1:0] user_active;
  always_comb begin
    for (int u = 0; u < NUSER; u++) user_active[u] = (COUNT8_W'(u) < job.users);
  end

  // Stage 1, layout lookup, mode checks and the low half of the CSI age
  layout_cfg_t [NUSER-1:0] user_layout;
  logic                    mode_bad;
  logic        [     31:0] age_low;
  logic                    age_borrow;

  // A limited job needs a positive limit on every antenna of its mask.
  fp_fields_t  [ NANT-1:0] limit_fields;
  logic        [ NANT-1:0] limit_invalid;

  assign limit_fields = job.ant_limit;

  always_comb begin
    for (int p = 0; p < NANT; p++) begin
      limit_invalid[p] = job.ant_mask[p] &&
          (limit_fields[p].sign || (limit_fields[p].exponent == '0));
    end
  end

  // Nt above eight is refused until the sounding path takes sixteen antennas.
  logic mode_bad_next;
  always_comb begin
    mode_bad_next = (job.ant_mask == '0) || (job.nt > ANT_COUNT_W'(SOUND_ANT_MAX));
    mode_bad_next = mode_bad_next || (job.k > COUNT8_W'(NSTREAM));
    mode_bad_next = mode_bad_next || (ANT_COUNT_W'(job.k) > job.nt);
    mode_bad_next = mode_bad_next || (job.limit && (limit_invalid != '0));
    mode_bad_next = mode_bad_next || (job.ngroups == '0) || (job.ngroups > GROUPS_MAX);
    mode_bad_next = mode_bad_next || (job.nfft > NFFT_4096) || (job.ng > NG_16);
    mode_bad_next = mode_bad_next || (job.su && (job.users > COUNT8_W'(1)));
    for (int u = 0; u < NUSER; u++) begin
      if (user_active[u] && (ANT_COUNT_W'(job.nc[u]) > job.nt)) mode_bad_next = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int u = 0; u < NUSER; u++) user_layout[u] <= desc.layout_cfg[job.layout[u]];
    mode_bad <= mode_bad_next;
    {age_borrow, age_low} <= {1'b0, tsf_taken[31:0]} - {1'b0, job.tsf[31:0]};
  end

  // Stage 2, length product, field pairs, layout and SNR limits, field bits, high half of the age
  logic [NUSER-1:0][  2*NGROUPS_W-1:0] group_product;
  logic [NUSER-1:0][FIELD_COUNT_W-1:0] field_pairs;
  logic [NUSER-1:0]                    layout_invalid;
  logic [NUSER-1:0]                    snr_invalid;
  logic [     31:0]                    age_high;

  logic                                snr_used;
  logic [NUSER-1:0][    SNR_END_W-1:0] snr_end;

  assign snr_used = job.mmse && !job.su;

  always_comb begin
    for (int u = 0; u < NUSER; u++) begin
      snr_end[u] = SNR_END_W'(user_layout[u].snr_pos) + ((user_layout[u].snr_mode == SNR_STREAM) ?
          SNR_END_W'({job.nc[u], 3'b000}) : SNR_END_W'(SNR_CODE_W));
    end
  end

  always_ff @(posedge clk) begin
    for (int u = 0; u < NUSER; u++) begin
      group_product[u] <= job.ngroups * user_layout[u].group_bits;
      field_pairs[u] <= user_active[u] ?
          FIELD_COUNT_W'(({1'b0, user_layout[u].num_fields} + 1'b1) >> 1) : '0;
      layout_invalid[u] <= user_active[u] && ((user_layout[u].num_fields == '0) ||
                                              (user_layout[u].num_fields > FIELDS_MAX) ||
                                              (user_layout[u].group_bits == '0) ||
                                              (user_layout[u].group_bits > BITS_MAX) ||
                                              (user_layout[u].header_bits > BITS_MAX) ||
                                              jobq.layout_overlong[job.layout[u]]);
      snr_invalid[u] <= user_active[u] && snr_used &&
          ((user_layout[u].snr_mode == SNR_NONE) || (user_layout[u].snr_mode == SNR_RESERVED) ||
           (snr_end[u] > SNR_END_W'(user_layout[u].header_bits)));
    end
    age_high <= tsf_taken[63:32] - job.tsf[63:32] - 32'(age_borrow);
  end

  // Stage 3, bits each report needs, partial pair sums and the age compare
  logic [NUSER-1:0][REPORT_BITS_W-1:0] report_bits;
  logic [      3:0][   PAIR_SUM_W-1:0] pair_partial;

  always_ff @(posedge clk) begin
    for (int u = 0; u < NUSER; u++) begin
      report_bits[u] <= REPORT_BITS_W'(user_layout[u].header_bits) +
          REPORT_BITS_W'(group_product[u]);
    end
    for (int i = 0; i < 4; i++) begin
      pair_partial[i] <= PAIR_SUM_W'(field_pairs[2*i]) + PAIR_SUM_W'(field_pairs[2*i+1]);
    end
    stale <= (age_high != '0) || (age_low > max_age);
  end

  // Stage 4, length compare and pair total
  logic [     NUSER-1:0] user_short;
  logic [PAIR_SUM_W-1:0] pair_total;
  logic                  layout_bad;

  always_ff @(posedge clk) begin
    for (int u = 0; u < NUSER; u++) begin
      // len < ceil(bits / 8) is the same as 8 * len < bits
      user_short[u] <= user_active[u] && ({job.len[u], 3'b000} < report_bits[u]);
    end
    pair_total <= (pair_partial[0] + pair_partial[1]) + (pair_partial[2] + pair_partial[3]);
    layout_bad <= |{layout_invalid, snr_invalid};
  end

  // Stage 5, status in priority order
  job_status_e sound_status;
  job_status_e check_status;
  logic        check_fail;

  always_comb begin
    sound_status = JOB_OK;
    if (mode_bad) sound_status = JOB_BAD_MODE;
    else if (layout_bad || (pair_total > PAIR_SUM_W'(job.period))) sound_status = JOB_BAD_LAYOUT;
    else if (|user_short) sound_status = JOB_SHORT_REPORT;
    else if (stale) sound_status = JOB_STALE;
  end
  assign check_status = job.sel ? sel_status : sound_status;
  assign check_fail   = (check_status != JOB_OK);

  logic [CHECK_STEP_W-1:0] check_step;
  logic                    check_done;
  assign check_done = job.sel ? sel_check_done :
      ((state == ST_CHECK) && (check_step == CHECK_STEP_W'(CHECK_STEPS - 1)));

  // GROUP-SLOT SCHEDULE
  logic [TIMER_W-1:0] slot_timer;
  logic [GROUP_W-1:0] next_group;
  logic [GROUP_W-1:0] last_group;
  logic               tokens_done;
  logic               slot_due;
  logic               group_ready;
  logic               token;
  logic               skip;

  // Group 0 also waits for the header step.
  assign group_ready   = cfg.grp_data_ready && (cfg.hdr_done || (next_group != '0));
  assign slot_due      = (state == ST_RUN) && !tokens_done && (slot_timer == '0);
  assign token         = slot_due && group_ready;
  assign skip          = slot_due && !group_ready;

  assign cfg.grp_valid = token;
  assign cfg.grp       = next_group;
  assign cfg.grp_first = (next_group == '0);
  assign cfg.grp_last  = (next_group == last_group);

  // JOB END CONDITIONS
  logic        granted;
  logic        grant_now;
  logic        run_begin;
  logic        run_error;
  logic        run_abort;
  logic        last_write;
  logic        finish;
  job_status_e finish_status;

  assign grant_now = (state == ST_GRANT) && bank.disp_grant;
  assign run_begin = grant_now || sel_pass_begin;
  assign run_error = (state == ST_RUN) && rd.error;
  assign run_abort = jobq.abort_job &&
      ((state == ST_CHECK) || (state == ST_GRANT) || (state == ST_RUN));
  assign last_write = (state == ST_RUN) && tokens_done && wwrite.valid && wwrite.last &&
      (wwrite.bank == job.bank);
  assign finish = run_error || run_abort || last_write || sel_done;

  always_comb begin
    finish_status = JOB_OK;
    if (run_error) finish_status = JOB_AXI_ERROR;
    else if (run_abort) finish_status = JOB_ABORTED;
  end

  // STATE
  job_status_e       status;
  logic              job_end;
  logic              start;
  logic              push;

  logic        [1:0] push_hold;

  // An error beat reaches rd.error two cycles after the abort write of the same cycle, so an
  // aborted run still takes an error that arrives while its push is held, and ends AXI_ERROR.
  logic              run_aborted;
  logic              late_error;
  logic              dispatched;  // granted, or a selection job's first pass started

  assign late_error = (state == ST_END) && run_aborted && (push_hold != '0) && rd.error;

  assign push = (state == ST_END) && jobq.result_space && (push_hold == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= ST_IDLE;
      status      <= JOB_OK;
      push_hold   <= '0;
      run_aborted <= 1'b0;
      granted     <= 1'b0;
      dispatched  <= 1'b0;
      check_step  <= '0;
      job_end     <= 1'b0;
      flush       <= 1'b0;
      start       <= 1'b0;
    end else begin
      job_end <= 1'b0;
      flush   <= 1'b0;
      start   <= 1'b0;

      unique case (state)
        ST_IDLE: begin
          granted     <= 1'b0;
          dispatched  <= 1'b0;
          check_step  <= '0;
          push_hold   <= '0;
          run_aborted <= 1'b0;
          if (aborted_take) begin
            state     <= ST_END;
            status    <= JOB_ABORTED;
            push_hold <= 2'(ABORT_HOLD);
          end else if (flushed_take) begin
            state  <= ST_END;
            status <= JOB_ABORTED;
          end else if (take) begin
            state <= ST_CHECK;
          end
        end

        ST_CHECK: begin
          check_step <= check_step + 1'b1;
          if (run_abort) begin
            state     <= ST_END;
            status    <= JOB_ABORTED;
            push_hold <= 2'(ABORT_HOLD);
          end else if (check_done) begin
            state  <= check_fail ? ST_END : ST_GRANT;
            status <= check_status;
          end
        end

        // A grant in the cycle of an abort has already moved the shadow to WRITING, so the job
        // ends through job_end to give the bank back. A selection job's first pass has started
        // the selection unit in that cycle, which the flush stops.
        ST_GRANT: begin
          if (grant_now) granted <= 1'b1;
          if (run_begin) dispatched <= 1'b1;
          if (run_abort) begin
            state     <= ST_END;
            status    <= JOB_ABORTED;
            push_hold <= 2'(ABORT_HOLD);
            job_end   <= grant_now;
            flush     <= run_begin;
          end else if (run_begin) begin
            state <= ST_RUN;
            start <= 1'b1;
          end
        end

        ST_RUN: begin
          if (finish) begin
            state       <= ST_END;
            status      <= finish_status;
            push_hold   <= (finish_status == JOB_ABORTED) ? 2'(ABORT_HOLD) : '0;
            run_aborted <= (finish_status == JOB_ABORTED);
            job_end     <= !job.sel;
            flush       <= (finish_status != JOB_OK);
          end else if (sel_pass_begin) begin
            start <= 1'b1;
          end
        end

        ST_END: begin
          if (late_error) begin
            status    <= JOB_AXI_ERROR;
            push_hold <= '0;
          end else if (push_hold != '0) begin
            push_hold <= push_hold - 1'b1;
          end
          if (push) state <= ST_IDLE;
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // HEADER TOKEN
  // The ready flag still shows the previous job in the start cycle, so the token waits one cycle
  // more.
  logic hdr_owed;
  logic hdr_token;

  assign hdr_token = (state == ST_RUN) && hdr_owed && !start && cfg.grp_data_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) hdr_owed <= 1'b0;
    else if (run_begin) hdr_owed <= 1'b1;
    else if (hdr_token || (state != ST_RUN)) hdr_owed <= 1'b0;
  end

  assign cfg.hdr_valid = hdr_token;

  // SLOT TIMER AND GROUP COUNT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_timer  <= '0;
      next_group  <= '0;
      tokens_done <= 1'b0;
    end else if (run_begin) begin
      // A frame of 16 waits one more memory round trip for group 0, so that every user's third
      // burst is in before group 1 whatever its group bits.
      slot_timer  <= job.wide ? TIMER_W'(T0_WIDE - 1) : TIMER_W'(T0 - 1);
      next_group  <= '0;
      tokens_done <= 1'b0;
    end else if (slot_due) begin
      slot_timer <= TIMER_W'(job.period) - 1'b1;
      if (token) begin
        next_group  <= next_group + 1'b1;
        tokens_done <= (next_group == last_group);
      end
    end else if (state == ST_RUN && !tokens_done) begin
      slot_timer <= slot_timer - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) last_group <= '0;
    else if (check_done) last_group <= job.sel ? sel_last_sample : GROUP_W'(job.ngroups - 1'b1);
  end

  // JOB STATISTICS
  logic [   COUNT_W-1:0] doorbell_cycles;
  logic [   COUNT_W-1:0] dispatch_cycles;
  logic [   COUNT_W-1:0] slot_delay;
  logic [   COUNT_W-1:0] weight_sat;
  logic [SINGULAR_W-1:0] singular;
  logic [SINGULAR_W-1:0] limited;
  logic                  overflow;
  logic                  overflow_now;

  assign overflow_now = cfg.givens_overflow || cfg.gram_overflow || cfg.gj_overflow ||
      cfg.wprod_overflow || (job.sel && sel.overflow);

  // Both cycle counts hold what they would report if the result were pushed in this cycle, which
  // is the distance to the cycle in which irq first rises.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      doorbell_cycles <= '0;
      dispatch_cycles <= '0;
      slot_delay      <= '0;
      weight_sat      <= '0;
      singular        <= '0;
      limited         <= '0;
      overflow        <= 1'b0;
    end else begin
      if (state == ST_IDLE) doorbell_cycles <= jobq.cycle - jobq.head_stamp + IRQ_DELAY + 1'b1;
      else doorbell_cycles <= doorbell_cycles + 1'b1;

      if (state == ST_IDLE) dispatch_cycles <= '0;
      else if (run_begin && (state == ST_GRANT)) dispatch_cycles <= IRQ_DELAY + 1'b1;
      else if (dispatched) dispatch_cycles <= dispatch_cycles + 1'b1;

      if (state == ST_IDLE) begin
        slot_delay <= '0;
        weight_sat <= '0;
        singular   <= '0;
        limited    <= '0;
        overflow   <= 1'b0;
      end else if (state == ST_RUN) begin
        if (skip && (slot_delay != '1)) slot_delay <= slot_delay + 1'b1;
        if (cfg.weight_sat_valid) weight_sat <= weight_sat + COUNT_W'(cfg.weight_sat);
        if (cfg.singular) singular <= singular + 1'b1;
        if (cfg.weight_sat_valid && cfg.weight_limited) limited <= limited + 1'b1;
        // Sticky flags are cleared by the units at start, so the start cycle is not sampled.
        if (!start) overflow <= overflow || overflow_now;
      end
    end
  end

  // EVENTS
  logic slot_skipped;
  logic weight_saturated;
  logic group_singular;
  logic axi_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_skipped     <= 1'b0;
      weight_saturated <= 1'b0;
      group_singular   <= 1'b0;
      axi_error        <= 1'b0;
    end else begin
      slot_skipped     <= skip;
      weight_saturated <= (state == ST_RUN) && cfg.weight_sat_valid && (cfg.weight_sat != '0);
      group_singular   <= (state == ST_RUN) && cfg.singular;
      axi_error        <= run_error || late_error;
    end
  end

  assign jobq.slot_skipped     = slot_skipped;
  assign jobq.weight_saturated = weight_saturated;
  assign jobq.group_singular   = group_singular;
  assign jobq.axi_error        = axi_error;

  // TABLE LOCKS
  // The slot of a job that ends well stays locked two cycles past the push, long enough for the
  // bank table to take over the reference of the READY bank.
  localparam int LINGER_CYCLES = 2;

  logic [NLAYOUT-1:0] run_layouts;
  logic [  NSLOT-1:0] run_slots;
  logic               run_sel;
  logic [  NSLOT-1:0] linger_slots;
  logic [        1:0] linger_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_layouts  <= '0;
      run_slots    <= '0;
      run_sel      <= 1'b0;
      linger_slots <= '0;
      linger_count <= '0;
    end else begin
      if (linger_count != '0) linger_count <= linger_count - 1'b1;
      // While idle these copy the head, which the queue locks anyway. The queue names the layouts
      // of the head, those of its candidates for a selection job, which names no tone-map slot.
      if (state == ST_IDLE) begin
        run_sel <= jobq.head_valid && jobq.head.sel;
        if (!jobq.head_valid) begin
          run_layouts <= '0;
          run_slots   <= '0;
        end else begin
          run_layouts <= jobq.head_layouts;
          run_slots   <= jobq.head.sel ? '0 : NSLOT'(1) << jobq.head.tmap_slot;
        end
      end else if (push) begin
        run_layouts <= '0;
        run_slots   <= '0;
        run_sel     <= 1'b0;
        if (granted && (status == JOB_OK)) begin
          linger_slots <= run_slots;
          linger_count <= 2'(LINGER_CYCLES);
        end
      end
    end
  end

  assign jobq.run_layouts            = run_layouts;
  assign jobq.run_sel                = run_sel;
  assign jobq.run_slots              = run_slots | ((linger_count != '0) ? linger_slots : '0);

  // OUTPUTS
  assign jobq.busy                   = (state != ST_IDLE);
  assign jobq.reads_owed             = !rd.idle;

  assign jobq.result_push            = push;
  assign jobq.result_id              = job.id;
  assign jobq.result_status          = status;
  assign jobq.result_bank            = job.bank && !job.sel;
  assign jobq.result_overflow        = overflow;
  assign jobq.result_singular        = singular;
  assign jobq.result_weight_sat      = weight_sat;
  assign jobq.result_cycles_doorbell = doorbell_cycles;
  assign jobq.result_cycles_dispatch = dispatch_cycles;
  assign jobq.result_slot_delay      = slot_delay;
  assign jobq.result_limited         = limited;

  assign cfg.job                     = job;
  assign cfg.start                   = start;
  assign cfg.flush                   = flush;

  assign bank.disp_req               = (state == ST_GRANT) && !job.sel;
  assign bank.job_end                = job_end;
  assign bank.job_ok                 = (status == JOB_OK);
  assign bank.job_bank               = job.bank;

  always_comb begin
    bank.job_meta              = '0;
    bank.job_meta.id           = job.id;
    bank.job_meta.tsf          = job.tsf;
    bank.job_meta.ant_mask     = job.ant_mask;
    bank.job_meta.users        = job.users;
    bank.job_meta.nc           = job.nc;
    bank.job_meta.first_stream = job.first_stream;
    bank.job_meta.k            = job.k;
    bank.job_meta.nfft         = job.nfft;
    bank.job_meta.ng           = job.ng;
    bank.job_meta.ngroups      = job.ngroups;
    bank.job_meta.tmap_slot    = job.tmap_slot;
    bank.job_meta.su           = job.su;
  end

  // A selection job that ends OK reports the choice, and every other job zero.
  always_comb begin
    jobq.result_sel_users   = '0;
    jobq.result_sel_streams = '0;
    jobq.result_sel_order   = '0;
    if (job.sel && (status == JOB_OK)) begin
      jobq.result_sel_users   = sel.chosen_users;
      jobq.result_sel_streams = sel.chosen_streams;
      jobq.result_sel_order   = sel.order;
    end
  end

  // SELECTION PART
  czf_jobctl_sel u_sel (
      .clk            (clk),
      .rst_n          (rst_n),
      .job            (job),
      .take           (sel_take),
      .checking       (state == ST_CHECK),
      .running        ((state == ST_RUN) && job.sel),
      .ending         (state == ST_END),
      .stale          (stale),
      .flush          (flush && job.sel),
      .layout_cfg     (desc.layout_cfg),
      .layout_overlong(jobq.layout_overlong),
      .check_done     (sel_check_done),
      .check_status   (sel_status),
      .first_pass     (sel_first_pass),
      .pass_begin     (sel_pass_begin),
      .pass_job       (sel_pass_job),
      .last_sample    (sel_last_sample),
      .done           (sel_done),
      .tab            (tab),
      .sel            (sel)
  );

  assign sel_first_pass = (state == ST_GRANT) && job.sel;

endmodule
