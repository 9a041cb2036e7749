// czf_jobctl with every interface signal on a flat port, for equivalence proofs of its mutants.
module czf_jobctl_eq
  import czf_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic [TSF_W-1:0] tsf,

    // czf_regs
    input  logic                                    jobq_head_valid,
    input  logic                                    jobq_head_flushed,
    input  job_t                                    jobq_head,
    input  logic        [         31:0]             jobq_head_stamp,
    input  logic        [  NLAYOUT-1:0]             jobq_head_layouts,
    output logic                                    jobq_pop,
    input  logic        [         31:0]             jobq_cycle,
    input  logic        [         31:0]             jobq_csi_max_age,
    input  logic                                    jobq_abort_job,
    input  logic                                    jobq_result_space,
    output logic                                    jobq_result_push,
    output logic        [          7:0]             jobq_result_id,
    output job_status_e                             jobq_result_status,
    output logic                                    jobq_result_bank,
    output logic                                    jobq_result_overflow,
    output logic        [NGROUPS_W-1:0]             jobq_result_singular,
    output logic        [         31:0]             jobq_result_weight_sat,
    output logic        [         31:0]             jobq_result_cycles_doorbell,
    output logic        [         31:0]             jobq_result_cycles_dispatch,
    output logic        [         31:0]             jobq_result_slot_delay,
    output logic        [NGROUPS_W-1:0]             jobq_result_limited,
    output logic        [ COUNT8_W-1:0]             jobq_result_sel_users,
    output logic        [ COUNT8_W-1:0]             jobq_result_sel_streams,
    output logic        [    NUSER-1:0][CAND_W-1:0] jobq_result_sel_order,
    output logic                                    jobq_busy,
    output logic                                    jobq_reads_owed,
    output logic        [  NLAYOUT-1:0]             jobq_run_layouts,
    output logic        [    NSLOT-1:0]             jobq_run_slots,
    output logic                                    jobq_run_sel,
    input  logic        [  NLAYOUT-1:0]             jobq_layout_overlong,
    output logic                                    jobq_slot_skipped,
    output logic                                    jobq_weight_saturated,
    output logic                                    jobq_group_singular,
    output logic                                    jobq_axi_error,

    // Sounding units
    output job_t               cfg_job,
    output logic               cfg_start,
    output logic               cfg_flush,
    output logic               cfg_grp_valid,
    output logic [GROUP_W-1:0] cfg_grp,
    output logic               cfg_grp_first,
    output logic               cfg_grp_last,
    input  logic               cfg_grp_data_ready,
    output logic               cfg_hdr_valid,
    input  logic               cfg_hdr_done,
    input  logic               cfg_singular,
    input  logic               cfg_weight_sat_valid,
    input  logic [        7:0] cfg_weight_sat,
    input  logic               cfg_weight_limited,
    input  logic               cfg_givens_overflow,
    input  logic               cfg_gram_overflow,
    input  logic               cfg_gj_overflow,
    input  logic               cfg_wprod_overflow,

    // czf_rdma
    input logic rd_error,
    input logic rd_idle,

    // czf_seq bank table
    output logic       bank_disp_req,
    input  logic       bank_disp_grant,
    input  logic       bank_grant_bank,
    output logic       bank_job_end,
    output logic       bank_job_ok,
    output logic       bank_job_bank,
    output bank_meta_t bank_job_meta,

    // Monitored
    input layout_cfg_t [NLAYOUT-1:0] desc_layout_cfg,
    input logic                      wwrite_valid,
    input logic                      wwrite_bank,
    input logic        [  GROUP_W:0] wwrite_addr,
    input logic                      wwrite_last,

    // Selection table and unit
    output logic                                     tab_rd_en,
    output logic      [      CAND_W-1:0]             tab_rd_cand,
    input  sel_cand_t                                tab_rd_data,
    output logic      [    SAMPLE_W-1:0]             tab_last_index,
    input  logic      [     GROUP_W-1:0]             tab_last_sample,
    input  logic                                     tab_table_bad,
    output logic                                     sel_start,
    output sel_job_t                                 sel_job,
    output logic                                     sel_flush,
    output logic                                     sel_pass_start,
    output logic      [      CAND_W-1:0]             sel_pass_first_cand,
    output logic      [    COUNT8_W-1:0]             sel_pass_cands,
    output logic      [SEL_STREAM_W-1:0]             sel_pass_first_stream,
    input  logic                                     sel_pass_stored,
    output logic                                     sel_iterate,
    input  logic                                     sel_done,
    input  logic      [    COUNT8_W-1:0]             sel_chosen_users,
    input  logic      [    COUNT8_W-1:0]             sel_chosen_streams,
    input  logic      [       NUSER-1:0][CAND_W-1:0] sel_order,
    input  logic                                     sel_overflow
);

  // INTERFACES
  czf_jobq_if jobq ();
  czf_jobcfg_if cfg ();
  czf_rd_if rd ();
  czf_bank_if bank ();
  czf_desc_if desc ();
  czf_wwrite_if wwrite ();
  czf_seltab_if tab ();
  czf_sel_if sel ();

  assign jobq.head_valid             = jobq_head_valid;
  assign jobq.head_flushed           = jobq_head_flushed;
  assign jobq.head                   = jobq_head;
  assign jobq.head_stamp             = jobq_head_stamp;
  assign jobq.head_layouts           = jobq_head_layouts;
  assign jobq.cycle                  = jobq_cycle;
  assign jobq.csi_max_age            = jobq_csi_max_age;
  assign jobq.abort_job              = jobq_abort_job;
  assign jobq.result_space           = jobq_result_space;
  assign jobq.layout_overlong        = jobq_layout_overlong;
  assign cfg.grp_data_ready          = cfg_grp_data_ready;
  assign cfg.hdr_done                = cfg_hdr_done;
  assign cfg.singular                = cfg_singular;
  assign cfg.weight_sat_valid        = cfg_weight_sat_valid;
  assign cfg.weight_sat              = cfg_weight_sat;
  assign cfg.weight_limited          = cfg_weight_limited;
  assign cfg.givens_overflow         = cfg_givens_overflow;
  assign cfg.gram_overflow           = cfg_gram_overflow;
  assign cfg.gj_overflow             = cfg_gj_overflow;
  assign cfg.wprod_overflow          = cfg_wprod_overflow;
  assign rd.error                    = rd_error;
  assign rd.idle                     = rd_idle;
  assign bank.disp_grant             = bank_disp_grant;
  assign bank.grant_bank             = bank_grant_bank;
  assign desc.layout_cfg             = desc_layout_cfg;
  assign wwrite.valid                = wwrite_valid;
  assign wwrite.bank                 = wwrite_bank;
  assign wwrite.addr                 = wwrite_addr;
  assign wwrite.last                 = wwrite_last;
  assign tab.rd_data                 = tab_rd_data;
  assign tab.last_sample             = tab_last_sample;
  assign tab.table_bad               = tab_table_bad;
  assign sel.pass_stored             = sel_pass_stored;
  assign sel.done                    = sel_done;
  assign sel.chosen_users            = sel_chosen_users;
  assign sel.chosen_streams          = sel_chosen_streams;
  assign sel.order                   = sel_order;
  assign sel.overflow                = sel_overflow;

  assign jobq_pop                    = jobq.pop;
  assign jobq_result_push            = jobq.result_push;
  assign jobq_result_id              = jobq.result_id;
  assign jobq_result_status          = jobq.result_status;
  assign jobq_result_bank            = jobq.result_bank;
  assign jobq_result_overflow        = jobq.result_overflow;
  assign jobq_result_singular        = jobq.result_singular;
  assign jobq_result_weight_sat      = jobq.result_weight_sat;
  assign jobq_result_cycles_doorbell = jobq.result_cycles_doorbell;
  assign jobq_result_cycles_dispatch = jobq.result_cycles_dispatch;
  assign jobq_result_slot_delay      = jobq.result_slot_delay;
  assign jobq_result_limited         = jobq.result_limited;
  assign jobq_result_sel_users       = jobq.result_sel_users;
  assign jobq_result_sel_streams     = jobq.result_sel_streams;
  assign jobq_result_sel_order       = jobq.result_sel_order;
  assign jobq_run_sel                = jobq.run_sel;
  assign jobq_busy                   = jobq.busy;
  assign jobq_reads_owed             = jobq.reads_owed;
  assign jobq_run_layouts            = jobq.run_layouts;
  assign jobq_run_slots              = jobq.run_slots;
  assign jobq_slot_skipped           = jobq.slot_skipped;
  assign jobq_weight_saturated       = jobq.weight_saturated;
  assign jobq_group_singular         = jobq.group_singular;
  assign jobq_axi_error              = jobq.axi_error;
  assign cfg_job                     = cfg.job;
  assign cfg_start                   = cfg.start;
  assign cfg_flush                   = cfg.flush;
  assign cfg_grp_valid               = cfg.grp_valid;
  assign cfg_grp                     = cfg.grp;
  assign cfg_grp_first               = cfg.grp_first;
  assign cfg_grp_last                = cfg.grp_last;
  assign cfg_hdr_valid               = cfg.hdr_valid;
  assign bank_disp_req               = bank.disp_req;
  assign bank_job_end                = bank.job_end;
  assign bank_job_ok                 = bank.job_ok;
  assign bank_job_bank               = bank.job_bank;
  assign bank_job_meta               = bank.job_meta;
  assign sel_start                   = sel.start;
  assign sel_job                     = sel.job;
  assign sel_flush                   = sel.flush;
  assign sel_pass_start              = sel.pass_start;
  assign sel_pass_first_cand         = sel.pass_first_cand;
  assign sel_pass_cands              = sel.pass_cands;
  assign sel_pass_first_stream       = sel.pass_first_stream;
  assign sel_iterate                 = sel.iterate;
  assign tab_rd_en                   = tab.rd_en;
  assign tab_rd_cand                 = tab.rd_cand;
  assign tab_last_index              = tab.last_index;

  // DESIGN
  czf_jobctl dut (
      .clk   (clk),
      .rst_n (rst_n),
      .tsf   (tsf),
      .jobq  (jobq),
      .cfg   (cfg),
      .rd    (rd),
      .bank  (bank),
      .desc  (desc),
      .wwrite(wwrite),
      .tab   (tab),
      .sel   (sel)
  );

endmodule
