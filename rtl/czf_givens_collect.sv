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

  // ROW WRITES
  typedef struct packed {
    logic [STEP_W-1:0]   step;
    logic [COUNT8_W-1:0] nt;
    logic [LAUNCH_W-1:0] launch;
  } write_t;

  write_t                 write_token;
  logic   [LOOKAHEAD-1:0] write_valid_pipe;
  logic                   write_valid;
  logic   [   LANE_W-1:0] write_row;
  logic                   write_row_used;

  czf_arith_delay #(
      .WIDTH($bits(write_t)),
      .DEPTH(LOOKAHEAD)
  ) u_token (
      .clk(clk),
      .d  ({token.step, token.nt, token.launch}),
      .q  (write_token)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || flush) write_valid_pipe <= '0;
    else write_valid_pipe <= {write_valid_pipe[LOOKAHEAD-2:0], token.valid};
  end

  assign write_valid = write_valid_pipe[LOOKAHEAD-1];
  assign write_row = LANE_W'(write_token.nt - COUNT8_W'(1) - COUNT8_W'(write_token.step));
  assign write_row_used = write_valid && COUNT8_W'(write_token.step) < write_token.nt;

  // EMISSION
  // Op 7 is the last op slot of a column, so every row is in once its slot has passed.
  logic                emit;
  logic [LAUNCH_W-1:0] emit_launch;
  logic [COUNT8_W-1:0] emit_nt;
  logic                read;
  logic [COUNT8_W-1:0] read_nt;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      emit <= 1'b0;
      read <= 1'b0;
    end else begin
      emit <= write_valid && write_token.step == STEP_W'(STEPS - 1);
      read <= emit;
    end
  end

  always_ff @(posedge clk) begin
    emit_launch <= write_token.launch;
    emit_nt     <= write_token.nt;
    read_nt     <= emit_nt;
  end

  cfp_t row_data[NLANE];

  for (genvar r = 0; r < NLANE; r++) begin : g_row
    czf_ram_1r1w #(
        .DEPTH(COLLECT_SLOTS),
        .WIDTH($bits(cfp_t))
    ) u_rows (
        .clk  (clk),
        .rst_n(rst_n),
        .re   (emit),
        .raddr(emit_launch[COLLECT_W-1:0]),
        .rdata(row_data[r]),
        .we   (write_row_used && write_row == LANE_W'(r)),
        .waddr(write_token.launch[COLLECT_W-1:0]),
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
      .re   (emit),
      .raddr(emit_launch),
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
    vcol.first     <= read_tag.first;
    vcol.last      <= read_tag.last;
    for (int r = 0; r < NLANE; r++) begin
      vcol.data[r] <= COUNT8_W'(r) < read_nt ? row_data[r] : '0;
    end
  end

endmodule
