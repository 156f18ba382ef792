// Debug-mode cases of tb_rob, included in its module scope. Expected values are written from
// the RISC-V debug specification (core debug registers and debug-mode behaviour) and the
// core's debug program addresses given in the integration guide: halt request (also between
// a pair's head and tail, after a load at the head, during WFI), EBREAK into debug mode per
// privilege, single step (one instruction, a pair's head, a trapping instruction, interrupts
// masked or taken per stepie), DRET, debug CSR access, exceptions, EBREAK, interrupts and halt
// requests in debug mode, and dcsr.stopcount.

// Debug ROM entries: DebugBase + 0x800 (halt) and + 0x808 (exception), the configuration
// package's debug module region.
localparam xlen_t DbgHalt = 64'(DebugBase) + 64'h800;
localparam xlen_t DbgExc = 64'(DebugBase) + 64'h808;
// dcsr fields (debug specification): prv 1:0, step 2, cause 8:6, stopcount 10, stepie 11,
// ebreaku 12, ebreaks 13, ebreakm 15; xdebugver 31:28 = 4.
localparam xlen_t DcsrStep = 64'h4;
localparam xlen_t DcsrStopcount = 64'h400;
localparam xlen_t DcsrStepie = 64'h800;
localparam xlen_t DcsrEbreaku = 64'h1000;
localparam xlen_t DcsrEbreaks = 64'h2000;
localparam xlen_t DcsrEbreakm = 64'h8000;
localparam xlen_t DcsrVersion = 64'h4000_0000;

// Last trap shown by the commit trace.
logic              tr_int;
logic        [4:0] tr_cause;
xlen_t             tr_pc;
int unsigned       n_trace_traps;

always @(negedge clk) begin
  if (!rst && tr.valid && tr.trap) begin
    tr_int   = tr.interrupt;
    tr_cause = tr.cause;
    tr_pc    = tr.trap_pc;
    n_trace_traps++;
  end
end

// Completes every listed instruction in one cycle (one port each).
task automatic complete_all(rob_id_t ids[$]);
  foreach (ids[j]) begin
    complete_t r;
    r        = '0;
    r.valid  = 1'b1;
    r.rob_id = ids[j];
    if (j < 4) xc.port[j] = r;
    else lc.port[j-4] = r;
    foreach (q[i]) if (q[i].id == ids[j]) q[i].completed = 1'b1;
  end
  next_cycle();
endtask

task automatic pulse_debug_req();
  dbg.halt_req = 1'b1;
  next_cycle();
  dbg.halt_req = 1'b0;
endtask

// Checks the state right after a debug-mode entry with dcsr.cause `cause` at `pc` from
// privilege `p`, reported by the flush `flushed` to `target`.
task automatic expect_entry(string what, logic flushed, xlen_t target, xlen_t pc, int cause,
                            priv_e p);
  expect_eq({what, ": flush"}, 64'(flushed), 1);
  expect_eq({what, ": debug program address"}, target, DbgHalt);
  expect_eq({what, ": halted"}, 64'(sys.halted), 1);
  expect_eq({what, ": privilege M"}, 64'(ctrl.priv), 64'(PRIV_M));
  rd(CSR_DPC);
  expect_eq({what, ": dpc"}, rv, pc);
  rd(CSR_DCSR);
  expect_eq({what, ": dcsr.cause"}, (rv >> 6) & 64'h7, 64'(cause));
  expect_eq({what, ": dcsr.prv"}, rv & 64'h3, 64'(p));
  expect_eq({what, ": dcsr.xdebugver"}, rv & 64'hF000_0000, DcsrVersion);
  expect_eq({what, ": trace shows an interrupt"}, 64'(tr_int), 1);
  expect_eq({what, ": trace cause 16 + dcsr.cause"}, 64'(tr_cause), 64'(16 + cause));
  expect_eq({what, ": trace pc"}, tr_pc, pc);
endtask

// Halt request while an ALU op waits at the head: entry before it.
task automatic halt_now(string what, priv_e p);
  rob_alloc_t e  [$];
  rob_id_t    ids[$];
  logic       f;
  xlen_t      pc;
  pulse_debug_req();
  e.push_back(mk(FU_ALU, OP_ADD));
  alloc(e, ids);
  settle(f, pc);
  expect_entry(what, f, pc, e[0].pc, 3, p);
endtask

// DRET to `target` with dcsr.prv = p (and the other dcsr bits `bits`).
task automatic dret_to(xlen_t target, priv_e p, xlen_t bits);
  logic  f;
  xlen_t pc;
  xlen_t at;
  csr_write(CSR_DPC, target);
  csr_write(CSR_DCSR, bits | 64'(p));
  sys_instr(OP_DRET, f, pc, at);
  expect_eq("DRET flushes", 64'(f), 1);
  expect_eq("DRET returns to dpc", pc, target);
  expect_eq("DRET leaves debug mode", 64'(sys.halted), 0);
  expect_eq("DRET restores dcsr.prv", 64'(ctrl.priv), 64'(p));
endtask

task automatic debug_phase();
  rob_alloc_t  e    [$];
  rob_id_t     ids  [$];
  logic        f;
  xlen_t       pc;
  xlen_t       at;
  xlen_t       r;
  xlen_t       r2;
  xlen_t       save;
  logic        ill;
  logic        trp;
  int unsigned nr;
  int unsigned nf;

  // medeleg: bit 0 (instruction address misaligned) is not delegable.
  csr_write(CSR_MEDELEG, 64'hFFFF);
  rd(CSR_MEDELEG);
  expect_eq("medeleg writable mask", rv, 64'hB3FE);
  csr_write(CSR_MEDELEG, 64'h0);
  csr_write(CSR_MTVEC, Mtvec);

  // Outside debug mode: DRET is illegal, debug CSRs are illegal, halted is low.
  expect_eq("not halted", 64'(sys.halted), 0);
  sys_instr(OP_DRET, f, pc, at);
  expect_eq("DRET outside debug mode traps", pc, Mtvec);
  rd(CSR_MCAUSE);
  expect_eq("DRET outside debug mode is illegal", rv, 64'd2);
  csr_instr(CSR_DPC, OP_CSRRS, 64'h0, 1'b0, r, ill, trp, pc);
  expect_eq("dpc outside debug mode is illegal", 64'(ill), 1);

  // Halt request: entry before the instruction at the head; M-mode.
  rd(CSR_MEPC);
  save = rv;
  halt_now("halt request", PRIV_M);
  rd(CSR_MEPC);
  expect_eq("halt request leaves mepc", rv, save);

  // In debug mode: debug CSRs accessible.
  csr_instr(CSR_DCSR, OP_CSRRS, 64'h0, 1'b0, r, ill, trp, pc);
  expect_eq("dcsr in debug mode is legal", 64'(ill), 0);
  csr_instr(CSR_DSCRATCH0, OP_CSRRW, 64'h5a5a_0000_1234, 1'b1, r, ill, trp, pc);
  expect_eq("dscratch0 in debug mode is legal", 64'(ill), 0);
  rd(CSR_DSCRATCH0);
  expect_eq("dscratch0 written", rv, 64'h5a5a_0000_1234);
  csr_write(CSR_DCSR, 64'h2);  // prv 2 is reserved and becomes U
  rd(CSR_DCSR);
  expect_eq("dcsr.prv = 2 becomes U", rv & 64'h3, 64'h0);
  csr_write(CSR_DCSR, 64'h3);

  // Interrupts are not taken in debug mode.
  csr_write(CSR_MIE, 64'h80);
  rd(CSR_MSTATUS);
  csr_write(CSR_MSTATUS, rv | 64'h8);
  sys.irq_m_timer = 1'b1;
  // Nor further halt requests.
  pulse_debug_req();
  e.delete();
  e.push_back(mk(FU_ALU, OP_ADD));
  alloc(e, ids);
  complete_all(ids);
  settle(f, pc);
  expect_eq("no interrupt or halt in debug mode", 64'(f), 0);
  expect_eq("debug program instruction retired", 64'(retired_ids[$] == ids[0]), 1);
  // WFI is a no-op in debug mode (here with nothing pending).
  sys.irq_m_timer = 1'b0;
  sys_instr(OP_WFI, f, pc, at);
  expect_eq("WFI in debug mode retires", 64'(q.size()), 0);

  // An exception in debug mode goes to the exception address, updating no CSR.
  rd(CSR_MCAUSE);
  save = rv;
  e.delete();
  e.push_back(mk(FU_LD, OP_LOAD));
  alloc(e, ids);
  complete(ids[0], 1'b1, EXC_LOAD_ACCESS, 64'h40, 1'b0);
  settle(f, pc);
  expect_eq("exception in debug mode: target", pc, DbgExc);
  rd(CSR_MCAUSE);
  expect_eq("exception in debug mode: mcause kept", rv, save);
  rd(CSR_DPC);
  r = rv;
  expect_eq("exception in debug mode: still halted", 64'(sys.halted), 1);
  expect_eq("exception in debug mode: trace cause", 64'(tr_cause), 64'd5);
  // EBREAK in debug mode restarts the debug program; dpc and dcsr kept.
  sys_instr(OP_EBREAK, f, pc, at);
  expect_eq("EBREAK in debug mode: target", pc, DbgHalt);
  rd(CSR_DPC);
  expect_eq("EBREAK in debug mode: dpc kept", rv, r);
  rd(CSR_DCSR);
  expect_eq("EBREAK in debug mode: cause kept", (rv >> 6) & 64'h7, 64'd3);

  // stopcount: counters stop in debug mode, and count without it.
  csr_write(CSR_DCSR, DcsrStopcount | 64'h3);
  rd(CSR_MCYCLE);
  r = rv;
  rd(CSR_MINSTRET);
  r2 = rv;
  e.delete();
  for (int j = 0; j < int'(DW); j++) e.push_back(mk(FU_ALU, OP_ADD));
  alloc(e, ids);
  complete_all(ids);
  repeat (10) next_cycle();
  rd(CSR_MCYCLE);
  expect_eq("stopcount: mcycle stopped", rv, r);
  rd(CSR_MINSTRET);
  expect_eq("stopcount: minstret stopped", rv, r2);
  csr_write(CSR_DCSR, 64'h3);
  repeat (10) next_cycle();
  rd(CSR_MCYCLE);
  expect_eq("without stopcount mcycle counts", 64'(rv > r + 10), 1);

  // DRET to U; EBREAK in U with ebreaku enters debug mode with prv = U.
  dret_to(64'h8000_6000, PRIV_U, DcsrEbreaku);
  sys_instr(OP_EBREAK, f, pc, at);
  expect_entry("EBREAK in U with ebreaku", f, pc, at, 1, PRIV_U);
  // DRET to S with ebreaks clear: EBREAK is a breakpoint exception.
  rd(CSR_MSTATUS);
  csr_write(CSR_MSTATUS, rv | 64'h20000);  // MPRV, cleared by DRET to S
  dret_to(64'h8000_7000, PRIV_S, DcsrEbreakm);
  rd(CSR_MSTATUS);
  expect_eq("DRET below M clears MPRV", rv & 64'h20000, 0);
  sys_instr(OP_EBREAK, f, pc, at);
  expect_eq("EBREAK in S without ebreaks traps", pc, Mtvec);
  rd(CSR_MCAUSE);
  expect_eq("EBREAK in S: breakpoint", rv, 64'd3);
  // In M with ebreakm: EBREAK enters debug mode, mepc untouched.
  rd(CSR_MEPC);
  save = rv;
  sys_instr(OP_EBREAK, f, pc, at);
  expect_entry("EBREAK in M with ebreakm", f, pc, at, 1, PRIV_M);
  rd(CSR_MEPC);
  expect_eq("EBREAK into debug leaves mepc", rv, save);

  // Single step, interrupts masked (stepie 0) though the timer is pending and enabled:
  // exactly one instruction of a full group retires, then the entry before the next.
  rd(CSR_MSTATUS);
  csr_write(CSR_MSTATUS, rv | 64'h8);
  sys.irq_m_timer = 1'b1;
  dret_to(pc_next, PRIV_M, DcsrStep);
  e.delete();
  for (int j = 0; j < int'(DW); j++) e.push_back(mk(FU_ALU, OP_ADD));
  nr = n_retired;
  alloc(e, ids);
  complete_all(ids);
  settle(f, pc);
  expect_eq("step retires one instruction", 64'(n_retired - nr), 1);
  expect_entry("step", f, pc, e[1].pc, 4, PRIV_M);
  // Step a pair: the head retires, the entry comes between head and tail.
  dret_to(pc_next, PRIV_M, DcsrStep);
  e.delete();
  e.push_back(mk(FU_ALU, OP_ADD));
  e.push_back(mk(FU_ALU, OP_ADD));
  e[0].mop_head = 1'b1;
  e[1].mop_tail = 1'b1;
  alloc(e, ids);
  complete_all(ids);
  settle(f, pc);
  expect_eq("step of a pair: head retired", 64'(retired_ids[$] == ids[0]), 1);
  expect_entry("step between a pair's head and tail", f, pc, e[1].pc, 4, PRIV_M);
  // Step over a faulting load: the trap is taken, the entry comes before the handler's first
  // instruction (dpc = mtvec), and the trap updated mepc.
  dret_to(pc_next, PRIV_M, DcsrStep);
  e.delete();
  e.push_back(mk(FU_LD, OP_LOAD));
  alloc(e, ids);
  complete(ids[0], 1'b1, EXC_LOAD_PAGE_FAULT, 64'h88, 1'b0);
  settle(f, pc);
  expect_eq("stepped load traps", pc, Mtvec);
  expect_eq("stepped load: not yet halted", 64'(sys.halted), 0);
  rd(CSR_MEPC);
  expect_eq("stepped load: mepc", rv, e[0].pc);
  pc_next = Mtvec;
  e.delete();
  e.push_back(mk(FU_ALU, OP_ADD));
  alloc(e, ids);
  settle(f, pc);
  expect_entry("step into the handler", f, pc, Mtvec, 4, PRIV_M);
  // stepie set: the pending interrupt is the step's event; the entry is at the handler.
  rd(CSR_MSTATUS);
  csr_write(CSR_MSTATUS, rv | 64'h8);
  pc_next = 64'h8000_8000;
  dret_to(pc_next, PRIV_M, DcsrStep | DcsrStepie);
  e.delete();
  e.push_back(mk(FU_ALU, OP_ADD));
  nf = flush_pc.size();
  alloc(e, ids);
  settle(f, pc);
  expect_eq("stepie: interrupt taken", pc, Mtvec);
  rd(CSR_MCAUSE);
  expect_eq("stepie: interrupt cause", rv, 64'h8000_0000_0000_0007);
  sys.irq_m_timer = 1'b0;
  pc_next = Mtvec;
  e.delete();
  e.push_back(mk(FU_ALU, OP_ADD));
  alloc(e, ids);
  settle(f, pc);
  expect_entry("stepie: entry at the handler", f, pc, Mtvec, 4, PRIV_M);

  // Resume without step; a halt request between a pair's head and tail.
  pc_next = 64'h8000_9000;
  dret_to(pc_next, PRIV_M, 64'h0);
  e.delete();
  e.push_back(mk(FU_ALU, OP_ADD));
  e.push_back(mk(FU_ALU, OP_ADD));
  e[0].mop_head = 1'b1;
  e[1].mop_tail = 1'b1;
  alloc(e, ids);
  complete(ids[0], 1'b0, EXC_ILLEGAL_INSTR, '0, 1'b0);
  next_cycle();
  next_cycle();  // the retirement is broadcast the cycle after the decision
  expect_eq("pair head retired before the halt", 64'(retired_ids[$] == ids[0]), 1);
  pulse_debug_req();
  settle(f, pc);
  expect_entry("halt between a pair's head and tail", f, pc, e[1].pc, 3, PRIV_M);

  // A halt request waits for a load at the head, then stops before the next instruction.
  dret_to(pc_next, PRIV_M, 64'h0);
  e.delete();
  e.push_back(mk(FU_LD, OP_LOAD));
  e.push_back(mk(FU_ALU, OP_ADD));
  alloc(e, ids);
  nf = flush_pc.size();
  pulse_debug_req();
  repeat (5) next_cycle();
  expect_eq("halt waits for the load at the head", 64'(flush_pc.size() == nf), 1);
  complete(ids[0], 1'b0, EXC_ILLEGAL_INSTR, '0, 1'b0);
  settle(f, pc);
  expect_eq("load retired before the halt", 64'(retired_ids[$] == ids[0]), 1);
  expect_entry("halt after a load", f, pc, e[1].pc, 3, PRIV_M);

  // A halt request ends a WFI wait: WFI retires, dpc is the instruction after it.
  dret_to(pc_next, PRIV_M, 64'h0);
  e.delete();
  e.push_back(mk(FU_SYS, OP_WFI));
  alloc(e, ids);
  repeat (5) next_cycle();
  expect_eq("WFI sleeps before the halt", 64'(sys.wfi_sleep), 1);
  pulse_debug_req();
  settle(f, pc);
  expect_eq("WFI retired on the halt request", 64'(q.size()), 0);
  e.delete();
  e.push_back(mk(FU_ALU, OP_ADD));
  alloc(e, ids);
  settle(f, pc);
  expect_entry("halt during WFI", f, pc, e[0].pc, 3, PRIV_M);
  dret_to(pc_next, PRIV_M, 64'h0);
endtask
