// PDK RAM macro shapes and the tiling choice of the RAM wrappers.
package czf_ram_pkg;

  // SIZES
  localparam int FLOP_MAX_BITS = 4096;  // larger arrays go to macros
  localparam longint HALO_NM = 2000;  // placement halo on each side of a macro

  // ONE-PORT MACROS (fakeram7)
  localparam int RAM_64X21 = 0;
  localparam int RAM_64X25 = 1;
  localparam int RAM_64X28 = 2;
  localparam int RAM_64X256 = 3;
  localparam int RAM_128X64 = 4;
  localparam int RAM_256X32 = 5;
  localparam int RAM_256X34 = 6;
  localparam int RAM_256X256 = 7;
  localparam int RAM_2048X39 = 8;
  localparam int RAM_COUNT = 9;

  localparam int RAM_DEPTH[RAM_COUNT] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int RAM_WIDTH[RAM_COUNT] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};
  localparam longint RAM_X_NM[RAM_COUNT] = '{
      5510,
      13110,
      14630,
      33250,
      16720,
      8360,
      8930,
      33250,
      20330
  };
  localparam longint RAM_Y_NM[RAM_COUNT] = '{
      11200,
      6000,
      6000,
      46800,
      21600,
      42000,
      42000,
      84000,
      166600
  };

  // TILING CHOICE

  function automatic int tiles(input int depth, input int width, input int macro_depth,
                               input int macro_width);
    return ((depth + macro_depth - 1) / macro_depth) * ((width + macro_width - 1) / macro_width);
  endfunction

  // The macro with the least area, halo included, over the whole tiling wins, and fewer tiles
  // break a tie.
  function automatic int pick_ram(input int depth, input int width);
    longint best_area;
    int best_tiles;
    int best;
    best = 0;
    best_area = 0;
    best_tiles = 0;
    for (int m = 0; m < RAM_COUNT; m++) begin
      int count = tiles(depth, width, RAM_DEPTH[m], RAM_WIDTH[m]);
      longint area = longint'(count) * (RAM_X_NM[m] + 2 * HALO_NM) * (RAM_Y_NM[m] + 2 * HALO_NM);
      if (m == 0 || area < best_area || (area == best_area && count < best_tiles)) begin
        best = m;
        best_area = area;
        best_tiles = count;
      end
    end
    return best;
  endfunction

  function automatic int address_width(input int depth);
    return depth > 1 ? $clog2(depth) : 1;
  endfunction

endpackage
