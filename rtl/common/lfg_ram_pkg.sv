// Macro table and tiling rule shared by the RAM wrappers
package lfg_ram_pkg;

  // Arrays up to this size stay in flops
  localparam int FlopLimitBits = 4096;

  localparam int SpMacroCount = 13;
  localparam int TpMacroCount = 3;

  // Single-port macros of the ASAP7 platform that have a Liberty model
  typedef enum int {
    FAKERAM7_128X64  = 0,
    FAKERAM7_2048X39 = 1,
    FAKERAM7_256X256 = 2,
    FAKERAM7_256X32  = 3,
    FAKERAM7_256X34  = 4,
    FAKERAM7_64X21   = 5,
    FAKERAM7_64X25   = 6,
    FAKERAM7_64X256  = 7,
    FAKERAM7_64X28   = 8,
    FAKERAM_256X128  = 9,
    FAKERAM_256X64   = 10,
    FAKERAM_32X46    = 11,
    FAKERAM_512X8    = 12
  } sp_macro_e;

  // Two-port register files
  typedef enum int {
    FAKEREGFILE_128X64 = 0,
    FAKEREGFILE_32X46  = 1,
    FAKEREGFILE_64X64  = 2
  } tp_macro_e;

  // Macro shapes, and the placed area in units of 0.01 um^2. The placed area
  // is the LEF outline grown by the 2 um halo that the floorplan keeps around
  // every macro, which makes many small tiles cost what they really take.
  function automatic int sp_depth(int macro);
    case (macro)
      FAKERAM7_128X64:  return 128;
      FAKERAM7_2048X39: return 2048;
      FAKERAM7_256X256: return 256;
      FAKERAM7_256X32:  return 256;
      FAKERAM7_256X34:  return 256;
      FAKERAM7_64X21:   return 64;
      FAKERAM7_64X25:   return 64;
      FAKERAM7_64X256:  return 64;
      FAKERAM7_64X28:   return 64;
      FAKERAM_256X128:  return 256;
      FAKERAM_256X64:   return 256;
      FAKERAM_32X46:    return 32;
      default:          return 512;
    endcase
  endfunction

  function automatic int sp_width(int macro);
    case (macro)
      FAKERAM7_128X64:  return 64;
      FAKERAM7_2048X39: return 39;
      FAKERAM7_256X256: return 256;
      FAKERAM7_256X32:  return 32;
      FAKERAM7_256X34:  return 34;
      FAKERAM7_64X21:   return 21;
      FAKERAM7_64X25:   return 25;
      FAKERAM7_64X256:  return 256;
      FAKERAM7_64X28:   return 28;
      FAKERAM_256X128:  return 128;
      FAKERAM_256X64:   return 64;
      FAKERAM_32X46:    return 46;
      default:          return 8;
    endcase
  endfunction

  function automatic int sp_area(int macro);
    case (macro)
      FAKERAM7_128X64:  return 53043;
      FAKERAM7_2048X39: return 415070;
      FAKERAM7_256X256: return 327800;
      FAKERAM7_256X32:  return 56856;
      FAKERAM7_256X34:  return 59478;
      FAKERAM7_64X21:   return 14455;
      FAKERAM7_64X25:   return 17110;
      FAKERAM7_64X256:  return 189230;
      FAKERAM7_64X28:   return 18630;
      FAKERAM_256X128:  return 182336;
      FAKERAM_256X64:   return 95312;
      FAKERAM_32X46:    return 15322;
      default:          return 37628;
    endcase
  endfunction

  function automatic int tp_depth(int macro);
    case (macro)
      FAKEREGFILE_128X64: return 128;
      FAKEREGFILE_32X46:  return 32;
      default:            return 64;
    endcase
  endfunction

  function automatic int tp_width(int macro);
    case (macro)
      FAKEREGFILE_32X46: return 46;
      default:           return 64;
    endcase
  endfunction

  function automatic int tp_area(int macro);
    case (macro)
      FAKEREGFILE_128X64: return 46474;
      FAKEREGFILE_32X46:  return 20966;
      default:            return 39552;
    endcase
  endfunction

  function automatic int ceil_div(int numerator, int denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  function automatic int tile_count(int depth, int width, int macro_depth, int macro_width);
    return ceil_div(depth, macro_depth) * ceil_div(width, macro_width);
  endfunction

  // Tiling rule: the macro whose tiles take the least placed area, and on a
  // tie the one earlier in the table
  function automatic int pick_sp_macro(int depth, int width);
    int best;
    longint best_cost;
    longint cost;
    best = 0;
    best_cost = 0;
    for (int macro = 0; macro < SpMacroCount; macro++) begin
      cost = longint'(tile_count(depth, width, sp_depth(macro), sp_width(macro))) * sp_area(macro);
      if (macro == 0 || cost < best_cost) begin
        best = macro;
        best_cost = cost;
      end
    end
    return best;
  endfunction

  function automatic int pick_tp_macro(int depth, int width);
    int best;
    longint best_cost;
    longint cost;
    best = 0;
    best_cost = 0;
    for (int macro = 0; macro < TpMacroCount; macro++) begin
      cost = longint'(tile_count(depth, width, tp_depth(macro), tp_width(macro))) * tp_area(macro);
      if (macro == 0 || cost < best_cost) begin
        best = macro;
        best_cost = cost;
      end
    end
    return best;
  endfunction

endpackage
