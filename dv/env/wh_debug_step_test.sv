// Single step (RISC-V External Debug Support 0.13.2, "Single Step", dcsr.step and stepie):
// from phase 1 of debug_step.S the debugger points dpc at code the program never runs on its
// own and resumes with dcsr.step: over the head of a dependent pair (the hart halts again
// with dcsr.cause 4 and dpc at the tail; the next step retires the tail), over an ECALL (the
// entry comes before the handler's first instruction: dpc = mtvec), and with a machine
// software interrupt pending and enabled (msip set by a program-buffer store): with stepie 0
// the instruction retires and no interrupt is taken, with stepie 1 the interrupt is the
// step's event (dpc = mtvec) or the instruction is; then 24 steps through the program's
// phase loop with nothing but resume requests between them (no abstract command, whose ROM
// path runs FENCE.I and drops the MOP pointers), so the core pairs the loop's add chain and
// a step ends between a pair's head and tail (CovDebugStepPairSplit); then steps through a
// loop of a divide and a dependent pair, where the front end runs ahead while each divide is
// stepped (a 2-wide core decodes too few instructions during a one-cycle step to train a MOP
// pointer: the detector needs seven younger instructions without a flush). Each entry is
// checked against the model and the ELF's labels; dpc and the CSRs are put back before the
// release.
class wh_debug_step_test extends wh_debug_seq;

  localparam int unsigned RegA0 = 10;
  localparam int unsigned RegA1 = 11;
  localparam bit [63:0] DcsrStep = 64'h4;
  localparam bit [63:0] DcsrStepie = 64'h800;
  localparam bit [11:0] CsrMie = 12'h304;
  localparam bit [11:0] CsrMstatus = 12'h300;
  localparam bit [11:0] CsrMtvec = 12'h305;
  localparam bit [63:0] MsipAddr = 64'h0200_0000;
  localparam bit [63:0] MieMsie = 64'h8;
  localparam bit [63:0] MstatusMie = 64'h8;

  localparam int unsigned LoopSteps = 24;
  localparam int unsigned DivLoopSteps = 16;

  bit [63:0] dcsr0;

  function new();
    name = "step";
    declare_cover("DebugStepTrap");
    declare_cover("DebugStepIrqMasked");
    declare_cover("DebugStepIrq");
  endfunction

  // One step from `pc` with dcsr.stepie = `stepie`; returns the new dpc.
  task automatic step_from(bit [63:0] pc, bit stepie, output bit [63:0] dpc);
    bit [31:0] st;
    dbg.write_csr(wh_debug_agent::CsrDpc, pc);
    dbg.write_csr(wh_debug_agent::CsrDcsr, dcsr0 | DcsrStep | (stepie ? DcsrStepie : 64'h0));
    dbg.resume(st);
    dbg.wait_halted(st);
    check_entry(4, model.csr.dpc, $sformatf("step from 0x%h", pc));
    dbg.read_csr(wh_debug_agent::CsrDpc, dpc);
  endtask

  task automatic set_msip(bit [63:0] value);
    bit [31:0] w[$];
    bit [2:0] cmderr;
    dbg.write_gpr(RegA0, value);
    dbg.write_gpr(RegA1, MsipAddr);
    w = '{wh_rv_asm::store(2, RegA0, RegA1, 0), wh_rv_asm::Ebreak};
    dbg.write_progbuf(w);
    dbg.exec_progbuf(cmderr);
    check(cmderr == 0, $sformatf("msip store: cmderr %0d", cmderr));
  endtask

  virtual task body();
    bit [63:0] park;
    bit [63:0] dpc;
    bit [63:0] mtvec;
    bit [63:0] mie0;
    bit [63:0] mstatus0;
    bit [31:0] st;
    sync(1);
    dbg.read_csr(wh_debug_agent::CsrDpc, park);
    dbg.read_csr(wh_debug_agent::CsrDcsr, dcsr0);
    dcsr0 &= ~(DcsrStep | DcsrStepie);
    dbg.read_csr(CsrMtvec, mtvec);
    // Over a pair: head, then tail.
    step_from(sym("step_pair_head"), 1'b0, dpc);
    check(dpc == sym("step_pair_tail"), $sformatf("step over the head: dpc 0x%h", dpc));
    step_from(dpc, 1'b0, dpc);
    check(dpc == sym("step_pair_end"), $sformatf("step over the tail: dpc 0x%h", dpc));
    check_gpr(RegA1, "after the pair");
    // Over a trap.
    step_from(sym("step_ecall"), 1'b0, dpc);
    check(dpc == mtvec, $sformatf("step over ECALL: dpc 0x%h, mtvec 0x%h", dpc, mtvec));
    if (dpc == mtvec) count_cover("DebugStepTrap");
    check_csr(12'h342, "mcause after the stepped ECALL");
    // With an interrupt pending.
    dbg.read_csr(CsrMie, mie0);
    dbg.read_csr(CsrMstatus, mstatus0);
    set_msip(64'h1);
    dbg.write_csr(CsrMie, mie0 | MieMsie);
    dbg.write_csr(CsrMstatus, mstatus0 | MstatusMie);
    step_from(sym("step_irq"), 1'b0, dpc);
    check(dpc == sym("step_irq") + 4, $sformatf("step with stepie 0: dpc 0x%h", dpc));
    if (dpc == sym("step_irq") + 4) count_cover("DebugStepIrqMasked");
    step_from(sym("step_irq"), 1'b1, dpc);
    check(dpc == mtvec || dpc == sym("step_irq") + 4, $sformatf("step with stepie 1: dpc 0x%h", dpc
          ));
    if (dpc == mtvec) count_cover("DebugStepIrq");
    set_msip(64'h0);
    dbg.write_csr(CsrMie, mie0);
    dbg.write_csr(CsrMstatus, mstatus0);
    // Steps through the phase loop, whose add chain the core pairs: every abstract command
    // runs the debug ROM's FENCE.I, which drops the MOP pointers, so the steps follow each
    // other with resume requests only (the pointers are trained again on the first pass);
    // the last entry is checked against the model.
    dbg.write_csr(wh_debug_agent::CsrDpc, park);
    dbg.write_csr(wh_debug_agent::CsrDcsr, dcsr0 | DcsrStep);
    for (int unsigned i = 0; i < LoopSteps; i++) begin
      dbg.resume(st);
      dbg.wait_halted(st);
    end
    check_entry(4, model.csr.dpc, "steps through the phase loop");
    dbg.write_csr(wh_debug_agent::CsrDpc, sym("step_div_loop"));
    for (int unsigned i = 0; i < DivLoopSteps; i++) begin
      dbg.resume(st);
      dbg.wait_halted(st);
    end
    check_entry(4, model.csr.dpc, "steps through the divide loop");
    dbg.write_csr(wh_debug_agent::CsrDpc, park);
    dbg.write_csr(wh_debug_agent::CsrDcsr, dcsr0);
    release_phase(1);
  endtask

endclass
