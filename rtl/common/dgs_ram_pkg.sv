// Catalogue of the platform's RAM macros and the rules that tile them.
package dgs_ram_pkg;

  // Arrays up to this size stay in flops inside the wrappers
  localparam int unsigned RamFlopBits = 4096;

  // MACROS
  // Footprints are the LEF outline with the 2 um placement halo on every side,
  // in 1e-3 um2. By Liberty area alone, which leaves out the halo, 32 of the
  // 128 x 64 RAM came out 12 units smaller than 4 of the 256 x 256 one.
  typedef enum int unsigned {
    RegfileD128W64 = 0,
    RegfileD64W64  = 1,
    RegfileD32W46  = 2
  } regfile_e;

  typedef enum int unsigned {
    SramD256W256 = 0,
    SramD64W256  = 1,
    SramD128W64  = 2,
    SramD2048W39 = 3
  } sram_e;

  localparam int unsigned NumRegfiles = 3;
  localparam int unsigned NumSrams = 4;

  function automatic int unsigned regfile_width(int unsigned kind);
    case (kind)
      RegfileD128W64: return 64;
      RegfileD64W64:  return 64;
      default:        return 46;
    endcase
  endfunction

  function automatic int unsigned regfile_depth(int unsigned kind);
    case (kind)
      RegfileD128W64: return 128;
      RegfileD64W64:  return 64;
      default:        return 32;
    endcase
  endfunction

  function automatic int unsigned regfile_footprint(int unsigned kind);
    case (kind)
      RegfileD128W64: return 464736;
      RegfileD64W64:  return 395520;
      default:        return 209664;
    endcase
  endfunction

  function automatic int unsigned sram_width(int unsigned kind);
    case (kind)
      SramD256W256: return 256;
      SramD64W256:  return 256;
      SramD128W64:  return 64;
      default:      return 39;
    endcase
  endfunction

  function automatic int unsigned sram_depth(int unsigned kind);
    case (kind)
      SramD256W256: return 256;
      SramD64W256:  return 64;
      SramD128W64:  return 128;
      default:      return 2048;
    endcase
  endfunction

  function automatic int unsigned sram_footprint(int unsigned kind);
    case (kind)
      SramD256W256: return 3278000;
      SramD64W256:  return 1892300;
      SramD128W64:  return 530432;
      default:      return 4150698;
    endcase
  endfunction

  // TILING
  function automatic int unsigned ceil_div(int unsigned num, int unsigned den);
    return (num + den - 1) / den;
  endfunction

  // Words per macro row. A narrow word shares a row with others, selected by
  // the low address bits and written through the macro's bit mask, so the
  // count is a power of two and only register files (which have the mask) use it.
  function automatic int unsigned pack_words(int unsigned width, int unsigned macro_width);
    int unsigned words = 1;
    while (2 * words * width <= macro_width) words = 2 * words;
    return words;
  endfunction

  function automatic int unsigned tile_columns(int unsigned width, int unsigned pack,
                                               int unsigned macro_width);
    return ceil_div(width * pack, macro_width);
  endfunction

  function automatic int unsigned tile_banks(int unsigned depth, int unsigned pack,
                                             int unsigned macro_depth);
    return ceil_div(ceil_div(depth, pack), macro_depth);
  endfunction

  // Smallest total footprint for a shape, the first in the list on a tie
  function automatic int unsigned pick_regfile(int unsigned width, int unsigned depth);
    longint unsigned best_footprint = '1;
    int unsigned best = 0;
    for (int unsigned kind = 0; kind < NumRegfiles; kind++) begin
      int unsigned pack = pack_words(width, regfile_width(kind));
      int unsigned columns = tile_columns(width, pack, regfile_width(kind));
      int unsigned banks = tile_banks(depth, pack, regfile_depth(kind));
      longint unsigned macros = longint'(columns) * banks;
      longint unsigned footprint = longint'(regfile_footprint(kind)) * macros;
      if (footprint < best_footprint) begin
        best_footprint = footprint;
        best = kind;
      end
    end
    return best;
  endfunction

  function automatic int unsigned pick_sram(int unsigned width, int unsigned depth);
    longint unsigned best_footprint = '1;
    int unsigned best = 0;
    for (int unsigned kind = 0; kind < NumSrams; kind++) begin
      int unsigned columns = tile_columns(width, 1, sram_width(kind));
      int unsigned banks = tile_banks(depth, 1, sram_depth(kind));
      longint unsigned macros = longint'(columns) * banks;
      longint unsigned footprint = longint'(sram_footprint(kind)) * macros;
      if (footprint < best_footprint) begin
        best_footprint = footprint;
        best = kind;
      end
    end
    return best;
  endfunction

endpackage
