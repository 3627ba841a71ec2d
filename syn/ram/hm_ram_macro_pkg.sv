// IHP SG13G2 SRAM macro choice

package hm_ram_macro_pkg;

  // Arrays up to this size stay in flops
  localparam int unsigned FlopBitsMax = 4096;

  // Charge every macro for its halo, power straps and pin routing on top of
  // its own area, so that a few large macros win over many small ones.
  localparam longint unsigned MacroOverhead = 20000;

  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } hm_macro_t;

  typedef struct packed {
    int unsigned macro_depth;
    int unsigned macro_width;
    int unsigned banks;
    int unsigned slices;
  } hm_tiling_t;

  // Single-port macros, area in square micrometres. Macros deeper than 1024
  // words are left out because their slow-corner access time (8.8 ns to
  // 9.4 ns) leaves too little of the 10.4 ns period for the read mux and the
  // logic that takes the word.
  localparam int unsigned NumSpMacros = 14;
  localparam hm_macro_t SpMacros[NumSpMacros] = '{
      '{depth: 64, width: 64, area: 50489},
      '{depth: 256, width: 8, area: 17547},
      '{depth: 256, width: 16, area: 28127},
      '{depth: 256, width: 32, area: 49489},
      '{depth: 256, width: 48, area: 70850},
      '{depth: 256, width: 64, area: 93181},
      '{depth: 512, width: 8, area: 26138},
      '{depth: 512, width: 16, area: 45309},
      '{depth: 512, width: 32, area: 79720},
      '{depth: 512, width: 64, area: 150102},
      '{depth: 1024, width: 8, area: 49419},
      '{depth: 1024, width: 16, area: 79674},
      '{depth: 1024, width: 32, area: 140183},
      '{depth: 1024, width: 64, area: 263946}
  };

  // Two-port macros, one write port (A) and one read port (B)
  localparam int unsigned NumTpMacros = 10;
  localparam hm_macro_t TpMacros[NumTpMacros] = '{
      '{depth: 64, width: 22, area: 39384},
      '{depth: 64, width: 32, area: 52621},
      '{depth: 256, width: 8, area: 38148},
      '{depth: 256, width: 16, area: 57521},
      '{depth: 256, width: 32, area: 96267},
      '{depth: 512, width: 8, area: 57397},
      '{depth: 512, width: 16, area: 88482},
      '{depth: 512, width: 32, area: 150650},
      '{depth: 1024, width: 16, area: 155154},
      '{depth: 1024, width: 32, area: 264167}
  };

  function automatic int unsigned hm_ceil_div(input int unsigned value, input int unsigned divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  // Cost one macro kind tiled over a depth and width
  function automatic longint unsigned hm_tile_cost(input hm_macro_t macro, input int unsigned depth,
                                                   input int unsigned width);
    longint unsigned count;
    count = longint'(hm_ceil_div(depth, macro.depth)) * longint'(hm_ceil_div(width, macro.width));
    return count * (longint'(macro.area) + MacroOverhead);
  endfunction

  // Pick the cheapest tiling from either table
  function automatic hm_macro_t hm_pick_macro(input bit two_port, input int unsigned depth,
                                              input int unsigned width);
    hm_macro_t best;
    hm_macro_t candidate;
    longint unsigned best_cost;
    int unsigned count;
    count = two_port ? NumTpMacros : NumSpMacros;
    best = '0;
    best_cost = '1;
    for (int unsigned i = 0; i < count; i++) begin
      if (two_port) begin
        candidate = TpMacros[i];
      end else begin
        candidate = SpMacros[i];
      end
      if (hm_tile_cost(candidate, depth, width) < best_cost) begin
        best = candidate;
        best_cost = hm_tile_cost(candidate, depth, width);
      end
    end
    return best;
  endfunction

  // Tile an array with the cheapest macro
  function automatic hm_tiling_t hm_tile(input bit two_port, input int unsigned depth,
                                         input int unsigned width);
    hm_macro_t  macro;
    hm_tiling_t tiling;
    macro = hm_pick_macro(two_port, depth, width);
    tiling.macro_depth = macro.depth;
    tiling.macro_width = macro.width;
    tiling.banks = hm_ceil_div(depth, macro.depth);
    tiling.slices = hm_ceil_div(width, macro.width);
    return tiling;
  endfunction

endpackage
