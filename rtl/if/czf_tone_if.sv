// One tone a cycle into czf_tone: data and control from czf_seq, weights from czf_winterp, aligned.
interface czf_tone_if;
  import czf_pkg::*;

  localparam int PRODUCT_LAT = 5;  // valid to m_axis_tvalid
  localparam int PARTS = NHALF;  // parts of czf_tone, one per antenna half

  // From czf_seq
  logic valid;
  logic [PARTS-1:0][AXIS_DATA_W-1:0] columns;  // lanes moved to their W columns, a copy a part
  logic [AXIS_USER_W-1:0] user;
  logic last;
  logic zero;  // muted, out of range, unoccupied or no group
  logic [NANT-1:0] ant_mask;
  logic [TONE_SHIFT_W-1:0] shift;

  // From czf_winterp
  wword_t weights;

  // From czf_tone
  logic sat;  // pulse, an output tone saturated

  modport seq(
      output valid,
      output columns,
      output user,
      output last,
      output zero,
      output ant_mask,
      output shift,
      input sat
  );

  modport winterp(output weights);

  modport tone(
      input valid,
      input columns,
      input user,
      input last,
      input zero,
      input ant_mask,
      input shift,
      input weights,
      output sat
  );

endinterface
