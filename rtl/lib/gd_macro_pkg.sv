// ASAP7 memory macro shapes

package gd_macro_pkg;

  // Map arrays above this size to macros in the layout build. Half a kilobit of flops with their
  // enables and read multiplexer already costs more cells than the smallest register file.
  localparam int unsigned FlopMaxBits = 512;

`ifdef GD_ASAP7_MACROS
  localparam bit MacrosEnabled = 1'b1;
`else
  localparam bit MacrosEnabled = 1'b0;
`endif

  // Keep-out ring around each macro, in units of 10 nm
  localparam int unsigned MacroHalo = 200;

  // Charge each macro 400 um2 for pin access and power hookup, so a few large macros win over
  // many small ones of the same area
  localparam longint unsigned MacroOverhead = 64'd4_000_000;

  // Words, bits and outline in units of 10 nm
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned size_x;
    int unsigned size_y;
  } macro_shape_t;

  // Single-port macros
  localparam int unsigned NumRamMacros = 15;

  typedef enum int unsigned {
    Ram7_64x21 = 0,
    Ram7_64x25 = 1,
    Ram7_64x28 = 2,
    Ram7_64x256 = 3,
    Ram7_128x64 = 4,
    Ram7_256x32 = 5,
    Ram7_256x34 = 6,
    Ram7_256x256 = 7,
    Ram7_2048x39 = 8,
    Ram_256x64 = 9,
    Ram_256x128 = 10,
    Ram_512x8 = 11,
    Ram_32x46 = 12,
    Ram_64x20 = 13,
    Ram_64x22 = 14
  } ram_macro_e;

  localparam macro_shape_t RamShapes[NumRamMacros] = '{
    '{depth: 64, width: 21, size_x: 551, size_y: 1120},
    '{depth: 64, width: 25, size_x: 1311, size_y: 600},
    '{depth: 64, width: 28, size_x: 1463, size_y: 600},
    '{depth: 64, width: 256, size_x: 3325, size_y: 4680},
    '{depth: 128, width: 64, size_x: 1672, size_y: 2160},
    '{depth: 256, width: 32, size_x: 836, size_y: 4200},
    '{depth: 256, width: 34, size_x: 893, size_y: 4200},
    '{depth: 256, width: 256, size_x: 3325, size_y: 8400},
    '{depth: 2048, width: 39, size_x: 2033, size_y: 16660},
    '{depth: 256, width: 64, size_x: 1672, size_y: 4200},
    '{depth: 256, width: 128, size_x: 1672, size_y: 8400},
    '{depth: 512, width: 8, size_x: 418, size_y: 4200},
    '{depth: 32, width: 46, size_x: 608, size_y: 1120},
    '{depth: 64, width: 20, size_x: 532, size_y: 1120},
    '{depth: 64, width: 22, size_x: 589, size_y: 1120}
  };

  // Two-port register files
  localparam int unsigned NumRegfileMacros = 3;

  typedef enum int unsigned {
    Regfile_32x46  = 0,
    Regfile_64x64  = 1,
    Regfile_128x64 = 2
  } regfile_macro_e;

  localparam macro_shape_t RegfileShapes[NumRegfileMacros] = '{
    '{depth: 32, width: 46, size_x: 608, size_y: 1680},
    '{depth: 64, width: 64, size_x: 836, size_y: 2800},
    '{depth: 128, width: 64, size_x: 836, size_y: 3360}
  };

  // Price a tiling by the placed area of its macros and their overhead
  function automatic longint unsigned tile_cost(int unsigned depth, int unsigned width,
                                                macro_shape_t shape);
    int unsigned rows;
    int unsigned cols;
    int unsigned placed_x;
    int unsigned placed_y;
    rows = (depth + shape.depth - 1) / shape.depth;
    cols = (width + shape.width - 1) / shape.width;
    placed_x = shape.size_x + 2 * MacroHalo;
    placed_y = shape.size_y + 2 * MacroHalo;
    return 64'(rows) * 64'(cols) * (64'(placed_x) * 64'(placed_y) + MacroOverhead);
  endfunction

  // Pick the single-port macro of least placed area
  function automatic int unsigned ram_macro_pick(int unsigned depth, int unsigned width);
    int unsigned     best;
    longint unsigned best_cost;
    longint unsigned cost;
    best = 0;
    best_cost = '1;
    for (int unsigned i = 0; i < NumRamMacros; i++) begin
      cost = tile_cost(depth, width, RamShapes[i]);
      if (cost < best_cost) begin
        best = i;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  // Pick the register file macro of least placed area
  function automatic int unsigned regfile_macro_pick(int unsigned depth, int unsigned width);
    int unsigned     best;
    longint unsigned best_cost;
    longint unsigned cost;
    best = 0;
    best_cost = '1;
    for (int unsigned i = 0; i < NumRegfileMacros; i++) begin
      cost = tile_cost(depth, width, RegfileShapes[i]);
      if (cost < best_cost) begin
        best = i;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
