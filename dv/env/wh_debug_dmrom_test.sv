// Debug ROM read through the data side (debug unit page, "Debug memory region": the ROM at
// DebugBase + 0x800 to 0x83f is readable and executable by the hart; "Debug ROM": what it
// does). With the hart halted in phase 1 of debug_dmrom.S, program-buffer loads read the 16
// ROM words through the data cache's uncached path, each word once in ascending and once in
// descending order, while the instruction side has fetched other lines of the region. The
// words must be the same both times and show what the page describes: the halt entry jumps
// (JAL), the exception entry first writes EXCEPTION (a store to 0x10c relative to x0), the
// ROM writes HALTED, GOING and RESUMING, polls FLAGS (a load from 0x200), saves and restores
// s0 in its slot (a store and a load at 0x390), and executes FENCE.I and DRET once each
// (unprivileged specification, "Zifencei"; RISC-V External Debug Support 0.13.2, "dret").
class wh_debug_dmrom_test extends wh_debug_seq;

  localparam int unsigned RegA0 = 10;
  localparam int unsigned RegA5 = 15;
  localparam int unsigned RomWords = 16;
  localparam int unsigned WordsPerRun = 4;
  localparam bit [63:0] RomBase = 64'(wh_cfg_pkg::DebugBase + wh_cfg_pkg::DebugHaltOffset);
  localparam bit [31:0] InstrDret = 32'h7b20_0073;
  localparam bit [31:0] InstrFenceI = 32'h0000_100f;
  localparam bit [6:0] OpJal = 7'b1101111;
  localparam int unsigned OffException = 'h10c;
  localparam int unsigned OffHalted = 'h100;
  localparam int unsigned OffGoing = 'h104;
  localparam int unsigned OffResuming = 'h108;
  localparam int unsigned OffFlags = 'h200;
  localparam int unsigned OffSave = 'h390;

  bit [31:0] rom_up  [RomWords];
  bit [31:0] rom_down[RomWords];

  function new();
    name = "dmrom";
  endfunction

  // A store of any width with base x0 and the given offset.
  static function bit is_store_x0(bit [31:0] w, int unsigned off);
    return w[6:0] == wh_rv_asm::OpStore && w[19:15] == 5'd0 && {w[31:25], w[11:7]} == 12'(off);
  endfunction

  // A load of any width with base x0 and the given offset.
  static function bit is_load_x0(bit [31:0] w, int unsigned off);
    return w[6:0] == wh_rv_asm::OpLoad && w[19:15] == 5'd0 && w[31:20] == 12'(off);
  endfunction

  // Reads ROM words first..first+3 with one program buffer, in ascending or descending order
  // of the loads.
  task automatic read_words(int unsigned first, bit down, ref bit [31:0] rom[RomWords]);
    bit [31:0] w[$];
    bit [2:0] cmderr;
    bit [63:0] v;
    w = '{};
    for (int unsigned k = 0; k < WordsPerRun; k++) begin
      int unsigned i;
      i = down ? first + WordsPerRun - 1 - k : first + k;
      w.push_back(wh_rv_asm::load(2, RegA0 + k, RegA5, 4 * i, 1'b1));
    end
    w.push_back(wh_rv_asm::Ebreak);
    dbg.write_progbuf(w);
    dbg.exec_progbuf(cmderr);
    check(cmderr == 0, $sformatf("ROM loads from word %0d: cmderr %0d", first, cmderr));
    for (int unsigned k = 0; k < WordsPerRun; k++) begin
      int unsigned i;
      i = down ? first + WordsPerRun - 1 - k : first + k;
      dbg.read_gpr(RegA0 + k, v);
      rom[i] = v[31:0];
    end
  endtask

  virtual task body();
    int unsigned n_dret;
    int unsigned n_fencei;
    bit          halted_w;
    bit          going_w;
    bit          resuming_w;
    bit          flags_r;
    bit          save_w;
    bit          save_r;
    sync(1);
    dbg.write_gpr(RegA5, RomBase);
    for (int unsigned f = 0; f < RomWords; f += WordsPerRun) read_words(f, 1'b0, rom_up);
    for (int f = RomWords - WordsPerRun; f >= 0; f -= WordsPerRun) begin
      read_words(f, 1'b1, rom_down);
    end
    n_dret = 0;
    n_fencei = 0;
    {halted_w, going_w, resuming_w, flags_r, save_w, save_r} = '0;
    for (int unsigned i = 0; i < RomWords; i++) begin
      check(rom_up[i] == rom_down[i], $sformatf(
            "ROM word %0d read 0x%h, then 0x%h", i, rom_up[i], rom_down[i]));
      n_dret += int'(rom_up[i] == InstrDret);
      n_fencei += int'(rom_up[i] == InstrFenceI);
      halted_w |= is_store_x0(rom_up[i], OffHalted);
      going_w |= is_store_x0(rom_up[i], OffGoing);
      resuming_w |= is_store_x0(rom_up[i], OffResuming);
      flags_r |= is_load_x0(rom_up[i], OffFlags);
      save_w |= is_store_x0(rom_up[i], OffSave);
      save_r |= is_load_x0(rom_up[i], OffSave);
    end
    check(rom_up[0][6:0] == OpJal && rom_up[0][11:7] == 5'd0, $sformatf(
          "halt entry word 0x%h is no jump", rom_up[0]));
    check(is_store_x0(rom_up[2], OffException), $sformatf(
          "exception entry word 0x%h is no EXCEPTION write", rom_up[2]));
    check(n_dret == 1, $sformatf("%0d DRET words in the ROM", n_dret));
    check(n_fencei == 1, $sformatf("%0d FENCE.I words in the ROM", n_fencei));
    check(halted_w && going_w && resuming_w, "ROM without its HALTED, GOING or RESUMING write");
    check(flags_r, "ROM without its FLAGS load");
    check(save_w && save_r, "ROM without its s0 save and restore");
    release_phase(1);
  endtask

endclass
