// Per-tone control pipeline of czf_seq: tone range, tone-map lookup, weight request and fraction.
module czf_seq_tone
  import czf_pkg::*;
#(
    parameter int COPIES        = 2,   // copies of the column register, one a part of czf_tone
    parameter int STAGES        = 11,  // input port to czf_tone_if
    parameter int LOOKUP_STAGE  = 3,   // tone-map request
    parameter int LOOKUP_LAT    = 2,   // tone-map rd_en to rd_data
    parameter int REQUEST_STAGE = 7,   // weight request
    parameter int ALPHA_STAGE   = 9,   // fraction on czf_wpair_if, ahead of the word pair
    parameter int PAIR_STAGE    = 10   // valid on czf_wpair_if, beside the word pair
) (
    input logic clk,
    input logic rst_n,

    // Tone input and its configuration
    input logic                        s_axis_tvalid,
    input logic      [AXIS_DATA_W-1:0] s_axis_tdata,
    input logic      [AXIS_USER_W-1:0] s_axis_tuser,
    input logic                        s_axis_tlast,
    input ppdu_cfg_t                   tone_cfg,
    input logic      [  NGROUPS_W-1:0] tone_ngroups,

    // Tone-map lookup
    output logic                     tmap_rd_en,
    output logic        [SLOT_W-1:0] tmap_rd_slot,
    output logic        [TONE_W-1:0] tmap_rd_tone,
    input  tmap_entry_t              tmap_rd_data,

    // Weight request
    output logic               wread_rd_en,
    output logic               wread_rd_bank,
    output logic [GROUP_W-1:0] wread_rd_addr,
    output logic               wread_rd_blend,

    // Fraction for czf_winterp
    output logic               pair_valid,
    output logic [ALPHA_W-1:0] pair_alpha,

    // To czf_tone
    output logic                                     out_valid,
    output logic [      COPIES-1:0][AXIS_DATA_W-1:0] out_columns,
    output logic [ AXIS_USER_W-1:0]                  out_user,
    output logic                                     out_last,
    output logic                                     out_zero,
    output logic [        NANT-1:0]                  out_ant_mask,
    output logic [TONE_SHIFT_W-1:0]                  out_shift,

    output logic range_event
);

  localparam int RANGE_STAGE = LOOKUP_STAGE - 1;
  localparam int ENTRY_STAGE = LOOKUP_STAGE + LOOKUP_LAT + 1;
  localparam int COMPLEX_W = 2 * IQ_W;  // one complex sample

  if (ENTRY_STAGE >= REQUEST_STAGE) begin : g_stage_error
    $error("tone-map entry arrives after the weight request stage");
  end

  if (PAIR_STAGE <= REQUEST_STAGE || PAIR_STAGE > STAGES) begin : g_pair_stage_error
    $error("word pair stage must lie after the weight request and before czf_tone_if");
  end

  if (ALPHA_STAGE < REQUEST_STAGE || ALPHA_STAGE > PAIR_STAGE) begin : g_alpha_stage_error
    $error("fraction stage must lie between the weight request and the word pair");
  end

  typedef struct packed {
    logic [AXIS_USER_W-1:0] user;
    logic                   last;
    ppdu_cfg_t              cfg;
    logic [NGROUPS_W-1:0]   ngroups;
    logic                   range;    // index at or above the FFT size
    logic                   lookup;   // tone-map read issued
    tmap_entry_t            entry;
    logic                   need;     // weight word read
    logic [ALPHA_W-1:0]     alpha;    // entry fraction, 0 unless group g + 1 is in the bank
  } tone_ctl_t;

  // Stage k holds the tone that entered k cycles earlier. The data is in lane order up to
  // stage STAGES - 1 and in column order in stage STAGES.
  logic      [       STAGES:1] valid;
  tone_ctl_t                   ctl          [  STAGES:1];
  logic      [AXIS_DATA_W-1:0] data         [STAGES-1:1];
  logic      [AXIS_DATA_W-1:0] columns_next;
  tone_ctl_t                   ctl_in;
  tone_ctl_t                   ctl_next     [  STAGES:2];

  // INPUT REGISTER
  always_comb begin
    ctl_in         = '0;
    ctl_in.user    = s_axis_tuser;
    ctl_in.last    = s_axis_tlast;
    ctl_in.cfg     = tone_cfg;
    ctl_in.ngroups = tone_ngroups;
  end

  // STAGE UPDATES
  // The group after g is formed in 11 bits, so that g = 1,023 gives 1,024 and never wraps to 0.
  logic [NGROUPS_W-1:0] next_group;

  assign next_group = {1'b0, ctl[REQUEST_STAGE-1].entry.group} + 1'b1;

  always_comb begin
    for (int k = 2; k <= STAGES; k++) begin
      ctl_next[k] = ctl[k-1];
      if (k == RANGE_STAGE) begin
        ctl_next[k].range = {1'b0, ctl[k-1].user[TONE_W-1:0]} >= nfft_tones(ctl[k-1].cfg.nfft);
      end
      if (k == LOOKUP_STAGE) begin
        ctl_next[k].lookup = valid[k-1] & ~ctl[k-1].cfg.muted & ~ctl[k-1].range;
      end
      if (k == ENTRY_STAGE) ctl_next[k].entry = tmap_rd_data;
      if (k == REQUEST_STAGE) begin
        ctl_next[k].need = ctl[k-1].lookup & ctl[k-1].entry.occupied
            & ({1'b0, ctl[k-1].entry.group} < ctl[k-1].ngroups);
        ctl_next[k].alpha = (ctl_next[k].need && next_group < ctl[k-1].ngroups)
            ? ctl[k-1].entry.alpha : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) valid <= '0;
    else valid <= {valid[STAGES-1:1], s_axis_tvalid};
  end

  // LANE SELECT
  // Each column takes the one lane mapped to it. The map is one-to-one, so the OR is a mux. It is
  // made here rather than in czf_tone, so that the products there start from a register.
  logic [NSTREAM-1:0]               lane_enable;
  logic [NSTREAM-1:0][STREAM_W-1:0] lane_column;

  assign lane_enable = ctl[STAGES-1].cfg.lane_enable;
  assign lane_column = ctl[STAGES-1].cfg.lane_column;

  always_comb begin
    columns_next = '0;
    for (int c = 0; c < NSTREAM; c++) begin
      for (int s = 0; s < NSTREAM; s++) begin
        if (lane_enable[s] && lane_column[s] == STREAM_W'(c)) begin
          columns_next[COMPLEX_W*c+:COMPLEX_W] = columns_next[COMPLEX_W*c+:COMPLEX_W]
              | data[STAGES-1][COMPLEX_W*s+:COMPLEX_W];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    ctl[1]  <= ctl_in;
    data[1] <= s_axis_tdata;
    for (int k = 2; k <= STAGES; k++) ctl[k] <= ctl_next[k];
    for (int k = 2; k < STAGES; k++) data[k] <= data[k-1];
  end

  // COLUMN COPIES
  // Each part of czf_tone takes its own copy of the columns, so that a bit drives the product rows
  // of eight antennas as in release 1.4 rather than sixteen. The block carries keep because
  // synthesis may otherwise join the equal copies back into one register.
  logic [COPIES-1:0][AXIS_DATA_W-1:0] columns;

  (* keep *)
  always_ff @(posedge clk) begin
    for (int m = 0; m < COPIES; m++) columns[m] <= columns_next;
  end

  // TONE-MAP LOOKUP
  assign tmap_rd_en = valid[LOOKUP_STAGE] & ctl[LOOKUP_STAGE].lookup;
  assign tmap_rd_slot = ctl[LOOKUP_STAGE].cfg.tmap_slot;
  assign tmap_rd_tone = ctl[LOOKUP_STAGE].user[TONE_W-1:0];

  assign range_event = valid[RANGE_STAGE] & ~ctl[RANGE_STAGE].cfg.muted & ctl[RANGE_STAGE].range;

  // WEIGHT REQUEST
  assign wread_rd_en = valid[REQUEST_STAGE] & ctl[REQUEST_STAGE].need;
  assign wread_rd_bank = ctl[REQUEST_STAGE].cfg.bank;
  assign wread_rd_addr = ctl[REQUEST_STAGE].entry.group;

  // The control fields are not reset, so a tone that was in flight at reset can hold a fraction
  // with its valid bit clear. Blend is gated like rd_en, so that it never comes without a read.
  assign wread_rd_blend = wread_rd_en & (ctl[REQUEST_STAGE].alpha != '0);

  // TO CZF_WINTERP
  // The fraction leaves a stage early, so that czf_winterp can register one copy per antenna row.
  assign pair_valid = valid[PAIR_STAGE];
  assign pair_alpha = ctl[ALPHA_STAGE].alpha;

  // TO CZF_TONE
  assign out_valid = valid[STAGES];
  assign out_columns = columns;
  assign out_user = ctl[STAGES].user;
  assign out_last = ctl[STAGES].last;
  assign out_zero = ~ctl[STAGES].need;
  assign out_ant_mask = ctl[STAGES].cfg.ant_mask;
  assign out_shift = ctl[STAGES].cfg.shift;

endmodule
