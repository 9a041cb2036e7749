// Row datapath of the selection: projection x - (x q^H) q, write-back, row energy and normalization.
module czf_sel_proj
  import czf_pkg::*;
  import czf_fp_pkg::*;
#(
    parameter int NORM_READ_GAP = 44  // first read of a sample to its second in a normalization
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic flush,

    // Row reads, tagged in the cycle of the read
    input logic                    rd_en,
    input logic [SEL_STREAM_W-1:0] rd_stream,
    input logic [    SAMPLE_W-1:0] rd_sample,
    input logic                    rd_last_sample,
    input logic                    rd_project,      // q from the holding, row written back
    input logic                    rd_energy,       // n(x) belongs to the rule
    input logic                    rd_metric,       // n(x) goes on to M
    input logic                    rd_e0,           // metric pass
    input logic                    rd_drop,         // last projection pass of an iteration
    input logic                    rd_norm,         // normalization, energy and rsqrt
    input logic                    rd_scale,        // normalization, q = x rsqrt(n)
    input cfp_t [        NANT-1:0] rdata,

    // Write-back
    output logic                 we,
    output logic [SEL_ROW_W-1:0] waddr,
    output cfp_t [     NANT-1:0] wdata,

    // Row energies towards the metrics
    output logic                    energy_valid,
    output fp_t                     energy,
    output logic [SEL_STREAM_W-1:0] energy_stream,
    output logic [    SAMPLE_W-1:0] energy_sample,
    output logic                    energy_last_sample,
    output logic                    energy_e0,
    output logic                    energy_drop,

    output logic floor_event,  // a normalization gave q = +0
    output logic overflow
);

  // Stages after the read, the read data being valid in stage 1
  localparam int X_STAGE = 2;  // row and q at czf_cdot8
  localparam int D_STAGE = X_STAGE + DOT8_LAT;  // d at czf_cmul
  localparam int P_STAGE = D_STAGE + CMUL_LAT;  // d q at czf_cadd
  localparam int NEW_STAGE = P_STAGE + FADD_LAT;  // x' written back and squared
  localparam int SQUARE_STAGE = NEW_STAGE + FMUL_LAT;
  localparam int PART_STAGE = SQUARE_STAGE + FADD_LAT;
  localparam int N_STAGE = PART_STAGE + 3 * FADD_LAT;  // n(x')
  localparam int RSQRT_STAGE = N_STAGE + FRSQRT_LAT;
  localparam int Q_STAGE = X_STAGE + CMUL_LAT;  // q of a second normalization read
  localparam int FLOOR_STAGE = RSQRT_STAGE + Q_STAGE - X_STAGE;  // floor at that q
  localparam int DEPTH = FLOOR_STAGE;
  localparam int X_DELAY = P_STAGE - X_STAGE;

  typedef struct packed {
    logic [SEL_STREAM_W-1:0]     stream;
    logic [SAMPLE_W-1:0] sample;
    logic                        last_sample;
    logic                        project;
    logic                        energy;
    logic                        metric;
    logic                        e0;
    logic                        drop;
    logic                        norm;
    logic                        scale;
  } row_tag_t;

  typedef cfp_t [NANT-1:0] row_t;

  // The second read of a sample meets the rsqrt of its first, which fixes the gap.
  if (NORM_READ_GAP != RSQRT_STAGE - X_STAGE) begin : g_gap_error
    $error("czf_sel_proj: NORM_READ_GAP must be %0d", RSQRT_STAGE - X_STAGE);
  end

  // TAGS
  logic     valid[1:DEPTH];
  row_tag_t tag  [1:DEPTH];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int k = 1; k <= DEPTH; k++) valid[k] <= 1'b0;
    end else begin
      valid[1] <= rd_en;
      for (int k = 2; k <= DEPTH; k++) valid[k] <= valid[k-1];
    end
  end

  always_ff @(posedge clk) begin
    tag[1] <= '{
        stream: rd_stream,
        sample : rd_sample,
        last_sample: rd_last_sample,
        project: rd_project,
        energy: rd_energy,
        metric: rd_metric,
        e0: rd_e0,
        drop: rd_drop,
        norm: rd_norm,
        scale: rd_scale
    };
    for (int k = 2; k <= DEPTH; k++) tag[k] <= tag[k-1];
  end

  // Q HOLDING
  // One q a sample, read twice a row: beside the row for d and beside d for the update.
  row_t [NSAMPLE-1:0] q_hold;  // flops, read by two multiplexers
  row_t q_dot;
  row_t q_update;
  row_t x;
  cfp_t q_scaled   [   NANT];
  logic q_overflow;
  logic floor_at_q;

  always_ff @(posedge clk) begin
    if (start) begin
      for (int s = 0; s < NSAMPLE; s++) q_hold[s] <= '0;
    end else if (valid[Q_STAGE] && tag[Q_STAGE].scale) begin
      for (int a = 0; a < NANT; a++)
      q_hold[tag[Q_STAGE].sample][a] <= floor_at_q ? '0 : q_scaled[a];
    end
  end

  always_ff @(posedge clk) begin
    x        <= rdata;
    q_dot    <= tag[X_STAGE-1].project ? q_hold[tag[X_STAGE-1].sample] : '0;
    q_update <= tag[D_STAGE-1].project ? q_hold[tag[D_STAGE-1].sample] : '0;
  end

  // DOT
  cfp_t x_terms[SUM_TERMS];
  cfp_t q_terms[SUM_TERMS];
  cfp_t d;
  logic d_overflow;

  always_comb begin
    for (int a = 0; a < NANT; a++) begin
      x_terms[a] = x[a];
      q_terms[a] = q_dot[a];
    end
  end

  czf_cdot8 u_dot (
      .clk     (clk),
      .a       (x_terms),
      .b       (q_terms),
      .conj_b  (1'b1),
      .y       (d),
      .overflow(d_overflow)
  );

  // UPDATE
  // The multipliers form d q in a pass and x rsqrt(n) in the second read of a normalization,
  // where the real factor enters as y + 0j and gives the same bits as a real scale.
  row_t x_late;
  fp_t  root;
  logic root_overflow;
  logic scale_now;
  cfp_t product         [NANT];
  logic product_overflow[NANT];
  cfp_t x_new           [NANT];
  logic new_overflow    [NANT];
  cfp_t mul_a;
  cfp_t mul_b           [NANT];

  czf_arith_delay #(
      .WIDTH($bits(row_t)),
      .DEPTH(X_DELAY)
  ) u_x_delay (
      .clk(clk),
      .d  (x),
      .q  (x_late)
  );

  assign scale_now = valid[X_STAGE] && tag[X_STAGE].scale;

  always_comb begin
    mul_a = scale_now ? '{im: FP_ZERO, re: root} : d;
    for (int a = 0; a < NANT; a++) mul_b[a] = scale_now ? x[a] : q_update[a];
  end

  for (genvar a = 0; a < NANT; a++) begin : g_update
    czf_cmul u_mul (
        .clk     (clk),
        .a       (mul_a),
        .b       (mul_b[a]),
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

    assign q_scaled[a] = product[a];
  end

  always_comb begin
    q_overflow = 1'b0;
    for (int a = 0; a < NANT; a++) q_overflow |= product_overflow[a];
  end

  // WRITE-BACK
  always_comb begin
    we    = valid[NEW_STAGE] && tag[NEW_STAGE].project;
    waddr = {tag[NEW_STAGE].stream, tag[NEW_STAGE].sample};
    for (int a = 0; a < NANT; a++) wdata[a] = x_new[a];
  end

  // ENERGY
  fp_t  square         [     NANT] [2];
  logic square_overflow[     NANT] [2];
  fp_t  part           [SUM_TERMS];
  logic part_overflow  [SUM_TERMS];
  fp_t  n;
  logic n_overflow;

  for (genvar a = 0; a < NANT; a++) begin : g_energy
    czf_fmul u_square_re (
        .clk     (clk),
        .a       (x_new[a].re),
        .b       (x_new[a].re),
        .y       (square[a][0]),
        .overflow(square_overflow[a][0])
    );

    czf_fmul u_square_im (
        .clk     (clk),
        .a       (x_new[a].im),
        .b       (x_new[a].im),
        .y       (square[a][1]),
        .overflow(square_overflow[a][1])
    );

    czf_fadd u_part (
        .clk     (clk),
        .a       (square[a][0]),
        .b       (square[a][1]),
        .y       (part[a]),
        .overflow(part_overflow[a])
    );
  end

  czf_fsum8 u_energy (
      .clk     (clk),
      .x       (part),
      .y       (n),
      .overflow(n_overflow)
  );

  assign energy_valid       = valid[N_STAGE] && tag[N_STAGE].metric;
  assign energy             = n;
  assign energy_stream      = tag[N_STAGE].stream;
  assign energy_sample      = tag[N_STAGE].sample;
  assign energy_last_sample = tag[N_STAGE].last_sample;
  assign energy_e0          = tag[N_STAGE].e0;
  assign energy_drop        = tag[N_STAGE].drop;

  // NORMALIZATION
  // A residual below the floor skips its rsqrt, so neither the rsqrt nor the scale of that
  // sample may raise the overflow flag.
  logic below_floor;
  logic floor_late  [N_STAGE+1:FLOOR_STAGE];

  assign below_floor = n[FP_W-2-:FP_EXP_W] < SEL_Q_FLOOR[FP_W-2-:FP_EXP_W];

  always_ff @(posedge clk) begin
    floor_late[N_STAGE+1] <= below_floor;
    for (int k = N_STAGE + 2; k <= FLOOR_STAGE; k++) floor_late[k] <= floor_late[k-1];
  end

  assign floor_at_q = floor_late[FLOOR_STAGE];

  czf_frsqrt u_rsqrt (
      .clk     (clk),
      .a       (n),
      .y       (root),
      .overflow(root_overflow)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush) floor_event <= 1'b0;
    else floor_event <= valid[N_STAGE] && tag[N_STAGE].norm && below_floor;
  end

  // OVERFLOW
  logic square_any;
  logic part_any;
  logic sub_any;

  always_comb begin
    square_any = 1'b0;
    part_any   = 1'b0;
    sub_any    = 1'b0;
    for (int a = 0; a < NANT; a++) begin
      square_any |= square_overflow[a][0] | square_overflow[a][1];
      part_any |= part_overflow[a];
      sub_any |= new_overflow[a];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      overflow <= 1'b0;
    end else if (
        (valid[D_STAGE] && tag[D_STAGE].project && d_overflow)
        || (valid[P_STAGE] && tag[P_STAGE].project && q_overflow)
        || (valid[NEW_STAGE] && tag[NEW_STAGE].project && sub_any)
        || (valid[SQUARE_STAGE] && tag[SQUARE_STAGE].energy && square_any)
        || (valid[PART_STAGE] && tag[PART_STAGE].energy && part_any)
        || (valid[N_STAGE] && tag[N_STAGE].energy && n_overflow)
        || (valid[RSQRT_STAGE] && tag[RSQRT_STAGE].norm && !floor_late[RSQRT_STAGE] && root_overflow)
        || (valid[Q_STAGE] && tag[Q_STAGE].scale && !floor_at_q && q_overflow)) begin
      overflow <= 1'b1;
    end
  end

endmodule
