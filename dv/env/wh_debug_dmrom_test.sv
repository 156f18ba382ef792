// Debug ROM read through the data side (debug unit page, "Debug memory region": the ROM at
// DebugBase + 0x800 to 0x87f is readable and executable by the hart; "Debug ROM": what it
// does). With the hart halted in phase 1 of debug_dmrom.S, program-buffer loads read the 32
// ROM words through the data cache's uncached path, each word once in ascending and once in
// descending order, while the instruction side has fetched other lines of the region. The
// words must be the same both times and show what the page describes: the halt entry saves
// s0 in dscratch0, the exception entry starts with dscratch1, every address is relative to an
// AUIPC, the ROM writes HALTED, GOING, RESUMING and EXCEPTION and polls FLAGS (offsets 0x100,
// 0x104, 0x108, 0x10c and 0x200 of the region), restores s0 from dscratch0, and executes
// FENCE.I and DRET once each (unprivileged specification, "Zifencei"; RISC-V External Debug
// Support 0.13.2, "dret").
class wh_debug_dmrom_test extends wh_debug_seq;

  localparam int unsigned RegA0 = 10;
  localparam int unsigned RegA5 = 15;
  localparam int unsigned RomWords = 32;
  localparam int unsigned WordsPerRun = 4;
  localparam bit [63:0] RomBase = 64'(wh_cfg_pkg::DebugBase + wh_cfg_pkg::DebugHaltOffset);
  localparam bit [31:0] InstrDret = 32'h7b20_0073;
  localparam bit [31:0] InstrFenceI = 32'h0000_100f;
  localparam int unsigned OffException = 'h10c;
  localparam int unsigned OffHalted = 'h100;
  localparam int unsigned OffGoing = 'h104;
  localparam int unsigned OffResuming = 'h108;
  localparam int unsigned OffFlags = 'h200;
  localparam int unsigned RomOffset = 'h800;
  localparam int unsigned CsrDscratch0 = 'h7b2;
  localparam int unsigned CsrDscratch1 = 'h7b3;
  localparam bit [4:0] RegS0 = 5'd8;
  localparam bit [6:0] OpAuipc = 7'b0010111;
  localparam bit [6:0] OpSystem = 7'b1110011;

  bit [31:0] rom_up  [RomWords];
  bit [31:0] rom_down[RomWords];

  function new();
    name = "dmrom";
  endfunction

  // Region offset a store or load of word w addresses through s0, given the offset s0 holds.
  static function int unsigned s0_target(bit [31:0] w, int unsigned s0_off);
    bit [11:0] imm;
    imm = (w[6:0] == wh_rv_asm::OpStore) ? {w[31:25], w[11:7]} : w[31:20];
    return (s0_off + int'(signed'(imm))) & 'hfff;
  endfunction

  // A CSR instruction (any of the six forms) on the given CSR.
  static function bit is_csr(bit [31:0] w, int unsigned csr);
    return w[6:0] == OpSystem && w[14:12] != 3'b000 && w[31:20] == 12'(csr);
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
    int unsigned s0_off;
    bit          s0_valid;
    bit          halted_w;
    bit          going_w;
    bit          resuming_w;
    bit          exception_w;
    bit          flags_r;
    bit          restore;
    sync(1);
    dbg.write_gpr(RegA5, RomBase);
    for (int unsigned f = 0; f < RomWords; f += WordsPerRun) read_words(f, 1'b0, rom_up);
    for (int f = RomWords - WordsPerRun; f >= 0; f -= WordsPerRun) begin
      read_words(f, 1'b1, rom_down);
    end
    n_dret = 0;
    n_fencei = 0;
    s0_off = 0;
    s0_valid = 1'b0;
    {halted_w, going_w, resuming_w, exception_w, flags_r, restore} = '0;
    for (int unsigned i = 0; i < RomWords; i++) begin
      bit [31:0] w;
      w = rom_up[i];
      check(w == rom_down[i], $sformatf("ROM word %0d read 0x%h, then 0x%h", i, w, rom_down[i]));
      n_dret += int'(w == InstrDret);
      n_fencei += int'(w == InstrFenceI);
      restore |= is_csr(w, CsrDscratch0) && (w[11:7] == RegS0);
      if (w[6:0] == OpAuipc && w[11:7] == RegS0) begin
        s0_off   = (RomOffset + 4 * i + int'({w[31:12], 12'h000})) & 'hfff;
        s0_valid = 1'b1;
      end else if (s0_valid && w[19:15] == RegS0 &&
                   (w[6:0] == wh_rv_asm::OpStore || w[6:0] == wh_rv_asm::OpLoad)) begin
        int unsigned t;
        t = s0_target(w, s0_off);
        if (w[6:0] == wh_rv_asm::OpStore) begin
          halted_w |= t == OffHalted;
          going_w |= t == OffGoing;
          resuming_w |= t == OffResuming;
          exception_w |= t == OffException;
        end else begin
          flags_r |= t == OffFlags;
        end
        // A load into s0 ends what s0 held.
        if (w[6:0] == wh_rv_asm::OpLoad && w[11:7] == RegS0) s0_valid = 1'b0;
      end else if (w[11:7] == RegS0 && w[6:0] != wh_rv_asm::OpStore && w[6:0] != 7'b1100011) begin
        s0_valid = 1'b0;  // any other write of s0
      end
    end
    check(rom_up[0] == 32'h7b24_1073, $sformatf(
          "halt entry word 0x%h is not csrw dscratch0, s0", rom_up[0]));
    check(is_csr(rom_up[2], CsrDscratch1), $sformatf(
          "exception entry word 0x%h does not start with dscratch1", rom_up[2]));
    check(n_dret == 1, $sformatf("%0d DRET words in the ROM", n_dret));
    check(n_fencei == 1, $sformatf("%0d FENCE.I words in the ROM", n_fencei));
    check(halted_w && going_w && resuming_w && exception_w,
          "ROM without its HALTED, GOING, RESUMING or EXCEPTION write");
    check(flags_r, "ROM without its FLAGS load");
    check(restore, "ROM without its s0 restore from dscratch0");
    release_phase(1);
  endtask

endclass
