// Macro tables and tiling choice shared by the RAM wrappers.
package udc_ram_pkg;

  // MACRO TABLES
  // Areas in um^2 include the 2 um placement halo. Weighing the halo makes a few large
  // macros win over many small ones of the same bits.
  localparam int SpMacros = 9;
  localparam int SpMacroDepth[SpMacros] = '{2048, 256, 256, 256, 128, 64, 64, 64, 64};
  localparam int SpMacroWidth[SpMacros] = '{39, 256, 32, 34, 64, 256, 28, 25, 21};
  localparam int SpMacroCost[SpMacros] = '{4151, 3278, 569, 595, 530, 1892, 186, 171, 145};

  localparam int RegfileMacros = 3;
  localparam int RegfileMacroDepth[RegfileMacros] = '{128, 64, 32};
  localparam int RegfileMacroWidth[RegfileMacros] = '{64, 64, 46};
  localparam int RegfileMacroCost[RegfileMacros] = '{465, 396, 210};

  localparam int FlopMaxBits = 4096;  // larger arrays go to macros

  // TILING CHOICE
  function automatic int udc_tiling_cost(int depth, int width, int tile_depth, int tile_width,
                                         int tile_cost);
    int rows;
    int columns;
    rows = (depth + tile_depth - 1) / tile_depth;
    columns = (width + tile_width - 1) / tile_width;
    return rows * columns * tile_cost;
  endfunction

  // Lowest index wins a tie. The tables are passed as open arrays, so the
  // single-port and register file tables share the one search.
  function automatic int udc_cheapest_macro(int depth, int width, int macro_depth[],
                                            int macro_width[], int macro_cost[]);
    int best;
    int best_cost;
    int cost;
    best = 0;
    best_cost = udc_tiling_cost(depth, width, macro_depth[0], macro_width[0], macro_cost[0]);
    for (int index = 1; index < macro_cost.size(); index++) begin
      cost =
          udc_tiling_cost(depth, width, macro_depth[index], macro_width[index], macro_cost[index]);
      if (cost < best_cost) begin
        best = index;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  function automatic int udc_cheapest_sp_macro(int depth, int width);
    return udc_cheapest_macro(depth, width, SpMacroDepth, SpMacroWidth, SpMacroCost);
  endfunction

  function automatic int udc_cheapest_regfile_macro(int depth, int width);
    return udc_cheapest_macro(depth, width, RegfileMacroDepth, RegfileMacroWidth, RegfileMacroCost);
  endfunction

endpackage
