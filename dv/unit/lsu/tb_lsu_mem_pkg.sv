// Shared memory images of the load-store unit bench. `cache_mem` is the data-cache model's
// contents (stores applied when the cache performs them); `arch_mem` is the architectural
// memory of the program, updated when an instruction commits. Both start from init_byte().
package tb_lsu_mem_pkg;

  byte unsigned cache_mem[longint unsigned];
  byte unsigned arch_mem[longint unsigned];

  localparam longint unsigned TbMemBase = 64'h8000_0000;
  localparam longint unsigned TbDevBase = 64'h1000_0000;
  localparam longint unsigned TbErrBase = 64'h8100_0000;  // bus error on every access
  localparam longint unsigned TbDevErrBase = 64'h1100_0000;  // device bus error
  localparam longint unsigned TbFaultBase = 64'h8200_0000;  // page fault on every access

  function automatic byte unsigned init_byte(longint unsigned a);
    return byte'((a * 29) ^ (a >> 7) ^ 64'h3c);
  endfunction

  function automatic byte unsigned rd_cache(longint unsigned a);
    return cache_mem.exists(a) ? cache_mem[a] : init_byte(a);
  endfunction

  function automatic byte unsigned rd_arch(longint unsigned a);
    return arch_mem.exists(a) ? arch_mem[a] : init_byte(a);
  endfunction

  function automatic logic [63:0] cache_word(longint unsigned a);
    logic [63:0] w;
    for (int i = 0; i < 8; i++) begin
      w[8*i+:8] = rd_cache(((a >> 3) << 3) + longint'(i));
    end
    return w;
  endfunction

  function automatic logic [63:0] arch_word(longint unsigned a);
    logic [63:0] w;
    for (int i = 0; i < 8; i++) begin
      w[8*i+:8] = rd_arch(((a >> 3) << 3) + longint'(i));
    end
    return w;
  endfunction

  function automatic void wr_cache(longint unsigned a, logic [63:0] w, logic [7:0] mask);
    for (int i = 0; i < 8; i++) begin
      if (mask[i]) begin
        cache_mem[((a>>3)<<3)+longint'(i)] = w[8*i+:8];
      end
    end
  endfunction

  function automatic void wr_arch(longint unsigned a, logic [63:0] w, logic [7:0] mask);
    for (int i = 0; i < 8; i++) begin
      if (mask[i]) begin
        arch_mem[((a>>3)<<3)+longint'(i)] = w[8*i+:8];
      end
    end
  endfunction

  function automatic bit is_err(longint unsigned a);
    return ((a >> 12) == (TbErrBase >> 12)) || ((a >> 12) == (TbDevErrBase >> 12));
  endfunction

  function automatic bit is_fault(longint unsigned a);
    return (a >> 12) == (TbFaultBase >> 12);
  endfunction

endpackage
