// Reference bank table, pending queue and checks in flight, kept from the ports of czf_seq.
module czf_seq_bank_ref
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // TX vectors and their responses
    input logic            txv_valid,
    input logic            txv_bank,
    input logic [     2:0] txv_nfft,
    input logic [NANT-1:0] txv_ant_mask,
    input logic            txv_resp_valid,
    input logic            txv_resp_accept,

    // Events on the bank table
    input logic             commit,         // valid tone carrying PPDU start
    input logic             cancel_commit,
    input logic [NBANK-1:0] release_bank,
    input logic             disp_grant,
    input logic             grant_bank,
    input logic             job_end,
    input logic             job_ok,
    input logic             job_bank,
    input logic [ NANT+2:0] job_mode,       // FFT code and antenna mask of the ending job

    // Reference state
    output bank_state_e [NBANK-1:0] state,
    output logic active_bank,
    output logic [TXV_QUEUE_DEPTH-1:0] pend_valid,
    output logic [TXV_QUEUE_DEPTH-1:0] pend_bank,
    output logic [TXV_QUEUE_DEPTH-1:0][NANT+2:0] pend_mode,  // FFT code and antenna mask
    output logic [NBANK-1:0][NANT+2:0] record_mode,  // FFT code and mask of each bank's job
    output logic [NBANK-1:0] named_flight,
    output logic resp_bank,  // bank of the vector answered now
    output logic [NANT+2:0] resp_mode,  // FFT code and mask of the vector answered now
    output logic queue_full
);

  localparam int DEPTH = TXV_QUEUE_DEPTH;

  // CHECKS IN FLIGHT
  // Entry f holds the vector presented f cycles ago, so entry TXV_LAT is answered now.
  logic [TXV_LAT:1]           flight_valid;
  logic [TXV_LAT:1]           flight_bank;
  logic [TXV_LAT:1][NANT+2:0] flight_mode;

  always_ff @(posedge clk) begin
    if (!rst_n) flight_valid <= '0;
    else flight_valid <= {flight_valid[TXV_LAT-1:1], txv_valid};
  end

  always_ff @(posedge clk) begin
    flight_bank <= {flight_bank[TXV_LAT-1:1], txv_bank};
    flight_mode <= {flight_mode[TXV_LAT-1:1], txv_nfft, txv_ant_mask};
  end

  assign resp_bank = flight_bank[TXV_LAT];
  assign resp_mode = flight_mode[TXV_LAT];

  always_comb begin
    named_flight = '0;
    if (txv_valid) named_flight[txv_bank] = 1'b1;
    for (int f = 1; f <= TXV_LAT; f++) begin
      if (flight_valid[f]) named_flight[flight_bank[f]] = 1'b1;
    end
  end

  // PENDING QUEUE
  logic [DEPTH-1:0]           next_valid;
  logic [DEPTH-1:0]           next_bank;
  logic [DEPTH-1:0][NANT+2:0] next_mode;
  logic [NBANK-1:0]           named_pending;
  logic                       take;
  logic                       push;

  always_comb begin
    named_pending = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (pend_valid[i]) named_pending[pend_bank[i]] = 1'b1;
    end
  end

  assign queue_full = &pend_valid;
  assign take = commit & pend_valid[0];
  assign push = txv_resp_valid & txv_resp_accept;

  // Pop for the PPDU start, then cancel, then push the accepted vector.
  always_comb begin
    logic placed;
    next_valid = pend_valid;
    next_bank  = pend_bank;
    next_mode  = pend_mode;
    if (take) begin
      next_valid = pend_valid >> 1;
      next_bank  = pend_bank >> 1;
      next_mode  = pend_mode >> (NANT + 3);
    end
    if (cancel_commit) next_valid = '0;
    placed = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (push && !placed && !next_valid[i]) begin
        next_valid[i] = 1'b1;
        next_bank[i]  = resp_bank;
        next_mode[i]  = flight_mode[TXV_LAT];
        placed        = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) pend_valid <= '0;
    else pend_valid <= next_valid;
  end

  always_ff @(posedge clk) begin
    pend_bank <= next_bank;
    pend_mode <= next_mode;
  end

  // BANK STATES
  bank_state_e [NBANK-1:0] next_state;

  always_comb begin
    next_state = state;
    for (int b = 0; b < NBANK; b++) begin
      if (take && pend_bank[0] == 1'(b) && state[b] == BANK_READY) next_state[b] = BANK_USED;
      if (release_bank[b] && active_bank != 1'(b) && state[b] != BANK_WRITING
          && !named_pending[b] && !named_flight[b]) begin
        next_state[b] = BANK_EMPTY;
      end
      if (job_end && job_bank == 1'(b)) next_state[b] = job_ok ? BANK_READY : BANK_EMPTY;
      if (disp_grant && grant_bank == 1'(b)) next_state[b] = BANK_WRITING;
    end
  end

  // BANK RECORDS
  // A job that ends well writes the FFT size and the mask that TX vectors must match. The records
  // are RAM-like and keep their contents through a reset.
  always_ff @(posedge clk) begin
    if (job_end && job_ok) record_mode[job_bank] <= job_mode;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= {NBANK{BANK_EMPTY}};
      active_bank <= 1'b0;
    end else begin
      state <= next_state;
      if (take) active_bank <= pend_bank[0];
    end
  end

endmodule
