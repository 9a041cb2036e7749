// Gathers the rows of each column as they leave the array and sends whole columns to czf_gram.
module czf_givens_collect
  import czf_pkg::*;
  import czf_givens_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Column tags, written at launch
    input logic                       tag_we,
    input logic        [LAUNCH_W-1:0] tag_waddr,
    input column_tag_t                tag_wdata,

    // The angle set, stages and column are spent in the array.
    /* verilator lint_off UNUSEDSIGNAL */
    input op_token_t token,  // LOOKAHEAD cycles ahead of its row
    /* verilator lint_on UNUSEDSIGNAL */
    input cfp_t      row,

    czf_vcol_if.givens vcol
);

  localparam int BEAT_W = $clog2(NBEAT);
  localparam int SLOT_ADDR_W = COLLECT_W + BEAT_W;

  // ROW WRITES
  // Row l goes to RAM l mod 8, at the column's slot and the beat of the row.
  typedef struct packed {
    logic                   wide;
    logic [STEP_W-1:0]      step;
    logic [ANT_COUNT_W-1:0] nt;
    logic [LAUNCH_W-1:0]    launch;
  } write_t;

  write_t                 write_token;
  logic   [LOOKAHEAD-1:0] write_valid_pipe;
  logic                   write_valid;
  logic   [    ROW_W-1:0] write_row;
  logic                   write_row_used;
  logic                   write_last_step;

  czf_arith_delay #(
      .WIDTH($bits(write_t)),
      .DEPTH(LOOKAHEAD)
  ) u_token (
      .clk(clk),
      .d  ({token.wide, token.step, token.nt, token.launch}),
      .q  (write_token)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush) write_valid_pipe <= '0;
    else write_valid_pipe <= {write_valid_pipe[LOOKAHEAD-2:0], token.valid};
  end

  assign write_valid = write_valid_pipe[LOOKAHEAD-1];
  assign write_row = ROW_W'(write_token.nt - ANT_COUNT_W'(1) - ANT_COUNT_W'(write_token.step));
  assign write_row_used = write_valid && ANT_COUNT_W'(write_token.step) < write_token.nt;
  assign write_last_step = write_token.step ==
      (write_token.wide ? STEP_W'(FRAME_WIDE - 1) : STEP_W'(FRAME_NARROW - 1));

  // EMISSION
  // Op F-1 is the last op slot of a column, so every row is in once its slot has passed. Beat 0
  // is read in the next cycle, and at F = 16 beat 1 in the cycle after.
  logic                   emit;
  logic [   LAUNCH_W-1:0] emit_launch;
  logic [ANT_COUNT_W-1:0] emit_nt;
  logic                   emit_wide;
  logic                   emit_second;
  logic [   LAUNCH_W-1:0] second_launch;
  logic [ANT_COUNT_W-1:0] second_nt;
  logic                   read_en;
  logic [   LAUNCH_W-1:0] read_launch;
  logic                   read;
  logic                   read_beat;
  logic                   read_wide;
  logic [ANT_COUNT_W-1:0] read_nt;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      emit        <= 1'b0;
      emit_second <= 1'b0;
      read        <= 1'b0;
    end else begin
      emit        <= write_valid && write_last_step;
      emit_second <= emit && emit_wide;
      read        <= read_en;
    end
  end

  always_ff @(posedge clk) begin
    emit_launch   <= write_token.launch;
    emit_nt       <= write_token.nt;
    emit_wide     <= write_token.wide;
    second_launch <= emit_launch;
    second_nt     <= emit_nt;
  end

  // Columns leave a frame apart, so beat 1 of one never meets beat 0 of the next.
  assign read_en     = emit || emit_second;
  assign read_launch = emit_second ? second_launch : emit_launch;

  always_ff @(posedge clk) begin
    read_beat <= emit_second;
    read_wide <= emit_second || emit_wide;
    read_nt   <= emit_second ? second_nt : emit_nt;
  end

  cfp_t row_data[NLANE];

  for (genvar r = 0; r < NLANE; r++) begin : g_row
    czf_ram_1r1w #(
        .DEPTH(COLLECT_SLOTS * NBEAT),
        .WIDTH($bits(cfp_t))
    ) u_rows (
        .clk  (clk),
        .rst_n(rst_n),
        .re   (read_en),
        .raddr(SLOT_ADDR_W'({read_launch[COLLECT_W-1:0], emit_second})),
        .rdata(row_data[r]),
        .we   (write_row_used && write_row[LANE_W-1:0] == LANE_W'(r)),
        .waddr(SLOT_ADDR_W'({write_token.launch[COLLECT_W-1:0], write_row[ROW_W-1:LANE_W]})),
        .wdata(row)
    );
  end

  column_tag_t read_tag;

  czf_ram_1r1w #(
      .DEPTH(LAUNCHES),
      .WIDTH($bits(column_tag_t))
  ) u_tags (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (read_en),
      .raddr(read_launch),
      .rdata(read_tag),
      .we   (tag_we),
      .waddr(tag_waddr),
      .wdata(tag_wdata)
  );

  // OUTPUT REGISTER
  always_ff @(posedge clk) begin
    if (!rst_n || flush) vcol.valid <= 1'b0;
    else vcol.valid <= read;
  end

  always_ff @(posedge clk) begin
    vcol.grp       <= read_tag.grp;
    vcol.grp_first <= read_tag.grp_first;
    vcol.grp_last  <= read_tag.grp_last;
    vcol.user      <= read_tag.user;
    vcol.stream    <= read_tag.stream;
    vcol.beat      <= read_beat;
    vcol.first     <= read_tag.first && !read_beat;
    vcol.last      <= read_tag.last && (read_beat || !read_wide);
    for (int r = 0; r < NLANE; r++) begin
      vcol.data[r] <= ANT_COUNT_W'({read_beat, LANE_W'(r)}) < read_nt ? row_data[r] : '0;
    end
  end

endmodule
