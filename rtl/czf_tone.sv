// Tone product: 16x8 complex matrix-vector product in two antenna halves, with the output markers.
module czf_tone
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    czf_tone_if.tone tone,

    output logic                       m_axis_tvalid,
    output logic [AXIS_OUT_DATA_W-1:0] m_axis_tdata,
    output logic [    AXIS_USER_W-1:0] m_axis_tuser,
    output logic                       m_axis_tlast
);

  localparam int STAGES = tone.PRODUCT_LAT;
  localparam int PARTS = tone.PARTS;
  localparam int PART_ANTENNAS = NANT / PARTS;
  localparam int PART_OUT_W = AXIS_OUT_DATA_W / PARTS;

  if (STAGES != 5) begin : g_stage_error
    $error("czf_tone has five stages");
  end

  if (PARTS != NHALF) begin : g_part_error
    $error("czf_tone has one part per antenna half");
  end

  // MARKERS
  // tvalid, tuser and tlast only travel beside the data.
  logic [STAGES:1]                  valid;
  logic [STAGES:1][AXIS_USER_W-1:0] user;
  logic [STAGES:1]                  last;

  always_ff @(posedge clk) begin
    if (!rst_n) valid <= '0;
    else valid <= {valid[STAGES-1:1], tone.valid};
  end

  always_ff @(posedge clk) begin
    user <= {user[STAGES-1:1], tone.user};
    last <= {last[STAGES-1:1], tone.last};
  end

  assign m_axis_tvalid = valid[STAGES];
  assign m_axis_tuser  = user[STAGES];
  assign m_axis_tlast  = last[STAGES];

  // ANTENNA HALVES
  // Half a takes antennas 8a to 8a + 7, the upper or lower half of the word and of the output.
  logic [PARTS-1:0] part_sat;

  for (genvar a = 0; a < PARTS; a++) begin : g_half
    czf_tone_half u_half (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (tone.valid),
        .in_columns (tone.columns[a]),
        .in_zero    (tone.zero),
        .in_ant_mask(tone.ant_mask[PART_ANTENNAS*a+:PART_ANTENNAS]),
        .in_shift   (tone.shift),
        .in_weights (tone.weights[WHALF_W*a+:WHALF_W]),
        .out_data   (m_axis_tdata[PART_OUT_W*a+:PART_OUT_W]),
        .out_sat    (part_sat[a])
    );
  end

  assign tone.sat = |part_sat;

endmodule
