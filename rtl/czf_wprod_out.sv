// Weight scaling, Q1.11 rounding and assembly of the 3,072-bit word, sent a half-word a beat.
module czf_wprod_out
  import czf_pkg::*;
  import czf_fp_pkg::*;
#(
    parameter  int DELAY_DEPTH  = 256,
    localparam int DELAY_ADDR_W = $clog2(DELAY_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [DELAY_ADDR_W-1:0] delay,  // cycles from a corrected weight to its scaling
    input logic [NANT-1:0][ANT_W-1:0] antenna,  // physical antenna of each row
    input logic [NANT-1:0][NSTREAM-1:0] entry_used,  // coefficients of the job's antennas and columns
    // Corrected weights, column by column
    input logic w_valid,
    input logic [ANT_W-1:0] w_row,
    input logic [STREAM_W-1:0] w_col,
    input cfp_t w_data,
    // Scales of the next group, loaded for its scaling window
    input fp_t [NSTREAM-1:0] scales,
    input logic scale_load,
    input logic limited,  // the limits scaled that group
    // Half-word of the group's word, its saturated parts and whether it was limited
    input logic half,
    output whalf_t word,
    output logic [WORD_SAT_W-1:0] saturated,
    output logic word_limited,
    output logic overflow
);

  typedef struct packed {
    logic                valid;
    logic [ANT_W-1:0]    row;
    logic [STREAM_W-1:0] col;
    cfp_t                data;
  } delayed_t;

  // DELAY LINE
  // Every cycle is written, idle ones as not valid, so the ring needs no occupancy control. A slot
  // is read delay - 2 cycles after its write, so reads are ignored for that long after reset or a
  // clear. Waiting for the whole ring to wrap would drop a group that starts soon after a start. A
  // delay below 3, as after reset, would read ahead of the writes and never warms the ring.
  logic     [DELAY_ADDR_W-1:0] write_ptr;
  logic     [DELAY_ADDR_W-1:0] read_ptr;
  logic     [  DELAY_ADDR_W:0] warm_count;
  logic                        warm;
  delayed_t                    delay_in;
  delayed_t                    delay_out;

  // The ring is read two cycles before the scaling, one for the RAM and one for the operands. The
  // read pointer is formed a cycle ahead for the RAM pins, and the one read after a clear, with
  // the delay of the previous job, falls before the ring is warm.
  assign delay_in = '{valid: w_valid, row: w_row, col: w_col, data: w_data};
  assign warm = delay > DELAY_ADDR_W'(2)
      && warm_count + (DELAY_ADDR_W + 1)'(2) >= (DELAY_ADDR_W + 1)'(delay);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      write_ptr  <= '0;
      warm_count <= '0;
    end else begin
      write_ptr <= write_ptr + 1'b1;
      if (!warm) warm_count <= warm_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_ptr <= DELAY_ADDR_W'(2) - delay;
    end else begin
      read_ptr <= write_ptr + DELAY_ADDR_W'(3) - delay;
    end
  end

  czf_ram_1r1w #(
      .DEPTH(DELAY_DEPTH),
      .WIDTH($bits(delayed_t))
  ) u_delay (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (1'b1),
      .raddr(read_ptr),
      .rdata(delay_out),
      .we   (1'b1),
      .waddr(write_ptr),
      .wdata(delay_in)
  );

  logic read_warm;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_warm <= 1'b0;
    end else begin
      read_warm <= warm;
    end
  end

  // OPERANDS
  // The scale of each entry is picked a cycle ahead, from the scales that the held set will have
  // in the scaling cycle, so the multipliers start from flops.
  fp_t  [ NSTREAM-1:0] scale;
  fp_t  [ NSTREAM-1:0] scale_next;
  logic                scale_limited;
  logic                operand_valid;
  logic [   ANT_W-1:0] operand_row;
  logic [STREAM_W-1:0] operand_col;
  cfp_t                operand_data;
  fp_t                 operand_scale;

  assign scale_next = scale_load ? scales : scale;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      scale_limited <= 1'b0;
    end else if (scale_load) begin
      scale_limited <= limited;
    end
  end

  always_ff @(posedge clk) begin
    if (scale_load) scale <= scales;
    operand_data  <= delay_out.data;
    operand_scale <= scale_next[delay_out.col];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operand_row <= '0;
      operand_col <= '0;
    end else begin
      operand_row <= delay_out.row;
      operand_col <= delay_out.col;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      operand_valid <= 1'b0;
    end else begin
      operand_valid <= read_warm && delay_out.valid;
    end
  end

  // SCALING
  cfp_t                scaled;
  logic                scale_overflow;
  logic [FMUL_LAT-1:0] scale_valid;
  logic [   ANT_W-1:0] scale_row      [FMUL_LAT];
  logic [STREAM_W-1:0] scale_col      [FMUL_LAT];

  czf_cscale u_scale (
      .clk     (clk),
      .a       (operand_data),
      .r       (operand_scale),
      .y       (scaled),
      .overflow(scale_overflow)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      scale_valid <= '0;
    end else begin
      scale_valid <= {scale_valid[FMUL_LAT-2:0], operand_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_row <= '{default: '0};
      scale_col <= '{default: '0};
    end else begin
      scale_row[0] <= operand_row;
      scale_col[0] <= operand_col;
      for (int s = 1; s < FMUL_LAT; s++) begin
        scale_row[s] <= scale_row[s-1];
        scale_col[s] <= scale_col[s-1];
      end
    end
  end

  // ROUNDING
  q11_t                            real_q;
  q11_t                            imag_q;
  logic                            round_valid;
  logic                            round_first;
  logic [$clog2(NANT*NSTREAM)-1:0] round_slot;
  logic [             WCOEF_W-1:0] round_coef;
  logic [                     1:0] round_saturated;

  assign real_q = fp_to_q11(scaled.re);
  assign imag_q = fp_to_q11(scaled.im);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      round_valid <= 1'b0;
    end else begin
      round_valid <= scale_valid[FMUL_LAT-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      round_first     <= 1'b0;
      round_slot      <= '0;
      round_saturated <= '0;
    end else begin
      round_first     <= scale_row[FMUL_LAT-1] == '0 && scale_col[FMUL_LAT-1] == '0;
      round_slot      <= {antenna[scale_row[FMUL_LAT-1]], scale_col[FMUL_LAT-1]};
      round_saturated <= 2'(real_q.saturated) + 2'(imag_q.saturated);
    end
  end

  always_ff @(posedge clk) begin
    round_coef <= {imag_q.value, real_q.value};
  end

  // WORD ASSEMBLY
  // A group's word stays whole from its last entry to the first entry of the next group, one
  // period after its own first entry, and the half that holds the last entry is written in that
  // cycle. The last entry is the highest active row of the last column, so every entry of the
  // other half is in a cycle earlier, and that half is sent from the same register then.
  logic [NANT*NSTREAM-1:0][WCOEF_W-1:0] coefficients;

  always_ff @(posedge clk) begin
    if (round_valid) coefficients[round_slot] <= round_coef;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      saturated <= '0;
    end else if (round_valid) begin
      saturated <= (round_first ? WORD_SAT_W'(0) : saturated) + WORD_SAT_W'(round_saturated);
    end
  end

  // The group's first entry is rounded inside its scaling window, so the flag held with the scales
  // is still the group's own.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      word_limited <= 1'b0;
    end else if (round_valid && round_first) begin
      word_limited <= scale_limited;
    end
  end

  wword_t word_mask;
  wword_t word_whole;

  always_comb begin
    for (int p = 0; p < NANT; p++) begin
      for (int c = 0; c < NSTREAM; c++) begin
        word_mask[WCOEF_W*(NSTREAM*p+c)+:WCOEF_W] = {WCOEF_W{entry_used[p][c]}};
      end
    end
  end

  assign word_whole = coefficients & word_mask;
  assign word = half ? word_whole[WHALF_W+:WHALF_W] : word_whole[0+:WHALF_W];

  assign overflow = scale_valid[FMUL_LAT-1] && scale_overflow;

endmodule
