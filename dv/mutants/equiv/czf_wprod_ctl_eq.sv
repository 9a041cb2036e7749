// czf_wprod_ctl with czf_wprod_limit, the only reader of its antenna mask, for equivalence proofs.
module czf_wprod_ctl_eq
  import czf_pkg::*;
#(
    localparam int STORE_DEPTH  = 32,
    localparam int DELAY_DEPTH  = 256,
    localparam int RECORDS      = 32,
    localparam int POWER_DEPTH  = 128,
    localparam int SCALE_DEPTH  = 16,
    localparam int STORE_ADDR_W = $clog2(STORE_DEPTH),
    localparam int DELAY_ADDR_W = $clog2(DELAY_DEPTH)
) (
    input logic clk,
    input logic rst_n,

    // Job
    input logic                   start,
    input logic                   flush,
    input logic [       NANT-1:0] ant_mask,
    input logic [ANT_COUNT_W-1:0] job_nt,
    input logic [   COUNT8_W-1:0] job_k,
    input logic [   PERIOD_W-1:0] period,
    input logic                   job_frobenius,
    input fp_t                    job_gain,
    input logic                   job_bank,
    input logic                   job_limit,
    input fp_t  [       NANT-1:0] job_ant_limit,

    // Job fields for the stages
    output logic                                 clear,
    output logic [    COUNT8_W-1:0]              k,
    output logic [    COUNT8_W-1:0]              nt,
    output logic [     NSTREAM-1:0]              lane_used,
    output logic [       NLANE-1:0]              row_used,
    output fp_t                                  gain,
    output logic                                 frobenius,
    output logic [       NLANE-1:0][  ANT_W-1:0] antenna,
    output logic [        NANT-1:0][NSTREAM-1:0] entry_used,
    output logic                                 limit,
    output fp_t  [        NANT-1:0]              ant_limit,
    output logic [DELAY_ADDR_W-1:0]              scale_delay,

    // X rows and H reads
    input  logic                    ginv_valid,
    input  logic [     GROUP_W-1:0] ginv_grp,
    input  logic                    ginv_grp_last,
    input  logic [    STREAM_W-1:0] ginv_row,
    input  logic                    ginv_last,
    input  logic                    ginv_identity,
    input  cfp_t [     NSTREAM-1:0] ginv_data,
    output logic                    h_read,
    output logic [     GROUP_W-1:0] h_grp,
    output logic [    STREAM_W-1:0] h_row,
    output logic                    row_valid,
    output logic [    STREAM_W-1:0] row_index,
    output logic                    row_last,
    output cfp_t [     NSTREAM-1:0] x_data,
    output logic [STORE_ADDR_W-1:0] row_addr,

    // Stage starts
    output logic w_start,
    output logic resid_start,
    output logic resid_identity,
    output logic fix_start,
    output logic fix_identity,
    output logic norm_take,

    // Powers and scales of czf_wprod_norm
    input logic e_valid,
    input fp_t  e_data,
    input logic s_valid,
    input fp_t  s_data,

    // Scale set
    output fp_t  [NSTREAM-1:0] scales,
    output logic               scale_load,
    output logic               scale_limited,
    output logic               limit_overflow,

    // Word write
    output logic               word_valid,
    output logic               word_bank,
    output logic               word_half,
    output logic [GROUP_W-1:0] word_grp,
    output logic               word_last,
    output logic               sat_valid,
    input  logic               limited,
    output logic               word_limited,

    // Overflow of the other stages
    input  logic w_overflow,
    input  logic resid_overflow,
    input  logic fix_overflow,
    input  logic norm_overflow,
    input  logic out_overflow,
    output logic overflow
);

  logic [NANT-1:0] ant_used;

  czf_wprod_ctl #(
      .STORE_DEPTH(STORE_DEPTH),
      .DELAY_DEPTH(DELAY_DEPTH),
      .RECORDS    (RECORDS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .flush         (flush),
      .ant_mask      (ant_mask),
      .job_nt        (job_nt),
      .job_k         (job_k),
      .period        (period),
      .job_frobenius (job_frobenius),
      .job_gain      (job_gain),
      .job_bank      (job_bank),
      .job_limit     (job_limit),
      .job_ant_limit (job_ant_limit),
      .clear         (clear),
      .k             (k),
      .nt            (nt),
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
      .ginv_valid    (ginv_valid),
      .ginv_grp      (ginv_grp),
      .ginv_grp_last (ginv_grp_last),
      .ginv_row      (ginv_row),
      .ginv_last     (ginv_last),
      .ginv_identity (ginv_identity),
      .ginv_data     (ginv_data),
      .h_read        (h_read),
      .h_grp         (h_grp),
      .h_row         (h_row),
      .row_valid     (row_valid),
      .row_index     (row_index),
      .row_last      (row_last),
      .x_data        (x_data),
      .row_addr      (row_addr),
      .w_start       (w_start),
      .resid_start   (resid_start),
      .resid_identity(resid_identity),
      .fix_start     (fix_start),
      .fix_identity  (fix_identity),
      .norm_take     (norm_take),
      .word_valid    (word_valid),
      .word_bank     (word_bank),
      .word_half     (word_half),
      .word_grp      (word_grp),
      .word_last     (word_last),
      .sat_valid     (sat_valid),
      .limited       (limited),
      .word_limited  (word_limited),
      .w_overflow    (w_overflow),
      .resid_overflow(resid_overflow),
      .fix_overflow  (fix_overflow),
      .norm_overflow (norm_overflow),
      .out_overflow  (out_overflow),
      .limit_overflow(limit_overflow),
      .overflow      (overflow)
  );

  czf_wprod_limit #(
      .E_DEPTH    (POWER_DEPTH),
      .SCALE_DEPTH(SCALE_DEPTH)
  ) u_limit (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (start),
      .clear     (clear),
      .k         (k),
      .nt        (nt),
      .lane_used (lane_used),
      .frobenius (frobenius),
      .limit     (limit),
      .ant_used  (ant_used),
      .ant_limit (ant_limit),
      .antenna   (antenna),
      .e_valid   (e_valid),
      .e_data    (e_data),
      .norm_take (norm_take),
      .s_valid   (s_valid),
      .s_data    (s_data),
      .scales    (scales),
      .scale_load(scale_load),
      .limited   (scale_limited),
      .overflow  (limit_overflow)
  );

endmodule
