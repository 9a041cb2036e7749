// Stacks the users' V^H into H, forms the upper triangle of G = HH^H + diag(lambda) and keeps H for czf_wprod.
module czf_gram
  import czf_pkg::*;
  import czf_fp_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          czf_jobcfg_if.gram cfg,
          czf_vcol_if.gram   vcol,
          czf_gmat_if.gram   gmat,
          czf_hrow_if.gram   hrow,
          czf_snr_if.gram    snr,
          czf_lambda_if.gram lambda,
          czf_wwrite_if.mon  wwrite
);

  // H skew buffer: a slot of eight rows for each of the last 16 groups
  localparam int HBUF_GROUP_W = 4;
  localparam int HBUF_DEPTH = (2 ** HBUF_GROUP_W) * NSTREAM;
  localparam int HROW_W = $bits(cfp_t) * NLANE;

  // Output delay ring, which puts the last entry of every group at a fixed time
  localparam int RING_W = 6;
  localparam int RING_DEPTH = 2 ** RING_W;
  localparam int MAX_ENTRIES = NSTREAM * (NSTREAM + 1) / 2;
  localparam int RING_SPAN = MAX_ENTRIES + 1;  // read distance of the last entry at K = 8 is 1

  typedef logic [NLANE-1:0][$bits(cfp_t)-1:0] hrow_t;

  typedef struct packed {
    logic [GROUP_W-1:0]  grp;
    logic                grp_first;
    logic                grp_last;
    logic [STREAM_W-1:0] row;
    logic [STREAM_W-1:0] col;
    logic                last;
  } entry_tag_t;

  typedef struct packed {
    logic       valid;
    entry_tag_t tag;
    cfp_t       data;
  } ring_entry_t;

  function automatic logic [RING_W-1:0] ring_delay(input logic [COUNT8_W-1:0] k);
    unique case (k)
      4'd1: return RING_W'(RING_SPAN - 1);
      4'd2: return RING_W'(RING_SPAN - 3);
      4'd3: return RING_W'(RING_SPAN - 6);
      4'd4: return RING_W'(RING_SPAN - 10);
      4'd5: return RING_W'(RING_SPAN - 15);
      4'd6: return RING_W'(RING_SPAN - 21);
      4'd7: return RING_W'(RING_SPAN - 28);
      default: return RING_W'(RING_SPAN - 36);
    endcase
  endfunction

  // H ROWS
  // Row k of H is the conjugate of stream k's column, with antennas at and above Nt zeroed. The
  // passes of a selection job send their columns and SNR codes to czf_sel only, so no G entry, no
  // lambda and no weight follows from them.
  logic                 sel_pass;
  logic                 row_valid;
  logic                 row_last;
  logic  [STREAM_W-1:0] row_stream;
  logic  [ GROUP_W-1:0] row_grp;
  logic                 row_grp_first;
  logic                 row_grp_last;
  hrow_t                row_data;

  assign sel_pass = cfg.job.sel;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush) row_valid <= 1'b0;
    else row_valid <= vcol.valid && !sel_pass;
  end

  always_ff @(posedge clk) begin
    row_last      <= vcol.last;
    row_stream    <= vcol.stream;
    row_grp       <= vcol.grp;
    row_grp_first <= vcol.grp_first;
    row_grp_last  <= vcol.grp_last;
    for (int a = 0; a < NLANE; a++) begin
      if (ANT_COUNT_W'(a) < cfg.job.nt) begin
        row_data[a] <= {fp_neg(vcol.data[a].im), vcol.data[a].re};
      end else begin
        row_data[a] <= '0;
      end
    end
  end

  hrow_t               hbuf_rdata;

  // Only the low group bits address the buffer, and the user tag and first flag of a column are
  // for the checker, so the rest of these inputs is left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic  [GROUP_W-1:0] read_grp;
  logic  [ USER_W-1:0] column_user;
  logic                column_first;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_grp     = hrow.rd_grp;
  assign column_user  = vcol.user;
  assign column_first = vcol.first;

  czf_ram_1r1w #(
      .DEPTH(HBUF_DEPTH),
      .WIDTH(HROW_W)
  ) u_hbuf (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (hrow.rd_en),
      .raddr({read_grp[HBUF_GROUP_W-1:0], hrow.rd_row}),
      .rdata(hbuf_rdata),
      .we   (row_valid),
      .waddr({row_grp[HBUF_GROUP_W-1:0], row_stream}),
      .wdata(row_data)
  );

  always_ff @(posedge clk) begin
    hrow.rd_data <= hbuf_rdata;
  end

  // The current group's rows again, for the dot products. A column arrives at most every eight
  // cycles, so a row is overwritten by the next group only after its last read here.
  logic                 read_en;
  logic  [STREAM_W-1:0] read_row;
  hrow_t                local_rdata;

  czf_ram_1r1w #(
      .DEPTH(NSTREAM),
      .WIDTH(HROW_W)
  ) u_rows (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (read_en),
      .raddr(read_row),
      .rdata(local_rdata),
      .we   (row_valid),
      .waddr(row_stream),
      .wdata(row_data)
  );

  // ROW LAMBDA
  logic lambda_overflow;

  czf_gram_lambda u_row_lambda (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (cfg.start),
      .flush     (cfg.flush),
      .job_k     (cfg.job.k),
      .job_mmse  (cfg.job.mmse),
      .job_su    (cfg.job.su),
      .job_lambda(cfg.job.lambda),
      .job_done  (wwrite.valid && wwrite.last),
      .snr_valid (snr.valid && !sel_pass),
      .snr_row   (snr.row),
      .snr_count (snr.count),
      .snr_code  (snr.code),
      .lambda    (lambda.lambda),
      .valid     (lambda.valid),
      .overflow  (lambda_overflow)
  );

  // ENTRY SEQUENCE
  // Entries leave in row-major order of the upper triangle, one a cycle, once the group's last
  // row is in.
  logic                computing;
  logic [STREAM_W-1:0] entry_row;
  logic [STREAM_W-1:0] entry_col;
  logic [STREAM_W-1:0] last_stream;
  logic                row_end;
  logic                group_end;
  logic [ GROUP_W-1:0] group_grp;
  logic                group_grp_first;
  logic                group_grp_last;

  assign last_stream = STREAM_W'(cfg.job.k - COUNT8_W'(1));
  assign row_end     = entry_col == last_stream;
  assign group_end   = row_end && entry_row == last_stream;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush) begin
      computing <= 1'b0;
      entry_row <= '0;
      entry_col <= '0;
    end else if (row_valid && row_last) begin
      computing <= 1'b1;
      entry_row <= '0;
      entry_col <= '0;
    end else if (computing) begin
      if (group_end) begin
        computing <= 1'b0;
      end else if (row_end) begin
        entry_row <= entry_row + STREAM_W'(1);
        entry_col <= entry_row + STREAM_W'(1);
      end else begin
        entry_col <= entry_col + STREAM_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_valid && row_last) begin
      group_grp       <= row_grp;
      group_grp_first <= row_grp_first;
      group_grp_last  <= row_grp_last;
    end
  end

  assign read_en  = computing;
  assign read_row = entry_col;

  entry_tag_t read_tag;
  logic       read_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush) read_valid <= 1'b0;
    else read_valid <= computing;
  end

  always_ff @(posedge clk) begin
    read_tag.grp       <= group_grp;
    read_tag.grp_first <= group_grp_first;
    read_tag.grp_last  <= group_grp_last;
    read_tag.row       <= entry_row;
    read_tag.col       <= entry_col;
    read_tag.last      <= group_end;
  end

  // OPERANDS
  // Row r is kept in a register from its diagonal entry on, since its slot may be rewritten.
  // Row c is conjugated before its register rather than inside czf_cdot8, which keeps the
  // negation off the multiplier inputs and gives the same bits.
  logic       diagonal;
  hrow_t      pivot_row;
  hrow_t      left_row;
  cfp_t       left       [NLANE];
  cfp_t       right      [NLANE];
  cfp_t       column     [NLANE];
  logic       dot_valid;
  entry_tag_t dot_tag;
  fp_t        dot_addend;

  assign diagonal = read_tag.row == read_tag.col;
  assign left_row = diagonal ? local_rdata : pivot_row;

  always_comb begin
    for (int a = 0; a < NLANE; a++) begin
      column[a] = local_rdata[a];
      column[a].im = fp_neg(column[a].im);
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid && diagonal) pivot_row <= local_rdata;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush) dot_valid <= 1'b0;
    else dot_valid <= read_valid;
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < NLANE; a++) begin
      left[a]  <= left_row[a];
      right[a] <= column[a];
    end
    dot_tag    <= read_tag;
    dot_addend <= diagonal ? lambda.lambda[read_tag.row] : FP_ZERO;
  end

  // DOT PRODUCT AND LAMBDA
  // Off the diagonal the adder adds +0, which returns the dot product unchanged.
  cfp_t       dot;
  logic       dot_overflow;
  fp_t        late_addend;
  entry_tag_t late_tag;
  fp_t        late_im;
  cfp_t       entry;
  entry_tag_t entry_tag;
  logic       sum_overflow;

  czf_cdot8 u_dot (
      .clk     (clk),
      .a       (left),
      .b       (right),
      .conj_b  (1'b0),
      .y       (dot),
      .overflow(dot_overflow)
  );

  czf_arith_delay #(
      .WIDTH($bits(fp_t) + $bits(entry_tag_t)),
      .DEPTH(DOT8_LAT)
  ) u_dot_side (
      .clk(clk),
      .d  ({dot_addend, dot_tag}),
      .q  ({late_addend, late_tag})
  );

  czf_fadd u_lambda (
      .clk     (clk),
      .a       (dot.re),
      .b       (late_addend),
      .y       (entry.re),
      .overflow(sum_overflow)
  );

  czf_arith_delay #(
      .WIDTH($bits(fp_t) + $bits(entry_tag_t)),
      .DEPTH(FADD_LAT)
  ) u_sum_side (
      .clk(clk),
      .d  ({dot.im, late_tag}),
      .q  ({late_im, entry_tag})
  );

  assign entry.im = late_im;

  logic [DOT8_LAT+FADD_LAT-1:0] valid_pipe;
  logic                         dot_done;
  logic                         entry_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush) valid_pipe <= '0;
    else valid_pipe <= {valid_pipe[DOT8_LAT+FADD_LAT-2:0], dot_valid};
  end

  assign dot_done    = valid_pipe[DOT8_LAT-1];
  assign entry_valid = valid_pipe[DOT8_LAT+FADD_LAT-1];

  // OUTPUT DELAY RING
  // The ring is written every cycle and read a fixed distance behind, so each entry is delayed
  // by RING_SPAN - K(K+1)/2 cycles and the group's last entry always leaves at the same time.
  // Entries left in the ring by a reset or a flush are held back until all have been rewritten.
  logic        [RING_W-1:0] ring_write;
  logic        [RING_W-1:0] ring_read;
  logic        [RING_W-1:0] ring_distance;
  logic        [RING_W-1:0] hold;
  ring_entry_t              ring_wdata;
  ring_entry_t              ring_rdata;

  logic                     ring_on;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_on    <= 1'b0;
      ring_write <= '0;
    end else begin
      ring_on    <= 1'b1;
      ring_write <= ring_write + RING_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush) hold <= RING_W'(RING_DEPTH - 1);
    else if (hold != '0) hold <= hold - RING_W'(1);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) ring_distance <= ring_delay('0);
    else ring_distance <= ring_delay(cfg.job.k);
  end

  assign ring_read  = ring_write - ring_distance;
  assign ring_wdata = '{valid: entry_valid, tag: entry_tag, data: entry};

  czf_ram_1r1w #(
      .DEPTH(RING_DEPTH),
      .WIDTH($bits(ring_entry_t))
  ) u_ring (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (ring_on),
      .raddr(ring_read),
      .rdata(ring_rdata),
      .we   (ring_on),
      .waddr(ring_write),
      .wdata(ring_wdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush) gmat.valid <= 1'b0;
    else gmat.valid <= ring_rdata.valid && hold == '0;
  end

  always_ff @(posedge clk) begin
    gmat.grp       <= ring_rdata.tag.grp;
    gmat.grp_first <= ring_rdata.tag.grp_first;
    gmat.grp_last  <= ring_rdata.tag.grp_last;
    gmat.row       <= ring_rdata.tag.row;
    gmat.col       <= ring_rdata.tag.col;
    gmat.last      <= ring_rdata.tag.last;
    gmat.data      <= ring_rdata.data;
  end

  // FLOAT OVERFLOW
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start) begin
      cfg.gram_overflow <= 1'b0;
    end else if ((((dot_done && dot_overflow) || (entry_valid && sum_overflow)) && !cfg.job.su) ||
                 lambda_overflow) begin
      cfg.gram_overflow <= 1'b1;
    end
  end

endmodule
