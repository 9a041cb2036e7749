// czf_wprod_out on the ports of its own, at the delay depth of czf_wprod, for equivalence proofs.
module czf_wprod_out_eq
  import czf_pkg::*;
#(
    localparam int DELAY_DEPTH  = 256,
    localparam int DELAY_ADDR_W = $clog2(DELAY_DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic [DELAY_ADDR_W-1:0] delay,
    input logic [NLANE-1:0][ANT_W-1:0] antenna,
    input logic [NANT-1:0][NSTREAM-1:0] entry_used,

    // Corrected weights
    input logic w_valid,
    input logic [LANE_W-1:0] w_row,
    input logic [STREAM_W-1:0] w_col,
    input cfp_t w_data,

    // Scales
    input fp_t [NSTREAM-1:0] scales,
    input logic scale_load,
    input logic limited,

    // Half-word, saturation and limited flag
    input logic half,
    output whalf_t word,
    output logic [7:0] saturated,
    output logic word_limited,
    output logic overflow
);

  czf_wprod_out #(
      .DELAY_DEPTH(DELAY_DEPTH)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .delay       (delay),
      .antenna     (antenna),
      .entry_used  (entry_used),
      .w_valid     (w_valid),
      .w_row       (w_row),
      .w_col       (w_col),
      .w_data      (w_data),
      .scales      (scales),
      .scale_load  (scale_load),
      .limited     (limited),
      .half        (half),
      .word        (word),
      .saturated   (saturated),
      .word_limited(word_limited),
      .overflow    (overflow)
  );

endmodule
