// Dot product d = x q^H of the selection's row pipeline, and the row delay to the update.
module czf_sel_dot
  import czf_pkg::*;
  import czf_fp_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic flush,

    // Row reads, tagged in the cycle of the read
    input logic rd_en,
    input logic rd_project, // q from the holding, row written back

    input cfp_t [NLANE-1:0] rdata,  // in the cycle after the read
    input cfp_t [NLANE-1:0] q_dot,  // beside the registered row

    // Towards the update
    output cfp_t             d,
    output cfp_t [NLANE-1:0] x_late,

    output logic overflow
);

  // Stages after the read, the read data being valid in stage 1
  localparam int X_STAGE = 2;  // row and q at czf_cdot8
  localparam int D_STAGE = X_STAGE + DOT8_LAT;  // d at the update's czf_cmul
  localparam int P_STAGE = D_STAGE + CMUL_LAT;  // delayed row at the update's czf_cadd
  localparam int X_DELAY = P_STAGE - X_STAGE;

  typedef cfp_t [NLANE-1:0] row_t;

  // TAGS
  logic valid  [1:D_STAGE];
  logic project[1:D_STAGE];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      for (int k = 1; k <= D_STAGE; k++) valid[k] <= 1'b0;
    end else begin
      valid[1] <= rd_en;
      for (int k = 2; k <= D_STAGE; k++) valid[k] <= valid[k-1];
    end
  end

  always_ff @(posedge clk) begin
    project[1] <= rd_project;
    for (int k = 2; k <= D_STAGE; k++) project[k] <= project[k-1];
  end

  // DOT
  row_t x;
  cfp_t x_terms   [SUM_TERMS];
  cfp_t q_terms   [SUM_TERMS];
  logic d_overflow;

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
      .y       (d),
      .overflow(d_overflow)
  );

  // ROW DELAY
  czf_arith_delay #(
      .WIDTH($bits(row_t)),
      .DEPTH(X_DELAY)
  ) u_x_delay (
      .clk(clk),
      .d  (x),
      .q  (x_late)
  );

  // OVERFLOW
  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      overflow <= 1'b0;
    end else if (valid[D_STAGE] && project[D_STAGE] && d_overflow) begin
      overflow <= 1'b1;
    end
  end

endmodule
