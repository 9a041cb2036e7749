// Testbench of the float units against reference-model vector files.
module czf_arith_tb;
  import czf_pkg::*;
  import czf_fp_pkg::*;

  localparam int TOKEN_W = 64;
  localparam int SHOW_LIMIT = 5;  // mismatches printed per unit
  localparam int SIGN_BIT = FP_W - 1;

  typedef logic [TOKEN_W-1:0] token_t;

  // Token counts of one vector line, operands then y and overflow.
  localparam int FADD_TOKENS = 4;
  localparam int FMUL_TOKENS = 4;
  localparam int FRECIP_TOKENS = 3;
  localparam int FRSQRT_TOKENS = 3;
  localparam int CMUL_TOKENS = 5;
  localparam int CDOT8_TOKENS = 2 * SUM_TERMS + 3;
  localparam int CADD_TOKENS = 5;
  localparam int CSCALE_TOKENS = 4;
  localparam int FSUM8_TOKENS = SUM_TERMS + 2;

  // UNITS
  typedef enum logic [3:0] {
    UNIT_FADD,
    UNIT_FMUL,
    UNIT_FRECIP,
    UNIT_FRSQRT,
    UNIT_CMUL,
    UNIT_CDOT8,
    UNIT_CADD,
    UNIT_CSCALE,
    UNIT_FSUM8,
    UNIT_COUNT
  } unit_e;

  string  unit_name   [UNIT_COUNT];
  int     unit_latency[UNIT_COUNT];
  int     unit_tokens [UNIT_COUNT];
  int     unit_vectors[UNIT_COUNT];
  int     unit_passed [UNIT_COUNT];
  int     unit_failed [UNIT_COUNT];
  token_t vectors     [UNIT_COUNT] [$];

  initial begin
    unit_name[UNIT_FADD] = "fadd";
    unit_name[UNIT_FMUL] = "fmul";
    unit_name[UNIT_FRECIP] = "frecip";
    unit_name[UNIT_FRSQRT] = "frsqrt";
    unit_name[UNIT_CMUL] = "cmul";
    unit_name[UNIT_CDOT8] = "cdot8";
    unit_name[UNIT_CADD] = "cadd";
    unit_name[UNIT_CSCALE] = "cscale";
    unit_name[UNIT_FSUM8] = "fsum8";
    unit_latency[UNIT_FADD] = FADD_LAT;
    unit_latency[UNIT_FMUL] = FMUL_LAT;
    unit_latency[UNIT_FRECIP] = FRECIP_LAT;
    unit_latency[UNIT_FRSQRT] = FRSQRT_LAT;
    unit_latency[UNIT_CMUL] = CMUL_LAT;
    unit_latency[UNIT_CDOT8] = DOT8_LAT;
    unit_latency[UNIT_CADD] = FADD_LAT;
    unit_latency[UNIT_CSCALE] = FMUL_LAT;
    unit_latency[UNIT_FSUM8] = 3 * FADD_LAT;
    unit_tokens[UNIT_FADD] = FADD_TOKENS;
    unit_tokens[UNIT_FMUL] = FMUL_TOKENS;
    unit_tokens[UNIT_FRECIP] = FRECIP_TOKENS;
    unit_tokens[UNIT_FRSQRT] = FRSQRT_TOKENS;
    unit_tokens[UNIT_CMUL] = CMUL_TOKENS;
    unit_tokens[UNIT_CDOT8] = CDOT8_TOKENS;
    unit_tokens[UNIT_CADD] = CADD_TOKENS;
    unit_tokens[UNIT_CSCALE] = CSCALE_TOKENS;
    unit_tokens[UNIT_FSUM8] = FSUM8_TOKENS;
  end

  // CLOCK
  logic clk;
  int   cycle;

  initial begin
    clk   = 1'b0;
    cycle = 0;
  end

  always #5 clk = ~clk;

  // DEVICES UNDER TEST
  fp_t  fadd_a;
  fp_t  fadd_b;
  fp_t  fadd_y;
  logic fadd_overflow;

  czf_fadd u_fadd (
      .clk     (clk),
      .a       (fadd_a),
      .b       (fadd_b),
      .y       (fadd_y),
      .overflow(fadd_overflow)
  );

  fp_t  fmul_a;
  fp_t  fmul_b;
  fp_t  fmul_y;
  logic fmul_overflow;

  czf_fmul u_fmul (
      .clk     (clk),
      .a       (fmul_a),
      .b       (fmul_b),
      .y       (fmul_y),
      .overflow(fmul_overflow)
  );

  fp_t  frecip_a;
  fp_t  frecip_y;
  logic frecip_overflow;

  czf_frecip u_frecip (
      .clk     (clk),
      .a       (frecip_a),
      .y       (frecip_y),
      .overflow(frecip_overflow)
  );

  fp_t  frsqrt_a;
  fp_t  frsqrt_y;
  logic frsqrt_overflow;

  czf_frsqrt u_frsqrt (
      .clk     (clk),
      .a       (frsqrt_a),
      .y       (frsqrt_y),
      .overflow(frsqrt_overflow)
  );

  cfp_t cmul_a;
  cfp_t cmul_b;
  logic cmul_conj_b;
  cfp_t cmul_y;
  logic cmul_overflow;

  czf_cmul u_cmul (
      .clk     (clk),
      .a       (cmul_a),
      .b       (cmul_b),
      .conj_b  (cmul_conj_b),
      .y       (cmul_y),
      .overflow(cmul_overflow)
  );

  cfp_t cdot8_a        [SUM_TERMS];
  cfp_t cdot8_b        [SUM_TERMS];
  logic cdot8_conj_b;
  cfp_t cdot8_y;
  logic cdot8_overflow;

  czf_cdot8 u_cdot8 (
      .clk     (clk),
      .a       (cdot8_a),
      .b       (cdot8_b),
      .conj_b  (cdot8_conj_b),
      .y       (cdot8_y),
      .overflow(cdot8_overflow)
  );

  cfp_t cadd_a;
  cfp_t cadd_b;
  logic cadd_subtract;
  cfp_t cadd_y;
  logic cadd_overflow;

  czf_cadd u_cadd (
      .clk     (clk),
      .a       (cadd_a),
      .b       (cadd_b),
      .subtract(cadd_subtract),
      .y       (cadd_y),
      .overflow(cadd_overflow)
  );

  cfp_t cscale_a;
  fp_t  cscale_r;
  cfp_t cscale_y;
  logic cscale_overflow;

  czf_cscale u_cscale (
      .clk     (clk),
      .a       (cscale_a),
      .r       (cscale_r),
      .y       (cscale_y),
      .overflow(cscale_overflow)
  );

  fp_t  fsum8_x        [SUM_TERMS];
  fp_t  fsum8_y;
  logic fsum8_overflow;

  czf_fsum8 u_fsum8 (
      .clk     (clk),
      .x       (fsum8_x),
      .y       (fsum8_y),
      .overflow(fsum8_overflow)
  );

  // VECTOR FILES
  string vector_dir;

  function automatic token_t field(unit_e unit, int index, int position);
    return vectors[unit][index*unit_tokens[unit]+position];
  endfunction

  // Returns 0 when the file cannot be opened or ends inside a vector.
  function automatic bit load(unit_e unit);
    string path;
    int fd;
    int status;
    token_t token;

    path = {vector_dir, "/", unit_name[unit], ".txt"};
    fd   = $fopen(path, "r");
    if (fd == 0) return 1'b0;
    forever begin
      status = $fscanf(fd, "%h", token);
      if (status != 1) break;
      vectors[unit].push_back(token);
    end
    $fclose(fd);
    unit_vectors[unit] = vectors[unit].size() / unit_tokens[unit];
    return vectors[unit].size() % unit_tokens[unit] == 0;
  endfunction

  // Complex add lines are built from two adder lines, the real part from line i and the
  // imaginary part from line i + 1. Odd lines subtract b with its sign bit flipped here, which
  // gives the same exact sum, so every expected value is still the model's.
  task automatic derive_cadd();
    int pairs = unit_vectors[UNIT_FADD] / 2;
    for (int i = 0; i < pairs; i++) begin
      fp_t re_a = fp_t'(field(UNIT_FADD, 2 * i, 0));
      fp_t re_b = fp_t'(field(UNIT_FADD, 2 * i, 1));
      fp_t im_a = fp_t'(field(UNIT_FADD, 2 * i + 1, 0));
      fp_t im_b = fp_t'(field(UNIT_FADD, 2 * i + 1, 1));
      fp_t re_y = fp_t'(field(UNIT_FADD, 2 * i, 2));
      fp_t im_y = fp_t'(field(UNIT_FADD, 2 * i + 1, 2));
      bit  subtract = i[0];
      if (subtract) begin
        re_b[SIGN_BIT] = ~re_b[SIGN_BIT];
        im_b[SIGN_BIT] = ~im_b[SIGN_BIT];
      end
      vectors[UNIT_CADD].push_back(token_t'({im_a, re_a}));
      vectors[UNIT_CADD].push_back(token_t'({im_b, re_b}));
      vectors[UNIT_CADD].push_back(token_t'(subtract));
      vectors[UNIT_CADD].push_back(token_t'({im_y, re_y}));
      vectors[UNIT_CADD].push_back(field(UNIT_FADD, 2 * i, 3) | field(UNIT_FADD, 2 * i + 1, 3));
    end
    unit_vectors[UNIT_CADD] = pairs;
  endtask

  // Scaling lines repeat one multiplier line in both parts, so both products are the model's.
  task automatic derive_cscale();
    for (int i = 0; i < unit_vectors[UNIT_FMUL]; i++) begin
      fp_t a = fp_t'(field(UNIT_FMUL, i, 0));
      fp_t y = fp_t'(field(UNIT_FMUL, i, 2));
      vectors[UNIT_CSCALE].push_back(token_t'({a, a}));
      vectors[UNIT_CSCALE].push_back(field(UNIT_FMUL, i, 1));
      vectors[UNIT_CSCALE].push_back(token_t'({y, y}));
      vectors[UNIT_CSCALE].push_back(field(UNIT_FMUL, i, 3));
    end
    unit_vectors[UNIT_CSCALE] = unit_vectors[UNIT_FMUL];
  endtask

  // DRIVE
  task automatic drive(int index);
    if (index < unit_vectors[UNIT_FADD]) begin
      fadd_a <= fp_t'(field(UNIT_FADD, index, 0));
      fadd_b <= fp_t'(field(UNIT_FADD, index, 1));
    end
    if (index < unit_vectors[UNIT_FMUL]) begin
      fmul_a <= fp_t'(field(UNIT_FMUL, index, 0));
      fmul_b <= fp_t'(field(UNIT_FMUL, index, 1));
    end
    if (index < unit_vectors[UNIT_FRECIP]) frecip_a <= fp_t'(field(UNIT_FRECIP, index, 0));
    if (index < unit_vectors[UNIT_FRSQRT]) frsqrt_a <= fp_t'(field(UNIT_FRSQRT, index, 0));
    if (index < unit_vectors[UNIT_CMUL]) begin
      cmul_a <= cfp_t'(field(UNIT_CMUL, index, 0));
      cmul_b <= cfp_t'(field(UNIT_CMUL, index, 1));
      cmul_conj_b <= field(UNIT_CMUL, index, 2) [0];
    end
    if (index < unit_vectors[UNIT_CDOT8]) begin
      for (int k = 0; k < SUM_TERMS; k++) begin
        cdot8_a[k] <= cfp_t'(field(UNIT_CDOT8, index, k));
        cdot8_b[k] <= cfp_t'(field(UNIT_CDOT8, index, SUM_TERMS + k));
      end
      cdot8_conj_b <= field(UNIT_CDOT8, index, 2 * SUM_TERMS) [0];
    end
    if (index < unit_vectors[UNIT_CADD]) begin
      cadd_a <= cfp_t'(field(UNIT_CADD, index, 0));
      cadd_b <= cfp_t'(field(UNIT_CADD, index, 1));
      cadd_subtract <= field(UNIT_CADD, index, 2) [0];
    end
    if (index < unit_vectors[UNIT_CSCALE]) begin
      cscale_a <= cfp_t'(field(UNIT_CSCALE, index, 0));
      cscale_r <= fp_t'(field(UNIT_CSCALE, index, 1));
    end
    if (index < unit_vectors[UNIT_FSUM8]) begin
      for (int k = 0; k < SUM_TERMS; k++) begin
        fsum8_x[k] <= fp_t'(field(UNIT_FSUM8, index, k));
      end
    end
  endtask

  // CHECK
  task automatic compare(unit_e unit, int index, token_t y, logic overflow);
    int tokens = unit_tokens[unit];
    token_t expected_y = field(unit, index, tokens - 2);
    logic expected_overflow = field(unit, index, tokens - 1) [0];
    if (y === expected_y && overflow === expected_overflow) begin
      unit_passed[unit]++;
    end else begin
      unit_failed[unit]++;
      if (unit_failed[unit] <= SHOW_LIMIT) begin
        $display("MISMATCH %s vector %0d: y %h overflow %b, expected %h %b", unit_name[unit],
                 index, y, overflow, expected_y, expected_overflow);
      end
    end
  endtask

  function automatic bit due(unit_e unit, int index);
    return index >= 0 && index < unit_vectors[unit];
  endfunction

  task automatic check(int now);
    if (due(UNIT_FADD, now - FADD_LAT)) begin
      compare(UNIT_FADD, now - FADD_LAT, token_t'(fadd_y), fadd_overflow);
    end
    if (due(UNIT_FMUL, now - FMUL_LAT)) begin
      compare(UNIT_FMUL, now - FMUL_LAT, token_t'(fmul_y), fmul_overflow);
    end
    if (due(UNIT_FRECIP, now - FRECIP_LAT)) begin
      compare(UNIT_FRECIP, now - FRECIP_LAT, token_t'(frecip_y), frecip_overflow);
    end
    if (due(UNIT_FRSQRT, now - FRSQRT_LAT)) begin
      compare(UNIT_FRSQRT, now - FRSQRT_LAT, token_t'(frsqrt_y), frsqrt_overflow);
    end
    if (due(UNIT_CMUL, now - CMUL_LAT)) begin
      compare(UNIT_CMUL, now - CMUL_LAT, token_t'(cmul_y), cmul_overflow);
    end
    if (due(UNIT_CDOT8, now - DOT8_LAT)) begin
      compare(UNIT_CDOT8, now - DOT8_LAT, token_t'(cdot8_y), cdot8_overflow);
    end
    if (due(UNIT_CADD, now - FADD_LAT)) begin
      compare(UNIT_CADD, now - FADD_LAT, token_t'(cadd_y), cadd_overflow);
    end
    if (due(UNIT_CSCALE, now - FMUL_LAT)) begin
      compare(UNIT_CSCALE, now - FMUL_LAT, token_t'(cscale_y), cscale_overflow);
    end
    if (due(UNIT_FSUM8, now - 3 * FADD_LAT)) begin
      compare(UNIT_FSUM8, now - 3 * FADD_LAT, token_t'(fsum8_y), fsum8_overflow);
    end
  endtask

  // SEQUENCE
  int last_cycle;
  int load_failed;

  initial begin
    load_failed = 0;
    if (!$value$plusargs("VECTORS=%s", vector_dir)) vector_dir = "build/arith/vectors";

    // The model writes the first six files. The other three are optional, and when they are
    // missing the complex add and scale lines are built from adder and multiplier lines, and
    // czf_fsum8 is covered inside czf_cdot8 only.
    for (int unit = 0; unit <= int'(UNIT_CDOT8); unit++) begin
      if (!load(unit_e'(unit)) || unit_vectors[unit] == 0) begin
        $display("ERROR no usable vectors in %s/%s.txt", vector_dir, unit_name[unit]);
        load_failed++;
      end
    end
    if (!load(UNIT_CADD)) derive_cadd();
    if (!load(UNIT_CSCALE)) derive_cscale();
    if (!load(UNIT_FSUM8)) begin
      $display("NOTE %s/fsum8.txt not found, czf_fsum8 is checked through czf_cdot8", vector_dir);
    end

    last_cycle = 0;
    for (int unit = 0; unit < UNIT_COUNT; unit++) begin
      if (unit_vectors[unit] + unit_latency[unit] > last_cycle) begin
        last_cycle = unit_vectors[unit] + unit_latency[unit];
      end
    end
  end

  // Operands change on the falling edge, one vector a cycle, and results are sampled there too.
  always @(negedge clk) begin
    check(cycle);
    drive(cycle);
    cycle <= cycle + 1;
    if (cycle > last_cycle) finish();
  end

  task automatic finish();
    int passed = 0;
    int failed = load_failed;
    for (int unit = 0; unit < UNIT_COUNT; unit++) begin
      $display("%s: %0d vectors, %0d mismatches", unit_name[unit], unit_vectors[unit],
               unit_failed[unit]);
      passed += unit_passed[unit];
      failed += unit_failed[unit];
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "float unit test failed");
    $finish;
  endtask

endmodule
