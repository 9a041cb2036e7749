// Firmware controls and tone-path status between czf_regs and czf_seq.
interface czf_seqctl_if;
  import czf_pkg::*;

  // Controls
  logic                           cancel_commit;  // pulse
  logic        [       NBANK-1:0] release_bank;  // pulse a bank
  logic        [            31:0] csi_max_age;
  logic        [TONE_SHIFT_W-1:0] tone_shift;

  // Status
  bank_state_e [       NBANK-1:0] bank_state;
  logic                           active_bank;
  logic        [             1:0] pending_count;
  logic                           current_muted;

  // Events, each a one-cycle pulse
  logic                           ppdu_muted;
  logic                           tone_range;
  logic                           tone_sat;
  logic                           txv_refused;
  logic                           active_write;

  modport regs(
      output cancel_commit,
      output release_bank,
      output csi_max_age,
      output tone_shift,
      input bank_state,
      input active_bank,
      input pending_count,
      input current_muted,
      input ppdu_muted,
      input tone_range,
      input tone_sat,
      input txv_refused,
      input active_write
  );

  modport seq(
      input cancel_commit,
      input release_bank,
      input csi_max_age,
      input tone_shift,
      output bank_state,
      output active_bank,
      output pending_count,
      output current_muted,
      output ppdu_muted,
      output tone_range,
      output tone_sat,
      output txv_refused,
      output active_write
  );

endinterface
