// Selection-job checks, pass packing, pass job words and the pass and iteration sequence.
module czf_jobctl_sel
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job in the engine
    input job_t                      job,
    input logic                      take,            // a selection job leaves the queue
    input logic                      checking,        // the job is in its checks
    input logic                      running,         // passes or iterations under way
    input logic                      ending,          // the job waits for its result push
    input logic                      stale,
    input logic                      flush,
    input layout_cfg_t [NLAYOUT-1:0] layout_cfg,
    input logic        [NLAYOUT-1:0] layout_overlong,

    // Checks
    output logic        check_done,
    output job_status_e check_status,

    // Passes and iterations
    input  logic               first_pass,   // pass 0 starts in this cycle
    output logic               pass_begin,   // a pass starts in this cycle
    output job_t               pass_job,     // job word of that pass
    output logic [GROUP_W-1:0] last_sample,  // s_last
    output logic               done,         // the selection has ended

    czf_seltab_if.jobctl tab,
    czf_sel_if.ctl       sel
);

  localparam int CHECK_COUNT_W = CAND_W + 2;
  localparam int TOTAL_W = 8;  // streams of up to 32 candidates of 4
  localparam int FIELD_COUNT_W = FIELD_W + 1;
  localparam int PAIR_SUM_W = FIELD_COUNT_W + 3;
  localparam int REPORT_BITS_W = 2 * NGROUPS_W + 1;
  localparam int SNR_END_W = SNR_POS_W + 2;
  localparam logic [FIELD_COUNT_W-1:0] FIELDS_MAX = FIELD_COUNT_W'(NFIELD);
  localparam logic [10:0] BITS_MAX = 11'd1024;

  // JOB-WIDE VALUES
  // Recomputed every cycle from the held job and the locked table, valid from the cycle after the
  // take. czf_regs reads the table's part, the last sample group and the order of the samples and
  // the thresholds, registered from the job's sample count, so it arrives in the same cycle as the
  // part registered here.
  logic                 mode_job;
  logic                 mode_global;
  logic [NGROUPS_W-1:0] sample_groups;  // s_last + 1

  assign tab.last_index = job.sel_job.samples_m1;

  always_ff @(posedge clk) begin
    mode_job <= job.su || (job.ant_mask == '0) || (job.nt > ANT_COUNT_W'(SOUND_ANT_MAX)) ||
        ((ANT_COUNT_W'(job.sel_job.streams_m1) + 1'b1) > job.nt);
  end

  assign mode_global   = mode_job || tab.table_bad;
  assign last_sample   = tab.last_sample;
  assign sample_groups = NGROUPS_W'(last_sample) + 1'b1;

  // CANDIDATE WALK
  // The checks walk every candidate once, one a cycle. After each pass starts, a second walk from
  // the next pass's first candidate fills the word of that pass. A walk stops when the job ends,
  // because the table is unlocked after the push.
  logic               walk_on;
  logic               walk_first;
  logic               walk_checks;
  logic [ CAND_W-1:0] walk_index;
  logic [TOTAL_W-1:0] walk_base;  // global stream of the walk's first candidate
  logic               walk_end;

  logic               refill;
  logic [ CAND_W-1:0] resume_index;
  logic [TOTAL_W-1:0] resume_stream;
  logic               staged_last;

  assign walk_end = (walk_index == job.sel_job.cands_m1);
  assign refill   = pass_begin && !staged_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_on     <= 1'b0;
      walk_first  <= 1'b0;
      walk_checks <= 1'b0;
      walk_index  <= '0;
      walk_base   <= '0;
    end else if (take) begin
      walk_on     <= 1'b1;
      walk_first  <= 1'b1;
      walk_checks <= 1'b1;
      walk_index  <= '0;
      walk_base   <= '0;
    end else if (ending) begin
      walk_on <= 1'b0;
    end else if (refill) begin
      walk_on     <= 1'b1;
      walk_first  <= 1'b1;
      walk_checks <= 1'b0;
      walk_index  <= resume_index;
      walk_base   <= resume_stream;
    end else if (walk_on) begin
      walk_on    <= !walk_end;
      walk_first <= 1'b0;
      walk_index <= walk_index + 1'b1;
    end
  end

  // Stage 1, candidate read
  // The walk index goes to the read port of czf_regs, whose registered data stand where the
  // candidate register of the walk stood.
  sel_cand_t              cand;
  logic                   cand_valid;
  logic                   cand_first;
  logic                   cand_checks;
  logic                   cand_end;
  logic      [CAND_W-1:0] cand_index;

  always_ff @(posedge clk) begin
    if (!rst_n) cand_valid <= 1'b0;
    else cand_valid <= walk_on;
  end

  assign tab.rd_en   = walk_on;
  assign tab.rd_cand = walk_index;
  assign cand        = tab.rd_data;

  always_ff @(posedge clk) begin
    cand_index  <= walk_index;
    cand_first  <= walk_first;
    cand_checks <= walk_checks;
    cand_end    <= walk_end;
  end

  // PASS PACKING
  // A pass takes the next candidate while the streams still fit, so it never holds more than eight.
  logic [COUNT8_W-1:0] pass_users;
  logic [COUNT8_W-1:0] pass_streams;
  logic [ TOTAL_W-1:0] stream_count;
  logic [ TOTAL_W-1:0] stream_before;
  logic [  COUNT8_W:0] streams_with;
  logic                new_pass;

  assign stream_before = cand_first ? walk_base : stream_count;
  assign streams_with  = {1'b0, pass_streams} + (COUNT8_W + 1)'(cand.nc);
  assign new_pass      = cand_first || (streams_with > (COUNT8_W + 1)'(NSTREAM));

  always_ff @(posedge clk) begin
    if (cand_valid) begin
      pass_users   <= new_pass ? COUNT8_W'(1) : pass_users + 1'b1;
      pass_streams <= new_pass ? COUNT8_W'(cand.nc) : COUNT8_W'(streams_with);
      stream_count <= stream_before + TOTAL_W'(cand.nc);
    end
  end

  // PASS WORD STAGING
  // The walk fills the users of one pass, from its first candidate up to the first that starts
  // another pass, where the next walk resumes.
  logic                                      filling;
  logic                                      capture;
  logic                                      close;
  logic [      USER_W-1:0]                   slot;

  logic [       NUSER-1:0][  AXI_ADDR_W-1:0] staged_addr;
  logic [       NUSER-1:0][REPORT_LEN_W-1:0] staged_len;
  logic [       NUSER-1:0][    LAYOUT_W-1:0] staged_layout;
  logic [       NUSER-1:0][             2:0] staged_nc;
  logic [       NUSER-1:0][    STREAM_W-1:0] staged_first_stream;
  logic [    COUNT8_W-1:0]                   staged_users;
  logic [    COUNT8_W-1:0]                   staged_k;
  logic [      CAND_W-1:0]                   staged_first_cand;
  logic [SEL_STREAM_W-1:0]                   staged_global_stream;

  assign capture = cand_valid && (cand_first || (filling && !new_pass));
  assign close   = cand_valid && !cand_first && filling && new_pass;
  assign slot    = cand_first ? '0 : USER_W'(pass_users);

  always_ff @(posedge clk) begin
    if (!rst_n) filling <= 1'b0;
    else if (cand_valid && cand_first) filling <= 1'b1;
    else if (close) filling <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      staged_addr[slot]         <= cand.addr;
      staged_len[slot]          <= cand.len;
      staged_layout[slot]       <= cand.layout;
      staged_nc[slot]           <= cand.nc;
      staged_first_stream[slot] <= cand_first ? '0 : STREAM_W'(pass_streams);
      staged_users              <= COUNT8_W'(slot) + 1'b1;
      staged_k                  <= cand_first ? COUNT8_W'(cand.nc) : COUNT8_W'(streams_with);
    end
    if (cand_valid && cand_first) begin
      staged_first_cand    <= cand_index;
      staged_global_stream <= SEL_STREAM_W'(stream_before);
    end
    if (close) begin
      resume_index  <= cand_index;
      resume_stream <= stream_before;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) staged_last <= 1'b0;
    else if (capture) staged_last <= cand_end;
  end

  // P = F K, the frame being that of the selection job's mask
  logic [PERIOD_W-1:0] pass_period;

  assign pass_period = job.wide ? PERIOD_W'({staged_k, 4'b0000}) : PERIOD_W'({staged_k, 3'b000});

  always_comb begin
    pass_job              = job;
    pass_job.sel          = 1'b1;
    pass_job.limit        = 1'b0;
    pass_job.users        = staged_users;
    pass_job.k            = staged_k;
    pass_job.wide         = job.wide;
    pass_job.period       = pass_period;
    pass_job.nc           = staged_nc;
    pass_job.first_stream = staged_first_stream;
    pass_job.layout       = staged_layout;
    pass_job.addr         = staged_addr;
    pass_job.len          = staged_len;
    pass_job.su           = 1'b0;
    pass_job.frobenius    = 1'b0;
    pass_job.mmse         = job.sel_job.snr;
    pass_job.ngroups      = sample_groups;
    pass_job.bank         = 1'b0;
  end

  // CANDIDATE CHECKS
  // Stage 2, layout lookup, streams against Nt
  layout_cfg_t                    layout;
  logic                           layout_long;
  logic        [REPORT_LEN_W-1:0] len_2;
  logic        [             2:0] nc_2;
  logic                           valid_2;
  logic                           new_pass_2;
  logic                           end_2;
  logic                           nc_over_nt;

  always_ff @(posedge clk) begin
    layout      <= layout_cfg[cand.layout];
    layout_long <= layout_overlong[cand.layout];
    len_2       <= cand.len;
    nc_2        <= cand.nc;
    new_pass_2  <= new_pass;
    end_2       <= cand_end;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || take) begin
      valid_2    <= 1'b0;
      nc_over_nt <= 1'b0;
    end else begin
      valid_2 <= cand_valid && cand_checks;
      if (cand_valid && cand_checks && (ANT_COUNT_W'(cand.nc) > job.nt)) nc_over_nt <= 1'b1;
    end
  end

  // Stage 3, length product, layout and SNR limits, field pairs of each pass
  logic [  SNR_END_W-1:0] snr_end;
  logic                   layout_invalid;
  logic                   snr_invalid;
  logic [ PAIR_SUM_W-1:0] field_pairs;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [FIELD_COUNT_W:0] fields_up;  // fields plus one, halved by its upper bits
  /* verilator lint_on UNUSEDSIGNAL */

  assign snr_end = SNR_END_W'(layout.snr_pos) + ((layout.snr_mode == SNR_STREAM) ?
      SNR_END_W'({nc_2, 3'b000}) : SNR_END_W'(SNR_CODE_W));
  assign layout_invalid = (layout.num_fields == '0) || (layout.num_fields > FIELDS_MAX) ||
      (layout.group_bits == '0) || (layout.group_bits > BITS_MAX) ||
      (layout.header_bits > BITS_MAX) || layout_long;
  assign snr_invalid = job.sel_job.snr &&
      ((layout.snr_mode == SNR_NONE) || (layout.snr_mode == SNR_RESERVED) ||
       (snr_end > SNR_END_W'(layout.header_bits)));
  assign fields_up = {1'b0, layout.num_fields} + 1'b1;
  assign field_pairs = PAIR_SUM_W'(fields_up[FIELD_COUNT_W:1]);

  logic [ 2*NGROUPS_W-1:0] group_product;
  logic [            10:0] header_3;
  logic [REPORT_LEN_W-1:0] len_3;
  logic                    valid_3;
  logic                    end_3;
  logic                    layout_bad;
  logic [  PAIR_SUM_W-1:0] pass_pairs;
  logic [    COUNT8_W-1:0] pair_streams;
  logic                    pairs_over;
  logic                    pairs_bad;

  assign pairs_over = pass_pairs > (job.wide ? PAIR_SUM_W'({pair_streams, 4'b0000}) :
      PAIR_SUM_W'({pair_streams, 3'b000}));

  always_ff @(posedge clk) begin
    group_product <= sample_groups * layout.group_bits;
    header_3      <= layout.header_bits;
    len_3         <= len_2;
    end_3         <= end_2;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || take) begin
      valid_3      <= 1'b0;
      layout_bad   <= 1'b0;
      pass_pairs   <= '0;
      pair_streams <= '0;
      pairs_bad    <= 1'b0;
    end else begin
      valid_3 <= valid_2;
      if (valid_2) begin
        if (layout_invalid || snr_invalid) layout_bad <= 1'b1;
        if (new_pass_2) begin
          if (pairs_over) pairs_bad <= 1'b1;
          pass_pairs   <= field_pairs;
          pair_streams <= COUNT8_W'(nc_2);
        end else begin
          pass_pairs   <= pass_pairs + field_pairs;
          pair_streams <= pair_streams + COUNT8_W'(nc_2);
        end
      end else if (valid_3 && end_3 && pairs_over) begin
        pairs_bad <= 1'b1;
      end
    end
  end

  // Stage 4, bits each report needs
  logic [REPORT_BITS_W-1:0] report_bits;
  logic [ REPORT_LEN_W-1:0] len_4;
  logic                     valid_4;

  always_ff @(posedge clk) begin
    report_bits <= REPORT_BITS_W'(header_3) + REPORT_BITS_W'(group_product);
    len_4       <= len_3;
  end

  // Stage 5, length compare
  logic report_short;

  always_ff @(posedge clk) begin
    if (!rst_n || take) begin
      valid_4      <= 1'b0;
      report_short <= 1'b0;
    end else begin
      valid_4 <= valid_3;
      // len < ceil(bits / 8) is the same as 8 * len < bits
      if (valid_4 && ({len_4, 3'b000} < report_bits)) report_short <= 1'b1;
    end
  end

  // STATUS
  // The last candidate leaves stage 5 in cycle C + 5 after the take, and the status is read at
  // C + 7, so the first pass starts at SEL_CHECK_BASE + C.
  logic [CHECK_COUNT_W-1:0] check_count;
  logic                     mode_bad;

  always_ff @(posedge clk) begin
    if (!rst_n || take) check_count <= '0;
    else if (checking) check_count <= check_count + 1'b1;
  end

  assign check_done = checking && job.sel &&
      (check_count == CHECK_COUNT_W'(job.sel_job.cands_m1) + CHECK_COUNT_W'(SEL_CHECK_BASE - 1));
  assign mode_bad = mode_global || nc_over_nt || (stream_count > TOTAL_W'(SEL_STREAMS));

  always_comb begin
    check_status = JOB_OK;
    if (mode_bad) check_status = JOB_BAD_MODE;
    else if (layout_bad || pairs_bad) check_status = JOB_BAD_LAYOUT;
    else if (report_short) check_status = JOB_SHORT_REPORT;
    else if (stale) check_status = JOB_STALE;
  end

  // PASS AND ITERATION SEQUENCE
  // Pass p + 1 starts in the cycle after pass p's rows are stored, and the iterations in the cycle
  // after the last pass's.
  logic pass_next;
  logic iterate_next;
  logic last_pass;
  logic iterating;

  assign pass_begin = first_pass || (pass_next && running);

  always_ff @(posedge clk) begin
    if (!rst_n || take) begin
      pass_next    <= 1'b0;
      iterate_next <= 1'b0;
      last_pass    <= 1'b0;
      iterating    <= 1'b0;
    end else begin
      pass_next    <= running && sel.pass_stored && !last_pass;
      iterate_next <= running && sel.pass_stored && last_pass;
      if (pass_begin) last_pass <= staged_last;
      if (sel.iterate) iterating <= 1'b1;
      else if (flush) iterating <= 1'b0;
    end
  end

  assign done                  = running && iterating && sel.done;

  assign sel.start             = first_pass;
  assign sel.job               = job.sel_job;
  assign sel.flush             = flush;
  assign sel.pass_start        = pass_begin;
  assign sel.pass_first_cand   = staged_first_cand;
  assign sel.pass_cands        = staged_users;
  assign sel.pass_first_stream = staged_global_stream;
  assign sel.iterate           = iterate_next && running;

endmodule
