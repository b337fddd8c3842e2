// ASAP7 macro shapes and the rule that picks one for a RAM wrapper
package mcq_ram_asap7_pkg;

  // One-port fakeram7 shapes, in the order of the generate branches of
  // mcq_ram_1p_asap7. Sizes are from the platform LEF, in nm.
  localparam int unsigned SRAM_SHAPES = 6;
  localparam int unsigned SRAM_DEPTH[SRAM_SHAPES] = '{256, 64, 2048, 128, 256, 256};
  localparam int unsigned SRAM_WIDTH[SRAM_SHAPES] = '{256, 256, 39, 64, 34, 32};
  localparam longint unsigned SRAM_X_NM[SRAM_SHAPES] = '{33250, 33250, 20330, 16720, 8930, 8360};
  localparam longint unsigned SRAM_Y_NM[SRAM_SHAPES] = '{84000, 46800, 166600, 21600, 42000, 42000};

  // One-read one-write fakeregfile shapes, in the order of the generate
  // branches of mcq_ram_1r1w_asap7
  localparam int unsigned REGFILE_SHAPES = 3;
  localparam int unsigned REGFILE_DEPTH[REGFILE_SHAPES] = '{128, 64, 32};
  localparam int unsigned REGFILE_WIDTH[REGFILE_SHAPES] = '{64, 64, 46};
  localparam longint unsigned REGFILE_X_NM[REGFILE_SHAPES] = '{8360, 8360, 6080};
  localparam longint unsigned REGFILE_Y_NM[REGFILE_SHAPES] = '{33600, 28000, 16800};

  // Placement halo on each side, and an allowance per macro for straps and
  // pin access, so that larger macros win when the area is close
  localparam longint unsigned HALO_NM = 2000;
  localparam longint unsigned TILE_ALLOWANCE_NM2 = 200_000_000;

  function automatic longint unsigned tiles_needed(int unsigned size, int unsigned tile);
    int unsigned count;
    count = (size + tile - 1) / tile;
    return longint'(count);
  endfunction

  function automatic longint unsigned array_cost(int unsigned width, int unsigned depth,
                                                 int unsigned macro_width, int unsigned macro_depth,
                                                 longint unsigned x_nm, longint unsigned y_nm);
    return tiles_needed(depth, macro_depth) * tiles_needed(width, macro_width) *
        ((x_nm + 2 * HALO_NM) * (y_nm + 2 * HALO_NM) + TILE_ALLOWANCE_NM2);
  endfunction

  // Cheapest shape, the first one on a tie
  function automatic int unsigned pick_sram(int unsigned width, int unsigned depth);
    longint unsigned best_cost;
    longint unsigned cost;
    int unsigned best;
    best = 0;
    best_cost = '1;
    for (int unsigned s = 0; s < SRAM_SHAPES; s++) begin
      cost = array_cost(width, depth, SRAM_WIDTH[s], SRAM_DEPTH[s], SRAM_X_NM[s], SRAM_Y_NM[s]);
      if (cost < best_cost) begin
        best_cost = cost;
        best = s;
      end
    end
    return best;
  endfunction

  function automatic int unsigned pick_regfile(int unsigned width, int unsigned depth);
    longint unsigned best_cost;
    longint unsigned cost;
    int unsigned best;
    best = 0;
    best_cost = '1;
    for (int unsigned s = 0; s < REGFILE_SHAPES; s++) begin
      cost = array_cost(width, depth, REGFILE_WIDTH[s], REGFILE_DEPTH[s], REGFILE_X_NM[s],
                        REGFILE_Y_NM[s]);
      if (cost < best_cost) begin
        best_cost = cost;
        best = s;
      end
    end
    return best;
  endfunction

endpackage
