// Weight product W = H^H X with one residual correction, normalization and word assembly.
module czf_wprod
  import czf_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          czf_jobcfg_if.wprod cfg,
          czf_ginv_if.wprod   ginv,
          czf_hrow_if.wprod   hrow,
          czf_wwrite_if.wprod wwrite
);

  localparam int STORE_DEPTH = 32;
  localparam int STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam int COLUMN_SLOTS = 4;  // groups in the X and H column stores
  localparam int COLUMN_ADDR = $clog2(COLUMN_SLOTS) + STREAM_W;
  localparam int W_ROW_SLOTS = 8;  // groups in the W row store
  localparam int W_ROW_ADDR = $clog2(W_ROW_SLOTS) + ANT_W;
  localparam int DELAY_DEPTH = 128;
  localparam int RECORDS = 32;
  localparam int RECORD_W = $clog2(RECORDS);
  localparam int TIME_W = 10;

  // Events of a group, in cycles after its row 0 is in the stores, as A + B * P.
  localparam int W_START = 8;
  localparam int RESID_START = 24;  // + P
  localparam int FIX_START = 46;  // + 2P
  localparam int NORM_TAKE = 80;  // + 3P
  localparam int WORD_WRITE = 112;  // + 4P
  localparam int SCALE_DELAY = 44;  // + P, corrected weight to its scaling

  // JOB
  // The job's fields are registered once here, so that no stage starts from the port. They are
  // stable long before a job's first row arrives.
  logic                clear;
  logic [COUNT8_W-1:0] k;
  logic [COUNT8_W-1:0] nt;
  logic [PERIOD_W-1:0] period;
  logic [ NSTREAM-1:0] lane_used;
  logic [    NANT-1:0] row_used;
  fp_t                 lambda;
  fp_t                 gain;
  logic                frobenius;

  assign clear  = cfg.start || cfg.flush;
  assign period = cfg.job.period;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      k         <= '0;
      nt        <= '0;
      frobenius <= 1'b0;
      lane_used <= '0;
      row_used  <= '0;
    end else begin
      k         <= cfg.job.k;
      nt        <= cfg.job.nt;
      frobenius <= cfg.job.frobenius;
      for (int j = 0; j < NSTREAM; j++) lane_used[j] <= COUNT8_W'(j) < cfg.job.k;
      for (int a = 0; a < NANT; a++) row_used[a] <= COUNT8_W'(a) < cfg.job.nt;
    end
  end

  always_ff @(posedge clk) begin
    lambda <= cfg.job.lambda;
    gain   <= cfg.job.gain;
  end

  // Active antenna a drives the a-th set bit of the mask.
  logic   [NANT-1:0][ANT_W-1:0] antenna_next;
  logic   [NANT-1:0][ANT_W-1:0] antenna;
  wword_t                       word_mask_next;
  wword_t                       word_mask;

  always_comb begin
    logic [ANT_W:0] count;
    count = '0;
    antenna_next = '0;
    for (int p = 0; p < NANT; p++) begin
      if (cfg.job.ant_mask[p]) begin
        antenna_next[count[ANT_W-1:0]] = ANT_W'(p);
        count = count + 1'b1;
      end
    end
    for (int p = 0; p < NANT; p++) begin
      for (int c = 0; c < NSTREAM; c++) begin
        word_mask_next[WCOEF_W*(NSTREAM*p+c)+:WCOEF_W] = {WCOEF_W{cfg.job.ant_mask[p] && lane_used[c]}};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      antenna <= '0;
    end else begin
      antenna <= antenna_next;
    end
  end

  always_ff @(posedge clk) begin
    word_mask <= word_mask_next;
  end

  // INPUT
  // X rows wait two cycles for the H rows read with them. A row in a flush cycle is dropped.
  // Rows of the ring stores are written in order, so their write addresses are plain counters
  // that the RAM pins take straight from a flop.
  logic                    row_take;
  logic [             1:0] x_valid;
  logic [    STREAM_W-1:0] x_row      [2];
  logic [             1:0] x_last;
  logic [     GROUP_W-1:0] x_grp      [2];
  logic [             1:0] x_last_grp;
  logic [             1:0] x_identity;
  cfp_t [     NSTREAM-1:0] x_data     [2];
  logic [STORE_ADDR_W-1:0] in_addr;

  assign row_take    = ginv.valid && !cfg.flush;
  assign hrow.rd_en  = row_take;
  assign hrow.rd_grp = ginv.grp;
  assign hrow.rd_row = ginv.row;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      x_valid <= '0;
      in_addr <= '0;
    end else begin
      x_valid <= {x_valid[0], row_take};
      if (x_valid[1]) in_addr <= in_addr + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_row      <= '{default: '0};
      x_last     <= '0;
      x_grp      <= '{default: '0};
      x_last_grp <= '0;
      x_identity <= '0;
    end else begin
      x_row[0]      <= ginv.row;
      x_last[0]     <= ginv.last;
      x_grp[0]      <= ginv.grp;
      x_last_grp[0] <= ginv.grp_last;
      x_identity[0] <= ginv.identity;
      x_row[1]      <= x_row[0];
      x_last[1]     <= x_last[0];
      x_grp[1]      <= x_grp[0];
      x_last_grp[1] <= x_last_grp[0];
      x_identity[1] <= x_identity[0];
    end
  end

  always_ff @(posedge clk) begin
    x_data[0] <= ginv.data;
    x_data[1] <= x_data[0];
  end

  // GROUP RECORDS
  // Each group's events are timed from the cycle its row 0 enters the stores. A record lives
  // until the group's word is written, up to 18 groups at K = 1.
  typedef struct packed {
    logic [TIME_W-1:0]  origin;
    logic [GROUP_W-1:0] grp;
    logic               last;
    logic               identity;
  } record_t;

  typedef enum logic [2:0] {
    EVENT_W,
    EVENT_RESID,
    EVENT_FIX,
    EVENT_NORM,
    EVENT_WORD,
    EVENT_COUNT
  } event_e;

  logic    [     TIME_W-1:0]               now;
  record_t                                 records        [RECORDS];
  logic    [    RECORDS-1:0]               record_valid;
  logic    [   RECORD_W-1:0]               record_write;
  logic    [EVENT_COUNT-1:0][RECORD_W-1:0] event_record;
  logic    [EVENT_COUNT-1:0][  TIME_W-1:0] event_offset;
  logic    [EVENT_COUNT-1:0]               event_due;
  logic    [EVENT_COUNT-1:0]               event_fire;
  logic                                    resid_identity;
  logic                                    fix_identity;
  logic                                    record_new;

  assign record_new = x_valid[1] && x_row[1] == '0;

  // Offsets are one short, so the event flops fire on the exact cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_offset <= '0;
    end else begin
      event_offset[EVENT_W]     <= TIME_W'(W_START - 1);
      event_offset[EVENT_RESID] <= TIME_W'(RESID_START - 1) + TIME_W'(period);
      event_offset[EVENT_FIX]   <= TIME_W'(FIX_START - 1) + TIME_W'(period) * 2;
      event_offset[EVENT_NORM]  <= TIME_W'(NORM_TAKE - 1) + TIME_W'(period) * 3;
      event_offset[EVENT_WORD]  <= TIME_W'(WORD_WRITE - 1) + TIME_W'(period) * 4;
    end
  end

  always_comb begin
    for (int e = 0; e < EVENT_COUNT; e++) begin
      event_due[e] = record_valid[event_record[e]]
          && now == records[event_record[e]].origin + event_offset[e];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= '0;
    end else begin
      now <= now + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      record_valid <= '0;
      record_write <= '0;
      event_record <= '0;
      event_fire   <= '0;
    end else begin
      event_fire <= event_due;
      for (int e = 0; e < EVENT_COUNT; e++) begin
        if (event_due[e]) event_record[e] <= event_record[e] + 1'b1;
      end
      if (event_due[EVENT_WORD]) record_valid[event_record[EVENT_WORD]] <= 1'b0;
      if (record_new) begin
        record_valid[record_write] <= 1'b1;
        record_write               <= record_write + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      records        <= '{default: '0};
      resid_identity <= 1'b0;
      fix_identity   <= 1'b0;
    end else begin
      if (record_new) begin
        records[record_write] <= '{
            origin: now,
            grp: x_grp[1],
            last: x_last_grp[1],
            identity: x_identity[1]
        };
      end
      resid_identity <= records[event_record[EVENT_RESID]].identity;
      fix_identity   <= records[event_record[EVENT_FIX]].identity;
    end
  end

  // STORES
  // X and H are kept by row for the residual and by column for the first stage.
  cfp_t [    NSTREAM-1:0] h_data;
  logic                   w_read;
  logic [COLUMN_ADDR-1:0] w_x_addr;
  logic [COLUMN_ADDR-1:0] w_h_addr;
  cfp_t [    NSTREAM-1:0] w_x_column;
  cfp_t [    NSTREAM-1:0] w_h_column;

  assign h_data = hrow.rd_data;

  czf_wprod_transpose #(
      .SLOTS(COLUMN_SLOTS)
  ) u_x_columns (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .valid(x_valid[1]),
      .row  (x_row[1]),
      .last (x_last[1]),
      .data (x_data[1]),
      .re   (w_read),
      .raddr(w_x_addr),
      .rdata(w_x_column)
  );

  czf_wprod_transpose #(
      .SLOTS(COLUMN_SLOTS)
  ) u_h_columns (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .valid(x_valid[1]),
      .row  (x_row[1]),
      .last (x_last[1]),
      .data (h_data),
      .re   (w_read),
      .raddr(w_h_addr),
      .rdata(w_h_column)
  );

  logic                    resid_read;
  logic [STORE_ADDR_W-1:0] resid_h_addr;
  logic [STORE_ADDR_W-1:0] resid_w_addr;
  logic                    resid_x_read;
  logic [STORE_ADDR_W-1:0] resid_x_addr;
  cfp_t [     NSTREAM-1:0] resid_h_row;
  cfp_t [     NSTREAM-1:0] resid_w_column;
  cfp_t [     NSTREAM-1:0] resid_x_row;

  czf_wprod_store #(
      .DEPTH(STORE_DEPTH)
  ) u_h_rows (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (x_valid[1]),
      .waddr(in_addr),
      .wdata(h_data),
      .re   (resid_read),
      .raddr(resid_h_addr),
      .rdata(resid_h_row)
  );

  czf_wprod_store #(
      .DEPTH(STORE_DEPTH)
  ) u_x_rows (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (x_valid[1]),
      .waddr(in_addr),
      .wdata(x_data[1]),
      .re   (resid_x_read),
      .raddr(resid_x_addr),
      .rdata(resid_x_row)
  );

  // W is kept by column for the residual, and by row for the correction.
  logic                    w_valid;
  logic [       ANT_W-1:0] w_row_index;
  logic [    STREAM_W-1:0] w_col_index;
  logic                    w_final;
  logic [STORE_ADDR_W-1:0] w_column_addr;
  cfp_t                    w_data;
  logic                    w_column_we;
  cfp_t [     NSTREAM-1:0] w_column_data;
  logic                    fix_read;
  logic [  W_ROW_ADDR-1:0] fix_w_addr;
  logic [STORE_ADDR_W-1:0] fix_e_addr;
  cfp_t [     NSTREAM-1:0] fix_w_row;
  cfp_t [     NSTREAM-1:0] fix_e_column;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      w_column_addr <= '0;
    end else if (w_column_we) begin
      w_column_addr <= w_column_addr + 1'b1;
    end
  end

  czf_wprod_collect u_w_collect (
      .clk    (clk),
      .valid  (w_valid),
      .lane   (STREAM_W'(w_row_index)),
      .data   (w_data),
      .row_end(COUNT8_W'(w_row_index) == nt - 1'b1),
      .we     (w_column_we),
      .row    (w_column_data)
  );

  czf_wprod_store #(
      .DEPTH(STORE_DEPTH)
  ) u_w_columns (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (w_column_we),
      .waddr(w_column_addr),
      .wdata(w_column_data),
      .re   (resid_read),
      .raddr(resid_w_addr),
      .rdata(resid_w_column)
  );

  czf_wprod_wrows #(
      .SLOTS(W_ROW_SLOTS)
  ) u_w_rows (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .k          (k),
      .valid      (w_valid),
      .row        (w_row_index),
      .col        (w_col_index),
      .final_entry(w_final),
      .data       (w_data),
      .re         (fix_read),
      .raddr      (fix_w_addr),
      .rdata      (fix_w_row)
  );

  logic                    e_valid;
  logic [    STREAM_W-1:0] e_row_index;
  logic [STORE_ADDR_W-1:0] e_column_addr;
  cfp_t                    e_data;
  logic                    e_column_we;
  cfp_t [     NSTREAM-1:0] e_column_data;

  czf_wprod_collect u_e_collect (
      .clk    (clk),
      .valid  (e_valid),
      .lane   (e_row_index),
      .data   (e_data),
      .row_end(COUNT8_W'(e_row_index) == k - 1'b1),
      .we     (e_column_we),
      .row    (e_column_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      e_column_addr <= '0;
    end else if (e_column_we) begin
      e_column_addr <= e_column_addr + 1'b1;
    end
  end

  czf_wprod_store #(
      .DEPTH(STORE_DEPTH)
  ) u_e_columns (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (e_column_we),
      .waddr(e_column_addr),
      .wdata(e_column_data),
      .re   (fix_read),
      .raddr(fix_e_addr),
      .rdata(fix_e_column)
  );

  // STAGES
  logic w_overflow;
  logic resid_overflow;
  logic fix_overflow;
  logic norm_overflow;
  logic out_overflow;

  czf_wprod_w #(
      .SLOTS(COLUMN_SLOTS)
  ) u_w (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .k        (k),
      .nt       (nt),
      .lane_used(lane_used),
      .start    (event_fire[EVENT_W]),
      .read     (w_read),
      .x_addr   (w_x_addr),
      .h_addr   (w_h_addr),
      .x_column (w_x_column),
      .h_column (w_h_column),
      .w_valid  (w_valid),
      .w_row    (w_row_index),
      .w_col    (w_col_index),
      .w_final  (w_final),
      .w_data   (w_data),
      .overflow (w_overflow)
  );

  czf_wprod_resid #(
      .STORE_DEPTH(STORE_DEPTH)
  ) u_resid (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .k       (k),
      .row_used(row_used),
      .lambda  (lambda),
      .start   (event_fire[EVENT_RESID]),
      .identity(resid_identity),
      .read    (resid_read),
      .h_addr  (resid_h_addr),
      .w_addr  (resid_w_addr),
      .x_read  (resid_x_read),
      .x_addr  (resid_x_addr),
      .h_row   (resid_h_row),
      .w_column(resid_w_column),
      .x_row   (resid_x_row),
      .e_valid (e_valid),
      .e_row   (e_row_index),
      .e_data  (e_data),
      .overflow(resid_overflow)
  );

  logic                v_valid;
  logic [   ANT_W-1:0] v_row;
  logic [STREAM_W-1:0] v_col;
  logic                v_col_end;
  cfp_t                v_data;

  czf_wprod_fix #(
      .STORE_DEPTH(STORE_DEPTH),
      .W_SLOTS    (W_ROW_SLOTS)
  ) u_fix (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .k        (k),
      .nt       (nt),
      .lane_used(lane_used),
      .start    (event_fire[EVENT_FIX]),
      .identity (fix_identity),
      .read     (fix_read),
      .w_addr   (fix_w_addr),
      .e_addr   (fix_e_addr),
      .w_row    (fix_w_row),
      .e_column (fix_e_column),
      .v_valid  (v_valid),
      .v_row    (v_row),
      .v_col    (v_col),
      .v_col_end(v_col_end),
      .v_data   (v_data),
      .overflow (fix_overflow)
  );

  fp_t  [NSTREAM-1:0] scales;
  logic               scale_load;

  czf_wprod_norm u_norm (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .k         (k),
      .row_used  (row_used),
      .frobenius (frobenius),
      .gain      (gain),
      .w_valid   (v_valid),
      .w_row     (v_row),
      .w_col     (v_col),
      .w_col_end (v_col_end),
      .w_data    (v_data),
      .norm_take (event_fire[EVENT_NORM]),
      .scales    (scales),
      .scale_load(scale_load),
      .overflow  (norm_overflow)
  );

  logic   [$clog2(DELAY_DEPTH)-1:0] scale_delay;
  wword_t                           word;
  logic   [                    7:0] saturated;

  // Taken at the job's start, so the delay line reads known addresses between jobs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_delay <= '0;
    end else if (cfg.start) begin
      scale_delay <= $clog2(DELAY_DEPTH)'(SCALE_DELAY) + $clog2(DELAY_DEPTH)'(period);
    end
  end

  czf_wprod_out #(
      .DELAY_DEPTH(DELAY_DEPTH)
  ) u_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .delay     (scale_delay),
      .antenna   (antenna),
      .word_mask (word_mask),
      .w_valid   (v_valid),
      .w_row     (v_row),
      .w_col     (v_col),
      .w_data    (v_data),
      .scales    (scales),
      .scale_load(scale_load),
      .word      (word),
      .saturated (saturated),
      .overflow  (out_overflow)
  );

  // WORD WRITE
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wwrite.addr <= '0;
      wwrite.last <= 1'b0;
      wwrite.bank <= '0;
    end else begin
      wwrite.addr <= records[event_record[EVENT_WORD]].grp;
      wwrite.last <= records[event_record[EVENT_WORD]].last;
      wwrite.bank <= cfg.job.bank;
    end
  end

  assign wwrite.valid         = event_fire[EVENT_WORD];
  assign wwrite.data          = word;
  assign cfg.weight_sat_valid = event_fire[EVENT_WORD];
  assign cfg.weight_sat       = saturated;

  // OVERFLOW
  always_ff @(posedge clk) begin
    if (!rst_n || cfg.start) begin
      cfg.wprod_overflow <= 1'b0;
    end else if (w_overflow || resid_overflow || fix_overflow || norm_overflow || out_overflow) begin
      cfg.wprod_overflow <= 1'b1;
    end
  end

endmodule
