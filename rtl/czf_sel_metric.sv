// Stream metrics M = w T16(n), the drop thresholds and test, and each candidate's metric M(c).
module czf_sel_metric
  import czf_pkg::*;
  import czf_fp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic flush,

    input logic                                   snr_weighting,
    input fp_t                                    alpha2,
    input logic [SEL_STREAMS-1:0][SNR_CODE_W-1:0] codes,

    // Streams of the candidates
    input logic [SEL_STREAMS-1:0][CAND_W-1:0] stream_cand,
    input logic [SEL_STREAMS-1:0][       1:0] stream_index,  // j within its candidate
    input logic [SEL_STREAMS-1:0]             stream_last,   // last stream of its candidate

    // Row energies
    input logic                    energy_valid,
    input fp_t                     energy,
    input logic [SEL_STREAM_W-1:0] energy_stream,
    input logic [    SAMPLE_W-1:0] energy_sample,
    input logic                    energy_last_sample,
    input logic                    energy_e0,
    input logic                    energy_drop,

    // Candidates
    output logic              cand_valid,
    output logic [CAND_W-1:0] cand,
    output fp_t               cand_metric,
    output logic              cand_tested,    // a drop test was made
    output logic              cand_drop_any,
    output logic              cand_drop_all,
    output logic              cand_overflow,  // of M(c), which counts only at an argmax

    output logic overflow
);

  // Stages after the last energy of a stream
  localparam int T8_STAGE = 1;  // sixteen energies at the two trees
  localparam int T16_STAGE = T8_STAGE + 3 * FADD_LAT;
  localparam int W_STAGE = T16_STAGE + FADD_LAT;  // T16 times the weight
  localparam int M_STAGE = W_STAGE + FMUL_LAT;
  localparam int THRESHOLD_STAGE = M_STAGE + FMUL_LAT;
  localparam int DIFF_STAGE = M_STAGE + FADD_LAT;
  localparam int TEST_STAGE = DIFF_STAGE + 1;
  localparam int SUM_STAGE = M_STAGE + 1;  // candidate's metrics at the tree
  localparam int HALF_STAGE = SUM_STAGE + FADD_LAT;
  localparam int CAND_STAGE = HALF_STAGE + FADD_LAT;
  localparam int DEPTH = CAND_STAGE;

  typedef struct packed {
    logic [SEL_STREAM_W-1:0] stream;
    logic                    e0;
    logic                    drop;
  } stream_tag_t;

  // TAGS
  logic        valid[1:DEPTH];
  stream_tag_t tag  [1:DEPTH];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int k = 1; k <= DEPTH; k++) valid[k] <= 1'b0;
    end else begin
      valid[1] <= energy_valid && energy_last_sample;
      for (int k = 2; k <= DEPTH; k++) valid[k] <= valid[k-1];
    end
  end

  always_ff @(posedge clk) begin
    tag[1] <= '{stream: energy_stream, e0: energy_e0, drop: energy_drop};
    for (int k = 2; k <= DEPTH; k++) tag[k] <= tag[k-1];
  end

  // T16
  // Samples at and above S are never written, so they stay +0 from the start of the job.
  fp_t  collect      [2] [SUM_TERMS];
  fp_t  half_sum     [2];
  logic half_overflow[2];
  fp_t  t16;
  logic t16_overflow;

  always_ff @(posedge clk) begin
    if (start) begin
      for (int h = 0; h < 2; h++) for (int i = 0; i < SUM_TERMS; i++) collect[h][i] <= FP_ZERO;
    end else if (energy_valid) begin
      collect[energy_sample[SAMPLE_W-1]][energy_sample[SAMPLE_W-2:0]] <= energy;
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_t8
    czf_fsum8 u_t8 (
        .clk     (clk),
        .x       (collect[h]),
        .y       (half_sum[h]),
        .overflow(half_overflow[h])
    );
  end

  czf_fadd u_t16 (
      .clk     (clk),
      .a       (half_sum[0]),
      .b       (half_sum[1]),
      .y       (t16),
      .overflow(t16_overflow)
  );

  // WEIGHT
  logic [SNR_CODE_W-1:0] code;
  fp_t                   snr_pow;
  fp_t                   weight;
  fp_t                   m;
  logic                  m_overflow;

  always_ff @(posedge clk) begin
    code   <= codes[tag[W_STAGE-2].stream];
    weight <= snr_weighting ? snr_pow : FP_ONE;
  end

  czf_snr_pow_rom u_snr_pow (
      .code(code),
      .data(snr_pow)
  );

  czf_fmul u_weight (
      .clk     (clk),
      .a       (weight),
      .b       (t16),
      .y       (m),
      .overflow(m_overflow)
  );

  // STREAM METRICS
  // M of every stream, kept from one iteration's last pass to the next for the drop test, and
  // the thresholds mul(SEL_ALPHA2, E0) and mul(2^-20, E0) formed once by the metric pass.
  fp_t  metric             [SEL_STREAMS];
  fp_t  threshold          [SEL_STREAMS];
  fp_t  residual_floor     [SEL_STREAMS];
  fp_t  metric_before;
  fp_t  limit;
  fp_t  floor_limit;
  fp_t  threshold_new;
  logic threshold_overflow;
  fp_t  floor_new;
  logic floor_overflow;
  fp_t  metric_after;
  fp_t  diff;
  logic diff_overflow;

  always_ff @(posedge clk) begin
    metric_before <= metric[tag[M_STAGE-1].stream];
    limit <= threshold[tag[DIFF_STAGE-1].stream];
    floor_limit <= residual_floor[tag[DIFF_STAGE-1].stream];
  end

  always_ff @(posedge clk) begin
    if (start) begin
      for (int g = 0; g < SEL_STREAMS; g++) metric[g] <= FP_ZERO;
    end else if (valid[M_STAGE]) begin
      metric[tag[M_STAGE].stream] <= m;
    end
  end

  czf_fmul u_threshold (
      .clk     (clk),
      .a       (alpha2),
      .b       (m),
      .y       (threshold_new),
      .overflow(threshold_overflow)
  );

  czf_fmul u_floor (
      .clk     (clk),
      .a       (SEL_Q_FLOOR),
      .b       (m),
      .y       (floor_new),
      .overflow(floor_overflow)
  );

  always_ff @(posedge clk) begin
    if (start) begin
      for (int g = 0; g < SEL_STREAMS; g++) begin
        threshold[g]      <= FP_ZERO;
        residual_floor[g] <= FP_ZERO;
      end
    end else if (valid[THRESHOLD_STAGE] && tag[THRESHOLD_STAGE].e0) begin
      threshold[tag[THRESHOLD_STAGE].stream]      <= threshold_new;
      residual_floor[tag[THRESHOLD_STAGE].stream] <= floor_new;
    end
  end

  czf_arith_delay #(
      .WIDTH(FP_W),
      .DEPTH(DIFF_STAGE - M_STAGE)
  ) u_after_delay (
      .clk(clk),
      .d  (m),
      .q  (metric_after)
  );

  czf_fadd u_diff (
      .clk     (clk),
      .a       (metric_before),
      .b       (fp_neg(m)),
      .y       (diff),
      .overflow(diff_overflow)
  );

  // DROP TEST
  logic stream_drop;
  logic drop_any;
  logic drop_all;
  logic drop_any_next;
  logic drop_all_next;
  logic test_first;

  always_ff @(posedge clk) begin
    stream_drop <= !fp_less(diff, limit) || fp_less(metric_after, floor_limit);
  end

  assign test_first    = stream_index[tag[TEST_STAGE].stream] == '0;
  assign drop_any_next = (test_first ? 1'b0 : drop_any) | stream_drop;
  assign drop_all_next = (test_first ? 1'b1 : drop_all) & stream_drop;

  always_ff @(posedge clk) begin
    if (valid[TEST_STAGE]) begin
      drop_any <= drop_any_next;
      drop_all <= drop_all_next;
    end
  end

  logic drop_any_late;
  logic drop_all_late;

  czf_arith_delay #(
      .WIDTH(2),
      .DEPTH(CAND_STAGE - TEST_STAGE)
  ) u_drop_delay (
      .clk(clk),
      .d  ({drop_any_next, drop_all_next}),
      .q  ({drop_any_late, drop_all_late})
  );

  // CANDIDATE METRIC
  // The streams of a candidate end one after another, so each is held by its index until the
  // last, and the indices past Nc(c) stay +0.
  fp_t        held          [MAX_NC];
  fp_t        pair          [     2];
  logic       pair_overflow [     2];
  logic       m_index_first;
  logic [1:0] m_index;

  assign m_index       = stream_index[tag[M_STAGE].stream];
  assign m_index_first = m_index == '0;

  always_ff @(posedge clk) begin
    if (valid[M_STAGE]) begin
      for (int j = 0; j < MAX_NC; j++) begin
        if (2'(j) == m_index) held[j] <= m;
        else if (m_index_first) held[j] <= FP_ZERO;
      end
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_pair
    czf_fadd u_pair (
        .clk     (clk),
        .a       (held[2*h]),
        .b       (held[2*h+1]),
        .y       (pair[h]),
        .overflow(pair_overflow[h])
    );
  end

  logic sum_overflow;
  logic pair_overflow_late;

  czf_fadd u_cand (
      .clk     (clk),
      .a       (pair[0]),
      .b       (pair[1]),
      .y       (cand_metric),
      .overflow(sum_overflow)
  );

  czf_arith_delay #(
      .WIDTH(1),
      .DEPTH(CAND_STAGE - HALF_STAGE)
  ) u_pair_overflow_delay (
      .clk(clk),
      .d  (pair_overflow[0] | pair_overflow[1]),
      .q  (pair_overflow_late)
  );

  logic summed[SUM_STAGE:CAND_STAGE];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int k = SUM_STAGE; k <= CAND_STAGE; k++) summed[k] <= 1'b0;
    end else begin
      summed[SUM_STAGE] <= valid[M_STAGE] && stream_last[tag[M_STAGE].stream];
      for (int k = SUM_STAGE + 1; k <= CAND_STAGE; k++) summed[k] <= summed[k-1];
    end
  end

  assign cand_valid    = summed[CAND_STAGE];
  assign cand          = stream_cand[tag[CAND_STAGE].stream];
  assign cand_tested   = tag[CAND_STAGE].drop;
  assign cand_drop_any = drop_any_late;
  assign cand_drop_all = drop_all_late;
  assign cand_overflow = pair_overflow_late | sum_overflow;

  // OVERFLOW
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      overflow <= 1'b0;
    end else if (
        (valid[T16_STAGE] && (half_overflow[0] || half_overflow[1]))
        || (valid[W_STAGE] && t16_overflow)
        || (valid[M_STAGE] && m_overflow)
        || (valid[THRESHOLD_STAGE] && tag[THRESHOLD_STAGE].e0
            && (threshold_overflow || floor_overflow))
        || (valid[DIFF_STAGE] && tag[DIFF_STAGE].drop && diff_overflow)) begin
      overflow <= 1'b1;
    end
  end

endmodule
