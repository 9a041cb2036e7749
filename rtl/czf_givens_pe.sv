// One stage of the V reconstruction array, the rotations and phases of angle column STAGE.
module czf_givens_pe
  import czf_pkg::*;
  import czf_fp_pkg::*;
  import czf_givens_pkg::*;
#(
    parameter int STAGE = 0
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Angle bank writes, one half of a user's angles of this column a write
    input logic                   bank_we,
    input logic [BANK_ADDR_W-1:0] bank_waddr,
    input logic [ BANK_WIDTH-1:0] bank_wdata,

    input  op_token_t token_in,   // LOOKAHEAD cycles ahead of the op
    output op_token_t token_out,  // the same op, LOOKAHEAD cycles ahead of the next stage
    input  cfp_t      row_in,     // row l from the stage above, in the op cycle
    output cfp_t      row_out,    // row l leaving this stage, STAGE_LAT after the op
    output logic      overflow
);

  localparam int SUM_W = ANT_COUNT_W + 1;
  localparam int ACTIVE_DEPTH = LOOKAHEAD + STAGE_LAT;
  localparam int PSI_DONE = LOOKAHEAD - 1 + ROTOR_LAT;  // active_pipe tap of the psi results
  localparam int PHI_DONE = LOOKAHEAD - 1 + STAGE_LAT;  // active_pipe tap of the phi results

  // DECODE
  // A column runs ops n = 0..Nt-1-STAGE here: rotations with incoming rows, then its own row.
  logic [SUM_W-1:0] step_end;
  logic             rotate;
  logic             own;
  logic             active;
  logic             use_angles;
  logic [ROW_W-1:0] row_l;
  logic             psi_present;
  logic             phi_present;

  assign step_end = SUM_W'(token_in.step) + SUM_W'(STAGE + 1);
  assign rotate = token_in.valid && step_end < SUM_W'(token_in.nt);
  assign own = token_in.valid && step_end == SUM_W'(token_in.nt);
  assign active = rotate || own;
  assign use_angles = STAGE_W'(STAGE) < token_in.stages;
  assign row_l = ROW_W'(token_in.nt - ANT_COUNT_W'(1) - ANT_COUNT_W'(token_in.step));
  assign psi_present = rotate && use_angles;
  assign phi_present = use_angles && ((rotate && token_in.step != '0) || own);

  // The entry of row l in its half is decoded here, a cycle ahead of the bank data, so that
  // only an AND-OR tree follows the read.
  logic [NLANE-1:0] phi_pick;
  logic [NLANE-1:0] psi_pick;

  always_comb begin
    for (int j = 0; j < NLANE; j++) begin
      phi_pick[j] = phi_present && row_l[LANE_W-1:0] == LANE_W'(j);
      psi_pick[j] = psi_present && row_l[LANE_W-1:0] == LANE_W'(j);
    end
  end

  // ANGLE BANK
  logic [BANK_WIDTH-1:0] bank_rdata;

  czf_ram_1r1w #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(BANK_WIDTH)
  ) u_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (active && use_angles),
      .raddr({token_in.angle_set, row_l[ROW_W-1]}),
      .rdata(bank_rdata),
      .we   (bank_we),
      .waddr(bank_waddr),
      .wdata(bank_wdata)
  );

  logic [NLANE-1:0] read_phi_pick;
  logic [NLANE-1:0] read_psi_pick;
  logic             read_first;
  logic             read_own;
  logic             read_one;

  always_ff @(posedge clk) begin
    read_phi_pick <= phi_pick;
    read_psi_pick <= psi_pick;
    read_first    <= token_in.step == '0;
    read_own      <= own;
    read_one      <= token_in.column == COLUMN_W'(STAGE);
  end

  // ANGLE SELECT
  // Index 0 is cos 1, sin 0, so an absent angle passes its rows through unchanged and exact.
  // The op on the stage's own row turns by a quarter instead (cos +0, sin 1). Its rotated row is
  // then exactly the held row whatever comes in, so no multiplexer sits before the multipliers.
  localparam logic [ANGLE_INDEX_W-1:0] QUARTER_TURN = ANGLE_INDEX_W'(2 ** (ANGLE_INDEX_W - 2));

  logic [ANGLE_INDEX_W-1:0] phi_pick_index;
  logic [ANGLE_INDEX_W-1:0] psi_pick_index;
  logic [ANGLE_INDEX_W-1:0] psi_index;
  logic [ANGLE_INDEX_W-1:0] phi_index;

  always_comb begin
    phi_pick_index = '0;
    psi_pick_index = '0;
    for (int j = 0; j < NLANE; j++) begin
      phi_pick_index |= {ANGLE_INDEX_W{read_phi_pick[j]}} & bank_rdata[j*ANGLE_INDEX_W+:ANGLE_INDEX_W];
      psi_pick_index |= {ANGLE_INDEX_W{read_psi_pick[j]}} &
          bank_rdata[(NLANE+j)*ANGLE_INDEX_W+:ANGLE_INDEX_W];
    end
  end

  always_ff @(posedge clk) begin
    phi_index <= phi_pick_index;
    psi_index <= read_own ? QUARTER_TURN : psi_pick_index;
  end

  logic select_first;
  logic select_one;

  always_ff @(posedge clk) begin
    select_first <= read_first;
    select_one   <= read_one;
  end

  // SINES AND COSINES
  // One copy for each multiplier. Psi copies 0 and 1 feed the x and y products of the real
  // rotor, 2 and 3 those of the imaginary one.
  fp_t  [              3:0] psi_cos;
  fp_t  [              3:0] psi_sin;
  fp_t  [              1:0] phi_cos;
  fp_t  [              1:0] phi_sin;
  logic [ANGLE_INDEX_W-1:0] phi_index_late;

  czf_givens_sincos #(
      .COPIES(4)
  ) u_psi_sincos (
      .clk   (clk),
      .index (psi_index),
      .cosine(psi_cos),
      .sine  (psi_sin)
  );

  czf_arith_delay #(
      .WIDTH(ANGLE_INDEX_W),
      .DEPTH(ROTOR_LAT)
  ) u_phi_index (
      .clk(clk),
      .d  (phi_index),
      .q  (phi_index_late)
  );

  czf_givens_sincos #(
      .COPIES(2)
  ) u_phi_sincos (
      .clk   (clk),
      .index (phi_index_late),
      .cosine(phi_cos),
      .sine  (phi_sin)
  );

  logic [1:0] load_flags;
  logic       load_first;
  logic       load_one;

  czf_arith_delay #(
      .WIDTH(2),
      .DEPTH(SINCOS_LAT - 1)
  ) u_load_flags (
      .clk(clk),
      .d  ({select_first, select_one}),
      .q  (load_flags)
  );

  assign {load_first, load_one} = load_flags;

  // PSI ROTATION
  // The held row i comes back through two registers, so an op of one column every
  // STEP_SPACING cycles sees the row that its previous op left. The second register loads the
  // identity value instead for op 0, one cycle ahead of the op.
  cfp_t held;
  cfp_t held_next;
  cfp_t rotated;
  cfp_t held_delay;
  logic re_overflow;
  logic im_overflow;

  always_ff @(posedge clk) begin
    held_delay <= held_next;
    if (load_first) held <= load_one ? '{im: FP_ZERO, re: FP_ONE} : '0;
    else held <= held_delay;
  end

  czf_givens_rotor u_psi_re (
      .clk     (clk),
      .x       (held.re),
      .y       (row_in.re),
      .x_cosine(psi_cos[0]),
      .x_sine  (psi_sin[0]),
      .y_cosine(psi_cos[1]),
      .y_sine  (psi_sin[1]),
      .x_out   (held_next.re),
      .y_out   (rotated.re),
      .overflow(re_overflow)
  );

  czf_givens_rotor u_psi_im (
      .clk     (clk),
      .x       (held.im),
      .y       (row_in.im),
      .x_cosine(psi_cos[2]),
      .x_sine  (psi_sin[2]),
      .y_cosine(psi_cos[3]),
      .y_sine  (psi_sin[3]),
      .x_out   (held_next.im),
      .y_out   (rotated.im),
      .overflow(im_overflow)
  );

  // PHI PHASE
  // A phase on (re, im) has the same operation order as a rotation of the pair.
  logic phase_overflow;

  czf_givens_rotor u_phi (
      .clk     (clk),
      .x       (rotated.re),
      .y       (rotated.im),
      .x_cosine(phi_cos[0]),
      .x_sine  (phi_sin[0]),
      .y_cosine(phi_cos[1]),
      .y_sine  (phi_sin[1]),
      .x_out   (row_out.re),
      .y_out   (row_out.im),
      .overflow(phase_overflow)
  );

  // CONTROL PIPELINE
  logic      [ACTIVE_DEPTH-1:0] active_pipe;
  logic      [   STAGE_LAT-1:0] token_valid_pipe;
  op_token_t                    token_late;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      active_pipe      <= '0;
      token_valid_pipe <= '0;
      overflow         <= 1'b0;
    end else begin
      active_pipe <= {active_pipe[ACTIVE_DEPTH-2:0], active};
      token_valid_pipe <= {token_valid_pipe[STAGE_LAT-2:0], token_in.valid};
      overflow         <= (active_pipe[PSI_DONE] && (re_overflow || im_overflow))
                       || (active_pipe[PHI_DONE] && phase_overflow);
    end
  end

  czf_arith_delay #(
      .WIDTH($bits(op_token_t)),
      .DEPTH(STAGE_LAT)
  ) u_token (
      .clk(clk),
      .d  (token_in),
      .q  (token_late)
  );

  always_comb begin
    token_out       = token_late;
    token_out.valid = token_valid_pipe[STAGE_LAT-1];
  end

endmodule
