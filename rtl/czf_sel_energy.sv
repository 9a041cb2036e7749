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
    input logic wide,   // F = 16, a row is two half-rows in consecutive cycles

    // Updated half-rows with their tags
    input logic                    new_valid,
    input logic [SEL_STREAM_W-1:0] new_stream,
    input logic [    SAMPLE_W-1:0] new_sample,
    input logic                    new_beat,
    input logic                    new_last_sample,
    input logic                    new_energy,       // n(x) belongs to the rule
    input logic                    new_metric,       // n(x) goes on to M
    input logic                    new_e0,
    input logic                    new_drop,
    input logic                    new_norm,         // normalization, energy and rsqrt
    input cfp_t [       NLANE-1:0] x_new,

    // Row energies towards the metrics, one a row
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

  // Stages after the read, the read data being valid in stage 1. At F = 16 every stage from D on
  // is BEAT_SUM_LAT cycles later for the dot product, and every stage from N on BEAT_SUM_LAT more
  // for the energy.
  localparam int X_STAGE = 2;  // half-row and q at the dot product
  localparam int NEW_STAGE = X_STAGE + DOT8_LAT + CMUL_LAT + FADD_LAT;  // x' in, and squared
  localparam int SQUARE_STAGE = NEW_STAGE + FMUL_LAT;
  localparam int PART_STAGE = SQUARE_STAGE + FADD_LAT;
  localparam int N_STAGE = PART_STAGE + 3 * FADD_LAT;  // n(x')
  localparam int RSQRT_STAGE = N_STAGE + FRSQRT_LAT;
  localparam int FLOOR_STAGE = RSQRT_STAGE + CMUL_LAT;  // floor at the q of the second read
  localparam int BEAT_SUM_LAT = 1 + FADD_LAT;  // beat 0 held, then the add of both beats

  typedef struct packed {
    logic [SEL_STREAM_W-1:0]     stream;
    logic [SAMPLE_W-1:0] sample;
    logic                        beat;
    logic                        last_sample;
    logic                        energy;
    logic                        metric;
    logic                        e0;
    logic                        drop;
    logic                        norm;
  } row_tag_t;

  // The second read of a sample meets the rsqrt of its first, which fixes the gap at F = 8. At
  // F = 16 it is longer by both beat sums.
  if (NORM_READ_GAP != RSQRT_STAGE - X_STAGE) begin : g_gap_error
    $error("czf_sel_energy: NORM_READ_GAP must be %0d", RSQRT_STAGE - X_STAGE);
  end

  // TAGS
  // The beat sum's gap sits between stages N - 1 and N, and stage N as summed holds the tags of
  // each beat's own energy.
  logic     valid       [NEW_STAGE+1:RSQRT_STAGE];
  row_tag_t tag         [NEW_STAGE+1:RSQRT_STAGE];
  logic     gap_valid   [           BEAT_SUM_LAT];
  row_tag_t gap_tag     [           BEAT_SUM_LAT];
  logic     beat_valid;
  logic     beat_energy;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int k = NEW_STAGE + 1; k <= RSQRT_STAGE; k++) valid[k] <= 1'b0;
      for (int k = 0; k < BEAT_SUM_LAT; k++) gap_valid[k] <= 1'b0;
      beat_valid <= 1'b0;
    end else begin
      valid[NEW_STAGE+1] <= new_valid;
      for (int k = NEW_STAGE + 2; k <= RSQRT_STAGE; k++) begin
        valid[k] <= k == N_STAGE && wide ? gap_valid[BEAT_SUM_LAT-1] : valid[k-1];
      end
      gap_valid[0] <= valid[N_STAGE-1];
      for (int k = 1; k < BEAT_SUM_LAT; k++) gap_valid[k] <= gap_valid[k-1];
      beat_valid <= valid[N_STAGE-1];
    end
  end

  always_ff @(posedge clk) begin
    tag[NEW_STAGE+1] <= '{
        stream: new_stream,
        sample : new_sample,
        beat: new_beat,
        last_sample: new_last_sample,
        energy: new_energy,
        metric: new_metric,
        e0: new_e0,
        drop: new_drop,
        norm: new_norm
    };
    for (int k = NEW_STAGE + 2; k <= RSQRT_STAGE; k++) begin
      tag[k] <= k == N_STAGE && wide ? gap_tag[BEAT_SUM_LAT-1] : tag[k-1];
    end
    gap_tag[0] <= tag[N_STAGE-1];
    for (int k = 1; k < BEAT_SUM_LAT; k++) gap_tag[k] <= gap_tag[k-1];
    beat_energy <= tag[N_STAGE-1].energy;
  end

  // ENERGY
  fp_t  square          [    NLANE] [2];
  logic square_overflow [    NLANE] [2];
  fp_t  part            [SUM_TERMS];
  logic part_overflow   [SUM_TERMS];
  fp_t  beat_n;
  logic beat_n_overflow;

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
      .y       (beat_n),
      .overflow(beat_n_overflow)
  );

  // BEAT SUM
  // Beat 1 meets beat 0's energy, held for a cycle, and the sum serves both beats, beat 1 a cycle
  // later from its hold. A row's energy goes on to the metrics once, with its last beat.
  fp_t  first_n;
  fp_t  pair_n;
  fp_t  pair_held;
  logic pair_overflow;
  fp_t  n;
  logic row_end;

  always_ff @(posedge clk) begin
    first_n   <= beat_n;
    pair_held <= pair_n;
  end

  czf_fadd u_beats (
      .clk     (clk),
      .a       (first_n),
      .b       (beat_n),
      .y       (pair_n),
      .overflow(pair_overflow)
  );

  assign n                  = !wide ? beat_n : tag[N_STAGE].beat ? pair_held : pair_n;
  assign row_end            = !wide || tag[N_STAGE].beat;

  assign energy_valid       = valid[N_STAGE] && tag[N_STAGE].metric && row_end;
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
    else floor_event <= valid[N_STAGE] && tag[N_STAGE].norm && row_end && below_floor;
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
        || (beat_valid && beat_energy && beat_n_overflow)
        || (wide && valid[N_STAGE] && tag[N_STAGE].energy && !tag[N_STAGE].beat && pair_overflow)
        || (valid[RSQRT_STAGE] && tag[RSQRT_STAGE].norm && !floor_late[RSQRT_STAGE]
            && root_overflow)) begin
      overflow <= 1'b1;
    end
  end

endmodule
