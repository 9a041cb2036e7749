// Semi-orthogonal user selection over the rows that the passes of a selection job store.
module czf_sel
  import czf_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          czf_sel_if.sel    ctl,
          czf_seltab_if.sel tab,
          czf_vcol_if.sel   vcol,
          czf_snr_if.sel    snr
);

  localparam int NORM_READ_GAP = 44;

  // The candidates of a pass are for the checker, since the first stream places its rows.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [  CAND_W-1:0] pass_first_cand;
  logic [COUNT8_W-1:0] pass_cands;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pass_first_cand = ctl.pass_first_cand;
  assign pass_cands      = ctl.pass_cands;

  // CANDIDATE STREAMS
  logic [NCAND-1:0][2:0] nc;

  always_comb begin
    for (int c = 0; c < NCAND; c++) nc[c] = tab.entries.cand[c].nc;
  end

  // LOAD
  logic                                   load_we;
  logic [    SEL_ROW_W:0]                 load_waddr;
  cfp_t [      NLANE-1:0]                 load_wdata;
  logic [SEL_STREAMS-1:0][SNR_CODE_W-1:0] codes;
  logic                                   wide;

  czf_sel_load u_load (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (ctl.start),
      .flush            (ctl.flush),
      .pass_start       (ctl.pass_start),
      .pass_first_stream(ctl.pass_first_stream),
      .samples_m1       (ctl.job.samples_m1),
      .sample           (tab.entries.sample),
      .pass_stored      (ctl.pass_stored),
      .vcol_valid       (vcol.valid),
      .vcol_grp         (vcol.grp),
      .vcol_stream      (vcol.stream),
      .vcol_beat        (vcol.beat),
      .vcol_last        (vcol.last),
      .vcol_data        (vcol.data),
      .snr_valid        (snr.valid),
      .snr_row          (snr.row),
      .snr_count        (snr.count),
      .snr_code         (snr.code),
      .codes            (codes),
      .we               (load_we),
      .waddr            (load_waddr),
      .wdata            (load_wdata),
      .wide             (wide)
  );

  // CONTROL
  logic [ SEL_STREAMS-1:0][CAND_W-1:0] stream_cand;
  logic [ SEL_STREAMS-1:0][       1:0] stream_index;
  logic [ SEL_STREAMS-1:0]             stream_last;
  logic                                rd_en;
  logic [SEL_STREAM_W-1:0]             rd_stream;
  logic [    SAMPLE_W-1:0]             rd_sample;
  logic                                rd_beat;
  logic                                rd_last_sample;
  logic                                rd_project;
  logic                                rd_energy;
  logic                                rd_metric;
  logic                                rd_e0;
  logic                                rd_drop;
  logic                                rd_norm;
  logic                                rd_scale;
  logic                                cand_valid;
  logic [      CAND_W-1:0]             cand;
  fp_t                                 cand_metric;
  logic                                cand_tested;
  logic                                cand_drop_any;
  logic                                cand_drop_all;
  logic                                cand_overflow;
  logic                                argmax_overflow;
  logic                                floor_event;

  czf_sel_ctl #(
      .NORM_READ_GAP(NORM_READ_GAP)
  ) u_ctl (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (ctl.start),
      .flush         (ctl.flush),
      .iterate       (ctl.iterate),
      .wide          (wide),
      .cands_m1      (ctl.job.cands_m1),
      .samples_m1    (ctl.job.samples_m1),
      .users_m1      (ctl.job.users_m1),
      .streams_m1    (ctl.job.streams_m1),
      .nc            (nc),
      .min_metric    (tab.entries.min_metric),
      .done          (ctl.done),
      .chosen_users  (ctl.chosen_users),
      .chosen_streams(ctl.chosen_streams),
      .order         (ctl.order),
      .stream_cand   (stream_cand),
      .stream_index  (stream_index),
      .stream_last   (stream_last),
      .rd_en         (rd_en),
      .rd_stream     (rd_stream),
      .rd_sample     (rd_sample),
      .rd_beat       (rd_beat),
      .rd_last_sample(rd_last_sample),
      .rd_project    (rd_project),
      .rd_energy     (rd_energy),
      .rd_metric     (rd_metric),
      .rd_e0         (rd_e0),
      .rd_drop       (rd_drop),
      .rd_norm       (rd_norm),
      .rd_scale      (rd_scale),
      .cand_valid    (cand_valid),
      .cand          (cand),
      .cand_metric   (cand_metric),
      .cand_tested   (cand_tested),
      .cand_drop_any (cand_drop_any),
      .cand_drop_all (cand_drop_all),
      .cand_overflow (cand_overflow),
      .overflow      (argmax_overflow),
      .floor_event   (floor_event)
  );

  // ROW STORE
  // Half-row (stream * 16 + sample) * 2 + beat.
  logic                    proj_we;
  logic                    new_valid;
  logic [SEL_STREAM_W-1:0] new_stream;
  logic [    SAMPLE_W-1:0] new_sample;
  logic                    new_beat;
  cfp_t [       NLANE-1:0] x_new;
  cfp_t [       NLANE-1:0] store_rdata;

  czf_sel_rows u_rows (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_we   (load_we),
      .load_waddr(load_waddr),
      .load_wdata(load_wdata),
      .proj_we   (proj_we),
      .proj_waddr({new_stream, new_sample, new_beat}),
      .proj_wdata(x_new),
      .re        (rd_en),
      .raddr     ({rd_stream, rd_sample, rd_beat}),
      .rdata     (store_rdata)
  );

  // DOT PRODUCT
  cfp_t [NLANE-1:0] q_dot;
  cfp_t             d;
  cfp_t [NLANE-1:0] x_late;
  logic             dot_overflow;

  czf_sel_dot u_dot (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (ctl.start),
      .flush     (ctl.flush),
      .wide      (wide),
      .rd_en     (rd_en),
      .rd_project(rd_project),
      .rd_beat   (rd_beat),
      .rdata     (store_rdata),
      .q_dot     (q_dot),
      .d         (d),
      .x_late    (x_late),
      .overflow  (dot_overflow)
  );

  // UPDATE
  fp_t  root;
  logic floor_at_q;
  logic new_last_sample;
  logic new_energy;
  logic new_metric;
  logic new_e0;
  logic new_drop;
  logic new_norm;
  logic update_overflow;

  czf_sel_update u_update (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (ctl.start),
      .flush          (ctl.flush),
      .wide           (wide),
      .rd_en          (rd_en),
      .rd_stream      (rd_stream),
      .rd_sample      (rd_sample),
      .rd_beat        (rd_beat),
      .rd_last_sample (rd_last_sample),
      .rd_project     (rd_project),
      .rd_energy      (rd_energy),
      .rd_metric      (rd_metric),
      .rd_e0          (rd_e0),
      .rd_drop        (rd_drop),
      .rd_norm        (rd_norm),
      .rd_scale       (rd_scale),
      .rdata          (store_rdata),
      .q_dot          (q_dot),
      .d              (d),
      .x_late         (x_late),
      .root           (root),
      .floor_at_q     (floor_at_q),
      .we             (proj_we),
      .new_valid      (new_valid),
      .new_stream     (new_stream),
      .new_sample     (new_sample),
      .new_beat       (new_beat),
      .new_last_sample(new_last_sample),
      .new_energy     (new_energy),
      .new_metric     (new_metric),
      .new_e0         (new_e0),
      .new_drop       (new_drop),
      .new_norm       (new_norm),
      .x_new          (x_new),
      .overflow       (update_overflow)
  );

  // ENERGY
  logic                    energy_valid;
  fp_t                     energy;
  logic [SEL_STREAM_W-1:0] energy_stream;
  logic [    SAMPLE_W-1:0] energy_sample;
  logic                    energy_last_sample;
  logic                    energy_e0;
  logic                    energy_drop;
  logic                    energy_overflow;
  logic                    metric_overflow;

  czf_sel_energy #(
      .NORM_READ_GAP(NORM_READ_GAP)
  ) u_energy (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (ctl.start),
      .flush             (ctl.flush),
      .wide              (wide),
      .new_valid         (new_valid),
      .new_stream        (new_stream),
      .new_sample        (new_sample),
      .new_beat          (new_beat),
      .new_last_sample   (new_last_sample),
      .new_energy        (new_energy),
      .new_metric        (new_metric),
      .new_e0            (new_e0),
      .new_drop          (new_drop),
      .new_norm          (new_norm),
      .x_new             (x_new),
      .energy_valid      (energy_valid),
      .energy            (energy),
      .energy_stream     (energy_stream),
      .energy_sample     (energy_sample),
      .energy_last_sample(energy_last_sample),
      .energy_e0         (energy_e0),
      .energy_drop       (energy_drop),
      .root              (root),
      .floor_at_q        (floor_at_q),
      .floor_event       (floor_event),
      .overflow          (energy_overflow)
  );

  // METRICS
  czf_sel_metric u_metric (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (ctl.start),
      .flush             (ctl.flush),
      .snr_weighting     (ctl.job.snr),
      .alpha2            (tab.entries.alpha2),
      .codes             (codes),
      .stream_cand       (stream_cand),
      .stream_index      (stream_index),
      .stream_last       (stream_last),
      .energy_valid      (energy_valid),
      .energy            (energy),
      .energy_stream     (energy_stream),
      .energy_sample     (energy_sample),
      .energy_last_sample(energy_last_sample),
      .energy_e0         (energy_e0),
      .energy_drop       (energy_drop),
      .cand_valid        (cand_valid),
      .cand              (cand),
      .cand_metric       (cand_metric),
      .cand_tested       (cand_tested),
      .cand_drop_any     (cand_drop_any),
      .cand_drop_all     (cand_drop_all),
      .cand_overflow     (cand_overflow),
      .overflow          (metric_overflow)
  );

  assign ctl.overflow = dot_overflow || update_overflow || energy_overflow || metric_overflow
      || argmax_overflow;

endmodule
