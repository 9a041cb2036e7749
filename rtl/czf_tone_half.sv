// One antenna half of the tone product: 8x8 complex products, rounding, saturation and masks.
module czf_tone_half
  import czf_pkg::*;
#(
    localparam int ANTENNAS = NANT / NHALF,
    localparam int OUT_W    = ANTENNAS * 2 * IQ_W
) (
    input logic clk,
    input logic rst_n,

    input logic                      in_valid,
    input logic   [ AXIS_DATA_W-1:0] in_columns,   // this half's copy
    input logic                      in_zero,
    input logic   [    ANTENNAS-1:0] in_ant_mask,
    input logic   [TONE_SHIFT_W-1:0] in_shift,
    input whalf_t                    in_weights,

    output logic [OUT_W-1:0] out_data,
    output logic             out_sat    // pulse beside out_data
);

  localparam int STAGES = 5;
  localparam int PRODUCT_W = IQ_W + WQ_W;  // one real product
  localparam int TERM_W = PRODUCT_W + 1;  // one part of a complex product
  localparam int PAIR_W = TERM_W + 1;
  localparam int QUAD_W = TERM_W + 2;
  localparam int SUM_W = TERM_W + 3;  // exact sum of eight complex products
  localparam logic signed [SUM_W-1:0] IQ_MAX = SUM_W'((1 << (IQ_W - 1)) - 1);
  localparam logic signed [SUM_W-1:0] IQ_MIN = -SUM_W'(1 << (IQ_W - 1));

  typedef logic signed [IQ_W-1:0] iq_t;
  typedef logic signed [WQ_W-1:0] coef_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  typedef struct packed {
    logic                    zero;
    logic [ANTENNAS-1:0]     ant_mask;
    logic [TONE_SHIFT_W-1:0] shift;
  } product_ctl_t;

  // CONTROL
  // Each half keeps its own copy of the tone's control, so that the shift and masks drive the
  // outputs of eight antennas only.
  logic         [STAGES-1:1] valid;
  product_ctl_t              ctl    [STAGES-1:1];
  product_ctl_t              ctl_in;

  assign ctl_in = '{zero: in_zero, ant_mask: in_ant_mask, shift: in_shift};

  always_ff @(posedge clk) begin
    if (!rst_n) valid <= '0;
    else valid <= {valid[STAGES-2:1], in_valid};
  end

  always_ff @(posedge clk) begin
    ctl[1] <= ctl_in;
    for (int k = 2; k < STAGES; k++) ctl[k] <= ctl[k-1];
  end

  // STAGE 1: PRODUCTS
  // czf_seq has already moved each lane to the column that it feeds.
  iq_t   [ NSTREAM-1:0]              column_re;
  iq_t   [ NSTREAM-1:0]              column_im;
  coef_t [ANTENNAS-1:0][NSTREAM-1:0] weight_re;
  coef_t [ANTENNAS-1:0][NSTREAM-1:0] weight_im;

  always_comb begin
    for (int c = 0; c < NSTREAM; c++) begin
      column_re[c] = in_columns[2*IQ_W*c+:IQ_W];
      column_im[c] = in_columns[2*IQ_W*c+IQ_W+:IQ_W];
    end
  end

  always_comb begin
    for (int p = 0; p < ANTENNAS; p++) begin
      for (int c = 0; c < NSTREAM; c++) begin
        weight_re[p][c] = in_weights[WCOEF_W*(NSTREAM*p+c)+:WQ_W];
        weight_im[p][c] = in_weights[WCOEF_W*(NSTREAM*p+c)+WQ_W+:WQ_W];
      end
    end
  end

  // Each product is written out as the sum of one row of the column for every weight bit, the
  // sign bit's row subtracted. Synthesis then builds AND gates and a tree of adders. Its own
  // multiplier recodes the weight through a chain of wide nets, which does not fit behind the
  // input delay.
  function automatic product_t signed_product(input iq_t x, input coef_t w);
    product_t row;
    product_t sum;
    sum = '0;
    for (int j = 0; j < WQ_W; j++) begin
      row = w[j] ? PRODUCT_W'(x) <<< j : '0;
      sum = (j == WQ_W - 1) ? sum - row : sum + row;
    end
    return sum;
  endfunction

  product_t product_rr[ANTENNAS][NSTREAM];
  product_t product_ii[ANTENNAS][NSTREAM];
  product_t product_ri[ANTENNAS][NSTREAM];
  product_t product_ir[ANTENNAS][NSTREAM];

  always_ff @(posedge clk) begin
    for (int p = 0; p < ANTENNAS; p++) begin
      for (int c = 0; c < NSTREAM; c++) begin
        product_rr[p][c] <= signed_product(column_re[c], weight_re[p][c]);
        product_ii[p][c] <= signed_product(column_im[c], weight_im[p][c]);
        product_ri[p][c] <= signed_product(column_re[c], weight_im[p][c]);
        product_ir[p][c] <= signed_product(column_im[c], weight_re[p][c]);
      end
    end
  end

  // STAGE 2: COMPLEX TERMS AND FIRST ADDER LEVEL
  logic signed [TERM_W-1:0] term_re[ANTENNAS][  NSTREAM];
  logic signed [TERM_W-1:0] term_im[ANTENNAS][  NSTREAM];
  logic signed [PAIR_W-1:0] pair_re[ANTENNAS][NSTREAM/2];
  logic signed [PAIR_W-1:0] pair_im[ANTENNAS][NSTREAM/2];

  always_comb begin
    for (int p = 0; p < ANTENNAS; p++) begin
      for (int c = 0; c < NSTREAM; c++) begin
        term_re[p][c] = TERM_W'(product_rr[p][c]) - TERM_W'(product_ii[p][c]);
        term_im[p][c] = TERM_W'(product_ri[p][c]) + TERM_W'(product_ir[p][c]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < ANTENNAS; p++) begin
      for (int k = 0; k < NSTREAM / 2; k++) begin
        pair_re[p][k] <= PAIR_W'(term_re[p][2*k]) + PAIR_W'(term_re[p][2*k+1]);
        pair_im[p][k] <= PAIR_W'(term_im[p][2*k]) + PAIR_W'(term_im[p][2*k+1]);
      end
    end
  end

  // STAGE 3: SECOND ADDER LEVEL
  logic signed [QUAD_W-1:0] quad_re[ANTENNAS][NSTREAM/4];
  logic signed [QUAD_W-1:0] quad_im[ANTENNAS][NSTREAM/4];

  always_ff @(posedge clk) begin
    for (int p = 0; p < ANTENNAS; p++) begin
      for (int k = 0; k < NSTREAM / 4; k++) begin
        quad_re[p][k] <= QUAD_W'(pair_re[p][2*k]) + QUAD_W'(pair_re[p][2*k+1]);
        quad_im[p][k] <= QUAD_W'(pair_im[p][2*k]) + QUAD_W'(pair_im[p][2*k+1]);
      end
    end
  end

  // STAGE 4: LAST ADDER LEVEL AND ROUNDING TERM
  // The rounding term depends only on the PPDU's shift, so it enters the last level as a third
  // operand and costs no stage of its own.
  logic signed [SUM_W-1:0] round_term;
  logic signed [SUM_W-1:0] rounded_re [ANTENNAS];
  logic signed [SUM_W-1:0] rounded_im [ANTENNAS];

  assign round_term = (ctl[3].shift == '0) ? '0 : SUM_W'(1) <<< (ctl[3].shift - 1'b1);

  always_ff @(posedge clk) begin
    for (int p = 0; p < ANTENNAS; p++) begin
      rounded_re[p] <= SUM_W'(quad_re[p][0]) + SUM_W'(quad_re[p][1]) + round_term;
      rounded_im[p] <= SUM_W'(quad_im[p][0]) + SUM_W'(quad_im[p][1]) + round_term;
    end
  end

  // STAGE 5: SHIFT, SATURATION AND MASKS
  function automatic logic [IQ_W:0] saturate(input logic signed [SUM_W-1:0] value);
    if (value > IQ_MAX) return {1'b1, IQ_MAX[IQ_W-1:0]};
    if (value < IQ_MIN) return {1'b1, IQ_MIN[IQ_W-1:0]};
    return {1'b0, value[IQ_W-1:0]};
  endfunction

  logic [OUT_W-1:0] data_next;
  logic             sat_next;

  always_comb begin
    logic drive;
    logic [IQ_W:0] part_re;
    logic [IQ_W:0] part_im;
    data_next = '0;
    sat_next  = 1'b0;
    for (int p = 0; p < ANTENNAS; p++) begin
      drive   = ctl[4].ant_mask[p] & ~ctl[4].zero;
      part_re = saturate(rounded_re[p] >>> ctl[4].shift);
      part_im = saturate(rounded_im[p] >>> ctl[4].shift);
      if (drive) begin
        data_next[2*IQ_W*p+:2*IQ_W] = {part_im[IQ_W-1:0], part_re[IQ_W-1:0]};
        sat_next = sat_next | part_re[IQ_W] | part_im[IQ_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) out_sat <= 1'b0;
    else out_sat <= valid[4] & sat_next;
  end

  always_ff @(posedge clk) begin
    out_data <= data_next;
  end

endmodule
