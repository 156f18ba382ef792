// Abstract commands (RISC-V External Debug Support 0.13.2, "Abstract Commands", "Access
// Register", abstractcs, abstractauto): with the hart halted in phase 1 of debug_abstract.S,
// every GPR is read (64 bits) and compared with the model; GPRs and CSRs are written with
// 64-bit values and read back (against the written value and the model); a 32-bit read gives
// the low half; a 128-bit access fails with cmderr 2; a nonexistent CSR fails (cmderr 2 or
// 3); a write of read-only mhartid fails with cmderr 3 and leaves s0 (the register a CSR
// write moves its value through) as it was; write with transfer and postexec runs the program
// buffer on the written value; abstractauto (autoexecdata on data0) repeats the
// last command on each data0 write: a store loop fills dbg_buf, which the program checks
// after release. Writes to s3..s5 are checked by the program too.
class wh_debug_abstract_test extends wh_debug_seq;

  localparam int unsigned RegA0 = 10;
  localparam int unsigned RegA1 = 11;
  localparam int unsigned RegA2 = 12;
  localparam int unsigned RegS3 = 19;
  localparam int unsigned AutoWords = 4;
  localparam bit [11:0] CsrMscratch = 12'h340;
  localparam bit [11:0] CsrMtvec = 12'h305;
  localparam bit [11:0] CsrMepc = 12'h341;
  localparam bit [11:0] CsrMisa = 12'h301;
  localparam bit [11:0] CsrMstatus = 12'h300;
  localparam bit [11:0] CsrUnimplemented = 12'h7FF;
  localparam bit [11:0] CsrMhartid = 12'hF14;

  function new();
    name = "abstract";
    declare_cover("DebugAbstractAuto");
  endfunction

  virtual task body();
    bit [63:0] v;
    bit [63:0] w;
    bit [ 2:0] cmderr;
    bit [31:0] words  [$];
    bit [31:0] low;
    sync(1);
    for (int unsigned n = 1; n < 32; n++) check_gpr(n, "at phase 1");
    dbg.read_gpr(RomScratchReg, v);
    check(v == 64'hFFFF_FFFF_FFFF_FFF8, $sformatf("s0 read 0x%h, the program's -8", v));
    // 64-bit writes and reads of GPRs; s3..s5 get the values the program checks.
    for (int unsigned n = 0; n < 3; n++) begin
      w = {32'hA5A5_0000 | 32'(n), 32'h0F0F_F0F0 ^ 32'(n << 8)};
      dbg.write_gpr(RegS3 + n, w);
      dbg.read_gpr(RegS3 + n, v);
      check(v == w, $sformatf("s%0d read 0x%h after writing 0x%h", 3 + n, v, w));
      check_gpr(RegS3 + n, "after a write");
    end
    // 32-bit read: the low half.
    dbg.execute(
        wh_debug_agent::access_register(
        wh_debug_agent::RegnoGprBase + 16'(RegS3), 1'b0, 1'b1, 1'b0, wh_debug_agent::Aarsize32),
        cmderr);
    check(cmderr == 0, $sformatf("32-bit GPR read: cmderr %0d", cmderr));
    dbg.dmi_read(wh_debug_agent::DmData0, low);
    check(low == model.x[RegS3][31:0], $sformatf(
          "32-bit read of s3: 0x%h, model 0x%h", low, model.x[RegS3][31:0]));
    // 128-bit access: not supported.
    dbg.execute(
        wh_debug_agent::access_register(
        wh_debug_agent::RegnoGprBase + 16'(RegS3), 1'b0, 1'b1, 1'b0, wh_debug_agent::Aarsize128),
        cmderr);
    check(cmderr == wh_debug_agent::CmderrNotSupported, $sformatf(
          "128-bit GPR read: cmderr %0d, expected 2", cmderr));
    // CSRs: reads against the model, 64-bit writes read back.
    check_csr(CsrMisa);
    check_csr(CsrMstatus);
    check_csr(CsrMtvec);
    check_csr(wh_debug_agent::CsrDcsr);
    check_csr(wh_debug_agent::CsrDpc);
    w = 64'hFEDC_BA98_7654_3210;
    dbg.write_csr(CsrMscratch, w);
    dbg.read_csr(CsrMscratch, v);
    check(v == w, $sformatf("mscratch read 0x%h after writing 0x%h", v, w));
    check_csr(CsrMscratch, "after a write");
    w = 64'h0000_0000_8000_1230;
    dbg.write_csr(CsrMepc, w);
    check_csr(CsrMepc, "after a write");
    // A nonexistent CSR fails.
    dbg.reg_read({4'h0, CsrUnimplemented}, v, cmderr);
    check(cmderr inside {wh_debug_agent::CmderrNotSupported, wh_debug_agent::CmderrException},
          $sformatf("read of CSR 0x7ff: cmderr %0d, expected 2 or 3", cmderr));
    // A CSR write that traps (mhartid is read-only): cmderr 3, and the hart's s0, which the
    // write moves the value through, is the program's -8 again (read here, and checked by
    // the program after the release).
    dbg.reg_write({4'h0, CsrMhartid}, 64'h5A5A_5A5A_0000_0001, cmderr);
    check(cmderr == wh_debug_agent::CmderrException, $sformatf(
          "write of read-only mhartid: cmderr %0d, expected 3", cmderr));
    dbg.read_gpr(RomScratchReg, v);
    check(v == 64'hFFFF_FFFF_FFFF_FFF8, $sformatf(
          "s0 read 0x%h after a trapped CSR write, the program's -8", v));
    check_gpr(RomScratchReg, "after a trapped CSR write");
    // Write with postexec: a0 = w, then the program buffer adds 1.
    pb(words, wh_rv_asm::addi(RegA0, RegA0, 1));
    pb(words, wh_rv_asm::Ebreak);
    dbg.write_progbuf(words);
    w = 64'h7000_0000_0000_0041;
    dbg.reg_write(wh_debug_agent::RegnoGprBase + 16'(RegA0), w, cmderr, 1'b1);
    check(cmderr == 0, $sformatf("write a0 with postexec: cmderr %0d", cmderr));
    dbg.read_gpr(RegA0, v);
    check(v == w + 1, $sformatf("a0 0x%h after postexec, expected 0x%h", v, w + 1));
    check_gpr(RegA0, "after postexec");
    // abstractauto: each data0 write runs "write a1; sd a1, 0(a2); addi a2, a2, 8".
    words.delete();
    pb(words, wh_rv_asm::store(3, RegA1, RegA2, 0));
    pb(words, wh_rv_asm::addi(RegA2, RegA2, 8));
    pb(words, wh_rv_asm::Ebreak);
    dbg.write_progbuf(words);
    dbg.write_gpr(RegA2, sym("dbg_buf"));
    dbg.write_data64(auto_word(0));
    dbg.execute(wh_debug_agent::access_register(
                wh_debug_agent::RegnoGprBase + 16'(RegA1), 1'b1, 1'b1, 1'b1), cmderr);
    check(cmderr == 0, $sformatf("abstractauto first command: cmderr %0d", cmderr));
    dbg.set_abstractauto(12'h001, 16'h0);
    for (int unsigned i = 1; i < AutoWords; i++) begin
      w = auto_word(i);
      dbg.dmi_write(wh_debug_agent::DmData1, w[63:32]);
      dbg.dmi_write(wh_debug_agent::DmData0, w[31:0]);
      dbg.wait_abstract(cmderr);
      check(cmderr == 0, $sformatf("abstractauto word %0d: cmderr %0d", i, cmderr));
    end
    dbg.set_abstractauto(12'h000, 16'h0);
    dbg.read_gpr(RegA2, v);
    check(v == sym("dbg_buf") + 8 * AutoWords, $sformatf(
          "a2 0x%h after %0d autoexec stores", v, AutoWords));
    if (v == sym("dbg_buf") + 8 * AutoWords) count_cover("DebugAbstractAuto");
    release_phase(1);
  endtask

  // The values the program expects in dbg_buf.
  static function bit [63:0] auto_word(int unsigned i);
    return 64'h1111_1111_1111_1111 * 64'(i + 1);
  endfunction

endclass
