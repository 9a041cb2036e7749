// Weight interpolation: every part of the word moved from group g towards g + 1 by alpha/256.
module czf_winterp
  import czf_pkg::*;
(
    input logic clk,
    // The weight registers hold data only, so the reset and the valid serve the bound checker.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic rst_n,
    /* verilator lint_on UNUSEDSIGNAL */

    czf_wpair_if.winterp pair,
    czf_tone_if.winterp  tone
);

  // ANTENNA HALVES
  // Half a takes antennas 8a to 8a + 7, the lower or upper half-word of both words and of the
  // weights. Each half keeps its own fraction copies.
  for (genvar a = 0; a < NHALF; a++) begin : g_half
    czf_winterp_half u_half (
        .clk        (clk),
        .in_alpha   (pair.alpha),
        .in_w0      (pair.w0[WHALF_W*a+:WHALF_W]),
        .in_w1      (pair.w1[WHALF_W*a+:WHALF_W]),
        .out_weights(tone.weights[WHALF_W*a+:WHALF_W])
    );
  end

endmodule
