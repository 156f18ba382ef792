// Trap handlers of the random privileged program, written into memory through an emitter
// (wh_rand_program): one for M-mode (mtvec, runs untranslated) and one for S-mode (stvec,
// runs at its virtual address). Both:
// * an interrupt: clears its source (the software bit in mip/sip, stimecmp set to all ones
//   for the supervisor timer, a store of the cause's bit to the interrupt scheduler's
//   acknowledge doubleword for the platform lines) and returns to the interrupted
//   instruction;
// * an environment call or an instruction fetch fault (a segment entered in a mode that may
//   not execute it): switches segments. The next entry of the segment table (a counter at
//   its base, then 32-byte entries: target, mstatus bits, mip bits, sstatus bits) gives the
//   target and the mode (MPP or SPP), the status bits (SIE, SUM, MXR) and software interrupt
//   bits to set before the xRET. After the last entry the M handler jumps to the exit and
//   the S handler makes an environment call (to M);
// * any other exception: returns past the trapping instruction (4 bytes: the random stream
//   traps on 32-bit instructions only).
// Registers: the M handler uses x28..x30 and the S handler x26..x27 only, so a handler
// interrupted by an M-mode interrupt (the S handler) or interrupting the stream leaves every
// other register as it was.
class wh_rand_trap_gen;

  localparam bit [4:0] RegMa = 5'd28;
  localparam bit [4:0] RegMb = 5'd29;
  localparam bit [4:0] RegMc = 5'd30;
  localparam bit [4:0] RegSa = 5'd26;
  localparam bit [4:0] RegSb = 5'd27;
  localparam int unsigned EntryBytes = 32;
  localparam int unsigned EntryBase = 32;  // first entry's offset from the table base
  // Status fields the segment table sets (and the handler clears first).
  localparam bit [31:0] MstatusSwitchMask = 32'h000C_1802;  // SIE, MPP, SUM, MXR
  localparam bit [31:0] SstatusSwitchMask = 32'h000C_0102;  // SIE, SPP, SUM, MXR
  localparam bit [11:0] CsrSstatus = 12'h100;
  localparam bit [11:0] CsrSepc = 12'h141;
  localparam bit [11:0] CsrScause = 12'h142;
  localparam bit [11:0] CsrSip = 12'h144;
  localparam bit [11:0] CsrStimecmp = 12'h14D;
  localparam bit [11:0] CsrMstatus = 12'h300;
  localparam bit [11:0] CsrMepc = 12'h341;
  localparam bit [11:0] CsrMcause = 12'h342;
  localparam bit [11:0] CsrMip = 12'h344;
  localparam bit [2:0] F3Csrrw = 3'b001;
  localparam bit [2:0] F3Csrrs = 3'b010;
  localparam bit [2:0] F3Csrrc = 3'b011;
  localparam bit [31:0] Mret = 32'h3020_0073;
  localparam bit [31:0] Sret = 32'h1020_0073;
  localparam bit [31:0] Ecall = 32'h0000_0073;
  localparam bit [4:0] CauseSupervisorTimer = 5'd5;

  wh_rand_program e;

  function new(wh_rand_program e);
    this.e = e;
  endfunction

  protected function void op_imm(bit [4:0] rd, bit [4:0] rs1, bit [11:0] imm);
    e.emit(wh_rand_program::i_type(imm, rs1, 3'b000, rd, 7'b0010011));
  endfunction

  protected function void bne_zero(bit [4:0] rs1, int unsigned words);
    e.emit(wh_rand_program::b_type(13'(4 * words), 5'd0, rs1, 3'b001));
  endfunction

  protected function void csr(bit [11:0] a, bit [4:0] rs1, bit [2:0] f3, bit [4:0] rd);
    e.emit(wh_rand_program::csr_op(a, rs1, f3, rd));
  endfunction

  protected function void ld(bit [4:0] rd, bit [4:0] rs1, bit [11:0] off);
    e.emit(wh_rand_program::i_type(off, rs1, 3'b011, rd, 7'b0000011));
  endfunction

  protected function void sd(bit [4:0] rs2, bit [4:0] rs1, bit [11:0] off);
    e.emit(wh_rand_program::s_type(off, rs2, rs1, 3'b011));
  endfunction

  // Interrupt part (cause code in `c`, `m` free, `a` free): mask, software bit, stimecmp,
  // acknowledge store; `ip` is mip or sip.
  protected function void emit_irq_clear(bit [4:0] c, bit [4:0] m, bit [11:0] ip, bit [63:0] ack);
    e.emit(wh_rand_program::i_type(12'd63, c, 3'b111, c, 7'b0010011));  // andi c, c, 63
    op_imm(m, 5'd0, 12'd1);
    e.emit(wh_rand_program::r_type(7'b0, c, m, 3'b001, m, 7'b0110011));  // sll m, m, c
    csr(ip, m, F3Csrrc, 5'd0);
    op_imm(c, c, 12'(-int'(CauseSupervisorTimer)));
    bne_zero(c, 3);  // past the stimecmp write
    op_imm(c, 5'd0, 12'hFFF);
    csr(CsrStimecmp, c, F3Csrrw, 5'd0);
    e.emit_la(c, ack);
    sd(m, c, 12'd0);
  endfunction

  // Handler start: the cause in c; interrupts clear their source and return; an exception in
  // `switch_causes` continues after this code (the segment switch), any other returns past
  // the trapping instruction. m: the M handler's CSRs; t: a second register.
  protected function void emit_dispatch(bit m, bit [4:0] c, bit [4:0] t,
                                        int unsigned switch_causes[$], bit [63:0] ack);
    bit [63:0] irq_at;
    bit [63:0] branch_at[$];
    bit [11:0] epc = m ? CsrMepc : CsrSepc;
    csr(m ? CsrMcause : CsrScause, 5'd0, F3Csrrs, c);
    irq_at = e.pc;
    e.emit(32'h0);  // blt c, x0: interrupt (patched below)
    foreach (switch_causes[i]) begin
      op_imm(t, c, 12'(-int'(switch_causes[i])));
      branch_at.push_back(e.pc);
      e.emit(32'h0);  // beq t, x0: switch (patched below)
    end
    csr(epc, 5'd0, F3Csrrs, c);
    op_imm(c, c, 12'd4);
    csr(epc, c, F3Csrrw, 5'd0);
    e.emit(m ? Mret : Sret);
    patch_branch(irq_at, e.pc, c, 5'd0, 3'b100);
    emit_irq_clear(c, t, m ? CsrMip : CsrSip, ack);
    e.emit(m ? Mret : Sret);
    foreach (branch_at[i]) patch_branch(branch_at[i], e.pc, t, 5'd0, 3'b000);
  endfunction

  // M-mode handler at e.pc (untranslated). `exit` is the M-mode code after the last segment.
  function void emit_m(bit [63:0] table_pa, bit [63:0] ack_pa, int unsigned entries,
                       bit [63:0] exit);
    e.va_delta = '0;
    emit_dispatch(1'b1, RegMc, RegMb, '{8, 9, 11, 12, 1}, ack_pa);
    e.emit_la(RegMa, table_pa);
    ld(RegMb, RegMa, 12'd0);
    op_imm(RegMc, RegMb, 12'd1);
    sd(RegMc, RegMa, 12'd0);
    op_imm(RegMc, RegMb, 12'(-int'(entries)));
    blt_zero(RegMc, 4);  // an entry is left: past the exit jump
    e.emit_la(RegMa, exit);
    e.emit(wh_rand_program::i_type(12'd0, RegMa, 3'b000, 5'd0, 7'b1100111));  // jr ma
    emit_enter(RegMb, RegMa, 1'b1);
  endfunction

  // S-mode handler at e.pc, which runs at virtual address e.pc + va_delta.
  function void emit_s(bit [63:0] table_va, bit [63:0] ack_va, int unsigned entries,
                       bit [63:0] va_delta);
    e.va_delta = va_delta;
    emit_dispatch(1'b0, RegSb, RegSa, '{8, 12, 1}, ack_va);
    e.emit_la(RegSb, table_va);
    ld(RegSa, RegSb, 12'd0);
    op_imm(RegSa, RegSa, 12'd1);
    sd(RegSa, RegSb, 12'd0);
    op_imm(RegSa, RegSa, 12'(-int'(entries) - 1));
    blt_zero(RegSa, 2);  // an entry is left: past the ecall
    e.emit(Ecall);  // no entry left: to M, which exits
    op_imm(RegSa, RegSa, 12'(entries));
    emit_enter(RegSa, RegSb, 1'b0);
  endfunction

  // Entry `idx` (in register idx) of the table at `base`: xEPC, the status bits (cleared,
  // then the entry's set), the software interrupt bits, xRET. m: the M handler's CSRs.
  protected function void emit_enter(bit [4:0] idx, bit [4:0] base, bit m);
    e.emit(wh_rand_program::i_type(12'd5, idx, 3'b001, idx, 7'b0010011));  // slli idx, 5
    e.emit(wh_rand_program::r_type(7'b0, idx, base, 3'b000, base, 7'b0110011));  // add
    ld(idx, base, 12'(EntryBase));
    csr(m ? CsrMepc : CsrSepc, idx, F3Csrrw, 5'd0);
    e.emit_li(idx, m ? MstatusSwitchMask : SstatusSwitchMask);
    csr(m ? CsrMstatus : CsrSstatus, idx, F3Csrrc, 5'd0);
    ld(idx, base, 12'(EntryBase + (m ? 8 : 24)));
    csr(m ? CsrMstatus : CsrSstatus, idx, F3Csrrs, 5'd0);
    ld(idx, base, 12'(EntryBase + 16));
    csr(m ? CsrMip : CsrSip, idx, F3Csrrs, 5'd0);
    e.emit(m ? Mret : Sret);
  endfunction

  // Rewrites the word at `at` as a branch (f3) on rs1, rs2 to `target`.
  protected function void patch_branch(bit [63:0] at, bit [63:0] target, bit [4:0] rs1,
                                       bit [4:0] rs2, bit [2:0] f3);
    e.mem.write(at, 4, 64'(wh_rand_program::b_type(13'(target - at), rs2, rs1, f3)));
  endfunction

  // blt rs1, x0 to `words` words ahead.
  protected function void blt_zero(bit [4:0] rs1, int unsigned words);
    e.emit(wh_rand_program::b_type(13'(4 * words), 5'd0, rs1, 3'b100));
  endfunction

endclass
