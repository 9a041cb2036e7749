// Update x' = x - d q of the selection's row pipeline, the q holding and the normalization scale.
module czf_sel_update
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic flush,
    input logic wide,   // F = 16, a row is two half-rows in consecutive reads

    // Half-row reads, tagged in the cycle of the read
    input logic                    rd_en,
    input logic [SEL_STREAM_W-1:0] rd_stream,
    input logic [    SAMPLE_W-1:0] rd_sample,
    input logic                    rd_beat,
    input logic                    rd_last_sample,
    input logic                    rd_project,      // q from the holding, row written back
    input logic                    rd_energy,       // n(x) belongs to the rule
    input logic                    rd_metric,       // n(x) goes on to M
    input logic                    rd_e0,           // metric pass
    input logic                    rd_drop,         // last projection pass of an iteration
    input logic                    rd_norm,         // normalization, energy and rsqrt
    input logic                    rd_scale,        // normalization, q = x rsqrt(n)
    input cfp_t [       NLANE-1:0] rdata,

    // Dot product
    output cfp_t [NLANE-1:0] q_dot,
    input  cfp_t             d,
    input  cfp_t [NLANE-1:0] x_late,

    // Normalization, in the second read of a sample
    input fp_t  root,
    input logic floor_at_q, // the first read's energy was below the floor

    // Updated half-rows, written back and passed on to the energy
    output logic                    we,
    output logic                    new_valid,
    output logic [SEL_STREAM_W-1:0] new_stream,
    output logic [    SAMPLE_W-1:0] new_sample,
    output logic                    new_beat,
    output logic                    new_last_sample,
    output logic                    new_energy,
    output logic                    new_metric,
    output logic                    new_e0,
    output logic                    new_drop,
    output logic                    new_norm,
    output cfp_t [       NLANE-1:0] x_new,

    output logic overflow
);

  // Stages after the read, the read data being valid in stage 1. At F = 16 every stage from D on
  // is BEAT_SUM_LAT cycles later, the time to add the two beats' dot products.
  localparam int X_STAGE = 2;  // half-row and q at the dot product
  localparam int Q_STAGE = X_STAGE + CMUL_LAT;  // q of a second normalization read
  localparam int D_STAGE = X_STAGE + DOT8_LAT;  // d at czf_cmul
  localparam int P_STAGE = D_STAGE + CMUL_LAT;  // d q at czf_cadd
  localparam int NEW_STAGE = P_STAGE + FADD_LAT;  // x' written back
  localparam int BEAT_SUM_LAT = 1 + FADD_LAT;

  typedef struct packed {
    logic [SEL_STREAM_W-1:0]     stream;
    logic [SAMPLE_W-1:0] sample;
    logic                        beat;
    logic                        last_sample;
    logic                        project;
    logic                        energy;
    logic                        metric;
    logic                        e0;
    logic                        drop;
    logic                        norm;
    logic                        scale;
  } row_tag_t;

  typedef cfp_t [NLANE-1:0] row_t;

  // TAGS
  // The beat sum's gap sits between stages D - 1 and D.
  logic     valid          [ 1:NEW_STAGE];
  row_tag_t tag            [ 1:NEW_STAGE];
  logic     gap_valid      [BEAT_SUM_LAT];
  row_tag_t gap_tag        [BEAT_SUM_LAT];
  logic     before_d_valid;
  row_tag_t before_d;

  assign before_d_valid = wide ? gap_valid[BEAT_SUM_LAT-1] : valid[D_STAGE-1];
  assign before_d       = wide ? gap_tag[BEAT_SUM_LAT-1] : tag[D_STAGE-1];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int k = 1; k <= NEW_STAGE; k++) valid[k] <= 1'b0;
      for (int k = 0; k < BEAT_SUM_LAT; k++) gap_valid[k] <= 1'b0;
    end else begin
      valid[1] <= rd_en;
      for (int k = 2; k <= NEW_STAGE; k++) valid[k] <= k == D_STAGE ? before_d_valid : valid[k-1];
      gap_valid[0] <= valid[D_STAGE-1];
      for (int k = 1; k < BEAT_SUM_LAT; k++) gap_valid[k] <= gap_valid[k-1];
    end
  end

  always_ff @(posedge clk) begin
    tag[1] <= '{
        stream: rd_stream,
        sample : rd_sample,
        beat: rd_beat,
        last_sample: rd_last_sample,
        project: rd_project,
        energy: rd_energy,
        metric: rd_metric,
        e0: rd_e0,
        drop: rd_drop,
        norm: rd_norm,
        scale: rd_scale
    };
    for (int k = 2; k <= NEW_STAGE; k++) tag[k] <= k == D_STAGE ? before_d : tag[k-1];
    gap_tag[0] <= tag[D_STAGE-1];
    for (int k = 1; k < BEAT_SUM_LAT; k++) gap_tag[k] <= gap_tag[k-1];
  end

  // Q HOLDING
  // One q a sample and beat, read twice a half-row: beside it for d and beside d for the update.
  // Flops are kept over czf_ram_1r1w, because the two reads would take two of its pairs of
  // macros, each larger than these flops.
  row_t [NSAMPLE-1:0][NBEAT-1:0] q_hold;  // read by two multiplexers
  cfp_t                          product                             [NLANE];
  logic                          q_overflow;

  always_ff @(posedge clk) begin
    if (start) begin
      for (int s = 0; s < NSAMPLE; s++) q_hold[s] <= '0;
    end else if (valid[Q_STAGE] && tag[Q_STAGE].scale) begin
      for (int a = 0; a < NLANE; a++) begin
        q_hold[tag[Q_STAGE].sample][tag[Q_STAGE].beat][a] <= floor_at_q ? '0 : product[a];
      end
    end
  end

  always_ff @(posedge clk) begin
    q_dot <= tag[X_STAGE-1].project ? q_hold[tag[X_STAGE-1].sample][tag[X_STAGE-1].beat] : '0;
  end

  // MULTIPLIER OPERANDS
  // The multipliers form d q in a pass and x rsqrt(n) in the second read of a normalization,
  // where the real factor enters as y + 0j and gives the same bits as a real scale. The row or q
  // is selected ahead of its register. The select of the other operand is held once a
  // multiplier, to cut its load from 400 selects to 50, and the block carries keep because
  // synthesis may otherwise join the equal copies back into one register.
  logic             scale_next;
  logic [NLANE-1:0] scale_now;
  row_t             operand;
  row_t             q_update;

  assign scale_next = rst_n && !flush && valid[X_STAGE-1] && tag[X_STAGE-1].scale;

  always_comb begin
    q_update = before_d.project ? q_hold[before_d.sample][before_d.beat] : '0;
  end

  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n || flush) scale_now <= '0;
    else scale_now <= {NLANE{scale_next}};
  end

  always_ff @(posedge clk) begin
    operand <= scale_next ? rdata : q_update;
  end

  // UPDATE
  logic product_overflow[NLANE];
  logic new_overflow    [NLANE];

  for (genvar a = 0; a < NLANE; a++) begin : g_update
    cfp_t factor;

    assign factor = scale_now[a] ? '{im: FP_ZERO, re: root} : d;

    czf_cmul u_mul (
        .clk     (clk),
        .a       (factor),
        .b       (operand[a]),
        .conj_b  (1'b0),
        .y       (product[a]),
        .overflow(product_overflow[a])
    );

    czf_cadd u_sub (
        .clk     (clk),
        .a       (x_late[a]),
        .b       (product[a]),
        .subtract(1'b1),
        .y       (x_new[a]),
        .overflow(new_overflow[a])
    );
  end

  // WRITE-BACK
  always_comb begin
    we              = valid[NEW_STAGE] && tag[NEW_STAGE].project;
    new_valid       = valid[NEW_STAGE];
    new_stream      = tag[NEW_STAGE].stream;
    new_sample      = tag[NEW_STAGE].sample;
    new_beat        = tag[NEW_STAGE].beat;
    new_last_sample = tag[NEW_STAGE].last_sample;
    new_energy      = tag[NEW_STAGE].energy;
    new_metric      = tag[NEW_STAGE].metric;
    new_e0          = tag[NEW_STAGE].e0;
    new_drop        = tag[NEW_STAGE].drop;
    new_norm        = tag[NEW_STAGE].norm;
  end

  // OVERFLOW
  logic sub_any;

  always_comb begin
    q_overflow = 1'b0;
    sub_any    = 1'b0;
    for (int a = 0; a < NLANE; a++) begin
      q_overflow |= product_overflow[a];
      sub_any |= new_overflow[a];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      overflow <= 1'b0;
    end else if (
        (valid[P_STAGE] && tag[P_STAGE].project && q_overflow)
        || (valid[NEW_STAGE] && tag[NEW_STAGE].project && sub_any)
        || (valid[Q_STAGE] && tag[Q_STAGE].scale && !floor_at_q && q_overflow)) begin
      overflow <= 1'b1;
    end
  end

endmodule
