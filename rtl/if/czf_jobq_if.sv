// Job queue head, commands and job results between czf_regs and czf_jobctl.
interface czf_jobq_if;
  import czf_pkg::*;

  localparam int COUNT_W = 32;  // result counters and cycle stamps
  localparam int SINGULAR_W = NGROUPS_W;

  // Queue head
  logic head_valid;
  logic head_flushed;  // marked by CTRL.FLUSH while queued
  job_t head;
  logic [COUNT_W-1:0] head_stamp;  // cycle of the doorbell access
  logic [NLAYOUT-1:0] head_layouts;  // layouts the head names, its candidates' for a selection job
  logic pop;

  // Shared time base and limits
  logic [COUNT_W-1:0] cycle;  // free-running cycle count
  logic [31:0] csi_max_age;

  // Commands
  logic abort_job;  // high in the CTRL.ABORT write cycle

  // Result push
  logic result_space;  // result FIFO has a free entry this cycle
  logic result_push;
  logic [7:0] result_id;
  job_status_e result_status;
  logic result_bank;
  logic result_overflow;
  logic [SINGULAR_W-1:0] result_singular;
  logic [COUNT_W-1:0] result_weight_sat;
  logic [COUNT_W-1:0] result_cycles_doorbell;
  logic [COUNT_W-1:0] result_cycles_dispatch;
  logic [COUNT_W-1:0] result_slot_delay;
  logic [SINGULAR_W-1:0] result_limited;
  logic [COUNT8_W-1:0] result_sel_users;  // zero but for a selection job ending OK
  logic [COUNT8_W-1:0] result_sel_streams;
  logic [NUSER-1:0][CAND_W-1:0] result_sel_order;

  // Engine status
  logic busy;
  logic reads_owed;
  logic [NLAYOUT-1:0] run_layouts;  // layouts named by the job in the engine
  logic [NSLOT-1:0] run_slots;  // tone-map slot named by the job in the engine
  logic run_sel;  // a selection job is in the engine

  // Layouts whose field widths add up to more than their group bits
  logic [NLAYOUT-1:0] layout_overlong;

  // Events, one-cycle pulses
  logic slot_skipped;
  logic weight_saturated;
  logic group_singular;
  logic axi_error;

  modport regs(
      output head_valid,
      output head_flushed,
      output head,
      output head_stamp,
      output head_layouts,
      input pop,
      output cycle,
      output csi_max_age,
      output abort_job,
      output result_space,
      input result_push,
      input result_id,
      input result_status,
      input result_bank,
      input result_overflow,
      input result_singular,
      input result_weight_sat,
      input result_cycles_doorbell,
      input result_cycles_dispatch,
      input result_slot_delay,
      input result_limited,
      input result_sel_users,
      input result_sel_streams,
      input result_sel_order,
      input busy,
      input reads_owed,
      input run_layouts,
      input run_slots,
      input run_sel,
      output layout_overlong,
      input slot_skipped,
      input weight_saturated,
      input group_singular,
      input axi_error
  );

  modport jobctl(
      input head_valid,
      input head_flushed,
      input head,
      input head_stamp,
      input head_layouts,
      output pop,
      input cycle,
      input csi_max_age,
      input abort_job,
      input result_space,
      output result_push,
      output result_id,
      output result_status,
      output result_bank,
      output result_overflow,
      output result_singular,
      output result_weight_sat,
      output result_cycles_doorbell,
      output result_cycles_dispatch,
      output result_slot_delay,
      output result_limited,
      output result_sel_users,
      output result_sel_streams,
      output result_sel_order,
      output busy,
      output reads_owed,
      output run_layouts,
      output run_slots,
      output run_sel,
      input layout_overlong,
      output slot_skipped,
      output weight_saturated,
      output group_singular,
      output axi_error
  );

endinterface
