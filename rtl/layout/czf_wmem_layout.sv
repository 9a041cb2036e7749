// Weight memory with 64-word banks, the top of its layout run.
module czf_wmem_layout
  import czf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    czf_wwrite_if.wmem wwrite,
    czf_wread_if.wmem  wread,
    czf_wpair_if.wmem  pair
);

  // Each array of 32 words keeps the full width of 1,536 bits and the tiling, so the macro pins
  // and the read path are those of the full memory, with one row of six macros an array in place
  // of two. The eight arrays hold 48 macros, half of the 96 of the full memory.
  localparam int LAYOUT_WORDS = 64;

  czf_wmem #(
      .WORDS(LAYOUT_WORDS)
  ) u_wmem (
      .clk   (clk),
      .rst_n (rst_n),
      .wwrite(wwrite),
      .wread (wread),
      .pair  (pair)
  );

endmodule
