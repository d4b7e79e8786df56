package lds_ram_pkg;

  typedef enum int unsigned {
    PORTS_SP,
    PORTS_1R1W
  } ports_e;

  typedef struct packed {
    ports_e ports;
    int unsigned depth;
    int unsigned width;
    int unsigned area;
  } macro_t;

  // platform macros, area in square micrometres
  localparam int unsigned MACROS = 10;
  localparam int unsigned MACRO_W = $clog2(MACROS);
  localparam macro_t MACRO_TABLE[MACROS] = '{
      '{ports: PORTS_SP, depth: 256, width: 32, area: 351},
      '{ports: PORTS_SP, depth: 2048, width: 39, area: 3387},
      '{ports: PORTS_SP, depth: 64, width: 256, area: 1556},
      '{ports: PORTS_SP, depth: 256, width: 256, area: 2793},
      '{ports: PORTS_SP, depth: 256, width: 64, area: 702},
      '{ports: PORTS_SP, depth: 256, width: 128, area: 1404},
      '{ports: PORTS_SP, depth: 512, width: 8, area: 176},
      '{ports: PORTS_1R1W, depth: 32, width: 46, area: 102},
      '{ports: PORTS_1R1W, depth: 64, width: 64, area: 234},
      '{ports: PORTS_1R1W, depth: 128, width: 64, area: 281}
  };

  function automatic int unsigned tile_count(input logic [MACRO_W-1:0] macro,
                                             input int unsigned depth, input int unsigned width);
    int unsigned rows;
    int unsigned cols;
    rows = (depth + MACRO_TABLE[macro].depth - 1) / MACRO_TABLE[macro].depth;
    cols = (width + MACRO_TABLE[macro].width - 1) / MACRO_TABLE[macro].width;
    return rows * cols;
  endfunction

  // fewest tiles, then least area, then first in the table
  function automatic int unsigned pick_macro(input ports_e ports, input int unsigned depth,
                                             input int unsigned width);
    int unsigned best;
    logic found;
    best  = 0;
    found = 1'b0;
    for (int unsigned macro = 0; macro < MACROS; macro++) begin
      int unsigned tiles;
      int unsigned best_tiles;
      tiles = tile_count(MACRO_W'(macro), depth, width);
      best_tiles = tile_count(MACRO_W'(best), depth, width);
      if (MACRO_TABLE[macro].ports == ports) begin
        if (!found || tiles < best_tiles) begin
          best  = macro;
          found = 1'b1;
        end else if (tiles == best_tiles && MACRO_TABLE[macro].area < MACRO_TABLE[best].area) begin
          best = macro;
        end
      end
    end
    return best;
  endfunction

endpackage
