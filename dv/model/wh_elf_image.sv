// One ELF file opened through the DPI-C loader: copies its loadable segments into a sparse
// memory and looks up symbols (entry, tohost, wh_perf, the boot stub's patch words).
class wh_elf_image;

  string path;
  int handle = -1;

  function bit open(string path);
    this.path = path;
    handle = wh_elf_open(path);
    return handle >= 0;
  endfunction

  function bit [63:0] entry();
    return 64'(wh_elf_entry(handle));
  endfunction

  function bit [63:0] symbol(string name);
    return 64'(wh_elf_symbol(handle, name));
  endfunction

  // Copies every loadable segment (bytes past the file data are zero) into `mem`.
  function void load(wh_sparse_mem mem);
    for (int i = 0; i < wh_elf_num_segments(handle); i++) begin
      longint addr = wh_elf_segment_addr(handle, i);
      longint size = wh_elf_segment_memsz(handle, i);
      if (addr == -1) continue;
      for (longint off = 0; off < size; off += 8) begin
        bit [63:0] dword = 64'(wh_elf_segment_dword(handle, i, off));
        int unsigned n = (size - off >= 8) ? 8 : int'(size - off);
        mem.write(64'(addr + off), n, dword);
      end
    end
  endfunction

endclass
