// czf_regs with every interface signal on a flat port, for equivalence proofs of its mutants.
module czf_regs_eq
  import czf_pkg::*;
#(
    localparam int SEL_SHARED_W = NCAND * 3 + NSAMPLE * GROUP_W + 2 * FP_W  // shared table fields
) (
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic                  pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pslverr,

    input  logic [TSF_W-1:0] tsf,
    output logic             irq,

    // czf_jobctl
    output logic                        jobq_head_valid,
    output logic                        jobq_head_flushed,
    output job_t                        jobq_head,  // user addresses cleared
    output logic [NUSER-1:0][AXI_ADDR_W-1:0] jobq_head_addr,
    output logic        [     NANT-1:0] jobq_head_ant_mask,
    output logic        [         31:0] jobq_head_stamp,
    output logic        [  NLAYOUT-1:0] jobq_head_layouts,
    input  logic                        jobq_pop,
    output logic        [         31:0] jobq_cycle,
    output logic        [         31:0] jobq_csi_max_age,
    output logic                        jobq_abort_job,
    output logic                        jobq_result_space,
    input  logic                        jobq_result_push,
    input  logic        [          7:0] jobq_result_id,
    input  job_status_e                 jobq_result_status,
    input  logic                        jobq_result_bank,
    input  logic                        jobq_result_overflow,
    input  logic        [NGROUPS_W-1:0] jobq_result_singular,
    input  logic        [         31:0] jobq_result_weight_sat,
    input  logic        [         31:0] jobq_result_cycles_doorbell,
    input  logic        [         31:0] jobq_result_cycles_dispatch,
    input  logic        [         31:0] jobq_result_slot_delay,
    input  logic        [NGROUPS_W-1:0] jobq_result_limited,
    input  logic        [ COUNT8_W-1:0] jobq_result_sel_users,
    input  logic        [ COUNT8_W-1:0] jobq_result_sel_streams,
    input  logic [NUSER-1:0][CAND_W-1:0] jobq_result_sel_order,
    input  logic                        jobq_busy,
    input  logic                        jobq_reads_owed,
    input  logic        [  NLAYOUT-1:0] jobq_run_layouts,
    input  logic        [    NSLOT-1:0] jobq_run_slots,
    input  logic                        jobq_run_sel,
    output logic        [  NLAYOUT-1:0] jobq_layout_overlong,
    input  logic                        jobq_slot_skipped,
    input  logic                        jobq_weight_saturated,
    input  logic                        jobq_group_singular,
    input  logic                        jobq_axi_error,

    // czf_unpack descriptor reads
    input  logic                                       desc_rd_en,
    input  logic        [LAYOUT_W-1:0]                 desc_rd_layout,
    input  logic        [ FIELD_W-2:0]                 desc_rd_pair,
    output logic [1:0][$bits(desc_entry_t)-1:0]        desc_rd_data,
    output layout_cfg_t [ NLAYOUT-1:0]                 desc_layout_cfg,

    // czf_seq tone-map reads
    input  logic                tmap_rd_en,
    input  logic [  SLOT_W-1:0] tmap_rd_slot,
    input  logic [  TONE_W-1:0] tmap_rd_tone,
    output tmap_entry_t         tmap_rd_data,
    input  logic [   NSLOT-1:0] tmap_slot_ref,

    // czf_seq controls and status
    output logic                     seqctl_cancel_commit,
    output logic        [NBANK-1:0]  seqctl_release_bank,
    output logic        [     31:0]  seqctl_csi_max_age,
    output logic [TONE_SHIFT_W-1:0]  seqctl_tone_shift,
    input  bank_state_e [NBANK-1:0]  seqctl_bank_state,
    input  logic                     seqctl_active_bank,
    input  logic        [      1:0]  seqctl_pending_count,
    input  logic                     seqctl_current_muted,
    input  logic                     seqctl_ppdu_muted,
    input  logic                     seqctl_tone_range,
    input  logic                     seqctl_tone_sat,
    input  logic                     seqctl_txv_refused,
    input  logic                     seqctl_active_write,

    // Selection table
    output logic [SEL_SHARED_W-1:0] seltab_entries,
    input  logic                    seltab_rd_en,
    input  logic [      CAND_W-1:0] seltab_rd_cand,
    output sel_cand_t               seltab_rd_data,
    input  logic [    SAMPLE_W-1:0] seltab_last_index,
    output logic [     GROUP_W-1:0] seltab_last_sample,
    output logic                    seltab_table_bad
);

  // INTERFACES
  czf_jobq_if jobq ();
  czf_desc_if desc ();
  czf_tmap_if tmap ();
  czf_seqctl_if seqctl ();
  czf_seltab_if seltab ();

  assign jobq.pop                    = jobq_pop;
  assign jobq.result_push            = jobq_result_push;
  assign jobq.result_id              = jobq_result_id;
  assign jobq.result_status          = jobq_result_status;
  assign jobq.result_bank            = jobq_result_bank;
  assign jobq.result_overflow        = jobq_result_overflow;
  assign jobq.result_singular        = jobq_result_singular;
  assign jobq.result_weight_sat      = jobq_result_weight_sat;
  assign jobq.result_cycles_doorbell = jobq_result_cycles_doorbell;
  assign jobq.result_cycles_dispatch = jobq_result_cycles_dispatch;
  assign jobq.result_slot_delay      = jobq_result_slot_delay;
  assign jobq.result_limited         = jobq_result_limited;
  assign jobq.result_sel_users       = jobq_result_sel_users;
  assign jobq.result_sel_streams     = jobq_result_sel_streams;
  assign jobq.result_sel_order       = jobq_result_sel_order;
  assign jobq.busy                   = jobq_busy;
  assign jobq.reads_owed             = jobq_reads_owed;
  assign jobq.run_layouts            = jobq_run_layouts;
  assign jobq.run_slots              = jobq_run_slots;
  assign jobq.run_sel                = jobq_run_sel;
  assign jobq.slot_skipped           = jobq_slot_skipped;
  assign jobq.weight_saturated       = jobq_weight_saturated;
  assign jobq.group_singular         = jobq_group_singular;
  assign jobq.axi_error              = jobq_axi_error;
  assign desc.rd_en                  = desc_rd_en;
  assign desc.rd_layout              = desc_rd_layout;
  assign desc.rd_pair                = desc_rd_pair;
  assign tmap.rd_en                  = tmap_rd_en;
  assign tmap.rd_slot                = tmap_rd_slot;
  assign tmap.rd_tone                = tmap_rd_tone;
  assign tmap.slot_ref               = tmap_slot_ref;
  assign seqctl.bank_state           = seqctl_bank_state;
  assign seqctl.active_bank          = seqctl_active_bank;
  assign seqctl.pending_count        = seqctl_pending_count;
  assign seqctl.current_muted        = seqctl_current_muted;
  assign seqctl.ppdu_muted           = seqctl_ppdu_muted;
  assign seqctl.tone_range           = seqctl_tone_range;
  assign seqctl.tone_sat             = seqctl_tone_sat;
  assign seqctl.txv_refused          = seqctl_txv_refused;
  assign seqctl.active_write         = seqctl_active_write;

  assign jobq_head_valid      = jobq.head_valid;
  assign jobq_head_flushed    = jobq.head_flushed;
  assign jobq_head_addr       = jobq.head.addr;
  assign jobq_head_ant_mask   = jobq.head.ant_mask;
  assign jobq_head_stamp      = jobq.head_stamp;
  assign jobq_head_layouts    = jobq.head_layouts;
  assign jobq_cycle           = jobq.cycle;
  assign jobq_csi_max_age     = jobq.csi_max_age;
  assign jobq_abort_job       = jobq.abort_job;
  assign jobq_result_space    = jobq.result_space;
  assign jobq_layout_overlong = jobq.layout_overlong;
  assign desc_rd_data         = desc.rd_data;
  assign desc_layout_cfg      = desc.layout_cfg;
  assign tmap_rd_data         = tmap.rd_data;
  assign seqctl_cancel_commit = seqctl.cancel_commit;
  assign seqctl_release_bank  = seqctl.release_bank;
  assign seqctl_csi_max_age   = seqctl.csi_max_age;
  assign seqctl_tone_shift    = seqctl.tone_shift;
  assign seltab_entries       = seltab.entries;
  assign seltab.rd_en         = seltab_rd_en;
  assign seltab.rd_cand       = seltab_rd_cand;
  assign seltab_rd_data       = seltab.rd_data;
  assign seltab.last_index    = seltab_last_index;
  assign seltab_last_sample   = seltab.last_sample;
  assign seltab_table_bad     = seltab.table_bad;

  // QUEUE HEAD
  // The user addresses leave on a port of their own, because the proof compares them only for a
  // job that can pass its mode check. The antenna mask is repeated for that condition.
  always_comb begin
    jobq_head      = jobq.head;
    jobq_head.addr = '0;
  end

  // DESIGN
  czf_regs dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr),
      .tsf    (tsf),
      .irq    (irq),
      .jobq   (jobq),
      .desc   (desc),
      .tmap   (tmap),
      .seqctl (seqctl),
      .seltab (seltab)
  );

endmodule
