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

  // H skew buffer: a slot of eight streams of NBEAT rows for each of the last 16 groups
  localparam int HBUF_GROUP_W = 4;
  localparam int HBUF_DEPTH = (2 ** HBUF_GROUP_W) * NSTREAM * NBEAT;
  localparam int HROW_W = $bits(cfp_t) * NLANE;

  // Output delay ring, which puts the last entry of every group at a fixed time
  localparam int RING_W = 7;
  localparam int RING_DEPTH = 2 ** RING_W;
  localparam int MAX_ENTRIES = NSTREAM * (NSTREAM + 1) / 2;
  localparam int RING_SPAN = MAX_ENTRIES + 1;  // read distance of the last entry at K = 8 is 1

  // Entry pipeline: the dot product and the lambda add, with the beat sum between at F = 16
  localparam int SUM_LAT = DOT8_LAT + FADD_LAT;
  localparam int WIDE_SUM_LAT = DOT8_LAT + 2 * FADD_LAT;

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
  // Row k of H is the conjugate of stream k's column, with antennas at and above Nt zeroed. At
  // F = 16 a row is two beats, compact antennas 0 to 7 and 8 to 15. The passes of a selection job
  // send their columns and SNR codes to czf_sel only, so no G entry, no lambda and no weight
  // follows from them.
  logic                 sel_pass;
  logic                 wide;
  logic                 row_valid;
  logic                 row_last;
  logic  [STREAM_W-1:0] row_stream;
  logic                 row_beat;
  logic  [ GROUP_W-1:0] row_grp;
  logic                 row_grp_first;
  logic                 row_grp_last;
  hrow_t                row_data;

  assign sel_pass = cfg.job.sel;
  assign wide     = cfg.job.wide;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush) row_valid <= 1'b0;
    else row_valid <= vcol.valid && !sel_pass;
  end

  always_ff @(posedge clk) begin
    row_last      <= vcol.last;
    row_stream    <= vcol.stream;
    row_beat      <= vcol.beat;
    row_grp       <= vcol.grp;
    row_grp_first <= vcol.grp_first;
    row_grp_last  <= vcol.grp_last;
    for (int a = 0; a < NLANE; a++) begin
      if (ANT_COUNT_W'({vcol.beat, LANE_W'(a)}) < cfg.job.nt) begin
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
      .raddr({read_grp[HBUF_GROUP_W-1:0], hrow.rd_row, hrow.rd_beat}),
      .rdata(hbuf_rdata),
      .we   (row_valid),
      .waddr({row_grp[HBUF_GROUP_W-1:0], row_stream, row_beat}),
      .wdata(row_data)
  );

  always_ff @(posedge clk) begin
    hrow.rd_data <= hbuf_rdata;
  end

  // The current group's rows again, for the dot products, in one array a beat so that each stays
  // small enough for flops. A column arrives at most every F cycles, so a row is overwritten by
  // the next group only after its last read here.
  logic                 read_en;
  logic  [STREAM_W-1:0] read_row;
  logic                 read_beat;
  logic                 rdata_beat;
  hrow_t                beat_rdata  [NBEAT];
  hrow_t                local_rdata;

  for (genvar b = 0; b < NBEAT; b++) begin : g_rows
    czf_ram_1r1w #(
        .DEPTH(NSTREAM),
        .WIDTH(HROW_W)
    ) u_rows (
        .clk  (clk),
        .rst_n(rst_n),
        .re   (read_en && read_beat == 1'(b)),
        .raddr(read_row),
        .rdata(beat_rdata[b]),
        .we   (row_valid && row_beat == 1'(b)),
        .waddr(row_stream),
        .wdata(row_data)
    );
  end

  assign local_rdata = beat_rdata[rdata_beat];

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
  // Entries leave in row-major order of the upper triangle once the group's last row is in. An
  // entry takes one cycle at F = 8, and two at F = 16, beat 0 of row c first.
  logic                computing;
  logic [STREAM_W-1:0] entry_row;
  logic [STREAM_W-1:0] entry_col;
  logic                entry_beat;
  logic                entry_done;  // last beat of the entry
  logic [STREAM_W-1:0] last_stream;
  logic                row_end;
  logic                group_end;
  logic [ GROUP_W-1:0] group_grp;
  logic                group_grp_first;
  logic                group_grp_last;

  assign last_stream = STREAM_W'(cfg.job.k - COUNT8_W'(1));
  assign row_end     = entry_col == last_stream;
  assign group_end   = row_end && entry_row == last_stream;
  assign entry_done  = !wide || entry_beat;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush) begin
      computing  <= 1'b0;
      entry_row  <= '0;
      entry_col  <= '0;
      entry_beat <= 1'b0;
    end else if (row_valid && row_last) begin
      computing  <= 1'b1;
      entry_row  <= '0;
      entry_col  <= '0;
      entry_beat <= 1'b0;
    end else if (computing) begin
      if (!entry_done) begin
        entry_beat <= 1'b1;
      end else if (group_end) begin
        computing  <= 1'b0;
        entry_beat <= 1'b0;
      end else if (row_end) begin
        entry_row  <= entry_row + STREAM_W'(1);
        entry_col  <= entry_row + STREAM_W'(1);
        entry_beat <= 1'b0;
      end else begin
        entry_col  <= entry_col + STREAM_W'(1);
        entry_beat <= 1'b0;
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

  assign read_en   = computing;
  assign read_row  = entry_col;
  assign read_beat = entry_beat;

  entry_tag_t read_tag;
  logic       read_valid;
  logic       read_done;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush) read_valid <= 1'b0;
    else read_valid <= computing;
  end

  always_ff @(posedge clk) begin
    read_done          <= entry_done;
    rdata_beat         <= entry_beat;
    read_tag.grp       <= group_grp;
    read_tag.grp_first <= group_grp_first;
    read_tag.grp_last  <= group_grp_last;
    read_tag.row       <= entry_row;
    read_tag.col       <= entry_col;
    read_tag.last      <= group_end;
  end

  // OPERANDS
  // Row r is kept in a register, one for each beat, from its diagonal entry on, since its slot
  // may be rewritten. Row c is conjugated before its register rather than inside czf_cdot8, which
  // keeps the negation off the multiplier inputs and gives the same bits.
  logic       diagonal;
  hrow_t      pivot_row  [NBEAT];
  hrow_t      left_row;
  cfp_t       left       [NLANE];
  cfp_t       right      [NLANE];
  cfp_t       column     [NLANE];
  logic       dot_valid;
  logic       dot_last;
  entry_tag_t dot_tag;
  fp_t        dot_addend;

  assign diagonal = read_tag.row == read_tag.col;
  assign left_row = diagonal ? local_rdata : pivot_row[rdata_beat];

  always_comb begin
    for (int a = 0; a < NLANE; a++) begin
      column[a] = local_rdata[a];
      column[a].im = fp_neg(column[a].im);
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid && diagonal) pivot_row[rdata_beat] <= local_rdata;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush) begin
      dot_valid <= 1'b0;
      dot_last  <= 1'b0;
    end else begin
      dot_valid <= read_valid;
      dot_last  <= read_valid && read_done;
    end
  end

  always_ff @(posedge clk) begin
    for (int a = 0; a < NLANE; a++) begin
      left[a]  <= left_row[a];
      right[a] <= column[a];
    end
    dot_tag    <= read_tag;
    dot_addend <= diagonal ? lambda.lambda[read_tag.row] : FP_ZERO;
  end

  // DOT PRODUCT, BEAT SUM AND LAMBDA
  // At F = 16 the trees of beats 0 and 1 leave czf_cdot8 on consecutive cycles and one complex
  // add joins them before the lambda add. Off the diagonal the lambda adder adds +0, which returns
  // the sum unchanged.
  cfp_t       dot;
  logic       dot_overflow;
  fp_t        late_addend;
  entry_tag_t late_tag;
  cfp_t       beat_held;
  cfp_t       beat_sum;
  logic       beat_overflow;
  fp_t        beat_addend;
  entry_tag_t beat_tag;
  fp_t        sum_re;
  fp_t        sum_addend;
  fp_t        sum_im;
  entry_tag_t sum_tag;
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

  always_ff @(posedge clk) begin
    beat_held <= dot;
  end

  czf_cadd u_beats (
      .clk     (clk),
      .a       (beat_held),
      .b       (dot),
      .subtract(1'b0),
      .y       (beat_sum),
      .overflow(beat_overflow)
  );

  czf_arith_delay #(
      .WIDTH($bits(fp_t) + $bits(entry_tag_t)),
      .DEPTH(FADD_LAT)
  ) u_beat_side (
      .clk(clk),
      .d  ({late_addend, late_tag}),
      .q  ({beat_addend, beat_tag})
  );

  assign sum_re     = wide ? beat_sum.re : dot.re;
  assign sum_im     = wide ? beat_sum.im : dot.im;
  assign sum_addend = wide ? beat_addend : late_addend;
  assign sum_tag    = wide ? beat_tag : late_tag;

  czf_fadd u_lambda (
      .clk     (clk),
      .a       (sum_re),
      .b       (sum_addend),
      .y       (entry.re),
      .overflow(sum_overflow)
  );

  czf_arith_delay #(
      .WIDTH($bits(fp_t) + $bits(entry_tag_t)),
      .DEPTH(FADD_LAT)
  ) u_sum_side (
      .clk(clk),
      .d  ({sum_im, sum_tag}),
      .q  ({late_im, entry_tag})
  );

  assign entry.im = late_im;

  // Every beat's tree counts for the overflow, and only an entry's last beat makes an entry.
  logic [    DOT8_LAT-1:0] dot_pipe;
  logic [WIDE_SUM_LAT-1:0] entry_pipe;
  logic                    dot_done;
  logic                    beat_done;
  logic                    entry_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || cfg.flush) begin
      dot_pipe   <= '0;
      entry_pipe <= '0;
    end else begin
      dot_pipe   <= {dot_pipe[DOT8_LAT-2:0], dot_valid};
      entry_pipe <= {entry_pipe[WIDE_SUM_LAT-2:0], dot_last};
    end
  end

  assign dot_done    = dot_pipe[DOT8_LAT-1];
  assign beat_done   = wide && entry_pipe[SUM_LAT-1];
  assign entry_valid = wide ? entry_pipe[WIDE_SUM_LAT-1] : entry_pipe[SUM_LAT-1];

  // OUTPUT DELAY RING
  // The ring is written every cycle and read a fixed distance behind, so each entry is delayed
  // by RING_SPAN - K(K+1)/2 cycles and the group's last entry always leaves at the same time.
  // At F = 16 the entries come two cycles apart and the distance is 2(RING_SPAN - K(K+1)/2) - 1,
  // which again puts the last entry at one time for every K.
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
    else if (wide) ring_distance <= (ring_delay(cfg.job.k) << 1) - RING_W'(1);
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
    end else if ((((dot_done && dot_overflow) || (beat_done && beat_overflow) ||
                   (entry_valid && sum_overflow)) && !cfg.job.su) || lambda_overflow) begin
      cfg.gram_overflow <= 1'b1;
    end
  end

endmodule
