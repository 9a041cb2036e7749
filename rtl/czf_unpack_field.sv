// Window shift, field split and angle index of one descriptor pair.
module czf_unpack_field
  import czf_pkg::*;
#(
    parameter int WORD_BITS_W = 7
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 clear,
    input logic                                                 in_valid,
    input logic               [     USER_W-1:0]                 in_user,
    input logic                                                 in_last,
    input logic                                                 in_open,
    input logic                                                 in_second,
    input logic               [    GROUP_W-1:0]                 in_grp,
    input logic                                                 in_grp_first,
    input logic                                                 in_grp_last,
    input desc_entry_t                                          in_entry0,
    input desc_entry_t                                          in_entry1,
    input logic                                                 in_swap,
    input logic               [WORD_BITS_W-1:0]                 in_bit,
    input logic               [            1:0][AXI_DATA_W-1:0] rd_data,
          czf_angle_if.unpack                                   angle
);

  localparam int FIELD_MAX_W = 16;
  localparam int WIDTH_W = $clog2(FIELD_MAX_W) + 1;
  localparam int PHI_TOP = ANGLE_INDEX_W - 1;  // 2k+1 of a b-bit phi code is shifted by 9 - b
  localparam int PSI_TOP = ANGLE_INDEX_W - 3;  // and of a psi code by 7 - b
  localparam int SHIFT_W = $clog2(ANGLE_INDEX_W);
  localparam int CODE_W = ANGLE_INDEX_W - 1;  // widest angle code
  localparam int PAIR_BITS = FIELD_MAX_W + CODE_W;  // a field of any width, then an angle

  // The code with a one below it, (2k + 1), shifted up to the top of the angle range.
  function automatic logic [ANGLE_INDEX_W-1:0] angle_index(
      input logic is_psi, input logic [WIDTH_W-1:0] width, input logic [CODE_W-1:0] code);
    logic [WIDTH_W-1:0] top;
    logic [SHIFT_W-1:0] shift;
    top   = is_psi ? WIDTH_W'(PSI_TOP) : WIDTH_W'(PHI_TOP);
    shift = (width > top) ? '0 : SHIFT_W'(top - width);
    return {code, 1'b1} << shift;
  endfunction

  function automatic logic [CODE_W-1:0] low_bits(input logic [CODE_W-1:0] bits,
                                                 input logic [WIDTH_W-1:0] width);
    logic [CODE_W-1:0] mask;
    mask = CODE_W'(((FIELD_MAX_W + 1)'(1) << width) - 1'b1);
    return bits & mask;
  endfunction

  function automatic logic is_angle(input field_type_e kind);
    return kind == FIELD_PHI || kind == FIELD_PSI;
  endfunction

  // STAGE I: WINDOW OF THE PAIR
  // The pair starts in the low word and never reaches past the next word.
  logic                           i_valid;
  logic        [      USER_W-1:0] i_user;
  logic                           i_last;
  logic                           i_open;
  logic                           i_second;
  logic        [     GROUP_W-1:0] i_grp;
  logic                           i_grp_first;
  logic                           i_grp_last;
  desc_entry_t                    i_entry0;
  desc_entry_t                    i_entry1;
  logic                           i_swap;
  logic        [ WORD_BITS_W-1:0] i_bit;
  logic        [2*AXI_DATA_W-1:0] window;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) i_valid <= 1'b0;
    else i_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    i_user      <= in_user;
    i_last      <= in_last;
    i_open      <= in_open;
    i_second    <= in_second;
    i_grp       <= in_grp;
    i_grp_first <= in_grp_first;
    i_grp_last  <= in_grp_last;
    i_entry0    <= in_entry0;
    i_entry1    <= in_entry1;
    i_swap      <= in_swap;
    i_bit       <= in_bit;
  end

  assign window = i_swap ? {rd_data[0], rd_data[1]} : {rd_data[1], rd_data[0]};

  logic                        j_valid;
  logic        [   USER_W-1:0] j_user;
  logic                        j_last;
  logic                        j_open;
  logic                        j_second;
  logic        [  GROUP_W-1:0] j_grp;
  logic                        j_grp_first;
  logic                        j_grp_last;
  // The reserved bits of the entries are not used.
  /* verilator lint_off UNUSEDSIGNAL */
  desc_entry_t                 j_entry0;
  desc_entry_t                 j_entry1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [PAIR_BITS-1:0] j_bits;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) j_valid <= 1'b0;
    else j_valid <= i_valid;
  end

  always_ff @(posedge clk) begin
    j_user      <= i_user;
    j_last      <= i_last;
    j_open      <= i_open;
    j_second    <= i_second;
    j_grp       <= i_grp;
    j_grp_first <= i_grp_first;
    j_grp_last  <= i_grp_last;
    j_entry0    <= i_entry0;
    j_entry1    <= i_entry1;
    j_bits      <= window[{1'b0, i_bit}+:PAIR_BITS];
  end

  // STAGE J: FIELDS AND ANGLE INDICES
  logic [WIDTH_W-1:0] width0;
  logic [WIDTH_W-1:0] width1;
  logic [ CODE_W-1:0] code0;
  logic [ CODE_W-1:0] code1;
  logic [ CODE_W-1:0] rest;
  logic [        1:0] send;

  assign width0 = WIDTH_W'(j_entry0.width_m1) + 1'b1;
  assign width1 = WIDTH_W'(j_entry1.width_m1) + 1'b1;
  assign rest   = CODE_W'(j_bits >> width0);
  assign code0  = low_bits(j_bits[CODE_W-1:0], width0);
  assign code1  = low_bits(rest, width1);
  assign send   = {j_second && is_angle(j_entry1.kind), is_angle(j_entry0.kind)};

  // A pair without angles still sends a beat when it opens the group or ends a user. The givens
  // window starts at the group's first beat, so a layout that begins with skip fields must not
  // delay it.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) angle.valid <= 1'b0;
    else angle.valid <= j_valid && (|send || j_open || j_last);
  end

  always_ff @(posedge clk) begin
    angle.angle_valid <= send;
    angle.is_psi      <= {j_entry1.kind == FIELD_PSI, j_entry0.kind == FIELD_PSI};
    angle.row         <= {j_entry1.row_high, j_entry1.row_low, j_entry0.row_high, j_entry0.row_low};
    angle.col         <= {j_entry1.col, j_entry0.col};
    angle.index[0]    <= angle_index(j_entry0.kind == FIELD_PSI, width0, code0);
    angle.index[1]    <= angle_index(j_entry1.kind == FIELD_PSI, width1, code1);
    angle.user        <= j_user;
    angle.grp         <= j_grp;
    angle.user_last   <= j_last;
    angle.grp_first   <= j_grp_first;
    angle.grp_last    <= j_grp_last;
  end

endmodule
