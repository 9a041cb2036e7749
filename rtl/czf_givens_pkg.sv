// Constants and the op token of the V reconstruction array.
package czf_givens_pkg;
  import czf_pkg::*;

  // ARRAY SHAPE
  localparam int STAGES = MAX_NC;  // one stage for each column index i of the angles
  localparam int STAGE_W = $clog2(STAGES + 1);  // holds 0..4
  localparam int COLUMN_W = $clog2(MAX_NC);
  localparam int FRAME_NARROW = NLANE;  // F of a job of up to eight antennas
  localparam int FRAME_WIDE = NBEAT * NLANE;  // F of a job of 9 to 16 antennas
  localparam int STEP_W = $clog2(FRAME_WIDE);  // op index n within a stage, 0..F-1
  localparam int ROW_W = $clog2(NANT);  // row of a column, active antennas 0..15

  // ANGLE STORE
  localparam int ANGLE_SETS = 32;  // users whose angles are held
  localparam int ANGLE_SET_W = $clog2(ANGLE_SETS);

  // A bank word holds one user's angles of rows 0..7 or of rows 8..15, the half at address
  // bit 0: phi(k, i) at slot k mod 8, then psi(l, i) at slot 8 + l mod 8. Stage i has phi for
  // k = i..14 and psi for l = i+1..15, and its other slots are zero.
  localparam int BANK_SLOTS = 2 * NLANE;
  localparam int BANK_WIDTH = BANK_SLOTS * ANGLE_INDEX_W;
  localparam int BANK_DEPTH = ANGLE_SETS * NBEAT;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);

  function automatic bit slot_used(input int stage, input int half, input int slot);
    int row;
    row = NLANE * half + slot % NLANE;
    if (slot < NLANE) return row >= stage && row <= PHI_MAX_ROW;
    return row > stage && row <= PSI_MAX_ROW;
  endfunction

  // LAUNCH AND OUTPUT SLOTS
  localparam int LAUNCH_W = 4;  // tag slots, a column's tags live about 95 or 151 cycles
  localparam int COLLECT_W = 3;  // collector slots, a column's rows live about 50 or 106 cycles
  localparam int COLLECT_SLOTS = 2 ** COLLECT_W;
  localparam int LAUNCHES = 2 ** LAUNCH_W;

  // LATENCIES
  localparam int ROTOR_LAT = FMUL_LAT + FADD_LAT;
  localparam int STEP_SPACING = ROTOR_LAT + 2;  // held-row loop, and the spacing of a column's ops
  localparam int SINCOS_LAT = 2;
  localparam int LOOKAHEAD = 2 + SINCOS_LAT;  // angle read and select, then the table
  localparam int STAGE_LAT = 2 * ROTOR_LAT;  // psi rotation, then phi phase

  // OP SCHEDULE
  // Op n of the column launched j frames ago runs at cycle F j + 7n. Seven is its own inverse
  // modulo 8 and 16, so phase p of a frame serves op 7p mod F, of the column launched
  // (7n - p) / F frames ago. That age stays below seven in both frames.
  localparam int HISTORY = STEP_SPACING;  // frames that a column's ops span

  function automatic int schedule_step(input int frame, input int phase);
    return (STEP_SPACING * phase) % frame;
  endfunction

  function automatic int schedule_age(input int frame, input int phase);
    return (STEP_SPACING * schedule_step(frame, phase) - phase) / frame;
  endfunction

  function automatic int schedule_span(input int frame);
    int span;
    span = 0;
    for (int phase = 0; phase < frame; phase++) begin
      if (schedule_age(frame, phase) + 1 > span) span = schedule_age(frame, phase) + 1;
    end
    return span;
  endfunction

  // One op of one column in one stage, sent LOOKAHEAD cycles ahead of the op.
  typedef struct packed {
    logic                   valid;
    logic                   wide;       // F = 16
    logic [STEP_W-1:0]      step;       // n, row Nt-1-n
    logic [ANT_COUNT_W-1:0] nt;
    logic [STAGE_W-1:0]     stages;     // min(Nc, Nt-1) stages apply angles
    logic [COLUMN_W-1:0]    column;     // column of the user's V
    logic [ANGLE_SET_W-1:0] angle_set;
    logic [LAUNCH_W-1:0]    launch;
  } op_token_t;

  // What the output needs of a column besides its rows.
  typedef struct packed {
    logic [GROUP_W-1:0]  grp;
    logic                grp_first;
    logic                grp_last;
    logic [USER_W-1:0]   user;
    logic [STREAM_W-1:0] stream;
    logic                first;
    logic                last;
  } column_tag_t;

endpackage
