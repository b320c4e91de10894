// =============================================================================
// ks_ram_pkg.sv
// SRAM macro shapes and selection for the wrappers
// =============================================================================
package ks_ram_pkg;

  // Arrays up to this size stay in flops
  localparam int FLOP_BITS = 4096;

  // Default word of the RAM and FIFO wrappers
  typedef logic [31:0] word_t;

  // ---------------------------------------------------------------------------
  // Macro kinds
  // ---------------------------------------------------------------------------
  localparam int MACROS_1P = 18;
  localparam int MACROS_2P = 10;

  // Kind k of the one-port macros, as words x bits:
  //   0 64x64      1 256x8      2 256x16     3 256x32     4 256x48     5 256x64
  //   6 512x8      7 512x16     8 512x32     9 512x64    10 1024x8    11 1024x16
  //  12 1024x32   13 1024x64   14 2048x64   15 4096x8    16 4096x16   17 8192x32
  function automatic int depth_1p(int kind);
    case (kind)
      0:              return 64;
      1, 2, 3, 4, 5:  return 256;
      6, 7, 8, 9:     return 512;
      10, 11, 12, 13: return 1024;
      14:             return 2048;
      15, 16:         return 4096;
      default:        return 8192;
    endcase
  endfunction

  function automatic int width_1p(int kind);
    case (kind)
      1, 6, 10, 15: return 8;
      2, 7, 11, 16: return 16;
      3, 8, 12, 17: return 32;
      4:            return 48;
      default:      return 64;
    endcase
  endfunction

  // Kind k of the two-port macros, as words x bits:
  //   0 64x22      1 64x32      2 256x8      3 256x16     4 256x32
  //   5 512x8      6 512x16     7 512x32     8 1024x16    9 1024x32
  function automatic int depth_2p(int kind);
    case (kind)
      0, 1:    return 64;
      2, 3, 4: return 256;
      5, 6, 7: return 512;
      default: return 1024;
    endcase
  endfunction

  function automatic int width_2p(int kind);
    case (kind)
      0:       return 22;
      2, 5:    return 8;
      3, 6, 8: return 16;
      default: return 32;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Tiling
  // ---------------------------------------------------------------------------
  function automatic int tiles(int size, int tile_size);
    return (size + tile_size - 1) / tile_size;
  endfunction

  // Fewest macros first, then the fewest macro bits
  function automatic int pick_macro(int width, int depth, bit two_port);
    int     best;
    int     best_count;
    longint best_bits;
    int     count;
    longint bits;
    int     macro_width;
    int     macro_depth;

    best       = 0;
    best_count = 0;
    best_bits  = 0;
    for (int kind = 0; kind < (two_port ? MACROS_2P : MACROS_1P); kind++) begin
      macro_width = two_port ? width_2p(kind) : width_1p(kind);
      macro_depth = two_port ? depth_2p(kind) : depth_1p(kind);
      count       = tiles(width, macro_width) * tiles(depth, macro_depth);
      bits        = longint'(count) * longint'(macro_width) * longint'(macro_depth);
      if (kind == 0 || count < best_count || (count == best_count && bits < best_bits)) begin
        best       = kind;
        best_count = count;
        best_bits  = bits;
      end
    end
    return best;
  endfunction

endpackage
