// Shared constants, types and encodings of the precoder.
package czf_pkg;

  // SIZES
  localparam int NANT = 16;  // physical transmit chains
  localparam int NLANE = 8;  // lanes of the sounding datapath, one beat of a vector over antennas
  localparam int NBEAT = NANT / NLANE;  // beats of a vector over antennas at F = 16
  localparam int NSTREAM = 8;  // spatial streams
  localparam int NUSER = 8;
  localparam int MAX_NC = 4;  // streams per user
  localparam int ANT_W = 4;  // physical antenna
  localparam int LANE_W = 3;  // compact antenna within a beat
  localparam int ANT_COUNT_W = 5;  // holds 0..16
  localparam int SOUND_ANT_MAX = 16;  // antennas a job may use
  localparam int STREAM_W = 3;
  localparam int USER_W = 3;
  localparam int COUNT8_W = 4;  // holds 0..8
  localparam int WORD_SAT_W = $clog2(2 * NANT * NSTREAM + 1);  // saturated parts of a word, 0..256
  localparam int NTONE = 4096;
  localparam int TONE_W = 12;
  localparam int MAX_GROUPS = 1024;
  localparam int GROUP_W = 10;
  localparam int NGROUPS_W = 11;  // holds 1..1024
  localparam int NLAYOUT = 8;
  localparam int LAYOUT_W = 3;
  localparam int NFIELD = 128;  // descriptor entries a layout
  localparam int FIELD_W = 7;
  localparam int NSLOT = 4;  // tone-map slots
  localparam int SLOT_W = 2;
  localparam int NBANK = 2;
  localparam int JOBQ_DEPTH = 4;
  localparam int RESQ_DEPTH = 4;
  localparam int PERIOD_W = 8;  // P = F K, at most 128
  localparam int NCAND = 32;  // candidates of a selection job
  localparam int CAND_W = 5;
  localparam int CAND_COUNT_W = 6;  // holds 0..32
  localparam int NSAMPLE = 16;  // sample groups of a selection job
  localparam int SAMPLE_W = 4;
  localparam int SEL_STREAMS = 32;  // streams of a selection job
  localparam int SEL_STREAM_W = 5;
  localparam int SEL_ROWS = SEL_STREAMS * NSAMPLE;  // row store, stream * 16 + sample
  localparam int SEL_ROW_W = 9;
  // Read by the checkers and testbenches only
  /* verilator lint_off UNUSEDPARAM */
  localparam int MAX_PASSES = 6;  // 32 streams, at least five in every pass but the last
  /* verilator lint_on UNUSEDPARAM */

  // BUS WIDTHS
  localparam int APB_ADDR_W = 18;
  localparam int APB_DATA_W = 32;
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 128;
  localparam int AXI_ID_W = 4;
  localparam int AXIS_DATA_W = 256;  // tone input, eight streams
  localparam int AXIS_OUT_DATA_W = 512;  // tone output, sixteen antennas
  localparam int AXIS_USER_W = 16;
  localparam int TSF_W = 64;
  localparam int REPORT_LEN_W = 20;  // report bytes a user
  localparam int MAX_OUTSTANDING = 8;
  localparam int MAX_BURST = 16;

  // FLOAT FORMAT
  localparam int FP_W = 25;
  localparam int FP_EXP_W = 8;
  localparam int FP_FRAC_W = 16;
  localparam int FP_BIAS = 127;
  localparam int FP_SIG_W = FP_FRAC_W + 1;

  typedef logic [FP_W-1:0] fp_t;

  typedef struct packed {
    logic                 sign;
    logic [FP_EXP_W-1:0]  exponent;
    logic [FP_FRAC_W-1:0] fraction;
  } fp_fields_t;

  // Real part in the low half.
  typedef struct packed {
    fp_t im;
    fp_t re;
  } cfp_t;

  localparam fp_t FP_ZERO = '0;
  localparam fp_t FP_ONE = {1'b0, 8'd127, 16'd0};
  localparam fp_t FP_MAX = {1'b0, 8'd255, 16'hffff};

  // UNIT LATENCIES
  localparam int FADD_LAT = 3;
  localparam int FMUL_LAT = 2;
  localparam int FRECIP_LAT = 6;
  localparam int FRSQRT_LAT = 8;
  localparam int CMUL_LAT = FMUL_LAT + FADD_LAT;
  localparam int DOT8_LAT = CMUL_LAT + 3 * FADD_LAT;  // product, then a three-level tree

  // WEIGHTS
  localparam int WQ_W = 12;  // Q1.11
  localparam int WCOEF_W = 2 * WQ_W;
  localparam int WWORD_W = NANT * NSTREAM * WCOEF_W;  // 3,072
  localparam int WHALF_W = WWORD_W / 2;  // antennas 0 to 7 or 8 to 15, 1,536
  localparam int NHALF = 2;  // half-words a word
  localparam int WMEM_DEPTH = MAX_GROUPS;
  localparam int WMEM_HALF_DEPTH = WMEM_DEPTH / 2;  // words of one parity half
  localparam int ALPHA_W = 8;  // interpolation fraction, alpha/256

  typedef logic signed [WQ_W-1:0] wq_t;
  typedef logic [WWORD_W-1:0] wword_t;
  typedef logic [WHALF_W-1:0] whalf_t;

  // TONES
  localparam int IQ_W = 16;
  localparam int TONE_LAT = 16;  // L, every mode
  localparam int TONE_SHIFT_W = 4;
  localparam int TONE_SHIFT_RESET = 11;

  // Input and output TUSER
  localparam int TUSER_PPDU_START = 13;

  typedef struct packed {
    logic [1:0]        reserved;
    logic              ppdu_start;
    logic              symbol_start;
    logic [TONE_W-1:0] tone;
  } tuser_t;

  // ENCODINGS
  typedef enum logic [2:0] {
    NFFT_256  = 3'd0,
    NFFT_512  = 3'd1,
    NFFT_1024 = 3'd2,
    NFFT_2048 = 3'd3,
    NFFT_4096 = 3'd4
  } nfft_e;

  typedef enum logic [2:0] {
    NG_1  = 3'd0,
    NG_2  = 3'd1,
    NG_4  = 3'd2,
    NG_8  = 3'd3,
    NG_16 = 3'd4
  } ng_e;

  typedef enum logic [1:0] {
    BANK_EMPTY   = 2'd0,
    BANK_WRITING = 2'd1,
    BANK_READY   = 2'd2,
    BANK_USED    = 2'd3
  } bank_state_e;

  typedef enum logic [3:0] {
    JOB_OK           = 4'd0,
    JOB_AXI_ERROR    = 4'd1,
    JOB_SHORT_REPORT = 4'd2,
    JOB_STALE        = 4'd3,
    JOB_BAD_LAYOUT   = 4'd4,
    JOB_BAD_MODE     = 4'd5,
    JOB_ABORTED      = 4'd6
  } job_status_e;

  typedef enum logic [2:0] {
    TXV_OK        = 3'd0,
    TXV_BUSY      = 3'd1,
    TXV_EMPTY     = 3'd2,
    TXV_STALE     = 3'd3,
    TXV_MODE      = 3'd4,
    TXV_MALFORMED = 3'd5,
    TXV_FULL      = 3'd6
  } txv_code_e;

  localparam int TXV_LAT = 4;  // txv_valid to txv_resp_valid
  localparam int T0 = 640;  // dispatch grant to the start of group 0, F = 8
  localparam int T0_WIDE = 896;  // the same at F = 16
  localparam int LIMIT_LAT = 48;  // limit step, scales of czf_wprod_norm to those of czf_wprod_out
  localparam int TXV_QUEUE_DEPTH = 2;

  // DESCRIPTOR ENTRY
  typedef enum logic [1:0] {
    FIELD_PHI  = 2'd0,
    FIELD_PSI  = 2'd1,
    FIELD_SKIP = 2'd2,
    FIELD_RSVD = 2'd3
  } field_type_e;

  // The row's bit 3 sits in what release 1.x kept reserved, so its layouts keep their meaning.
  typedef struct packed {
    field_type_e kind;
    logic [3:0]  width_m1;  // width - 1
    logic [2:0]  row_low;
    logic [2:0]  col;
    logic        row_high;
    logic [2:0]  reserved;
  } desc_entry_t;

  localparam int DESC_ROW_W = 4;
  localparam int PHI_MAX_ROW = 14;
  localparam int PSI_MAX_ROW = 15;

  localparam int PHI_MAX_WIDTH = 9;
  localparam int PSI_MAX_WIDTH = 7;
  localparam int ANGLE_INDEX_W = 10;  // units of 2*pi/1024

  // SNR CODES
  localparam int SNR_CODE_W = 8;  // two's complement, 22 + c/4 dB
  localparam int SNR_POS_W = 10;

  typedef enum logic [1:0] {
    SNR_NONE     = 2'd0,
    SNR_USER     = 2'd1,  // one code for all of the user's streams
    SNR_STREAM   = 2'd2,  // one code per stream
    SNR_RESERVED = 2'd3
  } snr_mode_e;

  typedef struct packed {
    logic [FIELD_W:0]     num_fields;   // 1..128
    logic [10:0]          header_bits;  // 0..1024
    logic [10:0]          group_bits;   // 1..1024
    logic [SNR_POS_W-1:0] snr_pos;      // header bit of the first code
    snr_mode_e            snr_mode;
  } layout_cfg_t;

  // TONE-MAP ENTRY
  // Stored form. On APB the fraction is in bits 23:16, occupied in bit 11 and the group in 9:0.
  typedef struct packed {
    logic [ALPHA_W-1:0] alpha;
    logic               occupied;
    logic [GROUP_W-1:0] group;
  } tmap_entry_t;

  localparam int TMAP_GROUP_LSB = 0;
  localparam int TMAP_OCCUPIED_BIT = 11;
  localparam int TMAP_ALPHA_LSB = 16;

  // SELECTION
  // JOB_SEL as queued. The counts are stored minus one, as written.
  typedef struct packed {
    logic                snr;         // SNR weighting
    logic [STREAM_W-1:0] streams_m1;  // K_LIMIT - 1
    logic [USER_W-1:0]   users_m1;    // U_LIMIT - 1
    logic [SAMPLE_W-1:0] samples_m1;
    logic [CAND_W-1:0]   cands_m1;
  } sel_job_t;
  typedef struct packed {
    logic [AXI_ADDR_W-1:0]   addr;
    logic [REPORT_LEN_W-1:0] len;
    logic [LAYOUT_W-1:0]     layout;
    logic [2:0]              nc;      // 1..4
  } sel_cand_t;
  // The selection table, locked while a selection job is queued or running.
  typedef struct packed {
    sel_cand_t [NCAND-1:0]                   cand;
    logic [NSAMPLE-1:0][GROUP_W-1:0] sample;
    fp_t                                     alpha2;
    fp_t                                     min_metric;
  } sel_table_t;
  localparam fp_t SEL_ALPHA2_RESET = {1'b0, 8'd126, 16'd0};  // 0.5
  localparam fp_t SEL_Q_FLOOR = {1'b0, 8'd107, 16'd0};  // 2^-20
  localparam int SEL_METRIC_CUT = 8;  // fraction bits cleared for the argmax
  // Selection step times, cycles
  localparam int SEL_CHECK_BASE = 8;  // take to the first pass, plus one a candidate
  localparam int SEL_ARGMAX_BASE = 8;  // argmax, plus one a candidate
  localparam int SEL_NORM_BASE = 64;  // normalization, plus one a sample
  localparam int SEL_PASS_BASE = 64;  // pass, plus one a row
  // JOB
  // The selection and limit fields lead, so the bit positions of the older fields stay where they
  // were.
  typedef struct packed {
    logic                               wide;          // F = 16, Nt of 9 to 16
    logic                               sel;           // selection job, or a pass of one
    sel_job_t                           sel_job;
    logic                               limit;         // per-antenna power limits
    logic [NANT-1:0][FP_W-1:0]          ant_limit;     // by physical antenna
    logic [7:0]                         id;
    logic [TSF_W-1:0]                   tsf;
    logic [NANT-1:0]                    ant_mask;
    logic [ANT_COUNT_W-1:0]             nt;            // popcount of ant_mask
    logic [COUNT8_W-1:0]                users;         // 1..8
    logic [COUNT8_W-1:0]                k;             // total streams
    logic [PERIOD_W-1:0]                period;        // P = F K
    logic [NUSER-1:0][2:0]              nc;            // 1..4 a user
    logic [NUSER-1:0][STREAM_W-1:0]     first_stream;  // stream of each user's first column
    logic [NUSER-1:0][LAYOUT_W-1:0]     layout;
    logic [NUSER-1:0][AXI_ADDR_W-1:0]   addr;
    logic [NUSER-1:0][REPORT_LEN_W-1:0] len;
    logic                               su;
    logic                               frobenius;
    logic                               mmse;          // per-row lambda from the SNR codes
    logic [SLOT_W-1:0]                  tmap_slot;
    nfft_e                              nfft;
    ng_e                                ng;
    logic [NGROUPS_W-1:0]               ngroups;       // 1..1024
    fp_t                                lambda;
    fp_t                                threshold;
    fp_t                                gain;
    logic                               bank;          // shadow bank being written
  } job_t;

  // What a bank keeps about the job that wrote it.
  typedef struct packed {
    logic [7:0]                     id;
    logic [TSF_W-1:0]               tsf;
    logic [NANT-1:0]                ant_mask;
    logic [COUNT8_W-1:0]            users;
    logic [NUSER-1:0][2:0]          nc;
    logic [NUSER-1:0][STREAM_W-1:0] first_stream;
    logic [COUNT8_W-1:0]            k;
    nfft_e                          nfft;
    ng_e                            ng;
    logic [NGROUPS_W-1:0]           ngroups;
    logic [SLOT_W-1:0]              tmap_slot;
    logic                           su;
  } bank_meta_t;

  // TX VECTOR
  typedef struct packed {
    logic                         bank;
    nfft_e                        nfft;
    logic [NANT-1:0]              ant_mask;
    logic [COUNT8_W-1:0]          users;     // 1..8
    logic [NUSER-1:0][USER_W-1:0] user;      // job user served by each PPDU user
    logic [NUSER-1:0][2:0]        nss;       // streams of each PPDU user
  } txv_t;

  // Per-tone configuration, decided at commit.
  typedef struct packed {
    logic                             muted;
    logic                             bank;
    logic [SLOT_W-1:0]                tmap_slot;
    nfft_e                            nfft;
    logic [NANT-1:0]                  ant_mask;
    logic [NSTREAM-1:0]               lane_enable;
    logic [NSTREAM-1:0][STREAM_W-1:0] lane_column;  // W column fed by each input lane
    logic [TONE_SHIFT_W-1:0]          shift;
  } ppdu_cfg_t;

  // FAULT BITMAP
  localparam int FAULT_DOORBELL_FULL = 0;
  localparam int FAULT_LOCKED_WRITE = 1;
  localparam int FAULT_APB_DECODE = 2;
  localparam int FAULT_ACTIVE_WRITE = 3;
  localparam int FAULT_PPDU_MUTED = 4;
  localparam int FAULT_TONE_RANGE = 5;
  localparam int FAULT_TONE_SAT = 6;
  localparam int FAULT_WEIGHT_SAT = 7;
  localparam int FAULT_SLOT_DELAY = 8;
  localparam int FAULT_TXV_REFUSED = 9;
  localparam int FAULT_AXI_ERROR = 10;
  localparam int FAULT_JOB_ERROR = 11;
  localparam int FAULT_SINGULAR = 12;
  localparam int FAULT_BAD_ENTRY = 13;
  localparam int FAULT_W = 14;

  // REGISTER MAP
  localparam logic [APB_ADDR_W-1:0] REG_ID = 18'h00000;
  localparam logic [APB_ADDR_W-1:0] REG_VERSION = 18'h00004;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 18'h00008;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 18'h0000c;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 18'h00010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 18'h00014;
  localparam logic [APB_ADDR_W-1:0] REG_FAULT = 18'h00018;
  localparam logic [APB_ADDR_W-1:0] REG_CSI_MAX_AGE = 18'h0001c;
  localparam logic [APB_ADDR_W-1:0] REG_TONE_SHIFT = 18'h00020;
  localparam logic [APB_ADDR_W-1:0] REG_COUNT_MUTED = 18'h00024;
  localparam logic [APB_ADDR_W-1:0] REG_COUNT_TONE_SAT = 18'h00028;
  localparam logic [APB_ADDR_W-1:0] REG_COUNT_TONE_RANGE = 18'h0002c;
  localparam logic [APB_ADDR_W-1:0] REG_COUNT_SLOT_DELAY = 18'h00030;
  localparam logic [APB_ADDR_W-1:0] REG_COUNT_TXV_REFUSED = 18'h00034;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_MODE = 18'h00100;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_GROUPS = 18'h00104;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_LAMBDA = 18'h00108;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_THRESHOLD = 18'h0010c;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_GAIN = 18'h00110;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_ID = 18'h00114;
  localparam logic [APB_ADDR_W-1:0] REG_DOORBELL = 18'h00118;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_SEL = 18'h0011c;
  localparam logic [APB_ADDR_W-1:0] REG_JOB_ANT_LIMIT = 18'h00120;  // 4 bytes an antenna
  localparam logic [APB_ADDR_W-1:0] REG_USER_BASE = 18'h00140;  // 16 bytes a user
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_INFO = 18'h001c0;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_WEIGHT_SAT = 18'h001c4;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_CYCLES_DOORBELL = 18'h001c8;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_CYCLES_DISPATCH = 18'h001cc;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_SLOT_DELAY = 18'h001d0;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_POP = 18'h001d4;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_LIMITED = 18'h001d8;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_SEL = 18'h001dc;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_SEL_ORDER0 = 18'h001e0;
  localparam logic [APB_ADDR_W-1:0] REG_RESULT_SEL_ORDER1 = 18'h001e4;
  localparam logic [APB_ADDR_W-1:0] REG_LAYOUT_BASE = 18'h00200;  // 8 bytes a layout
  localparam logic [APB_ADDR_W-1:0] REG_JOB_ANT_HI = 18'h00240;  // antennas 8 to 15
  localparam logic [APB_ADDR_W-1:0] REG_JOB_ANT_LIMIT_HI = 18'h00260;  // antennas 8 to 15
  localparam logic [APB_ADDR_W-1:0] SEL_CAND_BASE = 18'h00400;  // 16 bytes a candidate
  localparam logic [APB_ADDR_W-1:0] SEL_SAMPLE_BASE = 18'h00600;  // 4 bytes a sample group
  localparam logic [APB_ADDR_W-1:0] REG_SEL_ALPHA2 = 18'h00640;
  localparam logic [APB_ADDR_W-1:0] REG_SEL_MIN_METRIC = 18'h00644;
  localparam logic [APB_ADDR_W-1:0] DESC_WINDOW_BASE = 18'h01000;  // 128 bytes a layout
  localparam logic [APB_ADDR_W-1:0] DESC_WINDOW_HI_BASE = 18'h01400;  // entries 64 to 127
  localparam logic [APB_ADDR_W-1:0] TMAP_WINDOW_BASE = 18'h10000;  // 16 KiB a slot

  localparam logic [31:0] ID_VALUE = 32'h435a_4642;
  localparam logic [31:0] VERSION_VALUE = 32'h0002_0001;

  // CTRL bits, each a pulse on write
  localparam int CTRL_ABORT = 0;
  localparam int CTRL_FLUSH = 1;
  localparam int CTRL_CANCEL_COMMIT = 2;
  localparam int CTRL_RELEASE0 = 3;
  localparam int CTRL_RELEASE1 = 4;

  // IRQ bits
  localparam int IRQ_JOB_DONE = 0;
  localparam int IRQ_FAULT = 1;

  // DERIVED VALUES
  function automatic logic [ANT_COUNT_W-1:0] popcount_ant(input logic [NANT-1:0] value);
    logic [ANT_COUNT_W-1:0] count;
    count = '0;
    for (int i = 0; i < NANT; i++) count = count + ANT_COUNT_W'(value[i]);
    return count;
  endfunction

  function automatic logic [TONE_W:0] nfft_tones(input nfft_e code);
    return (TONE_W + 1)'(256) << code;
  endfunction

  function automatic logic [4:0] ng_value(input ng_e code);
    return 5'd1 << code;
  endfunction

endpackage
