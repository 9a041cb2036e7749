// Per-row lambda of the running job, converted from the users' SNR codes in the header step.
module czf_gram_lambda
  import czf_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    // Job
    input  logic                                start,
    input  logic                                flush,
    input  logic [COUNT8_W-1:0]                 job_k,
    input  logic                                job_mmse,
    input  logic                                job_su,
    input  fp_t                                 job_lambda,
    input  logic                                job_done,    // the job's last word write
    // Header step, one user a cycle
    input  logic                                snr_valid,
    input  logic [STREAM_W-1:0]                 snr_row,
    input  logic [         2:0]                 snr_count,
    input  logic [  MAX_NC-1:0][SNR_CODE_W-1:0] snr_code,
    // Lambda register
    output fp_t  [ NSTREAM-1:0]                 lambda,
    output logic                                valid,
    output logic                                overflow
);

  localparam int OFFSET_W = STREAM_W + 1;

  // CODES BY ROW
  // A user's item covers rows row to row + count - 1, so each row picks its code by its offset
  // from the item's first row.
  logic [SNR_CODE_W-1:0] code    [NSTREAM];
  logic [   NSTREAM-1:0] held;
  logic [   NSTREAM-1:0] covered;
  logic [  OFFSET_W-1:0] offset  [NSTREAM];

  always_comb begin
    for (int r = 0; r < NSTREAM; r++) begin
      offset[r]  = OFFSET_W'(r) - OFFSET_W'(snr_row);
      covered[r] = snr_valid && !offset[r][OFFSET_W-1] && offset[r] < OFFSET_W'(snr_count);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) held <= '0;
    else held <= held | covered;
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < NSTREAM; r++) begin
      if (covered[r]) code[r] <= snr_code[offset[r][$clog2(MAX_NC)-1:0]];
    end
  end

  // ROW WALK
  // Rows are converted in order, each as soon as its code is held, and the walk stops after
  // row K-1.
  logic                walking;
  logic [STREAM_W-1:0] walk_row;
  logic                walk_last;
  logic                issue;

  assign walk_last = COUNT8_W'(walk_row) == job_k - COUNT8_W'(1);
  assign issue     = walking && held[walk_row];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      walking  <= 1'b0;
      walk_row <= '0;
    end else if (start) begin
      walking  <= 1'b1;
      walk_row <= '0;
    end else if (issue) begin
      walking  <= !walk_last;
      walk_row <= walk_row + STREAM_W'(1);
    end
  end

  // TABLE
  fp_t                 table_value;
  fp_t                 scale;
  logic                scale_valid;
  logic [STREAM_W-1:0] scale_row;
  logic                scale_last;

  czf_snr_rom u_table (
      .code(code[walk_row]),
      .data(table_value)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) scale_valid <= 1'b0;
    else scale_valid <= issue;
  end

  always_ff @(posedge clk) begin
    scale      <= table_value;
    scale_row  <= walk_row;
    scale_last <= walk_last;
  end

  // CONVERSION
  // A job that is not MMSE, or is SU, takes JOB_LAMBDA itself in every row. It still runs through
  // the multiplier's cycles, so both modes load the register at the same time.
  logic                convert;
  fp_t                 product;
  logic                product_overflow;
  logic [FMUL_LAT-1:0] product_valid;
  logic [STREAM_W-1:0] product_row;
  logic                product_last;

  assign convert = job_mmse && !job_su;

  czf_fmul u_scale (
      .clk     (clk),
      .a       (job_lambda),
      .b       (scale),
      .y       (product),
      .overflow(product_overflow)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush) product_valid <= '0;
    else product_valid <= {product_valid[FMUL_LAT-2:0], scale_valid};
  end

  czf_arith_delay #(
      .WIDTH(STREAM_W + 1),
      .DEPTH(FMUL_LAT)
  ) u_product_side (
      .clk(clk),
      .d  ({scale_row, scale_last}),
      .q  ({product_row, product_last})
  );

  // LAMBDA REGISTER
  logic write;

  assign write = product_valid[FMUL_LAT-1];

  always_ff @(posedge clk) begin
    if (write) lambda[product_row] <= convert ? product : job_lambda;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start || flush || job_done) valid <= 1'b0;
    else if (write && product_last) valid <= 1'b1;
  end

  assign overflow = write && convert && product_overflow;

endmodule
