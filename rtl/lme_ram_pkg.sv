package lme_ram_pkg;

  // arrays of at most this many bits are built from flops
  localparam int RAM_FLOP_MAX_BITS = 4096;

  // every tile is charged 100 um2 beyond its own area for halo and routing,
  // so that a slightly denser macro does not win at the price of many tiles
  localparam int RAM_TILE_OVERHEAD = 10000;

  // macros behind one copy of a late address, enable or write enable
  localparam int RAM_GROUP_MACROS = 8;

  localparam int RAM_SP_MACROS = 6;
  localparam int RAM_RF_MACROS = 3;

  typedef enum int {
    RAM_SINGLE_PORT,
    RAM_REGISTER_FILE
  } ram_family_e;

  // area in units of 0.01 um2
  typedef struct packed {
    int width;
    int depth;
    int area;
  } ram_macro_t;

  function automatic bit ram_uses_flops(int width, int depth);
    return width * depth <= RAM_FLOP_MAX_BITS;
  endfunction

  // macro tables, in the order of the wrappers' case items
  function automatic ram_macro_t ram_macro(ram_family_e family, int index);
    if (family == RAM_SINGLE_PORT) begin
      case (index)
        0: return '{width: 39, depth: 2048, area: 338698};
        1: return '{width: 256, depth: 256, area: 279300};
        2: return '{width: 256, depth: 64, area: 155610};
        3: return '{width: 64, depth: 128, area: 36115};
        4: return '{width: 32, depth: 256, area: 35112};
        default: return '{width: 28, depth: 64, area: 8778};
      endcase
    end
    case (index)
      0: return '{width: 64, depth: 128, area: 28090};
      1: return '{width: 64, depth: 64, area: 23408};
      default: return '{width: 46, depth: 32, area: 10214};
    endcase
  endfunction

  function automatic int ram_tile_width(ram_family_e family, int index);
    return ram_macro(family, index).width;
  endfunction

  function automatic int ram_tile_depth(ram_family_e family, int index);
    return ram_macro(family, index).depth;
  endfunction

  // smallest total area wins, ties go to the earlier entry
  function automatic int ram_pick_macro(ram_family_e family, int width, int depth);
    ram_macro_t macro;
    int best;
    int cost;
    int best_cost;
    best = 0;
    best_cost = 0;
    for (
        int index = 0;
        index < ((family == RAM_SINGLE_PORT) ? RAM_SP_MACROS : RAM_RF_MACROS);
        index++
    ) begin
      macro = ram_macro(family, index);
      cost = ((width + macro.width - 1) / macro.width) * ((depth + macro.depth - 1) / macro.depth)
          * (macro.area + RAM_TILE_OVERHEAD);
      if (index == 0 || cost < best_cost) begin
        best = index;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  function automatic int ram_sp_tiles(int width, int depth);
    int macro;
    macro = ram_pick_macro(RAM_SINGLE_PORT, width, depth);
    return ((width + ram_tile_width(RAM_SINGLE_PORT, macro) - 1)
        / ram_tile_width(RAM_SINGLE_PORT, macro))
        * ((depth + ram_tile_depth(RAM_SINGLE_PORT, macro) - 1)
        / ram_tile_depth(RAM_SINGLE_PORT, macro));
  endfunction

  // groups of at most RAM_GROUP_MACROS tiles, each driven by its own copy of the port
  function automatic int ram_sp_groups(int width, int depth);
    if (ram_uses_flops(width, depth)) begin
      return 1;
    end
    return (ram_sp_tiles(width, depth) + RAM_GROUP_MACROS - 1) / RAM_GROUP_MACROS;
  endfunction

  // a group of lme_ram_pdp spans the same tiles of both banks
  function automatic int ram_pdp_groups(int width, int depth);
    return ram_sp_groups(width, (depth + 1) / 2);
  endfunction

endpackage
