// Scoreboard: steps the reference model once per record of the commit monitor and compares
// PC, instruction, destination register and value, the store (address, data, size) and, for a
// trap, cause, tval and the trapping PC. Counter and identifier reads take the core's value
// (the model's register is overwritten, see the test plan). An interrupt is taken by the model
// where the core took it, after checking it was enabled there (not in debug mode, not during
// a single step with dcsr.stepie clear). Debug-mode entries (trace cause 16 + dcsr.cause with
// `interrupt` set): a halt request (19) is asynchronous like an interrupt and is taken by the
// model where the core took it, after checking that the debug agent had requested one that
// was not yet taken; a halt on reset (21) only at the reset PC with nothing retired since the
// reset and the agent's resethaltreq armed; EBREAK (17), trigger (18) and single-step (20)
// entries must come from the model's own step. Interrupts are also checked against the
// model's pending and enable state and priority order, and for the bound on the retirements
// between an interrupt becoming pending and enabled and its being taken (wh_irq_checker). The debug module's region is not in the
// model's memory: each record's instruction word and loaded value go to the model, which
// uses them for a fetch or load there; a trap in that region (an exception in the program
// buffer or the ROM) is taken by the model without its instruction: it checks the PC and
// that the hart goes to the exception entry (or, for EBREAK, the halt entry) with no CSR
// change. Entries and DRETs are handed to the debug agent for its halted_o checks. The run
// ends at the store to tohost; the first mismatch ends it with a failure.
class wh_scoreboard;

  wh_rv_model model;
  wh_program prog;
  wh_commit_log log;
  wh_coverage cov;
  wh_irq_agent irq;  // receives the retired stores (device registers, mailbox)
  wh_debug_agent dbg;  // halt requests issued; told of entries and DRETs
  wh_irq_checker irq_chk;  // interrupts taken: pending, enabled, priority, latency bound
  wh_rand_priv_cover priv_cov;  // cover points of the random privileged program
  wh_counter_check ctr;  // counts the checked records for the end-of-run counter check
  mailbox #(wh_retire_t) in;
  int errors;
  bit done;
  bit pass;
  string reason;
  longint unsigned checked;
  // Trap loop: the same trap at the same PC this many times in a row ends the run.
  int trap_loop_limit = 8;
  protected int same_trap;
  protected bit [63:0] last_trap_pc = '1;

  function new(wh_rv_model model, wh_program prog, mailbox#(wh_retire_t) in);
    this.model = model;
    this.prog = prog;
    this.in = in;
    log = new();
  endfunction

  protected function void fail(string msg);
    errors++;
    if (!done) begin
      done   = 1'b1;
      pass   = 1'b0;
      reason = msg;
    end
    $display("SCOREBOARD-MISMATCH %0t %s", $time, msg);
  endfunction

  static function string show(wh_retire_t r);
    string s = $sformatf("priv %0d pc 0x%h instr 0x%h", r.priv, r.pc, r.instr);
    if (r.trap)
      s = {s, $sformatf(" trap cause %0d int %0d tval 0x%h", r.cause, r.interrupt, r.tval)};
    if (r.rd_valid) s = {s, $sformatf(" x%0d=0x%h", r.rd, r.rd_data)};
    if (r.st_valid) s = {s, $sformatf(" st [0x%h]=0x%h size %0d", r.st_addr, r.st_data, r.st_size)};
    return s;
  endfunction

  localparam bit [4:0] HaltTraceCause = 5'd19;
  localparam bit [4:0] ResetHaltTraceCause = 5'd21;
  localparam bit [4:0] DebugTraceCauseBase = 5'd16;
  // Debug-mode entries use 16 + dcsr.cause (1 to 5); other interrupt causes at or above 16
  // (the bus-error interrupt 24) are interrupts.
  localparam bit [4:0] DebugTraceCauseLast = 5'd21;
  localparam bit [31:0] DretEncoding = 32'h7B20_0073;
  // Cycles from an instruction's retirement to the monitor cycle that checks it (the trace).
  localparam longint unsigned ReadLag = 2;
  // Store-conditionals in a row that may fail with their reservation held (a constrained
  // LR/SC loop must succeed eventually: the unprivileged specification's forward progress).
  localparam int unsigned ScSpuriousLimit = 16;

  static function bit debug_entry(wh_retire_t d);
    return d.interrupt && d.cause >= DebugTraceCauseBase && d.cause <= DebugTraceCauseLast;
  endfunction

  protected function void check_trap(wh_retire_t d);
    wh_retire_t m;
    bit was_stepping = model.step_active || model.step_done;
    if (d.interrupt && d.cause == HaltTraceCause) begin
      if (model.pc != d.pc) begin
        fail($sformatf("halt entry at pc 0x%h, model is at 0x%h", d.pc, model.pc));
        return;
      end
      if (model.csr.debug_mode) begin
        fail($sformatf("halt entry at pc 0x%h in debug mode", d.pc));
        return;
      end
      if (dbg == null || (!dbg.external_debugger && dbg.requests_issued <= dbg.halts_taken)) begin
        fail($sformatf("halt entry at pc 0x%h without a halt request", d.pc));
        return;
      end
      m = model.take_halt();
      if (m.priv != d.priv || d.tval != 0) begin
        fail({"halt entry: core ", show(d), " model ", show(m)});
        return;
      end
      dbg.halt_taken();
    end else if (d.interrupt && d.cause == ResetHaltTraceCause) begin
      if (model.pc != d.pc || model.retired != 0) begin
        fail($sformatf(
             "halt on reset at pc 0x%h after %0d retirements, reset pc 0x%h",
             d.pc,
             model.retired,
             model.pc
             ));
        return;
      end
      if (dbg == null || (!dbg.external_debugger && !dbg.reset_halt_armed)) begin
        fail($sformatf("halt on reset at pc 0x%h without resethaltreq", d.pc));
        return;
      end
      m = model.take_reset_halt();
      dbg.reset_halt_taken();
    end else if (!d.interrupt && model.csr.debug_mode && wh_rv_mmu::in_debug_region(model.pc)) begin
      if (model.pc != d.pc) begin
        fail($sformatf("debug-mode exception at pc 0x%h, model is at 0x%h", d.pc, model.pc));
        return;
      end
      m = model.debug_exception(d.cause, d.tval);
      if (cov != null) cov.sample_trap(d, 1'b0, 1'b1, 1'b0);
      return;
    end else if (d.interrupt && !debug_entry(d)) begin
      if (model.pc != d.pc) begin
        fail($sformatf("interrupt %0d taken at pc 0x%h, model is at 0x%h", d.cause, d.pc, model.pc
             ));
        return;
      end
      if (!model.csr.interrupt_enabled(int'(d.cause))) begin
        fail($sformatf("interrupt %0d taken at pc 0x%h while not enabled", d.cause, d.pc));
        return;
      end
      if (!model.interrupt_allowed(int'(d.cause))) begin
        fail($sformatf(
             "interrupt %0d taken at pc 0x%h in debug mode or during a single step", d.cause, d.pc
             ));
        return;
      end
      if (irq_chk != null) begin
        string why = irq_chk.check_taken(model, int'(d.cause));
        if (why != "") begin
          fail(why);
          return;
        end
      end
      model.csr.hardware_pending(int'(d.cause));
      model.csr.mip_hw[d.cause] = 1'b1;
      m = model.take_interrupt(d.cause);
      model.csr.mip_hw[d.cause] = 1'b0;
    end else begin
      // Exceptions, and debug entries by EBREAK or single step: the model's own step.
      m = model.step();
      if (!m.trap || m.interrupt != d.interrupt || m.cause != d.cause || m.pc != d.pc ||
          m.tval != d.tval || (d.interrupt && m.priv != d.priv)) begin
        fail({"trap: core ", show(d), " model ", show(m)});
        return;
      end
    end
    if (debug_entry(d)) begin
      if (dbg != null) dbg.entry_seen();
      if (cov != null) cov.sample_debug_entry(d, was_stepping);
    end
    same_trap = (d.pc == last_trap_pc) ? same_trap + 1 : 0;
    last_trap_pc = d.pc;
    if (same_trap >= trap_loop_limit)
      fail($sformatf("trap loop at pc 0x%h cause %0d", d.pc, d.cause));
    if (cov != null && !debug_entry(d)) begin
      cov.sample_trap(d, model.csr.priv == 2'b01, model.csr.debug_mode, model.step_done);
    end
    if (priv_cov != null && !debug_entry(d)) priv_cov.sample_trap(d, model.csr.priv);
  endfunction

  protected function void check_retire(wh_retire_t d);
    wh_retire_t m;
    bit same;
    // A read of mip or sip sees the levels the core's CSR file had at the instruction's read:
    // the last read at or before its retirement, ReadLag cycles before the monitor's cycle
    // (the trace shows a retirement two cycles later; a younger CSR instruction reads at
    // least two cycles after the older one retired).
    if (irq != null) begin
      model.set_irq_lines(irq.lines_read_by(irq.cycle > ReadLag ? irq.cycle - ReadLag : 0));
      model.set_time(irq.vif.mtime);
    end
    if (irq_chk != null) begin
      string why = irq_chk.count_retire(model);
      if (why != "") begin
        fail(why);
        return;
      end
    end
    model.ext_instr = d.instr;
    model.ext_rd_data = d.rd_data;
    model.ext_rd_valid = d.rd_valid;
    m = model.step();
    // Forward progress: a store-conditional may fail spuriously (the model follows the core,
    // see wh_rv_model), but not for ever with its reservation held.
    if (model.sc_spurious_run > ScSpuriousLimit) begin
      fail($sformatf(
           "%0d store-conditionals in a row failed with their reservation held",
           model.sc_spurious_run
           ));
      return;
    end
    // A source without a defined value since reset: the core's results define it.
    if (m.undef) begin
      if (d.rd_valid && m.rd_valid && d.rd == m.rd) begin
        model.set_reg(m.rd, d.rd_data);
        m.rd_data = d.rd_data;
      end
      if (d.st_valid && m.st_valid && d.st_addr == m.st_addr) m.st_data = d.st_data;
    end
    if (m.loose && d.rd_valid && m.rd_valid && d.rd == m.rd) begin
      model.set_reg(m.rd, d.rd_data);
      m.rd_data = d.rd_data;
    end
    same = !m.trap && m.pc == d.pc && m.instr == d.instr && m.rvc == d.rvc && m.priv == d.priv;
    same = same && m.rd_valid == d.rd_valid;
    same = same && (!m.rd_valid || (m.rd == d.rd && m.rd_data == d.rd_data));
    same = same && m.st_valid == d.st_valid;
    same = same && (!m.st_valid || (m.st_addr == d.st_addr && m.st_data == d.st_data &&
                                    m.st_size == d.st_size));
    if (!same) begin
      fail({"retire: core ", show(d), " model ", show(m)});
      return;
    end
    same_trap = 0;
    log.write(d);
    if (irq != null && d.st_valid) irq.observe_store(m.st_paddr, d.st_data, d.st_size);
    if (dbg != null && !d.rvc && d.instr == DretEncoding) dbg.dret_seen();
    if (cov != null) cov.sample_retire(m, model.step_done);
    if (priv_cov != null) priv_cov.sample_retire(m);
    // A debugger's store to tohost (a program load through the program buffer) is not the
    // program's end.
    if (prog.is_tohost_store(m) && !model.csr.debug_mode) begin
      done = 1'b1;
      pass = (d.st_data == 64'h1);
      if (!pass) reason = $sformatf("fail code %0d", d.st_data >> 1);
    end
  endfunction

  // The core was reset: records still queued are dropped and checking starts again with the
  // model the test has reset (the log restarts too). A mismatch before the reset stays.
  function void restart();
    wh_retire_t d;
    int got;
    do got = in.try_get(d); while (got != 0);
    if (errors > 0) return;
    done = 1'b0;
    pass = 1'b0;
    reason = "";
    same_trap = 0;
    last_trap_pc = '1;
    log.restart();
  endfunction

  // Checks every record the monitor has queued; called by the bench after the monitor's cycle.
  function void drain();
    wh_retire_t d;
    while (in.num() > 0) begin
      void'(in.try_get(d));
      if (done) continue;
      checked++;
      if (ctr != null) ctr.count(d);
      if (d.trap) check_trap(d);
      else check_retire(d);
    end
  endfunction

endclass
