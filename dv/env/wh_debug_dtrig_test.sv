// Data-match triggers (RISC-V External Debug Support, "Trigger Module", mcontrol6 select 1,
// with size and match as the specification defines them), set by abstract CSR writes from
// debug mode: from phase 1 of debug_dtrig.S the debugger points dpc at dt_body (loads and
// stores of dt_data, an LR and an SC, ending in an EBREAK that halts with ebreakm when no
// trigger fired) and resumes; each trigger has action 1 and halts with dcsr.cause 2 before
// the instruction whose value matches, which does not retire: a load (its destination keeps
// the value the debugger wrote) and a store (memory keeps its value, read back by a program
// buffer load). Cases: a 64-bit load equal to tdata2; a word load compared zero-extended (the
// loaded bytes, not the sign-extended register); a byte load with size 8 and tdata2's upper
// bits set; a 32-bit store with size 32 (the 64-bit store of another value passes); a store
// NAPOT range; a chain of >= and < on store data; a chain of a load address trigger and a
// load data trigger (with a data value that does not match, nothing fires); match 4 on a byte
// store and match 5 on a load; LR and SC data; action 0 from U-mode (breakpoint exception,
// mcause 3, mtval the load's address); an execute trigger with size 16 (no match on a 32-bit
// instruction) and size 32. Each entry is checked against the ELF's labels and
// the model; tinfo and tdata1 of a data trigger against the model.
class wh_debug_dtrig_test extends wh_debug_seq;

  // A halting data trigger in M-mode.
  localparam bit [63:0] DataM = TrigMc6 | TrigDmode | TrigAction1 | TrigM | TrigSelect;
  localparam int unsigned RegA0 = 10;
  localparam int unsigned RegA1 = 11;
  localparam int unsigned RegA6 = 16;
  localparam int unsigned RegA7 = 17;
  localparam int unsigned RegT3 = 28;
  localparam int unsigned RegT4 = 29;
  localparam int unsigned RegS4 = 20;
  localparam int unsigned RegS5 = 21;
  localparam bit [63:0] Poison = 64'h0BAD_0BAD_0BAD_0BAD;

  bit [63:0] park;
  bit [63:0] dcsr0;
  bit [63:0] data;

  function new();
    name = "dtrig";
    declare_cover("DebugDtrigLoad");
    declare_cover("DebugDtrigZext");
    declare_cover("DebugDtrigSized");
    declare_cover("DebugDtrigStore");
    declare_cover("DebugDtrigNapot");
    declare_cover("DebugDtrigChain");
    declare_cover("DebugDtrigMixedChain");
    declare_cover("DebugDtrigMask");
    declare_cover("DebugDtrigLr");
    declare_cover("DebugDtrigSc");
    declare_cover("DebugDtrigAction0");
    declare_cover("DebugDtrigExecSize");
  endfunction

  task automatic run_to(bit [63:0] pc, int unsigned cause, bit [63:0] dpc, string what,
                        output bit hit, input bit [1:0] prv = 2'b11);
    run_to_halt(dcsr0, pc, cause, dpc, what, hit, prv);
  endtask

  // A load data trigger `tdata1`/`tdata2` on dt_body stops before the load at `at`, whose
  // destination `rd` keeps the debugger's value; cover point `point` is counted when it does.
  task automatic load_case(int unsigned idx, bit [63:0] tdata1, bit [63:0] tdata2, bit [63:0] at,
                           int unsigned rd, string what, string point);
    bit hit;
    dbg.set_trigger(idx, tdata1, tdata2);
    poison(rd);
    run_to(sym("dt_body"), 2, at, what, hit);
    check_not_written(rd, what);
    if (hit) count_cover(point);
    dbg.clear_trigger(idx);
  endtask

  // A store data trigger on dt_body stops before the store at `at`, whose doubleword at
  // dt_data + `off` keeps its value.
  task automatic store_case(int unsigned idx, bit [63:0] tdata1, bit [63:0] tdata2, bit [63:0] at,
                            int unsigned off, string what, string point);
    bit hit;
    dbg.set_trigger(idx, tdata1, tdata2);
    write_mem(off, Poison);
    run_to(sym("dt_body"), 2, at, what, hit);
    check_mem(off, Poison, {what, ": memory unchanged"});
    if (hit) count_cover(point);
    dbg.clear_trigger(idx);
  endtask

  // A load that fired did not write its destination (the debugger poisoned it first).
  task automatic check_not_written(int unsigned rd, string what);
    bit [63:0] v;
    dbg.read_gpr(rd, v);
    check(v == Poison, $sformatf("%s: x%0d = 0x%h, the load retired", what, rd, v));
    check_gpr(rd, what);
  endtask

  task automatic poison(int unsigned rd);
    dbg.write_gpr(rd, Poison);
  endtask

  // Writes the doubleword at dt_data + off through a program-buffer store (debug mode: no
  // trigger matches).
  task automatic write_mem(int unsigned off, bit [63:0] value);
    bit [31:0] w[$];
    bit [2:0] cmderr;
    dbg.write_gpr(RegA0, value);
    dbg.write_gpr(RegA1, data + 64'(off));
    w = '{wh_rv_asm::store(3, RegA0, RegA1, 0), wh_rv_asm::Ebreak};
    dbg.write_progbuf(w);
    dbg.exec_progbuf(cmderr);
    check(cmderr == 0, $sformatf("program-buffer store, cmderr %0d", cmderr));
  endtask

  // The doubleword at dt_data + off through a program-buffer load, compared with `expected`
  // and the model.
  task automatic check_mem(int unsigned off, bit [63:0] expected, string what);
    bit [31:0] w[$];
    bit [2:0] cmderr;
    bit [63:0] v;
    dbg.write_gpr(RegA1, data + 64'(off));
    w = '{wh_rv_asm::load(3, RegA0, RegA1, 0), wh_rv_asm::Ebreak};
    dbg.write_progbuf(w);
    dbg.exec_progbuf(cmderr);
    check(cmderr == 0, $sformatf("%s: program-buffer load, cmderr %0d", what, cmderr));
    dbg.read_gpr(RegA0, v);
    check(v == expected, $sformatf("%s: memory 0x%h, expected 0x%h", what, v, expected));
    check_gpr(RegA0, what);
  endtask

  virtual task body();
    bit [63:0] body_pc;
    bit hit;
    bit hit2;
    data    = sym("dt_data");
    body_pc = sym("dt_body");
    sync(1);
    dbg.read_csr(wh_debug_agent::CsrDpc, park);
    dbg.read_csr(wh_debug_agent::CsrDcsr, dcsr0);
    for (int unsigned i = 0; i <= wh_cfg_pkg::TriggerCount; i++) begin
      dbg.write_csr(wh_debug_agent::CsrTselect, 64'(i));
      check_csr(wh_debug_agent::CsrTinfo, $sformatf("tinfo of trigger %0d", i));
    end
    // No trigger: the body runs to its EBREAK (the stores and the SC are performed).
    run_to(body_pc, 1, sym("dt_end"), "no trigger", hit);
    // A data trigger's tdata1 reads back as written.
    dbg.set_trigger(0, DataM | TrigSize8 | TrigMaskLo | TrigLoad, 64'h0);
    check_csr(wh_debug_agent::CsrTdata1, "mcontrol6 select 1, size 8, match 4");
    dbg.clear_trigger(0);
    // Size on an execute trigger: 2 (16-bit instructions) never matches the body's 32-bit
    // instructions, 3 does.
    dbg.set_trigger(0, TrigMc6 | TrigDmode | TrigAction1 | TrigM | TrigExec | TrigSize16, body_pc);
    run_to(body_pc, 1, sym("dt_end"), "execute trigger, size 16", hit);
    dbg.set_trigger(0, TrigMc6 | TrigDmode | TrigAction1 | TrigM | TrigExec | TrigSize32, body_pc);
    run_to(body_pc, 2, body_pc, "execute trigger, size 32", hit2);
    if (hit && hit2) count_cover("DebugDtrigExecSize");
    dbg.clear_trigger(0);
    // Load data, equal, 64 bits.
    load_case(0, DataM | TrigLoad, 64'h1122_3344_5566_7788, body_pc, RegA6, "load data",
              "DebugDtrigLoad");
    // A word load compares the loaded bytes zero-extended (the register is sign-extended).
    load_case(1, DataM | TrigLoad, 64'h8000_0001, sym("dt_lw"), RegA7, "word load data",
              "DebugDtrigZext");
    // Size 8: only byte accesses, only the low 8 bits of tdata2.
    load_case(2, DataM | TrigSize8 | TrigLoad, 64'hFFFF_FFFF_FFFF_FFAB, sym("dt_lb"), RegT3,
              "byte load data, size 8", "DebugDtrigSized");
    // Store data, size 32: the 64-bit store before it does not match.
    store_case(3, DataM | TrigSize32 | TrigStore, 64'hDEAD_BEEF_0000_2345, sym("dt_sw"), 32,
               "word store data, size 32", "DebugDtrigStore");
    // Store data NAPOT over 0x1000..0x100f: the doubleword store of 0x1000.
    store_case(0, DataM | TrigStore | TrigNapot, 64'h1007, sym("dt_sd"), 24, "store data NAPOT",
               "DebugDtrigNapot");
    // Chain on store data: >= 0x2000 and < 0x3000 (0x1000 fails, 0x2345 fires).
    dbg.set_trigger(0, DataM | TrigStore | TrigGe | TrigChain, 64'h2000);
    store_case(1, DataM | TrigStore | TrigLt, 64'h3000, sym("dt_sw"), 32, "chained store data",
               "DebugDtrigChain");
    dbg.clear_trigger(0);
    // A load address trigger chained to a load data trigger: the address of the word load
    // with another value fires nothing; with its value it fires on the word load.
    dbg.set_trigger(1, TrigMc6 | TrigDmode | TrigAction1 | TrigM | TrigLoad | TrigChain,
                    data + 64'd8);
    dbg.set_trigger(2, DataM | TrigLoad, 64'h1122_3344_5566_7788);
    run_to(body_pc, 1, sym("dt_end"), "address and data chain, data differs", hit);
    load_case(2, DataM | TrigLoad, 64'h8000_0001, sym("dt_lw"), RegA7, "address and data chain",
              "DebugDtrigMixedChain");
    dbg.clear_trigger(1);
    // Match 4 on store data: low half & 0xff == 0x67 (the byte store of a5); match 5 on load
    // data: high half & 0xffff0000 == 0x11220000 (the first load).
    dbg.set_trigger(3, DataM | TrigStore | TrigMaskLo, (64'hFF << 32) | 64'h67);
    run_to(body_pc, 2, sym("dt_sb"), "store data mask low", hit);
    dbg.clear_trigger(3);
    dbg.set_trigger(2, DataM | TrigLoad | TrigMaskHi, (64'hFFFF_0000 << 32) | 64'h1122_0000);
    run_to(body_pc, 2, body_pc, "load data mask high", hit2);
    if (hit && hit2) count_cover("DebugDtrigMask");
    dbg.clear_trigger(2);
    // LR (a load) and SC (a store) compare their data.
    load_case(0, DataM | TrigLoad, 64'h5555, sym("dt_lr"), RegT4, "LR data", "DebugDtrigLr");
    store_case(0, DataM | TrigStore, 64'h5555, sym("dt_sc"), 48, "SC data", "DebugDtrigSc");
    // Action 0 from U-mode: a breakpoint exception with mtval the load's address.
    dbg.set_trigger(0, TrigMc6 | TrigU | TrigSelect | TrigLoad, 64'h1122_3344_5566_7788);
    run_to(sym("dt_user"), 1, sym("dt_handler_halt"), "breakpoint exception", hit, 2'b00);
    check_gpr(RegS4, "mcause after an action-0 data trigger");
    check_gpr(RegS5, "mtval after an action-0 data trigger");
    begin
      bit [63:0] cause;
      bit [63:0] tval;
      dbg.read_gpr(RegS4, cause);
      dbg.read_gpr(RegS5, tval);
      check(cause == 64'd3, $sformatf("mcause %0d after an action-0 data trigger", cause));
      check(tval == data, $sformatf("mtval 0x%h after an action-0 data trigger", tval));
      if (hit && cause == 64'd3 && tval == data) count_cover("DebugDtrigAction0");
    end
    dbg.clear_trigger(0);
    dbg.write_csr(wh_debug_agent::CsrDcsr, dcsr0);
    dbg.write_csr(wh_debug_agent::CsrDpc, park);
    release_phase(1);
  endtask

endclass
