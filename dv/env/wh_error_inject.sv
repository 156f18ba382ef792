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
//   wh_axi_prot_rlast<k>_lo / _hi  read bursts starting in the range get RLAST on beat k
//                              (k = 0, 1, 2) and end there; ..._tail: RLAST on beat k and
//                              the remaining beats follow
//   wh_axi_prot_rlast_late_lo / _hi  read bursts get RLAST low on the last beat and one
//                              extra beat with RLAST
//                              (a refill whose burst is malformed is not installed: the
//                              reference model faults on every access to the range's lines)
//   wh_axi_prot_b_dup_lo / _hi  writes starting in the range get a second B response with
//                              their ID right after the first, unknown to the model
// A range is declared when its _hi symbol is nonzero.
class wh_error_inject;

  static protected string BeatNames[3] = '{"beat_slverr", "beat_slverr2", "beat_slverr3"};
  // Read protocol-fault ranges: RLAST early on beat k (0..EarlyBeats-1), the same with the
  // remaining beats, RLAST late.
  localparam int unsigned EarlyBeats = 3;
  localparam int unsigned RlastRanges = 2 * EarlyBeats + 1;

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
    for (int k = 0; k < RlastRanges; k++) begin
      add_prot(elf, rlast_name(k), axi, rlast_kind(k), k % EarlyBeats);
    end
    add_prot(elf, "prot_b_dup", axi, wh_axi_slave::ProtBDup, 0);
    foreach (axi.prot_lo[i]) begin
      $display("AXI-PROT %s 0x%h..0x%h beat %0d", axi.prot_kind[i].name(), axi.prot_lo[i],
               axi.prot_hi[i], axi.prot_beat[i]);
    end
  endfunction

  // Read protocol-fault range k: its name and kind.
  static protected function string rlast_name(int k);
    string name = $sformatf("prot_rlast%0d", k % EarlyBeats);
    if (k == 2 * EarlyBeats) return "prot_rlast_late";
    if (k >= EarlyBeats) name = {name, "_tail"};
    return name;
  endfunction

  static protected function wh_axi_slave::prot_kind_t rlast_kind(int k);
    if (k == 2 * EarlyBeats) return wh_axi_slave::ProtRlastLate;
    if (k >= EarlyBeats) return wh_axi_slave::ProtRlastEarlyTail;
    return wh_axi_slave::ProtRlastEarly;
  endfunction

  // Appends the protocol-fault range `name` of the program to the slave's ranges.
  static protected function void add_prot(wh_elf_image elf, string name, wh_axi_slave axi,
                                          wh_axi_slave::prot_kind_t kind, int beat);
    int n = axi.prot_lo.size();
    add(elf, name, axi.prot_lo, axi.prot_hi);
    if (axi.prot_lo.size() == n) return;
    axi.prot_kind.push_back(kind);
    axi.prot_beat.push_back(beat);
  endfunction

  // The lines of the read protocol-fault ranges are access faults for the model (whether it
  // runs with the core or alone).
  static function void malformed_to_model(wh_elf_image elf, wh_rv_mmu mmu);
    if (elf == null) return;
    for (int k = 0; k < RlastRanges; k++) add_lines(elf, rlast_name(k), mmu.fault_lo, mmu.fault_hi);
  endfunction

  // The ranges that are access faults for the reference model running alone.
  static function void to_model(wh_elf_image elf, wh_rv_mmu mmu);
    if (elf == null) return;
    add(elf, "slverr", mmu.fault_lo, mmu.fault_hi);
    add(elf, "decerr", mmu.fault_lo, mmu.fault_hi);
    foreach (BeatNames[k]) add_lines(elf, BeatNames[k], mmu.fault_lo, mmu.fault_hi);
    malformed_to_model(elf, mmu);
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
