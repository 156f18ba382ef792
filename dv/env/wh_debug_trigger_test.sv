// Triggers (RISC-V External Debug Support, "Trigger Module": tselect, tdata1 as mcontrol6
// and icount, tdata2, tinfo), set by abstract CSR writes from debug mode: from phase 1 of
// debug_trigger.S the debugger points dpc at trig_body (code the program never runs on its
// own, ending in an EBREAK that halts with ebreakm when no trigger fired) and resumes:
// execute match (equal) with action 1 halts with dcsr.cause 2 before trig_exec; load and
// store matches before trig_load and trig_store (the access does not happen: the model
// checks); NAPOT over an 8-byte range; a chain of >= and < that fires on the second store
// only; an execute match on a pair's tail fires on the tail alone (its head retired); action
// 0 from U-mode raises a breakpoint exception (the handler reads mcause 3 and mtval, then
// halts by EBREAK), also on a paired tail in a U-mode loop (each pass once); icount with count 2 halts after two instructions. tinfo of each trigger
// lists its type. Each entry is checked against the model and the ELF's labels.
class wh_debug_trigger_test extends wh_debug_seq;

  // A trigger that halts in M-mode.
  localparam bit [63:0] HaltM = TrigMc6 | TrigDmode | TrigAction1 | TrigM;
  localparam int unsigned IcountIndex = wh_cfg_pkg::TriggerCount;
  localparam int unsigned RegS4 = 20;
  localparam int unsigned RegS5 = 21;
  localparam int unsigned RegS6 = 22;
  localparam int unsigned LoopPasses = 8;

  bit [63:0] park;
  bit [63:0] dcsr0;

  function new();
    name = "trigger";
    declare_cover("DebugTriggerExecute");
    declare_cover("DebugTriggerLoad");
    declare_cover("DebugTriggerStore");
    declare_cover("DebugTriggerNapot");
    declare_cover("DebugTriggerChain");
    declare_cover("DebugTriggerAction0");
    declare_cover("DebugTriggerIcount");
  endfunction

  // Resumes at `pc` (privilege `prv`) and waits for the next halt; checks cause and dpc.
  task automatic run_to(bit [63:0] pc, int unsigned cause, bit [63:0] dpc, string what,
                        input bit [1:0] prv = 2'b11);
    bit hit;
    run_to_halt(dcsr0, pc, cause, dpc, what, hit, prv);
  endtask

  virtual task body();
    bit [63:0] v;
    bit [63:0] data = sym("trig_data");
    bit [63:0] body_pc = sym("trig_body");
    sync(1);
    dbg.read_csr(wh_debug_agent::CsrDpc, park);
    dbg.read_csr(wh_debug_agent::CsrDcsr, dcsr0);
    for (int unsigned i = 0; i <= IcountIndex; i++) begin
      dbg.write_csr(wh_debug_agent::CsrTselect, 64'(i));
      dbg.read_csr(wh_debug_agent::CsrTselect, v);
      check(v == 64'(i), $sformatf("tselect %0d reads %0d", i, v));
      dbg.read_csr(wh_debug_agent::CsrTinfo, v);
      check(v[(i==IcountIndex)?3 : 6], $sformatf("tinfo of trigger %0d: 0x%h", i, v));
      check_csr(wh_debug_agent::CsrTinfo, $sformatf("tinfo of trigger %0d", i));
    end
    // No trigger: the body runs to its EBREAK.
    run_to(body_pc, 1, sym("trig_end"), "no trigger");
    // Execute, equal, action 1.
    dbg.set_trigger(0, HaltM | TrigExec, sym("trig_exec"));
    check_csr(wh_debug_agent::CsrTdata1, "mcontrol6 execute");
    run_to(body_pc, 2, sym("trig_exec"), "execute trigger");
    count_cover("DebugTriggerExecute");
    dbg.clear_trigger(0);
    // Load, equal.
    dbg.set_trigger(1, HaltM | TrigLoad, data);
    run_to(body_pc, 2, sym("trig_load"), "load trigger");
    count_cover("DebugTriggerLoad");
    dbg.clear_trigger(1);
    // Store, equal (the first store, at data + 0, does not match).
    dbg.set_trigger(2, HaltM | TrigStore, data + 8);
    run_to(body_pc, 2, sym("trig_store"), "store trigger");
    count_cover("DebugTriggerStore");
    dbg.clear_trigger(2);
    // NAPOT over data + 8 .. data + 15: the load at data + 0 does not match, trig_load2 does.
    dbg.set_trigger(3, HaltM | TrigLoad | TrigNapot, (data + 8) | 64'h3);
    run_to(body_pc, 2, sym("trig_load2"), "NAPOT load trigger");
    count_cover("DebugTriggerNapot");
    dbg.clear_trigger(3);
    // Chain: store address >= data + 8 and < data + 16.
    dbg.set_trigger(0, HaltM | TrigStore | TrigGe | TrigChain, data + 8);
    dbg.set_trigger(1, HaltM | TrigStore | TrigLt, data + 16);
    run_to(body_pc, 2, sym("trig_store"), "chained store trigger");
    count_cover("DebugTriggerChain");
    dbg.clear_trigger(0);
    dbg.clear_trigger(1);
    // A pair's tail.
    dbg.set_trigger(0, HaltM | TrigExec, sym("trig_pair_tail"));
    run_to(body_pc, 2, sym("trig_pair_tail"), "trigger on a pair's tail");
    check_gpr(10, "the pair's head retired");
    dbg.clear_trigger(0);
    // A pair's tail in a U-mode loop with action 0: the first pass trains the MOP pointers
    // (the debug ROM's FENCE.I dropped them), later passes pair head and tail and the
    // breakpoint is taken on the tail alone; the handler skips the tail and returns, the
    // loop ends in an ECALL, after which the handler halts by EBREAK.
    dbg.set_trigger(0, TrigMc6 | TrigU | TrigExec, sym("trig_loop_tail"));
    run_to(sym("trig_loop"), 1, sym("trig_handler_halt"), "breakpoints in a loop", 2'b00);
    dbg.read_gpr(RegS6, v);
    check(v == 64'(LoopPasses), $sformatf(
          "%0d breakpoints on the loop's tail, expected %0d", v, LoopPasses));
    dbg.clear_trigger(0);
    // Action 0 in U-mode: breakpoint exception; the handler halts by EBREAK.
    dbg.set_trigger(0, TrigMc6 | TrigU | TrigExec, sym("trig_user"));
    run_to(sym("trig_user"), 1, sym("trig_handler_halt"), "breakpoint exception", 2'b00);
    dbg.read_gpr(RegS4, v);
    check(v == 64'd3, $sformatf("mcause %0d after an action-0 trigger, expected 3", v));
    dbg.read_gpr(RegS5, v);
    check(v == sym("trig_user"), $sformatf("mtval 0x%h after an action-0 trigger", v));
    if (v == sym("trig_user")) count_cover("DebugTriggerAction0");
    dbg.clear_trigger(0);
    // icount: two instructions, then debug mode.
    dbg.set_trigger(IcountIndex, TrigIcount | TrigDmode | (64'd2 << 10) | (64'h1 << 9) | 64'h1,
                    64'h0);
    run_to(body_pc, 2, body_pc + 8, "icount 2");
    count_cover("DebugTriggerIcount");
    dbg.clear_trigger(IcountIndex);
    dbg.write_csr(wh_debug_agent::CsrDcsr, dcsr0);
    dbg.write_csr(wh_debug_agent::CsrDpc, park);
    release_phase(1);
  endtask

endclass
