// RAM macro kinds

package bsp_ram_pkg;

  // Macro families behind the two wrappers
  typedef enum logic {
    RAM_1P,
    RAM_1R1W
  } ram_family_e;

  // Words, bits and placed footprint of one macro kind
  typedef struct packed {
    logic [31:0] depth;
    logic [31:0] width;
    logic [63:0] area;
  } macro_kind_t;

  // Arrays of this many bits or fewer stay in flip-flops
  localparam int unsigned FlopMaxBits = 4096;

`ifdef BSP_ASAP7_MACROS
  localparam bit MacrosPresent = 1'b1;
`else
  localparam bit MacrosPresent = 1'b0;
`endif

  // Footprints include a 2 um halo on every side and are in units of 0.0001 um^2. The kind order
  // matches the generate branches of bsp_macro_1p and bsp_macro_1r1w.
  localparam int unsigned NumKinds1p = 6;
  localparam macro_kind_t Kinds1p[NumKinds1p] = '{
      '{depth: 256, width: 256, area: 32780000},
      '{depth: 64, width: 256, area: 18923000},
      '{depth: 128, width: 64, area: 5304320},
      '{depth: 256, width: 32, area: 5685600},
      '{depth: 256, width: 34, area: 5947800},
      '{depth: 2048, width: 39, area: 41506980}
  };

  localparam int unsigned NumKinds1r1w = 3;
  localparam macro_kind_t Kinds1r1w[NumKinds1r1w] = '{
      '{depth: 128, width: 64, area: 4647360},
      '{depth: 64, width: 64, area: 3955200},
      '{depth: 32, width: 46, area: 2096640}
  };

  function automatic bit use_macro(int unsigned width, int unsigned depth);
    return MacrosPresent && (64'(width) * 64'(depth) > 64'(FlopMaxBits));
  endfunction

  function automatic int unsigned num_kinds(ram_family_e family);
    return (family == RAM_1P) ? NumKinds1p : NumKinds1r1w;
  endfunction

  function automatic macro_kind_t macro_kind(ram_family_e family, int unsigned kind);
    macro_kind_t result = '0;
    for (int unsigned index = 0; index < NumKinds1p; index++) begin
      if (family == RAM_1P && index == kind) result = Kinds1p[index];
    end
    for (int unsigned index = 0; index < NumKinds1r1w; index++) begin
      if (family == RAM_1R1W && index == kind) result = Kinds1r1w[index];
    end
    return result;
  endfunction

  // Pick the kind with the smallest total footprint. Fewest spare bits is the wrong measure,
  // because small kinds lose area to their halos and their extra rows widen the read mux.
  function automatic int unsigned pick_kind(ram_family_e family, int unsigned width,
                                            int unsigned depth);
    int unsigned best = 0;
    longint unsigned best_area = 64'hffff_ffff_ffff_ffff;
    for (int unsigned kind = 0; kind < num_kinds(family); kind++) begin
      macro_kind_t tile;
      longint unsigned area;
      tile = macro_kind(family, kind);
      area = ((64'(width) + 64'(tile.width) - 64'd1) / 64'(tile.width))
             * ((64'(depth) + 64'(tile.depth) - 64'd1) / 64'(tile.depth)) * tile.area;
      if (area < best_area) begin
        best = kind;
        best_area = area;
      end
    end
    return best;
  endfunction

endpackage
