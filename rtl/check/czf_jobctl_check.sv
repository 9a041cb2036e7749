// Assertions on job dispatch, the slot schedule and job results, bound into czf_jobctl.
module czf_jobctl_check
  import czf_pkg::*;
#(
    parameter int CHECK_LAT = 6,
    parameter int ERROR_LAT = 1,  // rd.error pulse to job_end, flush and result push
    parameter int ABORT_LAT = 3,  // abort pulse to result push
    parameter int DONE_LAT  = 1   // last word write to job_end and result push
) (
    input logic clk,
    input logic rst_n,

    // Queue and results
    input logic head_valid,
    input logic head_flushed,
    input logic head_sel,
    input logic pop,
    input logic abort_job,
    input logic result_space,
    input logic result_push,
    input job_status_e result_status,
    input logic [31:0] result_cycles_dispatch,
    input logic busy,
    input logic [NLAYOUT-1:0] run_layouts,
    input logic [NSLOT-1:0] run_slots,
    input logic [NLAYOUT-1:0] layout_overlong,
    input layout_cfg_t [NLAYOUT-1:0] layout_cfg,
    input logic slot_skipped,
    input logic result_bank,
    input logic check_done,
    input logic mode_bad,
    input job_status_e check_status,
    input logic ending,  // result waiting for the push
    input logic [NGROUPS_W-1:0] result_limited,
    input logic run_sel,
    input logic [COUNT8_W-1:0] result_sel_users,
    input logic [COUNT8_W-1:0] result_sel_streams,
    input logic [NUSER-1:0][CAND_W-1:0] result_sel_order,

    // Sounding units
    input job_t               job,
    input logic               start,
    input logic               flush,
    input logic               grp_valid,
    input logic [GROUP_W-1:0] grp,
    input logic               grp_first,
    input logic               grp_last,
    input logic               grp_data_ready,
    input logic               hdr_valid,
    input logic               hdr_done,
    input logic               weight_valid,
    input logic               weight_limited,

    // Reader, bank table and weight writes
    input logic               rd_error,
    input logic               rd_idle,
    input logic               disp_req,
    input logic               disp_grant,
    input logic               grant_bank,
    input logic               job_end,
    input logic               job_ok,
    input logic               job_bank,
    input logic               write_valid,
    input logic               write_bank,
    input logic [GROUP_W-1:0] write_addr,
    input logic               write_last,

    // Selection unit and the table's read port
    input logic                                     tab_rd_en,
    input logic      [      CAND_W-1:0]             tab_rd_cand,
    input sel_cand_t                                tab_rd_data,
    input logic      [    SAMPLE_W-1:0]             tab_last_index,
    input logic      [     GROUP_W-1:0]             tab_last_sample,
    input logic                                     tab_table_bad,
    input logic                                     sel_start,
    input logic                                     sel_flush,
    input logic                                     sel_pass_start,
    input logic      [      CAND_W-1:0]             sel_pass_first_cand,
    input logic      [    COUNT8_W-1:0]             sel_pass_cands,
    input logic      [SEL_STREAM_W-1:0]             sel_pass_first_stream,
    input logic                                     sel_pass_stored,
    input logic                                     sel_iterate,
    input logic                                     sel_done,
    input logic      [    COUNT8_W-1:0]             sel_chosen_users,
    input logic      [    COUNT8_W-1:0]             sel_chosen_streams,
    input logic      [       NUSER-1:0][CAND_W-1:0] sel_order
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

  // CHECKER STATE
  // One job is in the engine from its take to its push, and it owns the shadow from its grant to
  // its job_end.
  logic                 in_engine;
  logic                 flushed_job;
  logic                 granted_job;
  logic                 own_bank;
  logic                 owned_bank;
  logic                 grant_taken;
  logic                 tokens_open;
  logic [  GROUP_W-1:0] expected_grp;
  logic [NGROUPS_W-1:0] tokens_issued;
  logic [          9:0] since_slot;
  logic                 slot_seen;
  logic [          9:0] first_slot;  // T0 of the job's frame
  logic                 slot_attempt;
  logic                 hdr_seen;
  logic                 run_taken;  // a grant, or a pass of a selection job, starts the units
  logic                 job_cut;  // an abort or an error beat has ended the job in the engine
  logic                 take_aborted;  // taken in the cycle of an abort write
  logic                 tokens_live;
  logic                 abort_in_job;

  // A selection job is in the engine from its take, flushed or aborted at the take alike. It runs
  // its checks only when neither, and its units from its first pass.
  logic                 sel_head;
  logic                 sel_job;
  logic                 sel_running;

  assign grant_taken = disp_grant && disp_req && !abort_job;
  assign run_taken = grant_taken || (sel_pass_start && !abort_job);
  assign first_slot = job.wide ? 10'(T0_WIDE) : 10'(T0);
  assign abort_in_job = abort_job && (pop || (in_engine && !ending));

  // The engine leaves RUN in the cycle after an abort or an error beat, while the token flag
  // closes only at the end of that cycle, so the slot grid is judged on the live flag.
  assign tokens_live = tokens_open && !job_cut;
  assign slot_attempt = tokens_live &&
      (since_slot == ((slot_seen ? 10'(job.period) : first_slot) - 10'd1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_engine     <= 1'b0;
      flushed_job   <= 1'b0;
      job_cut       <= 1'b0;
      take_aborted  <= 1'b0;
      granted_job   <= 1'b0;
      own_bank      <= 1'b0;
      owned_bank    <= 1'b0;
      tokens_open   <= 1'b0;
      expected_grp  <= '0;
      tokens_issued <= '0;
      since_slot    <= '0;
      slot_seen     <= 1'b0;
      hdr_seen      <= 1'b0;
    end else begin
      if (pop) begin
        in_engine    <= 1'b1;
        flushed_job  <= head_flushed;
        granted_job  <= 1'b0;
        job_cut      <= abort_job;
        take_aborted <= abort_job;
      end else if (result_push) begin
        in_engine <= 1'b0;
      end else if (in_engine && (abort_job || rd_error)) begin
        job_cut <= 1'b1;
      end

      if (disp_grant && disp_req) begin
        granted_job <= 1'b1;
        own_bank    <= 1'b1;
        owned_bank  <= grant_bank;
      end else if (job_end) begin
        own_bank <= 1'b0;
      end

      if (run_taken) begin
        tokens_open   <= 1'b1;
        expected_grp  <= '0;
        tokens_issued <= '0;
        since_slot    <= '0;
        slot_seen     <= 1'b0;
        hdr_seen      <= 1'b0;
      end else if (tokens_open) begin
        if (hdr_valid) hdr_seen <= 1'b1;
        since_slot <= since_slot + 1'b1;
        if (slot_attempt) begin
          since_slot <= '0;
          slot_seen  <= 1'b1;
        end
        if (grp_valid) begin
          expected_grp  <= expected_grp + 1'b1;
          tokens_issued <= tokens_issued + 1'b1;
          if (grp_last) tokens_open <= 1'b0;
        end
        if (job_end || flush) tokens_open <= 1'b0;
      end
    end
  end

  // QUEUE HEAD AND RESULTS
  a_pop_valid :
  assert property (pop |-> head_valid && rd_idle && !busy);

  a_no_take_in_engine :
  assert property (pop |-> !in_engine);

  a_one_result_per_take :
  assert property (result_push |-> in_engine);

  a_push_has_space :
  assert property (result_push |-> result_space);

  a_busy_until_push :
  assert property (in_engine && !result_push |=> busy);

  a_idle_after_push :
  assert property (result_push |=> !busy);

  a_flushed_job_aborted :
  assert property (pop && head_flushed && !abort_job ##1 result_space |->
                   result_push && (result_status == JOB_ABORTED));

  // A job taken in the cycle of an abort write ends at once, and nothing starts for it.
  a_take_abort_end :
  assert property (pop && abort_job |=> ending && (result_status == JOB_ABORTED));

  a_take_abort_quiet :
  assert property (in_engine && take_aborted |->
                   !disp_req && !start && !flush && !job_end && !tab_rd_en && !sel_pass_start &&
                   !hdr_valid && !grp_valid);

  a_flushed_job_no_grant :
  assert property (in_engine && flushed_job |-> !disp_req);

  a_no_grant_no_dispatch_count :
  assert property (result_push && !granted_job && !sel_running |-> result_cycles_dispatch == '0);

  a_no_grant_bank_zero :
  assert property (result_push && !granted_job |-> !result_bank);

  // SELECTION TABLE AS READ
  // czf_jobctl sees the table only through the read port of czf_regs, whose checker compares every
  // read with the table. The candidates of the job in the engine are kept here as they are read,
  // and the check walk must have read every one of them before the first pass.
  sel_cand_t [ NCAND-1:0] sel_table;
  logic      [ NCAND-1:0] cand_seen;
  logic                   read_before;
  logic      [CAND_W-1:0] read_cand_before;

  always_ff @(posedge clk) begin
    read_before      <= tab_rd_en;
    read_cand_before <= tab_rd_cand;
    if (!rst_n || pop) cand_seen <= '0;
    else if (read_before) cand_seen[read_cand_before] <= 1'b1;
    if (read_before) sel_table[read_cand_before] <= tab_rd_data;
  end

  // The job in the engine locks what it names from the take to the push, also before its grant.
  // A selection job's candidates count once they have been read.
  logic [NLAYOUT-1:0] job_layouts;
  logic [NLAYOUT-1:0] job_overlong;

  always_comb begin
    job_layouts  = '0;
    job_overlong = '0;
    if (sel_head) begin
      for (int c = 0; c < NCAND; c++) begin
        if ((CAND_W'(c) <= job.sel_job.cands_m1) && cand_seen[c]) begin
          job_layouts[sel_table[c].layout] = 1'b1;
        end
      end
    end else begin
      for (int u = 0; u < NUSER; u++) begin
        if (COUNT8_W'(u) < job.users) begin
          job_layouts[job.layout[u]]  = 1'b1;
          job_overlong[job.layout[u]] = layout_overlong[job.layout[u]];
        end
      end
    end
  end

  a_layouts_locked_in_engine :
  assert property (in_engine |-> ((run_layouts & job_layouts) == job_layouts) &&
                   ((job_layouts != '0) || (sel_head && !cand_seen[0])));

  a_slot_locked_in_engine :
  assert property (in_engine && !sel_head |-> run_slots[job.tmap_slot]);

  // DISPATCH CHECKS
  a_check_no_early_request :
  assert property (pop && !head_flushed |=> !disp_req [* CHECK_LAT - 1]);

  a_check_no_early_result :
  assert property (pop && !head_flushed && !abort_job ##1 (!abort_job) [* 1: CHECK_LAT - 1] |->
                   !result_push);

  a_check_latency :
  assert property (pop && !head_flushed && !head_sel && !abort_job ##1
                   (!abort_job) [* CHECK_LAT - 1] |=>
                   (disp_req || result_push || !result_space) && !(disp_req && result_push));

  // Every mask check is on all sixteen antennas, and a job of more than eight is refused.
  a_check_mask_zero :
  assert property (check_done && (job.ant_mask == '0) |-> check_status == JOB_BAD_MODE);

  a_check_nt_limit :
  assert property (check_done && (job.nt > ANT_COUNT_W'(SOUND_ANT_MAX)) |->
                   check_status == JOB_BAD_MODE);

  a_check_nt_mask :
  assert property (in_engine && !flushed_job |-> job.nt == ANT_COUNT_W'($countones(job.ant_mask)));

  // FRAME AND PERIOD
  // F is 16 exactly when more than eight antennas are masked, and P = F K for every job that runs.
  logic [PERIOD_W+1:0] frame_period;
  logic [        11:0] pair_sum;

  assign frame_period = (PERIOD_W + 2)'(job.k) * (($countones(job.ant_mask) > NLANE) ? 16 : 8);

  always_comb begin
    pair_sum = '0;
    for (int u = 0; u < NUSER; u++) begin
      if (COUNT8_W'(u) < job.users) begin
        pair_sum = pair_sum + 12'((int'(layout_cfg[job.layout[u]].num_fields) + 1) >> 1);
      end
    end
  end

  a_frame_wide :
  assert property (in_engine && !flushed_job |-> job.wide == ($countones(job.ant_mask) > NLANE));

  a_frame_period :
  assert property (in_engine && !flushed_job && (job.k <= COUNT8_W'(NSTREAM)) |->
                   (PERIOD_W + 2)'(job.period) == frame_period);

  // The fields of every user are extracted two a cycle within the group period.
  a_check_pairs_period :
  assert property (check_done && !job.sel && !mode_bad && (pair_sum > 12'(job.period)) |->
                   check_status == JOB_BAD_LAYOUT);

  a_pairs_within_period :
  assert property (start && !job.sel |-> pair_sum <= 12'(job.period));

  // Streams are compared with the count of all sixteen mask bits: K and every user's Nc for a
  // sounding job, K_LIMIT for a selection job.
  logic streams_over_nt;

  always_comb begin
    streams_over_nt = 1'b0;
    if (job.sel) begin
      streams_over_nt = (int'(job.sel_job.streams_m1) + 1) > $countones(job.ant_mask);
    end else begin
      if (int'(job.k) > $countones(job.ant_mask)) streams_over_nt = 1'b1;
      for (int u = 0; u < NUSER; u++) begin
        if ((COUNT8_W'(u) < job.users) && (int'(job.nc[u]) > $countones(job.ant_mask))) begin
          streams_over_nt = 1'b1;
        end
      end
    end
  end

  a_check_streams_nt :
  assert property (check_done && streams_over_nt |-> check_status == JOB_BAD_MODE);

  a_check_overlong :
  assert property (check_done && !job.sel && !mode_bad && (job_overlong != '0) |->
                   check_status == JOB_BAD_LAYOUT);

  // An MMSE job that is not SU needs valid SNR codes inside every user's header.
  logic snr_bad;

  always_comb begin
    snr_bad = 1'b0;
    for (int u = 0; u < NUSER; u++) begin
      if ((COUNT8_W'(u) < job.users) && job.mmse && !job.su) begin
        unique case (layout_cfg[job.layout[u]].snr_mode)
          SNR_USER:
          snr_bad |= (32'(layout_cfg[job.layout[u]].snr_pos) + 32'(SNR_CODE_W)) >
              32'(layout_cfg[job.layout[u]].header_bits);
          SNR_STREAM:
          snr_bad |= (32'(layout_cfg[job.layout[u]].snr_pos) + 32'(SNR_CODE_W) * 32'(job.nc[u])) >
              32'(layout_cfg[job.layout[u]].header_bits);
          default: snr_bad = 1'b1;
        endcase
      end
    end
  end

  a_check_snr_codes :
  assert property (check_done && !job.sel && !mode_bad && snr_bad |->
                   check_status == JOB_BAD_LAYOUT);

  // A limited job fails BAD_MODE, and is never granted, when an antenna of its mask has a limit
  // with the sign set or a zero exponent. Limits outside the mask do not count.
  logic limit_bad;

  always_comb begin
    limit_bad = 1'b0;
    for (int p = 0; p < NANT; p++) begin
      if (job.limit && !job.sel && job.ant_mask[p] &&
          (job.ant_limit[p][FP_W-1] || (job.ant_limit[p][FP_W-2-:FP_EXP_W] == '0))) begin
        limit_bad = 1'b1;
      end
    end
  end

  a_check_limit :
  assert property (check_done && limit_bad |-> check_status == JOB_BAD_MODE);

  a_limit_no_grant :
  assert property (in_engine && limit_bad |-> !disp_req && !start && !own_bank);

  // GRANT AND START
  a_grant_needs_request :
  assert property (disp_grant |-> disp_req);

  a_request_held :
  assert property (disp_req && !disp_grant && !abort_job |=> disp_req);

  a_request_drops_after_grant :
  assert property (disp_req && disp_grant |=> !disp_req);

  a_start_after_grant :
  assert property (run_taken |=> start);

  a_start_only_after_grant :
  assert property (disable iff (!settled[1]) start |-> $past(run_taken));

  a_job_bank_is_grant :
  assert property (grant_taken |=> job.bank == $past(grant_bank));

  a_job_stable_running :
  assert property (disable iff (!settled[1]) own_bank && $past(own_bank) |-> $stable(job));

  // HEADER TOKEN
  // One a job, in the first cycle after the start in which group 0 is ready, and before group 0.
  a_hdr_running :
  assert property (hdr_valid |-> tokens_live && !start && !job_end);

  a_hdr_once :
  assert property (hdr_valid |-> !hdr_seen);

  a_hdr_ready :
  assert property (hdr_valid |-> grp_data_ready && (expected_grp == '0) && (tokens_issued == '0));

  a_hdr_first_ready :
  assert property (tokens_live && !hdr_seen && !start && grp_data_ready |-> hdr_valid);

  a_hdr_before_done :
  assert property (job_end && job_ok |-> hdr_seen);

  // GROUP TOKENS
  // Group 0 also waits for the end of the header step, and a slot skipped for it is counted.
  logic group_ready;
  assign group_ready = grp_data_ready && (hdr_done || (expected_grp != '0));

  a_token_on_slot :
  assert property (grp_valid |-> slot_attempt && group_ready);

  a_slot_used_when_ready :
  assert property (slot_attempt && group_ready |-> grp_valid);

  a_group0_after_hdr :
  assert property (grp_valid && grp_first |-> hdr_seen && hdr_done);

  a_skip_counted :
  assert property (slot_attempt && !grp_valid |=> slot_skipped);

  a_skip_only_on_slot :
  assert property (disable iff (!settled[1]) slot_skipped |-> $past(slot_attempt && !grp_valid));

  a_token_order :
  assert property (grp_valid |-> (grp == expected_grp) && (grp_first == (grp == '0)));

  a_token_last :
  assert property (grp_valid |-> grp_last == (NGROUPS_W'(grp) == job.ngroups - 1'b1));

  a_token_only_running :
  assert property (grp_valid |-> tokens_live);

  // LIMITED WORDS
  // Every word written for a limited group between the job's start and its end counts once.
  logic                 limited_word;
  logic [NGROUPS_W-1:0] limited_words;

  assign limited_word = weight_valid && weight_limited;

  always_ff @(posedge clk) begin
    if (!rst_n || pop) limited_words <= '0;
    else if (own_bank && !job_end && limited_word) limited_words <= limited_words + 1'b1;
  end

  a_limited_count :
  assert property (result_push |-> result_limited == limited_words);

  a_limited_only_limit_job :
  assert property (own_bank && !job_end && limited_word |-> job.limit);

  // JOB END
  a_end_once :
  assert property (job_end |-> own_bank && (job_bank == owned_bank));

  a_flush_with_failed_end :
  assert property (flush |-> (job_end && !job_ok) || sel_job);

  a_done_latency :
  assert property (own_bank && !job_cut && !tokens_open && write_valid && write_last &&
                   (write_bank == owned_bank) && !rd_error && !abort_job |->
                   ##DONE_LAT job_end && job_ok && !flush && (result_space -> result_push));

  a_done_needs_every_token :
  assert property (job_end && job_ok |-> tokens_issued == job.ngroups);

  a_last_write_address :
  assert property (own_bank && write_valid && write_last && (write_bank == owned_bank) |->
                   NGROUPS_W'(write_addr) == job.ngroups - 1'b1);

  a_error_latency :
  assert property (own_bank && !job_end && rd_error |->
                   ##ERROR_LAT job_end && !job_ok && flush && (result_space -> result_push) &&
                   (result_status == JOB_AXI_ERROR));

  a_abort_end :
  assert property (own_bank && !job_end && abort_job && !rd_error |->
                   ##1 job_end && !job_ok && flush && (result_status == JOB_ABORTED));

  a_abort_latency :
  assert property (abort_in_job && !((own_bank || sel_running) && rd_error) |->
                   ##1 !result_push ##1 (!result_push || (result_status == JOB_AXI_ERROR)));

  a_abort_push :
  assert property (abort_in_job && !((own_bank || sel_running) && rd_error) ##1 !rd_error
                   |-> ##(ABORT_LAT - 1) (result_space -> result_push));

  // An error beat in or before the cycle of the abort write reaches rd_error while the push is
  // held, and turns the result into AXI_ERROR one cycle before its push.
  a_late_error :
  assert property (ending && !result_push && (result_status == JOB_ABORTED) && rd_error |->
                   ##1 (result_status == JOB_AXI_ERROR) && (result_space -> result_push));

  // SELECTION JOBS
  // The expected passes come from the table by the packing rule: a pass takes the next candidate
  // while its streams stay within eight.
  localparam int SEL_COUNT_W = 8;
  localparam int SEL_STORE_BASE = 104;  // slot of the last sample to the next step, plus 2P
  // At F = 16 the last column leaves czf_givens 49 cycles later, as two beats.
  localparam int SEL_STORE_BASE_WIDE = 153;

  logic [  COUNT8_W-1:0]                   exp_passes;
  logic [MAX_PASSES-1:0][      CAND_W-1:0] exp_first_cand;
  logic [MAX_PASSES-1:0][    COUNT8_W-1:0] exp_cands;
  logic [MAX_PASSES-1:0][    COUNT8_W-1:0] exp_streams;
  logic [MAX_PASSES-1:0][SEL_STREAM_W-1:0] exp_first_stream;

  always_comb begin
    int passes;
    int users;
    int streams;
    int total;
    passes           = 0;
    users            = 0;
    streams          = 0;
    total            = 0;
    exp_first_cand   = '0;
    exp_cands        = '0;
    exp_streams      = '0;
    exp_first_stream = '0;
    for (int c = 0; c < NCAND; c++) begin
      if (CAND_W'(c) <= job.sel_job.cands_m1) begin
        if ((c == 0) || (streams + int'(sel_table[c].nc) > NSTREAM)) begin
          if (passes < MAX_PASSES) begin
            exp_first_cand[passes]   = CAND_W'(c);
            exp_first_stream[passes] = SEL_STREAM_W'(total);
          end
          passes  = passes + 1;
          users   = 0;
          streams = 0;
        end
        users   = users + 1;
        streams = streams + int'(sel_table[c].nc);
        total   = total + int'(sel_table[c].nc);
        if (passes <= MAX_PASSES) begin
          exp_cands[passes-1]   = COUNT8_W'(users);
          exp_streams[passes-1] = COUNT8_W'(streams);
        end
      end
    end
    exp_passes = COUNT8_W'(passes);
  end

  logic [SEL_COUNT_W-1:0] since_take;
  logic [SEL_COUNT_W-1:0] sel_check_end;
  logic                   abort_seen;
  logic [   COUNT8_W-1:0] passes_started;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [   COUNT8_W-1:0] pass_now;  // pass running, or the last one
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   iterating;
  logic                   stored_before;
  logic [           10:0] since_last_token;  // cycles since the pass's last group token
  logic                   last_token_seen;
  logic [           10:0] store_due;

  assign sel_check_end = SEL_COUNT_W'(SEL_CHECK_BASE) + SEL_COUNT_W'(job.sel_job.cands_m1) + 1'b1;
  assign pass_now = passes_started - 1'b1;
  assign store_due = (job.wide ? 11'(SEL_STORE_BASE_WIDE - 1) : 11'(SEL_STORE_BASE - 1)) +
      11'({job.period, 1'b0});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_head         <= 1'b0;
      sel_job          <= 1'b0;
      sel_running      <= 1'b0;
      since_take       <= '0;
      abort_seen       <= 1'b0;
      passes_started   <= '0;
      iterating        <= 1'b0;
      stored_before    <= 1'b0;
      since_last_token <= '0;
      last_token_seen  <= 1'b0;
    end else begin
      stored_before <= sel_pass_stored;
      if (since_take != '1) since_take <= since_take + 1'b1;
      if (abort_job && in_engine && !ending) abort_seen <= 1'b1;
      if (sel_start) sel_running <= 1'b1;
      if (sel_pass_start) passes_started <= passes_started + 1'b1;
      if (sel_iterate) iterating <= 1'b1;
      if (since_last_token != '1) since_last_token <= since_last_token + 1'b1;
      if (sel_pass_start || flush) last_token_seen <= 1'b0;
      if (grp_valid && grp_last && sel_job) begin
        last_token_seen  <= 1'b1;
        since_last_token <= 11'd1;
      end
      if (pop) begin
        sel_head       <= head_sel;
        sel_job        <= head_sel && !head_flushed && !abort_job;
        sel_running    <= 1'b0;
        since_take     <= SEL_COUNT_W'(1);
        abort_seen     <= abort_job;
        passes_started <= '0;
        iterating      <= 1'b0;
      end else if (result_push) begin
        sel_head    <= 1'b0;
        sel_job     <= 1'b0;
        sel_running <= 1'b0;
      end
    end
  end

  // A selection job never touches a bank, the dispatch request or the weight memory.
  a_sel_no_bank_end :
  assert property (in_engine && sel_head |-> !job_end);

  a_sel_no_request :
  assert property (in_engine && sel_head |-> !disp_req);

  a_sel_no_weight_write :
  assert property (in_engine && sel_head |-> !write_valid);

  a_sel_run_flag :
  assert property (in_engine |-> run_sel == sel_head);

  a_sel_job_word :
  assert property (in_engine && sel_head |-> job.sel);

  // Checks take 8 + C cycles to the first pass or to the push of a failing job.
  a_sel_check_quiet :
  assert property (in_engine && sel_job && (since_take < sel_check_end) && !abort_seen |->
                   !sel_start && !result_push);

  a_sel_check_latency :
  assert property (in_engine && sel_job && (since_take == sel_check_end) && !abort_seen |->
                   (sel_start || result_push || !result_space) && !(sel_start && result_push));

  a_sel_start_only_checked :
  assert property (sel_start |-> in_engine && sel_job && (since_take == sel_check_end));

  // Passes in order, each on an idle reader, at most seven, with the fields of the packing rule
  // The table is read through the port: candidates of the job only, under the job, every one of
  // them by the first pass, and the sample reads at the job's own count.
  logic [NCAND-1:0] cands_named;

  always_comb begin
    for (int c = 0; c < NCAND; c++) cands_named[c] = (CAND_W'(c) <= job.sel_job.cands_m1);
  end

  a_sel_read_in_job :
  assert property (tab_rd_en |-> in_engine && sel_job);

  a_sel_read_in_range :
  assert property (tab_rd_en |-> tab_rd_cand <= job.sel_job.cands_m1);

  a_sel_read_all_by_start :
  assert property (sel_start |-> (cand_seen & cands_named) == cands_named);

  a_sel_sample_index :
  assert property (in_engine && sel_job && (since_take > SEL_COUNT_W'(1)) |->
                   tab_last_index == job.sel_job.samples_m1);

  a_sel_table_bad :
  assert property (check_done && sel_job && tab_table_bad |-> check_status == JOB_BAD_MODE);

  a_sel_start_first_pass :
  assert property (sel_start |-> sel_pass_start && (passes_started == '0));

  a_sel_pass_in_job :
  assert property (sel_pass_start |-> in_engine && sel_job && !ending && !iterating);

  a_sel_pass_reader_idle :
  assert property (sel_pass_start |-> rd_idle);

  a_sel_pass_count :
  assert property (sel_pass_start |-> (passes_started < COUNT8_W'(MAX_PASSES)) &&
                   (passes_started < exp_passes));

  a_sel_pass_fields :
  assert property (sel_pass_start |->
                   (sel_pass_first_cand == exp_first_cand[passes_started[2:0]]) &&
                   (sel_pass_cands == exp_cands[passes_started[2:0]]) &&
                   (sel_pass_first_stream == exp_first_stream[passes_started[2:0]]));

  // The rows of the last sample group are stored SEL_STORE - 1 cycles after its slot, and the
  // next pass starts SEL_STORE after it.
  a_sel_store_time :
  assert property (sel_pass_stored |->
                   sel_running && last_token_seen && (since_last_token == store_due));

  a_sel_store_due :
  assert property (sel_running && !ending && last_token_seen && (since_last_token == store_due) |->
                   sel_pass_stored);

  a_sel_pass_after_stored :
  assert property (disable iff (!settled[1]) sel_pass_start && (passes_started != '0) |->
                   stored_before);

  a_sel_next_pass :
  assert property (sel_running && !ending && sel_pass_stored && !abort_job && !rd_error &&
                   (passes_started < exp_passes) |=> sel_pass_start && !sel_iterate);

  a_sel_iterate :
  assert property (sel_running && !ending && sel_pass_stored && !abort_job && !rd_error &&
                   (passes_started == exp_passes) |=> sel_iterate && !sel_pass_start);

  a_sel_iterate_after_last :
  assert property (disable iff (!settled[1]) sel_iterate |->
                   stored_before && (passes_started == exp_passes) && !iterating);

  // The job word of a pass, read from its start on
  logic [CAND_W-1:0] word_cand;
  logic              word_ok;

  always_comb begin
    int stream;
    word_ok = job.sel && !job.su && !job.frobenius && !job.limit &&
        (job.mmse == job.sel_job.snr) && (job.users == exp_cands[pass_now[2:0]]) &&
        (job.k == exp_streams[pass_now[2:0]]) && ((PERIOD_W + 2)'(job.period) == frame_period) &&
        (job.ngroups == NGROUPS_W'(tab_last_sample) + 1'b1);
    stream = 0;
    word_cand = '0;
    for (int u = 0; u < NUSER; u++) begin
      if (COUNT8_W'(u) < job.users) begin
        word_cand = exp_first_cand[pass_now[2:0]] + CAND_W'(u);
        word_ok = word_ok && (job.addr[u] == sel_table[word_cand].addr) &&
            (job.len[u] == sel_table[word_cand].len) &&
            (job.layout[u] == sel_table[word_cand].layout) &&
            (job.nc[u] == sel_table[word_cand].nc) &&
            (job.first_stream[u] == STREAM_W'(stream));
        stream = stream + int'(job.nc[u]);
      end
    end
  end

  a_sel_pass_word :
  assert property (start && sel_job |-> word_ok);

  a_sel_job_stable :
  assert property (disable iff (!settled[1]) in_engine && sel_job && $past(
      in_engine
  ) && !$past(
      sel_pass_start
  ) |-> $stable(
      job
  ));

  // End, errors and aborts
  a_sel_done_push :
  assert property (sel_running && !ending && iterating && sel_done && !abort_job && !rd_error |=>
                   ending && (result_status == JOB_OK) && (result_space -> result_push));

  a_sel_error :
  assert property (sel_running && !ending && rd_error |=>
                   flush && sel_flush && !job_end && (result_status == JOB_AXI_ERROR) &&
                   (result_space -> result_push));

  a_sel_abort :
  assert property (sel_running && !ending && abort_job && !rd_error |=>
                   flush && sel_flush && !job_end && (result_status == JOB_ABORTED));

  a_sel_flush_only_sel :
  assert property (sel_flush |-> flush && sel_job);

  a_sel_results :
  assert property (result_push && sel_job && (result_status == JOB_OK) |->
                   (result_sel_users == sel_chosen_users) &&
                   (result_sel_streams == sel_chosen_streams) && (result_sel_order == sel_order));

  a_sel_results_zero :
  assert property (result_push && !(sel_job && (result_status == JOB_OK)) |->
                   (result_sel_users == '0) && (result_sel_streams == '0) &&
                   (result_sel_order == '0));

  a_sel_ok_after_done :
  assert property (result_push && sel_job && (result_status == JOB_OK) |-> iterating);

endmodule

bind czf_jobctl czf_jobctl_check #(
    .CHECK_LAT(CHECK_STEPS + 1)
) u_jobctl_check (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .head_valid            (jobq.head_valid),
    .head_flushed          (jobq.head_flushed),
    .head_sel              (jobq.head.sel),
    .pop                   (jobq.pop),
    .abort_job             (jobq.abort_job),
    .result_space          (jobq.result_space),
    .result_push           (jobq.result_push),
    .result_status         (jobq.result_status),
    .result_cycles_dispatch(jobq.result_cycles_dispatch),
    .busy                  (jobq.busy),
    .run_layouts           (jobq.run_layouts),
    .run_slots             (jobq.run_slots),
    .layout_overlong       (jobq.layout_overlong),
    .layout_cfg            (desc.layout_cfg),
    .slot_skipped          (jobq.slot_skipped),
    .result_bank           (jobq.result_bank),
    .check_done            (check_done),
    .mode_bad              (mode_bad),
    .check_status          (check_status),
    .ending                (state == ST_END),
    .result_limited        (jobq.result_limited),
    .run_sel               (jobq.run_sel),
    .result_sel_users      (jobq.result_sel_users),
    .result_sel_streams    (jobq.result_sel_streams),
    .result_sel_order      (jobq.result_sel_order),
    .job                   (cfg.job),
    .start                 (cfg.start),
    .flush                 (cfg.flush),
    .grp_valid             (cfg.grp_valid),
    .grp                   (cfg.grp),
    .grp_first             (cfg.grp_first),
    .grp_last              (cfg.grp_last),
    .grp_data_ready        (cfg.grp_data_ready),
    .hdr_valid             (cfg.hdr_valid),
    .hdr_done              (cfg.hdr_done),
    .weight_valid          (cfg.weight_sat_valid),
    .weight_limited        (cfg.weight_limited),
    .rd_error              (rd.error),
    .rd_idle               (rd.idle),
    .disp_req              (bank.disp_req),
    .disp_grant            (bank.disp_grant),
    .grant_bank            (bank.grant_bank),
    .job_end               (bank.job_end),
    .job_ok                (bank.job_ok),
    .job_bank              (bank.job_bank),
    .write_valid           (wwrite.valid),
    .write_bank            (wwrite.bank),
    .write_addr            (wwrite.addr[GROUP_W-1:0]),
    .write_last            (wwrite.last),
    .tab_rd_en             (tab.rd_en),
    .tab_rd_cand           (tab.rd_cand),
    .tab_rd_data           (tab.rd_data),
    .tab_last_index        (tab.last_index),
    .tab_last_sample       (tab.last_sample),
    .tab_table_bad         (tab.table_bad),
    .sel_start             (sel.start),
    .sel_flush             (sel.flush),
    .sel_pass_start        (sel.pass_start),
    .sel_pass_first_cand   (sel.pass_first_cand),
    .sel_pass_cands        (sel.pass_cands),
    .sel_pass_first_stream (sel.pass_first_stream),
    .sel_pass_stored       (sel.pass_stored),
    .sel_iterate           (sel.iterate),
    .sel_done              (sel.done),
    .sel_chosen_users      (sel.chosen_users),
    .sel_chosen_streams    (sel.chosen_streams),
    .sel_order             (sel.order)
);
