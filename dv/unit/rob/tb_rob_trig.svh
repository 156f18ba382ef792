// Trigger-module and debug-interface cases of tb_rob, included in its module scope. Expected
// values are written from the RISC-V debug specification ("Trigger Module": tselect, tinfo,
// tdata1 as mcontrol6 and icount, tdata2, chains, actions 0 and 1, timing before, dmode, no
// firing in debug mode; "Core Debug Registers": dcsr.cause 2 and 5, stoptime, dscratch1) and
// the privileged specification (breakpoint exception: mcause 3, mtval the address, mepc the
// instruction), with the configuration documented in the register reference: TriggerCount
// mcontrol6 triggers, one icount trigger after them, action-0 triggers in M-mode only while
// mstatus.MIE is set, hit0/hit1 of mcontrol6 reading 0, select 1 clearing execute.

localparam xlen_t TrigType6 = 64'h6000_0000_0000_0000;
localparam xlen_t TrigType3 = 64'h3000_0000_0000_0000;
localparam xlen_t TrigType15 = 64'hF000_0000_0000_0000;
localparam xlen_t TrigDmode = 64'h0800_0000_0000_0000;
// mcontrol6 fields: action 15:12, chain 11, match 10:7, m 6, s 4, u 3, execute 2, store 1,
// load 0; select 21.
localparam xlen_t Mc6Action1 = 64'h1000;
localparam xlen_t Mc6Chain = 64'h800;
localparam xlen_t Mc6M = 64'h40;
localparam xlen_t Mc6S = 64'h10;
localparam xlen_t Mc6U = 64'h8;
localparam xlen_t Mc6Exec = 64'h4;
localparam xlen_t Mc6Store = 64'h2;
localparam xlen_t Mc6Load = 64'h1;
localparam xlen_t Mc6Select = 64'h20_0000;
// icount fields: hit 24, count 23:10, m 9, s 7, u 6, action 5:0.
localparam xlen_t IcHit = 64'h100_0000;
localparam xlen_t IcM = 64'h200;

function automatic xlen_t mc6_match(int unsigned m);
  return 64'(m) << 7;
endfunction

function automatic xlen_t ic_count(int unsigned n);
  return 64'(n) << 10;
endfunction

// CSR instructions of these cases run from their own addresses, where no trigger matches.
task automatic at_csr_pc();
  pc_next = 64'h8004_0000;
endtask

task automatic trig_set(int unsigned idx, xlen_t tdata1, xlen_t tdata2);
  at_csr_pc();
  csr_write(CSR_TSELECT, 64'(idx));
  csr_write(wh_csr_pkg::CSR_TDATA2, tdata2);
  csr_write(wh_csr_pkg::CSR_TDATA1, tdata1);
endtask

task automatic trig_clear_all();
  for (int unsigned i = 0; i <= TriggerCount; i++) trig_set(i, 64'h0, 64'h0);
endtask

task automatic set_mie(logic on);
  at_csr_pc();
  rd(CSR_MSTATUS);
  csr_write(CSR_MSTATUS, on ? (rv | 64'h8) : (rv & ~64'h8));
endtask

// Allocates and completes a group; reports whether a flush happened from the allocation on
// (a trigger may trap in the cycle of the completion) and its target.
task automatic run_group(rob_alloc_t e[$], output rob_id_t ids[$], output logic flushed,
                         output xlen_t pc);
  int unsigned nf;
  nf = flush_pc.size();
  retired_ids.delete();
  alloc(e, ids);
  complete_all(ids);
  settle(flushed, pc);
  if (flush_pc.size() != nf) begin
    flushed = 1'b1;
    pc      = flush_pc[nf];
  end
  next_cycle();  // the registered trace of the flush
endtask

// One ALU op at `at`, completed; returns whether it retired and the flush target.
task automatic alu_at(xlen_t at, output logic retired, output logic flushed, output xlen_t pc);
  rob_alloc_t e  [$];
  rob_id_t    ids[$];
  pc_next = at;
  e.push_back(mk(FU_ALU, OP_ADD));
  run_group(e, ids, flushed, pc);
  retired = was_retired(ids[0]);
endtask

// Expects a breakpoint exception to M on the instruction at `at` with mtval `tval`.
task automatic expect_bkpt(string what, logic retired, logic flushed, xlen_t pc, xlen_t at,
                           xlen_t tval);
  expect_eq({what, ": not retired"}, 64'(retired), 0);
  expect_eq({what, ": trap"}, 64'(flushed), 1);
  expect_eq({what, ": to mtvec"}, pc, Mtvec);
  rd(CSR_MCAUSE);
  expect_eq({what, ": mcause breakpoint"}, rv, 64'd3);
  rd(CSR_MEPC);
  expect_eq({what, ": mepc"}, rv, at);
  rd(CSR_MTVAL);
  expect_eq({what, ": mtval"}, rv, tval);
  set_mie(1'b1);  // the trap cleared MIE (the handler's re-entrancy guard)
endtask

task automatic expect_no_trig(string what, logic retired, logic flushed);
  expect_eq({what, ": retired"}, 64'(retired), 1);
  expect_eq({what, ": no trap"}, 64'(flushed), 0);
endtask

// Enumeration and WARL fields.
task automatic trig_csr_cases();
  for (int unsigned i = 0; i <= TriggerCount; i++) begin
    csr_write(CSR_TSELECT, 64'(i));
    rd(CSR_TSELECT);
    expect_eq("tselect reads back", rv, 64'(i));
    rd(wh_csr_pkg::CSR_TINFO);
    expect_eq("tinfo: version 1 and the trigger's types", rv,
              64'h0100_0000 | ((i < TriggerCount) ? 64'h40 : 64'h8008));
    rd(wh_csr_pkg::CSR_TDATA1);
    // A free mcontrol6 trigger reads type 6 with nothing selected (OpenOCD 0.12 places
    // breakpoints only on type 2 or 6); the free icount trigger reads type 15.
    expect_eq("tdata1 out of reset: free", rv, (i < TriggerCount) ? TrigType6 : TrigType15);
    rd(wh_csr_pkg::CSR_TDATA3);
    expect_eq("tdata3 reads 0", rv, 64'h0);
  end
  csr_write(CSR_TSELECT, 64'(TriggerCount + 1));
  rd(CSR_TSELECT);
  expect_eq("tselect keeps its value past the last trigger", rv, 64'(TriggerCount));
  // mcontrol6 outside debug mode: dmode and action 1 not writable, select 1 and match 4
  // kept, execute cleared by select 1, every other enable kept.
  trig_set(0, TrigType6 | TrigDmode | Mc6Action1 | Mc6Select | mc6_match(4
           ) | Mc6M | Mc6S | Mc6U | Mc6Exec | Mc6Store | Mc6Load, 64'h1234);
  rd(wh_csr_pkg::CSR_TDATA1);
  expect_eq("mcontrol6 WARL from M", rv, TrigType6 | Mc6Select | mc6_match(4
            ) | Mc6M | Mc6S | Mc6U | Mc6Store | Mc6Load);
  rd(wh_csr_pkg::CSR_TDATA2);
  expect_eq("tdata2 written", rv, 64'h1234);
  // The last mcontrol6 trigger does not chain into the icount trigger.
  trig_set(TriggerCount - 1, TrigType6 | Mc6Chain | Mc6M, 64'h0);
  rd(wh_csr_pkg::CSR_TDATA1);
  expect_eq("no chain from the last mcontrol6 trigger", rv, TrigType6 | Mc6M);
  // A type the trigger does not have disables it.
  trig_set(0, TrigType3 | IcM | ic_count(1), 64'h0);
  rd(wh_csr_pkg::CSR_TDATA1);
  expect_eq("icount written to an mcontrol6 trigger: free", rv, TrigType6);
  trig_set(TriggerCount, TrigType6 | Mc6M | Mc6Exec, 64'h0);
  rd(wh_csr_pkg::CSR_TDATA1);
  expect_eq("mcontrol6 written to the icount trigger: disabled", rv, TrigType15);
  trig_set(TriggerCount, TrigType3 | IcM | ic_count(5) | 64'h1, 64'h0);
  rd(wh_csr_pkg::CSR_TDATA1);
  expect_eq("icount from M: action 1 needs dmode", rv, TrigType3 | IcM | ic_count(5));
  trig_clear_all();
endtask

// Execute address triggers.
task automatic trig_exec_cases();
  rob_alloc_t e    [$];
  rob_id_t    ids  [$];
  logic       ret;
  logic       f;
  xlen_t      pc;
  xlen_t      base;
  base = 64'h8000_A000;
  // Equal, action 0, M-mode with MIE set: a breakpoint before the instruction.
  trig_set(0, TrigType6 | Mc6M | Mc6Exec, base + 64'h10);
  set_mie(1'b1);
  alu_at(base, ret, f, pc);
  expect_no_trig("execute trigger: other address", ret, f);
  alu_at(base + 64'h10, ret, f, pc);
  expect_bkpt("execute trigger, equal", ret, f, pc, base + 64'h10, base + 64'h10);
  expect_eq("trace: breakpoint", 64'(tr_cause), 64'd3);
  expect_eq("trace: an exception", 64'(tr_int), 0);
  // MIE clear: an action-0 trigger does not fire in M-mode.
  set_mie(1'b0);
  alu_at(base + 64'h10, ret, f, pc);
  expect_no_trig("execute trigger, M-mode with MIE clear", ret, f);
  set_mie(1'b1);
  // m clear: no match in M-mode.
  trig_set(0, TrigType6 | Mc6S | Mc6U | Mc6Exec, base + 64'h10);
  alu_at(base + 64'h10, ret, f, pc);
  expect_no_trig("execute trigger without m", ret, f);
  // A pair whose tail is the trigger's address: the head retires, the tail traps alone.
  trig_set(0, TrigType6 | Mc6M | Mc6Exec, base + 64'h24);
  pc_next = base + 64'h20;
  e.delete();
  e.push_back(mk(FU_ALU, OP_ADD));
  e.push_back(mk(FU_ALU, OP_ADD));
  e[0].mop_head = 1'b1;
  e[1].mop_tail = 1'b1;
  run_group(e, ids, f, pc);
  expect_eq("trigger on a pair's tail: head retired", 64'(was_retired(ids[0])), 1);
  expect_bkpt("trigger on a pair's tail", was_retired(ids[1]), f, pc, e[1].pc, e[1].pc);
  // A trigger on the second instruction of a completed group stops the run before it.
  trig_set(0, TrigType6 | Mc6M | Mc6Exec, base + 64'h34);
  pc_next = base + 64'h30;
  e.delete();
  for (int j = 0; j < int'(DW); j++) e.push_back(mk(FU_ALU, OP_ADD));
  run_group(e, ids, f, pc);
  expect_eq("trigger in slot 1: slot 0 retired", 64'(was_retired(ids[0])), 1);
  expect_bkpt("trigger in slot 1", was_retired(ids[1]), f, pc, e[1].pc, e[1].pc);
  // A load at the trigger's address traps before it completes (timing before).
  trig_set(0, TrigType6 | Mc6M | Mc6Exec, base + 64'h40);
  pc_next = base + 64'h40;
  e.delete();
  e.push_back(mk(FU_LD, OP_LOAD));
  retired_ids.delete();
  alloc(e, ids);
  settle(f, pc);
  expect_bkpt("execute trigger on an uncompleted load", was_retired(ids[0]), f, pc, e[0].pc,
              e[0].pc);
  // NAPOT: tdata2 = base + 0x100 + 0x7f covers 256 bytes from base + 0x100.
  trig_set(0, TrigType6 | Mc6M | Mc6Exec | mc6_match(1), base + 64'h17F);
  alu_at(base + 64'hFC, ret, f, pc);
  expect_no_trig("napot: below", ret, f);
  alu_at(base + 64'h1FC, ret, f, pc);
  expect_bkpt("napot: last word", ret, f, pc, base + 64'h1FC, base + 64'h1FC);
  alu_at(base + 64'h200, ret, f, pc);
  expect_no_trig("napot: above", ret, f);
  // >= and < chained: a window [base + 0x300, base + 0x310).
  trig_set(0, TrigType6 | Mc6M | Mc6Exec | mc6_match(2) | Mc6Chain, base + 64'h300);
  trig_set(1, TrigType6 | Mc6M | Mc6Exec | mc6_match(3), base + 64'h310);
  alu_at(base + 64'h2FC, ret, f, pc);
  expect_no_trig("chain: below the window", ret, f);
  alu_at(base + 64'h310, ret, f, pc);
  expect_no_trig("chain: at the window's end", ret, f);
  alu_at(base + 64'h308, ret, f, pc);
  expect_bkpt("chain: inside the window", ret, f, pc, base + 64'h308, base + 64'h308);
  // A chain whose first trigger is off in this mode does not fire.
  trig_set(0, TrigType6 | Mc6U | Mc6Exec | mc6_match(2) | Mc6Chain, base + 64'h300);
  alu_at(base + 64'h308, ret, f, pc);
  expect_no_trig("chain: first trigger off in M", ret, f);
  trig_clear_all();
endtask

// Load/store triggers: the configuration given to the load-store unit, and the ROB's side of
// a load trigger with action 1 (reported as EXC_TRIGGER_DEBUG).
task automatic trig_ldst_cases();
  rob_alloc_t e  [$];
  rob_id_t    ids[$];
  logic       f;
  xlen_t      pc;
  trig_set(2, TrigType6 | Mc6M | Mc6Load | Mc6Store | mc6_match(2), 64'h9000_0000);
  expect_eq("load trigger given to the LSU", 64'(trig_cfg[2].load && trig_cfg[2].store), 1);
  expect_eq("not an execute trigger", 64'(trig_cfg[2].execute), 0);
  expect_eq("LSU compare value", trig_cfg[2].tdata2, 64'h9000_0000);
  set_mie(1'b0);
  expect_eq("action 0 off in M with MIE clear", 64'(trig_cfg[2].load), 0);
  set_mie(1'b1);
  // A breakpoint reported by the LSU: mtval the load's address.
  e.push_back(mk(FU_LD, OP_LOAD));
  retired_ids.delete();
  alloc(e, ids);
  complete(ids[0], 1'b1, EXC_BREAKPOINT, 64'h9000_0040, 1'b0);
  settle(f, pc);
  expect_bkpt("load trigger, action 0", was_retired(ids[0]), f, pc, e[0].pc, 64'h9000_0040);
  // Action 1 needs dmode, so the trigger is written in debug mode.
  halt_now("halt to write a dmode trigger", PRIV_M);
  trig_set(2, TrigType6 | TrigDmode | Mc6Action1 | Mc6M | Mc6Load, 64'h9000_0000);
  rd(wh_csr_pkg::CSR_TDATA1);
  expect_eq("dmode trigger written in debug mode", rv,
            TrigType6 | TrigDmode | Mc6Action1 | Mc6M | Mc6Load);
  expect_eq("no trigger in debug mode", 64'(trig_cfg[2].load), 0);
  dret_to(64'h8000_B000, PRIV_M, 64'h0);
  expect_eq("load trigger with action 1 given to the LSU",
            64'(trig_cfg[2].load && trig_cfg[2].debug), 1);
  // Outside debug mode the dmode trigger cannot be written.
  trig_set(2, TrigType6 | Mc6M | Mc6Store, 64'h1);
  rd(wh_csr_pkg::CSR_TDATA1);
  expect_eq("dmode trigger not written from M", rv,
            TrigType6 | TrigDmode | Mc6Action1 | Mc6M | Mc6Load);
  rd(wh_csr_pkg::CSR_TDATA2);
  expect_eq("dmode trigger's tdata2 not written from M", rv, 64'h9000_0000);
  e.delete();
  e.push_back(mk(FU_LD, OP_LOAD));
  retired_ids.delete();
  alloc(e, ids);
  complete(ids[0], 1'b1, EXC_TRIGGER_DEBUG, 64'h9000_0080, 1'b0);
  settle(f, pc);
  expect_eq("load trigger, action 1: not retired", 64'(was_retired(ids[0])), 0);
  expect_entry("load trigger, action 1", f, pc, e[0].pc, 2, PRIV_M);
  // In debug mode: clear the dmode trigger; an execute trigger set there does not fire.
  trig_set(2, 64'h0, 64'h0);
  trig_set(0, TrigType6 | TrigDmode | Mc6Action1 | Mc6M | Mc6Exec, 64'h0000_0000_0000_0900);
  pc_next = 64'h900;
  e.delete();
  e.push_back(mk(FU_ALU, OP_ADD));
  run_group(e, ids, f, pc);
  expect_eq("no trigger fires in debug mode", 64'(was_retired(ids[0]) && !f), 1);
  // Execute trigger with action 1 after DRET: entry with cause 2 before the instruction.
  dret_to(64'h8000_C000, PRIV_M, 64'h0);
  trig_set(0, TrigType6 | Mc6M | Mc6Exec, 64'h0);  // locked by dmode: ignored
  pc_next = 64'h900;
  e.delete();
  e.push_back(mk(FU_ALU, OP_ADD));
  run_group(e, ids, f, pc);
  expect_eq("execute trigger, action 1: not retired", 64'(was_retired(ids[0])), 0);
  expect_entry("execute trigger, action 1", f, pc, 64'h900, 2, PRIV_M);
  trig_clear_all();
  dret_to(64'h8000_D000, PRIV_M, 64'h0);
endtask

// icount: hardware single step.
task automatic trig_icount_cases();
  rob_alloc_t e  [$];
  rob_id_t    ids[$];
  logic       f;
  xlen_t      pc;
  set_mie(1'b1);
  trig_set(TriggerCount, TrigType3 | IcM | ic_count(2), 64'h0);
  pc_next = 64'h8000_E000;
  e.delete();
  for (int j = 0; j < 4; j++) e.push_back(mk(FU_ALU, OP_ADD));
  run_group(e, ids, f, pc);
  expect_eq("icount 2: two retired", 64'(was_retired(ids[0]) && was_retired(ids[1])), 1);
  expect_bkpt("icount 2, action 0", was_retired(ids[2]), f, pc, e[2].pc, 64'h0);
  rd(wh_csr_pkg::CSR_TDATA1);
  expect_eq("icount: count 0 and hit after firing", rv, TrigType3 | IcHit | IcM);
  // Action 1 (dmode): enter debug mode after one instruction, cause 2, dpc the next one.
  halt_now("halt to write a dmode icount", PRIV_M);
  trig_set(TriggerCount, TrigType3 | TrigDmode | IcM | ic_count(1) | 64'h1, 64'h0);
  dret_to(64'h8000_F000, PRIV_M, 64'h0);
  pc_next = 64'h8000_F000;
  e.delete();
  for (int j = 0; j < 3; j++) e.push_back(mk(FU_ALU, OP_ADD));
  run_group(e, ids, f, pc);
  expect_eq("icount 1, action 1: one retired", 64'(was_retired(ids[0]) && !was_retired(ids[1])), 1);
  expect_entry("icount 1, action 1", f, pc, e[1].pc, 2, PRIV_M);
  trig_set(TriggerCount, 64'h0, 64'h0);
  dret_to(64'h8001_3000, PRIV_M, 64'h0);
endtask

// dscratch1, stoptime, halt on reset.
task automatic dbg_if_cases();
  logic  f;
  xlen_t pc;
  xlen_t r;
  logic  ill;
  logic  trp;
  csr_instr(wh_csr_pkg::CSR_DSCRATCH1, OP_CSRRS, 64'h0, 1'b0, r, ill, trp, pc);
  expect_eq("dscratch1 outside debug mode is illegal", 64'(ill), 1);
  sys.time_value = 64'd1000;
  halt_now("halt for stoptime", PRIV_M);
  csr_write(wh_csr_pkg::CSR_DSCRATCH1, 64'h1357_9bdf);
  rd(wh_csr_pkg::CSR_DSCRATCH1);
  expect_eq("dscratch1 in debug mode", rv, 64'h1357_9bdf);
  // dcsr.stoptime (bit 9): the time CSR holds its value in debug mode.
  csr_write(CSR_DCSR, 64'h203);
  sys.time_value = 64'd2000;
  next_cycle();
  rd(CSR_TIME);
  expect_eq("stoptime: time held in debug mode", rv, 64'd1000);
  csr_write(CSR_DCSR, 64'h3);
  rd(CSR_TIME);
  expect_eq("without stoptime time follows", rv, 64'd2000);
  rd(CSR_DCSR);
  expect_eq("dcsr: nmip and mprven read 0", rv & 64'h18, 64'h0);
  dret_to(64'h8001_0000, PRIV_M, 64'h0);
  // Halt request qualified as a halt on reset: cause 5.
  begin
    rob_alloc_t e  [$];
    rob_id_t    ids[$];
    dbg.reset_halt = 1'b1;
    pulse_debug_req();
    dbg.reset_halt = 1'b0;
    e.push_back(mk(FU_ALU, OP_ADD));
    alloc(e, ids);
    settle(f, pc);
    expect_entry("halt request with resethaltreq", f, pc, e[0].pc, 5, PRIV_M);
  end
  dret_to(64'h8001_1000, PRIV_M, 64'h0);
  // A halt request held through reset: the first instruction does not retire; dpc is the
  // boot address.
  dbg.halt_req   = 1'b1;
  dbg.reset_halt = 1'b1;
  rst            = 1'b1;
  repeat (3) next_cycle();
  rst = 1'b0;
  q.delete();
  next_cycle();
  begin
    rob_alloc_t e  [$];
    rob_id_t    ids[$];
    pc_next = sys.boot_addr;
    e.push_back(mk(FU_ALU, OP_ADD));
    run_group(e, ids, f, pc);
    expect_eq("halt through reset: first instruction not retired", 64'(was_retired(ids[0])), 0);
    expect_entry("halt through reset", f, pc, sys.boot_addr, 5, PRIV_M);
  end
  dbg.halt_req   = 1'b0;
  dbg.reset_halt = 1'b0;
  expect_eq("hart_halted reported", 64'(dbg.hart_halted), 1);
  dret_to(64'h8001_2000, PRIV_M, 64'h0);
endtask

task automatic trig_phase();
  csr_write(CSR_MTVEC, Mtvec);
  csr_write(CSR_MEDELEG, 64'h0);
  csr_write(CSR_MIE, 64'h0);
  trig_csr_cases();
  trig_exec_cases();
  trig_ldst_cases();
  trig_icount_cases();
  dbg_if_cases();
endtask
