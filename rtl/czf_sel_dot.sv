// Dot product d = x q^H of the selection's row pipeline, and the row delay to the update.
module czf_sel_dot
  import czf_pkg::*;
  import czf_fp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic flush,
    input logic wide,   // F = 16, a row is two half-rows in consecutive reads

    // Half-row reads, tagged in the cycle of the read
    input logic rd_en,
    input logic rd_project,  // q from the holding, row written back
    input logic rd_beat,

    input cfp_t [NLANE-1:0] rdata,  // in the cycle after the read
    input cfp_t [NLANE-1:0] q_dot,  // beside the registered half-row

    // Towards the update
    output cfp_t             d,
    output cfp_t [NLANE-1:0] x_late,

    output logic overflow
);

  // Stages after the read, the read data being valid in stage 1. At F = 16 every stage from D on
  // is BEAT_SUM_LAT cycles later, the time to add the two beats' sums.
  localparam int X_STAGE = 2;  // half-row and q at czf_cdot8
  localparam int D_STAGE = X_STAGE + DOT8_LAT;  // d at the update's czf_cmul
  localparam int P_STAGE = D_STAGE + CMUL_LAT;  // delayed half-row at the update's czf_cadd
  localparam int BEAT_SUM_LAT = 1 + FADD_LAT;  // beat 0 held, then the add of both beats

  typedef cfp_t [NLANE-1:0] row_t;

  // TAGS
  // Stages 1 to D as read, and stage D after the beat sum.
  logic valid  [1:D_STAGE];
  logic project[1:D_STAGE];
  logic beat   [1:D_STAGE];
  logic gap_valid  [BEAT_SUM_LAT];
  logic gap_project[BEAT_SUM_LAT];
  logic gap_beat   [BEAT_SUM_LAT];
  logic sum_valid;
  logic sum_project;
  logic sum_beat;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int k = 1; k <= D_STAGE; k++) valid[k] <= 1'b0;
      for (int k = 0; k < BEAT_SUM_LAT; k++) gap_valid[k] <= 1'b0;
      sum_valid <= 1'b0;
    end else begin
      valid[1] <= rd_en;
      for (int k = 2; k <= D_STAGE; k++) valid[k] <= valid[k-1];
      gap_valid[0] <= valid[D_STAGE-1];
      for (int k = 1; k < BEAT_SUM_LAT; k++) gap_valid[k] <= gap_valid[k-1];
      sum_valid <= gap_valid[BEAT_SUM_LAT-1];
    end
  end

  always_ff @(posedge clk) begin
    project[1] <= rd_project;
    beat[1]    <= rd_beat;
    for (int k = 2; k <= D_STAGE; k++) begin
      project[k] <= project[k-1];
      beat[k]    <= beat[k-1];
    end
    gap_project[0] <= project[D_STAGE-1];
    gap_beat[0]    <= beat[D_STAGE-1];
    for (int k = 1; k < BEAT_SUM_LAT; k++) begin
      gap_project[k] <= gap_project[k-1];
      gap_beat[k]    <= gap_beat[k-1];
    end
    sum_project <= gap_project[BEAT_SUM_LAT-1];
    sum_beat    <= gap_beat[BEAT_SUM_LAT-1];
  end

  // DOT OF A BEAT
  row_t x;
  cfp_t x_terms   [SUM_TERMS];
  cfp_t q_terms   [SUM_TERMS];
  cfp_t beat_dot;
  logic beat_overflow;

  always_ff @(posedge clk) begin
    x <= rdata;
  end

  always_comb begin
    for (int a = 0; a < NLANE; a++) begin
      x_terms[a] = x[a];
      q_terms[a] = q_dot[a];
    end
  end

  czf_cdot8 u_dot (
      .clk     (clk),
      .a       (x_terms),
      .b       (q_terms),
      .conj_b  (1'b1),
      .y       (beat_dot),
      .overflow(beat_overflow)
  );

  // BEAT SUM
  // Beat 1 meets beat 0's dot, held for a cycle, and the sum serves both beats, beat 1 a cycle
  // later from its hold.
  cfp_t first_dot;
  cfp_t pair_dot;
  cfp_t pair_held;
  logic pair_overflow;

  always_ff @(posedge clk) begin
    first_dot <= beat_dot;
    pair_held <= pair_dot;
  end

  czf_cadd u_beats (
      .clk     (clk),
      .a       (first_dot),
      .b       (beat_dot),
      .subtract(1'b0),
      .y       (pair_dot),
      .overflow(pair_overflow)
  );

  assign d = !wide ? beat_dot : sum_beat ? pair_held : pair_dot;

  // ROW DELAY
  // Stage X to D - 1, the beat sum's gap at F = 16, then D - 1 to P. The delay stays in flops,
  // because as a ring in czf_ram_1r1w it would take 32 macros of about the same area.
  row_t x_early;
  row_t x_gap;
  row_t x_mid;

  czf_arith_delay #(
      .WIDTH($bits(row_t)),
      .DEPTH(D_STAGE - 1 - X_STAGE)
  ) u_x_early (
      .clk(clk),
      .d  (x),
      .q  (x_early)
  );

  czf_arith_delay #(
      .WIDTH($bits(row_t)),
      .DEPTH(BEAT_SUM_LAT)
  ) u_x_gap (
      .clk(clk),
      .d  (x_early),
      .q  (x_gap)
  );

  assign x_mid = wide ? x_gap : x_early;

  czf_arith_delay #(
      .WIDTH($bits(row_t)),
      .DEPTH(P_STAGE - D_STAGE + 1)
  ) u_x_late (
      .clk(clk),
      .d  (x_mid),
      .q  (x_late)
  );

  // OVERFLOW
  // Each beat's dot as it leaves the tree, and the beat sum on beat 0.
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      overflow <= 1'b0;
    end else if ((valid[D_STAGE] && project[D_STAGE] && beat_overflow)
        || (wide && sum_valid && sum_project && !sum_beat && pair_overflow)) begin
      overflow <= 1'b1;
    end
  end

endmodule
