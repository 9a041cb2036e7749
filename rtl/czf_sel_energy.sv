// Row energy n(x') of the selection's row pipeline, and the rsqrt and floor of a normalization.
module czf_sel_energy
  import czf_pkg::*;
  import czf_fp_pkg::*;
#(
    parameter int NORM_READ_GAP = 44  // first read of a sample to its second in a normalization
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic flush,

    // Updated rows with their tags
    input logic                    new_valid,
    input logic [SEL_STREAM_W-1:0] new_stream,
    input logic [    SAMPLE_W-1:0] new_sample,
    input logic                    new_last_sample,
    input logic                    new_energy,       // n(x) belongs to the rule
    input logic                    new_metric,       // n(x) goes on to M
    input logic                    new_e0,
    input logic                    new_drop,
    input logic                    new_norm,         // normalization, energy and rsqrt
    input cfp_t [       NLANE-1:0] x_new,

    // Row energies towards the metrics
    output logic                    energy_valid,
    output fp_t                     energy,
    output logic [SEL_STREAM_W-1:0] energy_stream,
    output logic [    SAMPLE_W-1:0] energy_sample,
    output logic                    energy_last_sample,
    output logic                    energy_e0,
    output logic                    energy_drop,

    // Normalization, towards the update
    output fp_t  root,
    output logic floor_at_q,

    output logic floor_event,  // a normalization gave q = +0
    output logic overflow
);

  // Stages after the read, the read data being valid in stage 1
  localparam int X_STAGE = 2;  // row and q at the dot product
  localparam int NEW_STAGE = X_STAGE + DOT8_LAT + CMUL_LAT + FADD_LAT;  // x' in, and squared
  localparam int SQUARE_STAGE = NEW_STAGE + FMUL_LAT;
  localparam int PART_STAGE = SQUARE_STAGE + FADD_LAT;
  localparam int N_STAGE = PART_STAGE + 3 * FADD_LAT;  // n(x')
  localparam int RSQRT_STAGE = N_STAGE + FRSQRT_LAT;
  localparam int FLOOR_STAGE = RSQRT_STAGE + CMUL_LAT;  // floor at the q of the second read

  typedef struct packed {
    logic [SEL_STREAM_W-1:0]     stream;
    logic [SAMPLE_W-1:0] sample;
    logic                        last_sample;
    logic                        energy;
    logic                        metric;
    logic                        e0;
    logic                        drop;
    logic                        norm;
  } row_tag_t;

  // The second read of a sample meets the rsqrt of its first, which fixes the gap.
  if (NORM_READ_GAP != RSQRT_STAGE - X_STAGE) begin : g_gap_error
    $error("czf_sel_energy: NORM_READ_GAP must be %0d", RSQRT_STAGE - X_STAGE);
  end

  // TAGS
  logic     valid[NEW_STAGE+1:RSQRT_STAGE];
  row_tag_t tag  [NEW_STAGE+1:RSQRT_STAGE];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int k = NEW_STAGE + 1; k <= RSQRT_STAGE; k++) valid[k] <= 1'b0;
    end else begin
      valid[NEW_STAGE+1] <= new_valid;
      for (int k = NEW_STAGE + 2; k <= RSQRT_STAGE; k++) valid[k] <= valid[k-1];
    end
  end

  always_ff @(posedge clk) begin
    tag[NEW_STAGE+1] <= '{
        stream: new_stream,
        sample : new_sample,
        last_sample: new_last_sample,
        energy: new_energy,
        metric: new_metric,
        e0: new_e0,
        drop: new_drop,
        norm: new_norm
    };
    for (int k = NEW_STAGE + 2; k <= RSQRT_STAGE; k++) tag[k] <= tag[k-1];
  end

  // ENERGY
  fp_t  square         [    NLANE] [2];
  logic square_overflow[    NLANE] [2];
  fp_t  part           [SUM_TERMS];
  logic part_overflow  [SUM_TERMS];
  fp_t  n;
  logic n_overflow;

  for (genvar a = 0; a < NLANE; a++) begin : g_energy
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
  logic floor_late[N_STAGE+1:FLOOR_STAGE];
  logic root_overflow;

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

  always_comb begin
    square_any = 1'b0;
    part_any   = 1'b0;
    for (int a = 0; a < NLANE; a++) begin
      square_any |= square_overflow[a][0] | square_overflow[a][1];
      part_any |= part_overflow[a];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      overflow <= 1'b0;
    end else if (
        (valid[SQUARE_STAGE] && tag[SQUARE_STAGE].energy && square_any)
        || (valid[PART_STAGE] && tag[PART_STAGE].energy && part_any)
        || (valid[N_STAGE] && tag[N_STAGE].energy && n_overflow)
        || (valid[RSQRT_STAGE] && tag[RSQRT_STAGE].norm && !floor_late[RSQRT_STAGE]
            && root_overflow)) begin
      overflow <= 1'b1;
    end
  end

endmodule
