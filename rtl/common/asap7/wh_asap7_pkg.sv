// ASAP7 memory macro table and the elaboration-time choice of a macro for a RAM shape.
// The single-port macros (fakeram7_*, fakeram_*) have one address, no write mask, and read
// the addressed word on every enabled cycle. The 1R1W macros (fakeregfile_*) have separate
// read and write ports and a write mask. wh_ram_1p and wh_ram_2p tile an array from the macro
// with the lowest tiling cost: allocated bits plus a charge per macro (fewest macros on a tie).
// A one-port array may also use a 1R1W macro with one address on both ports. Arrays over
// FlopArrayMaxBits always map; smaller ones map only onto a tiling that uses at least
// MinUsePercent of the bits it allocates, and stay in flops otherwise.
package wh_asap7_pkg;

  localparam int unsigned NumMacros1p = 15;
  localparam int unsigned NumMacros2p = 3;

  // Single-port macros, words x bits, in the order of wh_asap7_sram_1p's branches.
  function automatic int unsigned macro1p_depth(int unsigned idx);
    unique case (idx)
      0:       return 128;  // fakeram7_128x64
      1:       return 2048;  // fakeram7_2048x39
      2:       return 256;  // fakeram7_256x256
      3:       return 256;  // fakeram7_256x32
      4:       return 256;  // fakeram7_256x34
      5:       return 64;  // fakeram7_64x21
      6:       return 64;  // fakeram7_64x25
      7:       return 64;  // fakeram7_64x256
      8:       return 64;  // fakeram7_64x28
      9:       return 256;  // fakeram_256x128
      10:      return 256;  // fakeram_256x64
      11:      return 32;  // fakeram_32x46
      12:      return 512;  // fakeram_512x8
      13:      return 64;  // fakeram_64x20
      default: return 64;  // fakeram_64x22
    endcase
  endfunction

  function automatic int unsigned macro1p_width(int unsigned idx);
    unique case (idx)
      0:       return 64;
      1:       return 39;
      2:       return 256;
      3:       return 32;
      4:       return 34;
      5:       return 21;
      6:       return 25;
      7:       return 256;
      8:       return 28;
      9:       return 128;
      10:      return 64;
      11:      return 46;
      12:      return 8;
      13:      return 20;
      default: return 22;
    endcase
  endfunction

  // 1R1W macros, words x bits, in the order of wh_asap7_regfile_2p's branches.
  function automatic int unsigned macro2p_depth(int unsigned idx);
    unique case (idx)
      0:       return 128;  // fakeregfile_128x64
      1:       return 32;  // fakeregfile_32x46
      default: return 64;  // fakeregfile_64x64
    endcase
  endfunction

  function automatic int unsigned macro2p_width(int unsigned idx);
    unique case (idx)
      0:       return 64;
      1:       return 46;
      default: return 64;
    endcase
  endfunction

  // Elaboration-time arithmetic on parameters only.
  function automatic int unsigned ceil_div(int unsigned a, int unsigned b);
    return (a + b - 1) / b;
  endfunction

  function automatic longint unsigned tiled_bits(
      int unsigned width, int unsigned depth, int unsigned macro_width, int unsigned macro_depth);
    return longint'(ceil_div(width, macro_width)) * longint'(ceil_div(depth, macro_depth)) *
        longint'(macro_width) * longint'(macro_depth);
  endfunction

  function automatic int unsigned tiled_count(int unsigned width, int unsigned depth,
                                              int unsigned macro_width, int unsigned macro_depth);
    return ceil_div(width, macro_width) * ceil_div(depth, macro_depth);
  endfunction

  // Cost of a tiling: the bits it allocates plus a fixed charge per macro for the periphery
  // and placement overhead, so that a few large macros win over many small ones.
  localparam longint unsigned MacroOverheadBits = 4096;

  function automatic longint unsigned tiled_cost(
      int unsigned width, int unsigned depth, int unsigned macro_width, int unsigned macro_depth);
    return tiled_bits(width, depth, macro_width, macro_depth) +
        longint'(tiled_count(width, depth, macro_width, macro_depth)) * MacroOverheadBits;
  endfunction

  // Arrays up to this many bits may stay in flops; larger ones always map onto macros.
  localparam int unsigned FlopArrayMaxBits = 4096;
  // An array of at most FlopArrayMaxBits maps only onto a tiling that uses this share of the
  // bits it allocates.
  localparam int unsigned MinUsePercent = 60;

  // Combined candidate list: the single-port macros (0 .. NumMacros1p-1), then the 1R1W
  // macros. NoMacro stands for flops.
  localparam int unsigned NumMacros = NumMacros1p + NumMacros2p;
  localparam int unsigned NoMacro = NumMacros;

  function automatic bit is_regfile(int unsigned idx);
    return idx >= NumMacros1p;
  endfunction

  function automatic int unsigned cand_depth(int unsigned idx);
    return is_regfile(idx) ? macro2p_depth(idx - NumMacros1p) : macro1p_depth(idx);
  endfunction

  function automatic int unsigned cand_width(int unsigned idx);
    return is_regfile(idx) ? macro2p_width(idx - NumMacros1p) : macro1p_width(idx);
  endfunction

  function automatic bit dense_tiling(int unsigned width, int unsigned depth,
                                      int unsigned macro_width, int unsigned macro_depth);
    return longint'(width) * longint'(depth) * 100 >=
        tiled_bits(width, depth, macro_width, macro_depth) * longint'(MinUsePercent);
  endfunction

  // The candidate with the lowest tiling cost for a width x depth array (the fewest macros on
  // a tie, the earlier candidate on a full tie), or NoMacro when the array stays in flops. A
  // 1R1W array (two_port set) takes only 1R1W macros.
  function automatic int unsigned best_macro(bit two_port, int unsigned width, int unsigned depth);
    int unsigned best = NoMacro;
    for (int unsigned i = two_port ? NumMacros1p : 0; i < NumMacros; i++) begin
      int unsigned wi = cand_width(i);
      int unsigned di = cand_depth(i);
      longint unsigned cost_i = tiled_cost(width, depth, wi, di);
      int unsigned count_i = tiled_count(width, depth, wi, di);
      bit allowed = (width * depth > FlopArrayMaxBits) || dense_tiling(width, depth, wi, di);
      if (allowed) begin
        if (best == NoMacro) begin
          best = i;
        end else begin
          longint unsigned cost_best = tiled_cost(width, depth, cand_width(best), cand_depth(best));
          int unsigned count_best = tiled_count(width, depth, cand_width(best), cand_depth(best));
          if ((cost_i < cost_best) || ((cost_i == cost_best) && (count_i < count_best))) begin
            best = i;
          end
        end
      end
    end
    return best;
  endfunction

endpackage
