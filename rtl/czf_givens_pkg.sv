// Constants and the op token of the V reconstruction array.
package czf_givens_pkg;
  import czf_pkg::*;

  // ARRAY SHAPE
  localparam int STAGES = MAX_NC;  // one stage for each column index i of the angles
  localparam int STAGE_W = $clog2(STAGES + 1);  // holds 0..4
  localparam int COLUMN_W = $clog2(MAX_NC);
  localparam int STEP_W = 3;  // op index n within a stage, 0..7
  localparam int STEPS = NLANE;  // ops a column spends in each stage

  // ANGLE STORE
  localparam int ANGLE_SETS = 32;  // users whose angles are held
  localparam int ANGLE_SET_W = $clog2(ANGLE_SETS);

  // Angles of stage i: phi(k, i) for k = i..6, then psi(l, i) for l = i+1..7.
  function automatic int bank_angles(input int stage);
    return NLANE - 1 - stage;
  endfunction

  function automatic int bank_width(input int stage);
    return 2 * bank_angles(stage) * ANGLE_INDEX_W;
  endfunction

  // LAUNCH AND OUTPUT SLOTS
  localparam int LAUNCH_W = 4;  // tag slots, a column's tags live about 95 cycles
  localparam int COLLECT_W = 3;  // collector slots, a column's rows live about 50 cycles
  localparam int COLLECT_SLOTS = 2 ** COLLECT_W;
  localparam int LAUNCHES = 2 ** LAUNCH_W;

  // LATENCIES
  localparam int ROTOR_LAT = FMUL_LAT + FADD_LAT;
  localparam int STEP_SPACING = ROTOR_LAT + 2;  // held-row loop, and the spacing of a column's ops
  localparam int SINCOS_LAT = 2;
  localparam int LOOKAHEAD = 2 + SINCOS_LAT;  // angle read and select, then the table
  localparam int STAGE_LAT = 2 * ROTOR_LAT;  // psi rotation, then phi phase

  // One op of one column in one stage, sent LOOKAHEAD cycles ahead of the op.
  typedef struct packed {
    logic                   valid;
    logic [STEP_W-1:0]      step;       // n, row Nt-1-n
    logic [COUNT8_W-1:0]    nt;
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
