// Bus-error injection declared by a program: address ranges given as ELF symbols (values
// set with .set) that the bench's AXI slave answers with an error, so that a program in the
// suite brings its own errors without plusargs:
//   wh_axi_slverr_lo / _hi     SLVERR for reads and writes (the reference model faults too)
//   wh_axi_decerr_lo / _hi     DECERR for reads and writes (the reference model faults too)
//   wh_axi_rd_slverr_lo / _hi  SLVERR for reads only, unknown to the model: a committed
//                              store to such a line has its refill fail (an imprecise error)
//   wh_axi_wr_slverr_lo / _hi  SLVERR for writes only (write-backs), unknown to the model
//   wh_axi_beat_slverr_lo / _hi SLVERR on the single read beats inside the range (three
//                              ranges: also beat_slverr2 and beat_slverr3); a refill
//                              with one failing beat is not installed (integration guide,
//                              "Bus errors"), so the reference model faults on every access
//                              to the lines that hold such a beat
// A range is declared when its _hi symbol is nonzero.
class wh_error_inject;

  static protected string BeatNames[3] = '{"beat_slverr", "beat_slverr2", "beat_slverr3"};

  // Appends the range `name` of the program (wh_axi_<name>_lo/_hi) to lo_q/hi_q.
  static protected function void add(wh_elf_image elf, string name, ref bit [63:0] lo_q[$],
                                     ref bit [63:0] hi_q[$]);
    bit [63:0] hi = elf.symbol({"wh_axi_", name, "_hi"});
    if (hi == 0) return;
    lo_q.push_back(elf.symbol({"wh_axi_", name, "_lo"}));
    hi_q.push_back(hi);
  endfunction

  // The ranges the AXI slave answers with errors (call before the model takes the slave's
  // SLVERR and DECERR ranges as access faults).
  static function void to_slave(wh_elf_image elf, wh_axi_slave axi);
    if (elf == null) return;
    add(elf, "slverr", axi.slverr_lo, axi.slverr_hi);
    add(elf, "decerr", axi.decerr_lo, axi.decerr_hi);
    add(elf, "rd_slverr", axi.rd_slverr_lo, axi.rd_slverr_hi);
    add(elf, "wr_slverr", axi.wr_slverr_lo, axi.wr_slverr_hi);
    foreach (BeatNames[k]) add(elf, BeatNames[k], axi.beat_slverr_lo, axi.beat_slverr_hi);
  endfunction

  // The ranges that are access faults for the reference model running alone.
  static function void to_model(wh_elf_image elf, wh_rv_mmu mmu);
    if (elf == null) return;
    add(elf, "slverr", mmu.fault_lo, mmu.fault_hi);
    add(elf, "decerr", mmu.fault_lo, mmu.fault_hi);
    foreach (BeatNames[k]) add_lines(elf, BeatNames[k], mmu.fault_lo, mmu.fault_hi);
  endfunction

  // Appends the range `name`, widened to whole 64-byte lines.
  static protected function void add_lines(wh_elf_image elf, string name, ref bit [63:0] lo_q[$],
                                           ref bit [63:0] hi_q[$]);
    bit [63:0] hi = elf.symbol({"wh_axi_", name, "_hi"});
    if (hi == 0) return;
    lo_q.push_back(elf.symbol({"wh_axi_", name, "_lo"}) & ~64'h3f);
    hi_q.push_back(hi | 64'h3f);
  endfunction

endclass
