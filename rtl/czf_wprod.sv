// Weight product W = H^H X with a residual correction, normalization, power limits and the word.
module czf_wprod
  import czf_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          czf_jobcfg_if.wprod cfg,
          czf_ginv_if.wprod   ginv,
          czf_hrow_if.wprod   hrow,
          czf_lambda_if.wprod lambda,
          czf_wwrite_if.wprod wwrite
);

  localparam int STORE_DEPTH = 64;
  localparam int STORE_ADDR_W = $clog2(STORE_DEPTH);
  localparam int COLUMN_SLOTS = 4;  // groups in the X and H column stores
  localparam int COLUMN_ADDR = $clog2(COLUMN_SLOTS) + STREAM_W;
  localparam int W_ROWS = 64;  // W row ring
  localparam int W_ROW_ADDR = $clog2(W_ROWS);
  localparam int DELAY_DEPTH = 256;
  localparam int RECORDS = 32;
  localparam int POWER_DEPTH = 256;  // limit step, powers by entry
  localparam int SCALE_DEPTH = 16;  // limit step, s and q by entry

  // Events of a group, in cycles after its row 0 is in the stores, as A + B * P.
  localparam int W_START = 8;
  localparam int RESID_START = 24;  // + P
  localparam int FIX_START = 46;  // + 2P
  localparam int NORM_TAKE = 80;  // + 3P
  localparam int WORD_WRITE = 112 + LIMIT_LAT;  // + 4P
  localparam int SCALE_DELAY = 44 + LIMIT_LAT;  // + P, corrected weight to its scaling

  // At F = 16 the norms take one more add, and the limit step eight more rows.
  localparam int WIDE_LAG = FADD_LAT + NANT - NLANE;
  localparam int NORM_TAKE_WIDE = NORM_TAKE + FADD_LAT;
  localparam int WORD_WRITE_WIDE = WORD_WRITE + WIDE_LAG;
  localparam int SCALE_DELAY_WIDE = SCALE_DELAY + WIDE_LAG;

  // CONTROL
  logic                                        clear;
  logic [           COUNT8_W-1:0]              k;
  logic [        ANT_COUNT_W-1:0]              nt;
  logic                                        wide;
  logic [            NSTREAM-1:0]              lane_used;
  logic [               NANT-1:0]              row_used;
  fp_t                                         gain;
  logic                                        frobenius;
  logic [               NANT-1:0][  ANT_W-1:0] antenna;
  logic [               NANT-1:0][NSTREAM-1:0] entry_used;
  logic [               NANT-1:0]              ant_used;
  logic                                        limit;
  fp_t  [               NANT-1:0]              ant_limit;
  logic [$clog2(DELAY_DEPTH)-1:0]              scale_delay;
  logic                                        row_valid;
  logic [           STREAM_W-1:0]              row_index;
  logic                                        row_last;
  cfp_t [            NSTREAM-1:0]              x_data;
  logic [       STORE_ADDR_W-1:0]              in_addr;
  logic                                        upper_valid;
  logic [           STREAM_W-1:0]              upper_index;
  logic                                        upper_last;
  logic                                        h_we;
  logic [       STORE_ADDR_W-1:0]              h_addr;
  logic                                        w_start;
  logic                                        resid_start;
  logic                                        resid_identity;
  logic                                        fix_start;
  logic                                        fix_identity;
  logic                                        norm_take;
  logic                                        w_overflow;
  logic                                        resid_overflow;
  logic                                        fix_overflow;
  logic                                        norm_overflow;
  logic                                        limit_overflow;
  logic                                        out_overflow;
  logic                                        word_limited;
  logic                                        word_half;
  logic [            GROUP_W-1:0]              word_grp;

  czf_wprod_ctl #(
      .STORE_DEPTH     (STORE_DEPTH),
      .DELAY_DEPTH     (DELAY_DEPTH),
      .RECORDS         (RECORDS),
      .W_START         (W_START),
      .RESID_START     (RESID_START),
      .FIX_START       (FIX_START),
      .NORM_TAKE       (NORM_TAKE),
      .WORD_WRITE      (WORD_WRITE),
      .SCALE_DELAY     (SCALE_DELAY),
      .NORM_TAKE_WIDE  (NORM_TAKE_WIDE),
      .WORD_WRITE_WIDE (WORD_WRITE_WIDE),
      .SCALE_DELAY_WIDE(SCALE_DELAY_WIDE)
  ) u_ctl (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (cfg.start),
      .flush         (cfg.flush),
      .ant_mask      (cfg.job.ant_mask),
      .job_nt        (cfg.job.nt),
      .job_wide      (cfg.job.wide),
      .job_k         (cfg.job.k),
      .period        (cfg.job.period),
      .job_frobenius (cfg.job.frobenius),
      .job_gain      (cfg.job.gain),
      .job_bank      (cfg.job.bank),
      .job_limit     (cfg.job.limit),
      .job_ant_limit (cfg.job.ant_limit),
      .clear         (clear),
      .k             (k),
      .nt            (nt),
      .wide          (wide),
      .lane_used     (lane_used),
      .row_used      (row_used),
      .gain          (gain),
      .frobenius     (frobenius),
      .antenna       (antenna),
      .entry_used    (entry_used),
      .ant_used      (ant_used),
      .limit         (limit),
      .ant_limit     (ant_limit),
      .scale_delay   (scale_delay),
      .ginv_valid    (ginv.valid),
      .ginv_grp      (ginv.grp),
      .ginv_grp_last (ginv.grp_last),
      .ginv_row      (ginv.row),
      .ginv_last     (ginv.last),
      .ginv_identity (ginv.identity),
      .ginv_data     (ginv.data),
      .h_read        (hrow.rd_en),
      .h_grp         (hrow.rd_grp),
      .h_row         (hrow.rd_row),
      .h_beat        (hrow.rd_beat),
      .row_valid     (row_valid),
      .row_index     (row_index),
      .row_last      (row_last),
      .x_data        (x_data),
      .row_addr      (in_addr),
      .upper_valid   (upper_valid),
      .upper_index   (upper_index),
      .upper_last    (upper_last),
      .h_we          (h_we),
      .h_addr        (h_addr),
      .w_start       (w_start),
      .resid_start   (resid_start),
      .resid_identity(resid_identity),
      .fix_start     (fix_start),
      .fix_identity  (fix_identity),
      .norm_take     (norm_take),
      .word_valid    (wwrite.valid),
      .word_bank     (wwrite.bank),
      .word_half     (word_half),
      .word_grp      (word_grp),
      .word_last     (wwrite.last),
      .sat_valid     (cfg.weight_sat_valid),
      .limited       (word_limited),
      .word_limited  (cfg.weight_limited),
      .w_overflow    (w_overflow),
      .resid_overflow(resid_overflow),
      .fix_overflow  (fix_overflow),
      .norm_overflow (norm_overflow),
      .limit_overflow(limit_overflow),
      .out_overflow  (out_overflow),
      .overflow      (cfg.wprod_overflow)
  );

  // STORES
  // X and H are kept by row for the residual and by column for the first stage. At F = 16 the
  // columns of H beat 1 have a store of their own.
  logic                   w_read;
  logic [COLUMN_ADDR-1:0] w_x_addr;
  logic [COLUMN_ADDR-1:0] w_h_addr;
  cfp_t [    NSTREAM-1:0] w_x_column;
  cfp_t [    NSTREAM-1:0] w_h_column;
  cfp_t [    NSTREAM-1:0] w_h_upper_column;

  czf_wprod_transpose #(
      .SLOTS(COLUMN_SLOTS)
  ) u_x_columns (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .valid(row_valid),
      .row  (row_index),
      .last (row_last),
      .data (x_data),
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
      .valid(row_valid),
      .row  (row_index),
      .last (row_last),
      .data (hrow.rd_data),
      .re   (w_read),
      .raddr(w_h_addr),
      .rdata(w_h_column)
  );

  czf_wprod_transpose #(
      .SLOTS(COLUMN_SLOTS)
  ) u_h_upper_columns (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .valid(upper_valid),
      .row  (upper_index),
      .last (upper_last),
      .data (hrow.rd_data),
      .re   (w_read),
      .raddr(w_h_addr),
      .rdata(w_h_upper_column)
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
      .we   (h_we),
      .waddr(h_addr),
      .wdata(hrow.rd_data),
      .re   (resid_read),
      .raddr(resid_h_addr),
      .rdata(resid_h_row)
  );

  czf_wprod_store #(
      .DEPTH(STORE_DEPTH)
  ) u_x_rows (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (row_valid),
      .waddr(in_addr),
      .wdata(x_data),
      .re   (resid_x_read),
      .raddr(resid_x_addr),
      .rdata(resid_x_row)
  );

  // W is kept by column for the residual, and by row for the correction.
  logic                    w_valid;
  logic [       ANT_W-1:0] w_row_index;
  logic [    STREAM_W-1:0] w_col_index;
  logic                    w_beat_end;
  logic [STORE_ADDR_W-1:0] w_column_addr;
  cfp_t                    w_data;
  logic                    w_column_we;
  cfp_t [     NSTREAM-1:0] w_column_data;
  logic                    fix_read;
  logic [  W_ROW_ADDR-1:0] fix_w_addr;
  logic [STORE_ADDR_W-1:0] fix_e_addr;
  cfp_t [     NSTREAM-1:0] fix_w_row;
  cfp_t [     NSTREAM-1:0] fix_e_column;

  czf_wprod_collect #(
      .DEPTH(STORE_DEPTH)
  ) u_w_collect (
      .clk  (clk),
      .rst_n(rst_n),
      .clear  (clear),
      .valid  (w_valid),
      .lane   (w_row_index[LANE_W-1:0]),
      .row_end(w_beat_end),
      .data   (w_data),
      .we   (w_column_we),
      .waddr(w_column_addr),
      .row  (w_column_data)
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
      .DEPTH(W_ROWS)
  ) u_w_rows (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(clear),
      .k    (k),
      .valid(w_valid),
      .row  (w_row_index),
      .col  (w_col_index),
      .data (w_data),
      .re   (fix_read),
      .raddr(fix_w_addr),
      .rdata(fix_w_row)
  );

  logic                    e_valid;
  logic [    STREAM_W-1:0] e_row_index;
  logic                    e_last;
  logic [STORE_ADDR_W-1:0] e_column_addr;
  cfp_t                    e_data;
  logic                    e_column_we;
  cfp_t [     NSTREAM-1:0] e_column_data;

  czf_wprod_collect #(
      .DEPTH(STORE_DEPTH)
  ) u_e_collect (
      .clk  (clk),
      .rst_n(rst_n),
      .clear  (clear),
      .valid  (e_valid),
      .lane   (e_row_index),
      .row_end(e_last),
      .data   (e_data),
      .we   (e_column_we),
      .waddr(e_column_addr),
      .row  (e_column_data)
  );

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
  czf_wprod_w #(
      .SLOTS(COLUMN_SLOTS)
  ) u_w (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .k             (k),
      .nt            (nt),
      .lane_used     (lane_used),
      .start         (w_start),
      .read          (w_read),
      .x_addr        (w_x_addr),
      .h_addr        (w_h_addr),
      .x_column      (w_x_column),
      .h_column      (w_h_column),
      .h_upper_column(w_h_upper_column),
      .w_valid       (w_valid),
      .w_row         (w_row_index),
      .w_col         (w_col_index),
      .w_beat_end    (w_beat_end),
      .w_data        (w_data),
      .overflow      (w_overflow)
  );

  czf_wprod_resid #(
      .STORE_DEPTH(STORE_DEPTH)
  ) u_resid (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (clear),
      .k       (k),
      .wide    (wide),
      .row_used(row_used),
      .lambda  (lambda.lambda),
      .start   (resid_start),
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
      .e_last  (e_last),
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
      .W_ROWS     (W_ROWS)
  ) u_fix (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .k        (k),
      .nt       (nt),
      .lane_used(lane_used),
      .start    (fix_start),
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

  logic e_valid_norm;
  fp_t  e_data_norm;
  logic s_valid_norm;
  fp_t  s_data_norm;

  czf_wprod_norm u_norm (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .k        (k),
      .wide     (wide),
      .row_used (row_used),
      .frobenius(frobenius),
      .gain     (gain),
      .w_valid  (v_valid),
      .w_row    (v_row),
      .w_col    (v_col),
      .w_col_end(v_col_end),
      .w_data   (v_data),
      .norm_take(norm_take),
      .e_valid  (e_valid_norm),
      .e_data   (e_data_norm),
      .s_valid  (s_valid_norm),
      .s_data   (s_data_norm),
      .overflow (norm_overflow)
  );

  fp_t  [NSTREAM-1:0] scales;
  logic               scale_load;
  logic               scale_limited;

  czf_wprod_limit #(
      .E_DEPTH    (POWER_DEPTH),
      .SCALE_DEPTH(SCALE_DEPTH)
  ) u_limit (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (cfg.start),
      .clear     (clear),
      .k         (k),
      .nt        (nt),
      .wide      (wide),
      .lane_used (lane_used),
      .frobenius (frobenius),
      .limit     (limit),
      .ant_used  (ant_used),
      .ant_limit (ant_limit),
      .antenna   (antenna),
      .e_valid   (e_valid_norm),
      .e_data    (e_data_norm),
      .norm_take (norm_take),
      .s_valid   (s_valid_norm),
      .s_data    (s_data_norm),
      .scales    (scales),
      .scale_load(scale_load),
      .limited   (scale_limited),
      .overflow  (limit_overflow)
  );

  assign wwrite.addr = {word_half, word_grp};

  czf_wprod_out #(
      .DELAY_DEPTH(DELAY_DEPTH)
  ) u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .delay       (scale_delay),
      .antenna     (antenna),
      .entry_used  (entry_used),
      .w_valid     (v_valid),
      .w_row       (v_row),
      .w_col       (v_col),
      .w_data      (v_data),
      .scales      (scales),
      .scale_load  (scale_load),
      .limited     (scale_limited),
      .half        (word_half),
      .word        (wwrite.data),
      .saturated   (cfg.weight_sat),
      .word_limited(word_limited),
      .overflow    (out_overflow)
  );

endmodule
