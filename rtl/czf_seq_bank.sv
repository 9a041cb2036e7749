// Bank table, pending TX vectors, PPDU commit and dispatch grant of czf_seq.
module czf_seq_bank
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tone at the input port
    input  logic                      tone_valid,
    input  logic                      ppdu_start,
    output ppdu_cfg_t                 tone_cfg,
    output logic      [NGROUPS_W-1:0] tone_ngroups,

    // TX-vector checks
    input  logic        [    TXV_LAT:0] flight_valid,
    input  logic        [    TXV_LAT:0] flight_bank,
    input  logic                        push,
    input  ppdu_cfg_t                   push_cfg,
    input  logic        [NGROUPS_W-1:0] push_ngroups,
    output bank_state_e [    NBANK-1:0] state_next,
    output logic        [          1:0] pending_count_next,
    output bank_meta_t  [    NBANK-1:0] record,

    // Dispatch and job end
    input  logic       disp_req,
    output logic       disp_grant,
    output logic       grant_bank,
    input  logic       job_end,
    input  logic       job_ok,
    input  logic       job_bank,
    input  bank_meta_t job_meta,

    // Firmware
    input logic                    cancel_commit,
    input logic [       NBANK-1:0] release_bank,
    input logic [TONE_SHIFT_W-1:0] tone_shift,

    // Status
    output bank_state_e [NBANK-1:0] state,
    output logic                    active_bank,
    output logic        [      1:0] pending_count,
    output logic                    current_muted,
    output logic                    ppdu_muted,
    output logic        [NSLOT-1:0] slot_ref
);

  localparam int DEPTH = TXV_QUEUE_DEPTH;
  localparam int HOLD_W = $clog2(TONE_LAT + 1);
  localparam logic [HOLD_W-1:0] HOLD_CYCLES = HOLD_W'(TONE_LAT);
  localparam ppdu_cfg_t MUTED_CFG = '{muted: 1'b1, nfft: NFFT_256, default: '0};

  // BANK TABLE
  bank_state_e [    NBANK-1:0]                bank_state;
  bank_meta_t  [    NBANK-1:0]                meta;
  logic                                       active;
  logic                                       shadow;
  logic        [   HOLD_W-1:0]                swap_hold;  // no grant while nonzero

  // PENDING QUEUE
  logic        [    DEPTH-1:0]                pend_valid;
  ppdu_cfg_t   [    DEPTH-1:0]                pend_cfg;
  logic        [    DEPTH-1:0][NGROUPS_W-1:0] pend_ngroups;
  logic        [    DEPTH-1:0]                next_valid;
  ppdu_cfg_t   [    DEPTH-1:0]                next_cfg;
  logic        [    DEPTH-1:0][NGROUPS_W-1:0] next_ngroups;
  logic                                       placed;

  // CURRENT PPDU
  ppdu_cfg_t                                  current;
  logic        [NGROUPS_W-1:0]                current_ngroups;
  logic        [    NSLOT-1:0][   HOLD_W-1:0] slot_hold;  // replaced configurations, per slot

  logic                                       commit;
  logic                                       commit_take;
  logic                                       swap;
  ppdu_cfg_t                                  head_cfg;
  logic        [    NBANK-1:0]                named_pending;
  logic        [    NBANK-1:0]                named_flight;
  logic        [    NBANK-1:0]                release_ok;
  logic                                       grant;

  assign shadow = ~active;

  // COMMIT
  // The head is taken as it stood at the start of the cycle, so a vector accepted in the same
  // cycle never serves this PPDU.
  assign commit = tone_valid & ppdu_start;
  assign commit_take = commit & pend_valid[0];
  assign swap = commit_take & (pend_cfg[0].bank != active);

  always_comb begin
    head_cfg = pend_cfg[0];
    head_cfg.muted = 1'b0;
    head_cfg.shift = tone_shift;
  end

  always_comb begin
    tone_cfg = current;
    tone_ngroups = current_ngroups;
    if (commit) begin
      tone_cfg = pend_valid[0] ? head_cfg : MUTED_CFG;
      tone_ngroups = pend_ngroups[0];
    end
  end

  // REFERENCES
  always_comb begin
    named_pending = '0;
    named_flight  = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (pend_valid[i]) named_pending[pend_cfg[i].bank] = 1'b1;
    end
    for (int f = 0; f <= TXV_LAT; f++) begin
      if (flight_valid[f]) named_flight[flight_bank[f]] = 1'b1;
    end
  end

  // GRANT AND RELEASE
  // The grant is given in the cycle that moves the shadow to WRITING, so a request withdrawn by an
  // abort in that cycle still sees it and gives the bank back.
  assign grant = disp_req
      & (bank_state[shadow] == BANK_EMPTY || bank_state[shadow] == BANK_USED)
      & ~named_pending[shadow] & ~named_flight[shadow] & (swap_hold == '0);

  assign disp_grant = grant;
  assign grant_bank = shadow;

  always_comb begin
    for (int b = 0; b < NBANK; b++) begin
      release_ok[b] = release_bank[b] & (active != 1'(b)) & (bank_state[b] != BANK_WRITING)
          & ~named_pending[b] & ~named_flight[b] & ~(grant & (shadow == 1'(b)));
    end
  end

  // BANK STATE
  always_comb begin
    state_next = bank_state;
    for (int b = 0; b < NBANK; b++) begin
      if (commit_take && pend_cfg[0].bank == 1'(b) && bank_state[b] == BANK_READY) begin
        state_next[b] = BANK_USED;
      end
      if (release_ok[b]) state_next[b] = BANK_EMPTY;
      if (job_end && job_bank == 1'(b)) state_next[b] = job_ok ? BANK_READY : BANK_EMPTY;
      if (grant && shadow == 1'(b)) state_next[b] = BANK_WRITING;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_state <= {NBANK{BANK_EMPTY}};
      active <= 1'b0;
      swap_hold <= '0;
    end else begin
      bank_state <= state_next;
      if (swap) active <= pend_cfg[0].bank;
      if (swap) swap_hold <= HOLD_CYCLES;
      else if (swap_hold != '0) swap_hold <= swap_hold - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (job_end && job_ok) meta[job_bank] <= job_meta;
  end

  // PENDING QUEUE UPDATE
  // Pop for the commit, then cancel, then push, so a vector accepted in the cycle of a cancel is
  // kept.
  always_comb begin
    next_valid   = pend_valid;
    next_cfg     = pend_cfg;
    next_ngroups = pend_ngroups;
    if (commit_take) begin
      for (int i = 0; i < DEPTH - 1; i++) begin
        next_valid[i]   = pend_valid[i+1];
        next_cfg[i]     = pend_cfg[i+1];
        next_ngroups[i] = pend_ngroups[i+1];
      end
      next_valid[DEPTH-1] = 1'b0;
    end
    if (cancel_commit) next_valid = '0;
    placed = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (push && !placed && !next_valid[i]) begin
        next_valid[i]   = 1'b1;
        next_cfg[i]     = push_cfg;
        next_ngroups[i] = push_ngroups;
        placed          = 1'b1;
      end
    end
  end

  always_comb begin
    pending_count_next = '0;
    for (int i = 0; i < DEPTH; i++) pending_count_next = pending_count_next + 2'(next_valid[i]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) pend_valid <= '0;
    else pend_valid <= next_valid;
  end

  always_ff @(posedge clk) begin
    pend_cfg     <= next_cfg;
    pend_ngroups <= next_ngroups;
  end

  // CURRENT CONFIGURATION
  always_ff @(posedge clk) begin
    if (!rst_n) current <= MUTED_CFG;
    else if (commit) current <= tone_cfg;
  end

  assign ppdu_muted = commit & ~pend_valid[0];

  always_ff @(posedge clk) begin
    if (commit) current_ngroups <= tone_ngroups;
  end

  // A replaced configuration keeps its slot locked for L cycles, while its last tones drain.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_hold <= '0;
    end else begin
      for (int s = 0; s < NSLOT; s++) begin
        if (commit && !current.muted && current.tmap_slot == SLOT_W'(s)) begin
          slot_hold[s] <= HOLD_CYCLES;
        end else if (slot_hold[s] != '0) begin
          slot_hold[s] <= slot_hold[s] - 1'b1;
        end
      end
    end
  end

  // SLOT REFERENCES
  always_comb begin
    for (int s = 0; s < NSLOT; s++) begin
      slot_ref[s] = (slot_hold[s] != '0) | (~current.muted & (current.tmap_slot == SLOT_W'(s)))
          | (job_end & job_ok & (job_meta.tmap_slot == SLOT_W'(s)));
      for (int i = 0; i < DEPTH; i++) begin
        slot_ref[s] = slot_ref[s] | (pend_valid[i] & (pend_cfg[i].tmap_slot == SLOT_W'(s)));
      end
      for (int b = 0; b < NBANK; b++) begin
        slot_ref[s] = slot_ref[s]
            | ((bank_state[b] == BANK_READY || bank_state[b] == BANK_USED)
               & (meta[b].tmap_slot == SLOT_W'(s)));
      end
    end
  end

  // STATUS
  assign record        = meta;
  assign state         = bank_state;
  assign active_bank   = active;
  assign current_muted = current.muted;

  always_comb begin
    pending_count = '0;
    for (int i = 0; i < DEPTH; i++) pending_count = pending_count + 2'(pend_valid[i]);
  end

endmodule
