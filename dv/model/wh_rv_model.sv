// Reference model of one RV64IMAC hart with Zicsr, Zifencei, Zicbom, Zicboz and Zicbop, M/S/U
// modes, traps, delegation, interrupts, Sv39 and debug mode. step() executes one instruction
// (or takes one trap) and returns what retired; the scoreboard calls it once per retirement
// of the core.
// With `auto_interrupts` set (model-only runs) the model takes pending interrupts and halt
// requests itself before each instruction; otherwise take_interrupt() and take_halt() are
// called where the core took one.
//
// Debug mode (RISC-V External Debug Support, "Debug Mode", "Single Step", "Core Debug
// Registers", "Trigger Module"): entries by halt request, halt on reset, EBREAK with
// dcsr.ebreakm/s/u, a trigger with action 1 and the end of a single step are returned as a
// trap record with `interrupt` set and cause 16 + dcsr.cause, as the core's trace shows them;
// the hart then runs the debug module's ROM from DebugBase + DebugHaltOffset. In debug mode
// an EBREAK goes back to that entry and any other exception continues at DebugBase +
// DebugExceptionOffset, both without a CSR update (traced as exceptions); no interrupt is
// taken; WFI has no effect; MPRV does not apply; no trigger matches. dcsr.step: after DRET
// one instruction retires or one trap is taken, then the next step() enters debug mode before
// the next instruction; with dcsr.stepie clear no interrupt is taken meanwhile.
// The debug module's region (ROM, abstract-command program, program buffer, data registers)
// is not in the model's memory: the scoreboard hands over, before each step, the instruction
// word and the loaded value the core's trace shows (ext_instr, ext_rd_data), and the model
// takes them for a fetch or a load in that region. A trap there whose instruction the trace
// does not show is taken with debug_exception().
// Registers have no defined value after a reset: the reset marks x1..x31 undefined (a write
// defines one), and a CSR written from an undefined register is undefined until a write from
// a defined one. An instruction that reads an undefined register or CSR returns `undef`: the
// scoreboard takes the core's destination value and store data for it, which defines the
// register (only code that saves and restores registers, such as the debug ROM at a halt on
// reset, does so; a branch on an undefined register is not followed).
// Triggers: an execute match is checked before the fetch (and, for a trigger with a size,
// after it, when the instruction's length is known), a load or store address match and a
// store data match before the address checks, a load data match after the access and its
// faults (the load does not write its destination); LR is a load, SC a store, an AMO
// matches by address as either, never by data; action 0 raises a breakpoint exception (tval
// = the address), action 1 enters debug mode (dcsr.cause 2); a pending icount fires before
// the next instruction. Cache-block operations (Zicbom, Zicboz) as do_cbo describes; the
// Zicbop prefetch hints are ORI with rd = x0, which the base ISA already makes a no-op.
class wh_rv_model;

  wh_sparse_mem mem;
  wh_rv_csr_file csr;
  wh_rv_mmu mmu;

  bit [63:0] x[32];
  bit x_undef[32];
  bit csr_undef[bit [11:0]];
  bit [63:0] pc;
  bit auto_interrupts;
  bit reservation_valid;
  bit [63:0] reservation_addr;
  longint unsigned retired;
  // Debug-mode entry and exception addresses of the design (wh_cfg_pkg).
  localparam bit [63:0] DebugHaltAddr = 64'(wh_cfg_pkg::DebugBase + wh_cfg_pkg::DebugHaltOffset);
  localparam bit [63:0] DebugExceptionAddr = 64'(wh_cfg_pkg::DebugBase +
                                                 wh_cfg_pkg::DebugExceptionOffset);
  localparam bit [4:0] DebugTraceCauseBase = 5'd16;
  localparam bit [2:0] DbgCauseEbreak = 3'd1;
  localparam bit [2:0] DbgCauseTrigger = 3'd2;
  localparam bit [2:0] DbgCauseHalt = 3'd3;
  localparam bit [2:0] DbgCauseStep = 3'd4;
  localparam bit [2:0] DbgCauseResetHalt = 3'd5;
  // The trace's instruction word and loaded value for the debug module's region.
  bit [31:0] ext_instr;
  bit [63:0] ext_rd_data;
  // The core's destination of the instruction (with the core: set by the scoreboard), for a
  // store-conditional's result: the unprivileged specification lets an SC fail for a reason
  // the architecture does not see (the core loses its reservation when the reserved line is
  // evicted), so an SC the core failed while the model's reservation holds fails here too and
  // is counted; sc_spurious_run counts such failures since the last SC that succeeded.
  bit ext_rd_valid;
  int unsigned sc_spurious;
  int unsigned sc_spurious_run;
  // Debug-region fetches and loads taken from the trace.
  longint unsigned ext_fetches;
  longint unsigned ext_loads;
  localparam bit [31:0] DretEncoding = 32'h7B20_0073;
  // Halt request waiting for an instruction boundary (model-only runs).
  bit halt_pending;
  // Single step: resumed with dcsr.step (step_active) and its instruction or trap done.
  bit step_active;
  bit step_done;
  // Record of the step in progress and its next PC.
  protected wh_retire_t r;
  protected bit [63:0] next_pc;
  protected bit debug_at_start;  // the step began in debug mode

  function new(wh_sparse_mem mem);
    this.mem = mem;
    csr = new();
    mmu = new(mem, csr);
    reset(64'h0);
  endfunction

  function void reset(bit [63:0] boot_pc);
    foreach (x[i]) x[i] = '0;
    foreach (x_undef[i]) x_undef[i] = (i != 0);
    csr_undef.delete();
    pc = boot_pc;
    csr.reset();
    // mtvec resets to the reset address (integration guide, "Reset"): a trap before firmware
    // sets mtvec restarts at the boot code.
    csr.mtvec = {boot_pc[63:2], 2'b00};
    reservation_valid = 1'b0;
    retired = 0;
    halt_pending = 1'b0;
    step_active = 1'b0;
    step_done = 1'b0;
    cbo_clean.delete();
    cbo_unknown.delete();
  endfunction

  function void set_reg(bit [4:0] rd, bit [63:0] value);
    if (rd == 0) return;
    x[rd] = value;
    x_undef[rd] = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Memory access with translation, alignment and physical-memory checks.
  // ---------------------------------------------------------------------------------------
  protected function bit data_access(bit [63:0] va, int unsigned nbytes, wh_rv_mmu::access_e acc,
                                     bit amo, output bit [63:0] pa, output bit [4:0] cause);
    pa = '0;
    if ((va & 64'(nbytes - 1)) != 0) begin
      cause = (acc == wh_rv_mmu::AccLoad && !amo) ? 5'd4 : 5'd6;
      return 1'b0;
    end
    return mmu.translate(va, acc, pa, cause, amo);
  endfunction

  // Fetches the instruction at pc (two parcels when it is 32 bits wide).
  protected function bit fetch(output bit [31:0] instr, output bit [4:0] cause,
                               output bit [63:0] tval);
    bit [63:0] pa;
    bit [15:0] lo;
    instr = '0;
    tval  = pc;
    if (!mmu.translate(pc, wh_rv_mmu::AccFetch, pa, cause)) return 1'b0;
    if (wh_rv_mmu::in_debug_region(pa)) begin
      instr = (ext_instr[1:0] == 2'b11) ? ext_instr : {16'h0, ext_instr[15:0]};
      ext_fetches++;
      return 1'b1;
    end
    lo = 16'(mem.read(pa, 2));
    instr = {16'h0, lo};
    if (lo[1:0] != 2'b11) return 1'b1;
    tval = pc + 2;
    if (!mmu.translate(pc + 2, wh_rv_mmu::AccFetch, pa, cause)) return 1'b0;
    instr[31:16] = 16'(mem.read(pa, 2));
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Interrupts and traps
  // ---------------------------------------------------------------------------------------
  // Interrupt lines of the platform (MEI, SEI, MTI, MSI) as an mip image, and the platform
  // time that Sstc compares with stimecmp.
  function void set_irq_lines(bit [63:0] lines);
    csr.mip_hw = lines & wh_rv_csr_file::IrqLineMask;
  endfunction

  function void set_time(bit [63:0] now);
    csr.time_now = now;
  endfunction

  // Takes interrupt `cause` before the instruction at pc; returns the trap record.
  // Record of an event taken before the instruction at pc with `interrupt` set: an interrupt
  // or a debug-mode entry (the trace shows both so).
  protected function wh_retire_t before_pc_record(bit [4:0] cause);
    wh_retire_t br = '{default: 0};
    br.pc = pc;
    br.priv = csr.priv;
    br.trap = 1'b1;
    br.interrupt = 1'b1;
    br.cause = cause;
    reservation_valid = 1'b0;
    return br;
  endfunction

  function wh_retire_t take_interrupt(bit [4:0] cause);
    wh_retire_t ir = before_pc_record(cause);
    pc = csr.trap_enter(1'b1, cause, pc, 64'h0);
    end_step();
    return ir;
  endfunction

  // Whether the core may take interrupt `cause` now: enabled, not in debug mode, not during a
  // single step with dcsr.stepie clear, not after a step's instruction (entry comes first).
  function bit interrupt_allowed(int cause);
    if (step_done) return 1'b0;
    if (step_active && !csr.dcsr[wh_rv_csr_file::DcsrStepie]) return 1'b0;
    return csr.interrupt_enabled(cause);
  endfunction

  // A step's instruction retired or its trap was taken: debug mode is entered next.
  protected function void end_step();
    if (step_active) begin
      step_active = 1'b0;
      step_done   = 1'b1;
    end
  endfunction

  // Debug-mode entry before the instruction at pc; returns the trace's record of it.
  function wh_retire_t debug_entry(bit [2:0] dcause);
    wh_retire_t dr = before_pc_record(DebugTraceCauseBase + 5'(dcause));
    csr.debug_enter(dcause, pc);
    step_active = 1'b0;
    step_done   = 1'b0;
    if (dcause == DbgCauseHalt) halt_pending = 1'b0;
    pc = DebugHaltAddr;
    return dr;
  endfunction

  // A halt request taken where the core took it (also at the end of a step: cause 3).
  function wh_retire_t take_halt();
    return debug_entry(DbgCauseHalt);
  endfunction

  // Halt on reset: debug mode before the first instruction (dcsr.cause 5, dpc = reset PC).
  function wh_retire_t take_reset_halt();
    return debug_entry(DbgCauseResetHalt);
  endfunction

  // An exception in debug mode whose instruction the trace does not show (the debug region):
  // no register changes; EBREAK (cause 3) goes to the halt entry, the rest to the exception
  // entry. Returns the trap record.
  function wh_retire_t debug_exception(bit [4:0] cause, bit [63:0] tval);
    wh_retire_t er = '{default: 0};
    er.pc = pc;
    er.priv = csr.priv;
    er.trap = 1'b1;
    er.cause = cause;
    er.tval = tval;
    reservation_valid = 1'b0;
    pc = (cause == 5'd3) ? DebugHaltAddr : DebugExceptionAddr;
    return er;
  endfunction

  // A trigger fired with `action` on the instruction at pc (address `addr`): breakpoint
  // exception or debug-mode entry.
  protected function void trigger_action(int action, bit [63:0] addr);
    if (action == 1) begin
      r = debug_entry(DbgCauseTrigger);
      return;
    end
    take_exception(5'd3, addr);
  endfunction

  // Load and store triggers on the access at `va` of `nbytes` bytes; with `has_value`, data
  // triggers compare `value` (zero-extended to the access size) too.
  protected function bit data_trigger(wh_rv_triggers::kind_e kind, bit [63:0] va,
                                      int unsigned nbytes, bit [63:0] value = '0,
                                      bit has_value = 1'b0);
    int action;
    bit [63:0] mask = (nbytes >= 8) ? '1 : (64'h1 << (8 * nbytes)) - 64'h1;
    if (!csr.trig.match(
            kind,
            va,
            csr.priv,
            csr.mstatus[wh_rv_csr_file::StMie],
            csr.debug_mode,
            action,
            value & mask,
            has_value,
            nbytes
        ))
      return 1'b0;
    trigger_action(action, va);
    return 1'b1;
  endfunction

  protected function void take_exception(bit [4:0] cause, bit [63:0] tval);
    r.trap = 1'b1;
    r.cause = cause;
    r.tval = tval;
    r.rd_valid = 1'b0;
    r.st_valid = 1'b0;
    r.ld_valid = 1'b0;
    reservation_valid = 1'b0;
    if (csr.debug_mode) begin
      // No CSR changes in debug mode; a breakpoint restarts the debug program.
      pc = (cause == 5'd3) ? DebugHaltAddr : DebugExceptionAddr;
      return;
    end
    pc = csr.trap_enter(1'b0, cause, r.pc, tval);
    end_step();
  endfunction

  protected function void count_retired();
    retired++;
    // icount counts outside debug mode only: a DRET, which leaves it, is not counted.
    csr.trig.retired(r.priv, debug_at_start);
    end_step();
    if (!csr.counters_stopped()) begin
      if (!csr.mcountinhibit[0] && !csr.counter_written[0]) csr.hpmcounter[0]++;
      if (!csr.mcountinhibit[2] && !csr.counter_written[2]) csr.hpmcounter[2]++;
    end
    csr.counter_written = '0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // One step: an interrupt (auto mode), an exception, or one retired instruction.
  // ---------------------------------------------------------------------------------------
  function wh_retire_t step();
    bit [31:0] raw;
    bit [31:0] ins;
    bit [4:0] cause;
    bit [63:0] tval;
    bit legal;
    bit stepping = step_active;
    csr.counter_written = '0;
    // A halt request pending at the end of a step is reported as the halt (dcsr.cause 3).
    if (step_done)
      return debug_entry((auto_interrupts && halt_pending) ? DbgCauseHalt : DbgCauseStep);
    if (auto_interrupts && halt_pending && !csr.debug_mode) return debug_entry(DbgCauseHalt);
    if (auto_interrupts && !(stepping && !csr.dcsr[wh_rv_csr_file::DcsrStepie])) begin
      int irq = csr.pending_interrupt();
      if (irq >= 0) return take_interrupt(5'(irq));
    end
    r = '{default: 0};
    r.pc = pc;
    r.priv = csr.priv;
    begin
      int action;
      if (csr.trig.icount_fire(csr.priv, csr.debug_mode, action)) begin
        trigger_action(action, pc);
        return r;
      end
      if (csr.trig.match(
              wh_rv_triggers::KindExecute,
              pc,
              csr.priv,
              csr.mstatus[wh_rv_csr_file::StMie],
              csr.debug_mode,
              action
          )) begin
        trigger_action(action, pc);
        return r;
      end
    end
    if (!fetch(raw, cause, tval)) begin
      take_exception(cause, tval);
      return r;
    end
    r.rvc   = (raw[1:0] != 2'b11);
    r.instr = r.rvc ? {16'h0, raw[15:0]} : raw;
    // Execute triggers with a size need the instruction's length, known after the fetch.
    begin
      int action;
      if (csr.trig.match(
              wh_rv_triggers::KindExecute,
              pc,
              csr.priv,
              csr.mstatus[wh_rv_csr_file::StMie],
              csr.debug_mode,
              action,
              '0,
              1'b0,
              r.rvc ? 2 : 4
          )) begin
        trigger_action(action, pc);
        return r;
      end
    end
    legal = 1'b1;
    ins   = r.rvc ? wh_rvc_expander::expand(raw[15:0], legal) : raw;
    if (!legal) begin
      take_exception(5'd2, {32'h0, r.instr});
      return r;
    end
    debug_at_start = csr.debug_mode;
    execute(ins);
    if (!r.trap) count_retired();
    // DRET with dcsr.step resumes for one step (not counted as the step itself).
    if (!r.trap && ins == DretEncoding && csr.dcsr[wh_rv_csr_file::DcsrStep]) begin
      step_active = 1'b1;
      step_done   = 1'b0;
    end
    return r;
  endfunction

  protected function void write_rd(bit [4:0] rd, bit [63:0] value);
    if (rd == 0) return;
    r.rd_valid = 1'b1;
    r.rd = rd;
    r.rd_data = value;
    x[rd] = value;
    x_undef[rd] = r.undef;
  endfunction

  protected function void illegal();
    take_exception(5'd2, {32'h0, r.instr});
  endfunction

  protected function void execute(bit [31:0] ins);
    bit [ 6:0] opc = ins[6:0];
    bit [ 4:0] rd = ins[11:7];
    bit [ 2:0] f3 = ins[14:12];
    bit [ 4:0] rs1 = ins[19:15];
    bit [ 4:0] rs2 = ins[24:20];
    bit [ 6:0] f7 = ins[31:25];
    bit [63:0] a = x[rs1];
    bit [63:0] b = x[rs2];
    bit [63:0] imm_i = {{52{ins[31]}}, ins[31:20]};
    bit [63:0] imm_s = {{52{ins[31]}}, ins[31:25], ins[11:7]};
    bit [63:0] imm_b = {{51{ins[31]}}, ins[31], ins[7], ins[30:25], ins[11:8], 1'b0};
    bit [63:0] imm_u = {{32{ins[31]}}, ins[31:12], 12'h0};
    bit [63:0] imm_j = {{43{ins[31]}}, ins[31], ins[19:12], ins[20], ins[30:21], 1'b0};
    next_pc = pc + (r.rvc ? 64'd2 : 64'd4);
    // Every encoding's rs1 and rs2 fields are taken as read (U and J formats included).
    r.undef = x_undef[rs1] || x_undef[rs2];
    unique case (opc)
      7'b0110111: write_rd(rd, imm_u);  // lui
      7'b0010111: write_rd(rd, pc + imm_u);  // auipc
      7'b1101111: begin  // jal
        write_rd(rd, next_pc);
        next_pc = pc + imm_j;
      end
      7'b1100111: begin  // jalr
        if (f3 != 0) begin
          illegal();
          return;
        end
        write_rd(rd, next_pc);
        next_pc = (a + imm_i) & ~64'h1;
      end
      7'b1100011: begin  // branches
        if (f3 inside {3'b010, 3'b011}) begin
          illegal();
          return;
        end
        if (wh_rv_alu::branch_taken(f3, a, b)) next_pc = pc + imm_b;
      end
      7'b0010011: begin  // OP-IMM
        bit alt = (f3 == 3'b101) && ins[30];
        if ((f3 == 3'b001 && ins[31:26] != 0) || (f3 == 3'b101 && {ins[31], ins[29:26]} != 0)) begin
          illegal();
          return;
        end
        write_rd(rd, wh_rv_alu::alu(f3, alt, a, imm_i, 1'b0));
      end
      7'b0011011: begin  // OP-IMM-32
        bit alt = (f3 == 3'b101) && ins[30];
        if (!(f3 inside {3'b000, 3'b001, 3'b101}) || (f3 == 3'b001 && ins[31:25] != 0) ||
            (f3 == 3'b101 && {ins[31], ins[29:25]} != 0)) begin
          illegal();
          return;
        end
        write_rd(rd, wh_rv_alu::alu(f3, alt, a, imm_i, 1'b1));
      end
      7'b0110011, 7'b0111011: begin  // OP, OP-32
        bit word = (opc == 7'b0111011);
        if (f7 == 7'b0000001) begin
          if (word && !(f3 inside {3'b000, 3'b100, 3'b101, 3'b110, 3'b111})) begin
            illegal();
            return;
          end
          write_rd(rd, wh_rv_alu::muldiv(f3, a, b, word));
        end else if (f7 == 7'b0000000 || (f7 == 7'b0100000 && f3 inside {3'b000, 3'b101})) begin
          if (word && !(f3 inside {3'b000, 3'b001, 3'b101})) begin
            illegal();
            return;
          end
          write_rd(rd, wh_rv_alu::alu(f3, f7[5], a, b, word));
        end else begin
          illegal();
          return;
        end
      end
      7'b0000011: begin  // loads
        if (f3 == 3'b111) begin
          illegal();
          return;
        end
        if (!do_load(a + imm_i, f3, rd)) return;
      end
      7'b0100011: begin  // stores
        if (f3 > 3'b011) begin
          illegal();
          return;
        end
        if (!do_store(a + imm_s, f3[1:0], b)) return;
      end
      7'b0101111: begin  // AMO, LR, SC
        if (!do_amo(ins, a, b)) return;
      end
      7'b0001111: begin  // FENCE, FENCE.I: no effect on the model's memory; CBO (f3 2)
        if (f3 == 3'b010) begin
          if (!do_cbo(ins, a)) return;
        end else if (f3 > 3'b001) begin
          illegal();
          return;
        end
      end
      7'b1110011: begin  // SYSTEM
        if (!do_system(ins)) return;
      end
      default: begin
        illegal();
        return;
      end
    endcase
    pc = next_pc;
  endfunction

  protected function bit do_load(bit [63:0] va, bit [2:0] f3, bit [4:0] rd);
    int unsigned nbytes = 1 << f3[1:0];
    bit [63:0] pa;
    bit [4:0] cause;
    bit [63:0] v;
    if (data_trigger(wh_rv_triggers::KindLoad, va, nbytes)) return 1'b0;
    if (!data_access(va, nbytes, wh_rv_mmu::AccLoad, 1'b0, pa, cause)) begin
      take_exception(cause, va);
      return 1'b0;
    end
    v = wh_rv_mmu::in_debug_region(pa) ? ext_rd_data : mem.read(pa, nbytes);
    // Load data triggers: after the access and its faults, before the result is written.
    if (data_trigger(wh_rv_triggers::KindLoad, va, nbytes, v, 1'b1)) return 1'b0;
    if (cbo_block_unknown(pa)) r.undef = 1'b1;
    if (wh_rv_mmu::in_debug_region(pa)) begin
      // The debug module's data registers and flags: the value the trace shows.
      ext_loads++;
      r.ld_valid = 1'b1;
      r.ld_addr  = va;
      write_rd(rd, ext_rd_data);
      return 1'b1;
    end
    if (!f3[2]) begin
      unique case (f3[1:0])
        2'b00:   v = {{56{v[7]}}, v[7:0]};
        2'b01:   v = {{48{v[15]}}, v[15:0]};
        2'b10:   v = {{32{v[31]}}, v[31:0]};
        default: ;
      endcase
    end
    r.ld_valid = 1'b1;
    r.ld_addr  = va;
    write_rd(rd, v);
    return 1'b1;
  endfunction

  protected function bit do_store(bit [63:0] va, bit [1:0] size, bit [63:0] data);
    int unsigned nbytes = 1 << size;
    bit [63:0] pa;
    bit [4:0] cause;
    bit [63:0] mask = (size == 2'b11) ? '1 : (64'h1 << (8 * nbytes)) - 1;
    if (data_trigger(wh_rv_triggers::KindStore, va, nbytes, data, 1'b1)) return 1'b0;
    if (!data_access(va, nbytes, wh_rv_mmu::AccStore, 1'b0, pa, cause)) begin
      take_exception(cause, va);
      return 1'b0;
    end
    mem.write(pa, nbytes, data);
    cbo_note_store(pa);
    r.st_valid = 1'b1;
    r.st_addr  = va;
    r.st_paddr = pa;
    r.st_data  = data & mask;
    r.st_size  = size;
    return 1'b1;
  endfunction

  // Cache-block operations ("Cache Management Operation" extensions, Zicbom and Zicboz,
  // block CboBlockBytes): cbo.inval (operation 0), cbo.clean (1), cbo.flush (2), cbo.zero (4),
  // rd = 0; other operations and rd are illegal. Below M-mode each needs its menvcfg enable
  // (CBIE != 0, CBCFE, CBZE), in U-mode its senvcfg enable as well. The management operations
  // are permitted where a load or a store is (translated as a load first, so the accessed bit
  // is checked or set and the dirty bit is not; then as a store); when neither is, a store
  // page fault if translation allows no access, else a store access fault. cbo.zero is a store
  // of zeros to the aligned block (store permission, A and D). tval = rs1, no misaligned
  // exception. The model's memory is the point of coherence: clean and flush change nothing
  // in it. An invalidate operation (cbo.inval in M-mode, or below M with the CBIE fields 11)
  // discards stores the hart made to the block that no clean or flush has written back since
  // (the specification: the block may then expose stale data in memory), so the model keeps
  // the blocks cleaned or flushed since their last store (cbo_clean) and, after an invalidate
  // of any other block, takes loads from it as undefined (the scoreboard takes the core's
  // value) until a cbo.zero defines it again. No trigger matches a cache-block operation (the
  // specification leaves it unspecified).
  localparam int unsigned CboBlockBytes = 64;
  localparam bit [63:0] CboBlockMask = ~64'(CboBlockBytes - 1);
  protected bit cbo_clean[bit   [63:0]];
  protected bit cbo_unknown[bit [63:0]];

  // A store, SC or AMO wrote the block of `pa`.
  protected function void cbo_note_store(bit [63:0] pa);
    if (cbo_clean.size() != 0) void'(cbo_clean.delete(pa & CboBlockMask));
  endfunction

  // A load from the block of `pa` after an invalidate the model cannot follow.
  protected function bit cbo_block_unknown(bit [63:0] pa);
    return cbo_unknown.size() != 0 && cbo_unknown.exists(pa & CboBlockMask);
  endfunction

  // cbo.inval performs an invalidate (not a flush) in this privilege.
  protected function bit cbo_inval_discards();
    bit [1:0] p = csr.priv;
    if (p == 2'b11) return 1'b1;
    if (csr.menvcfg[wh_rv_csr_file::EnvCbieLo+:2] != 2'b11) return 1'b0;
    return p != 2'b00 || csr.senvcfg[wh_rv_csr_file::EnvCbieLo+:2] == 2'b11;
  endfunction
  localparam bit [11:0] CboInval = 12'd0;
  localparam bit [11:0] CboClean = 12'd1;
  localparam bit [11:0] CboFlush = 12'd2;
  localparam bit [11:0] CboZero = 12'd4;

  protected function bit cbo_enabled(bit [11:0] op);
    bit [1:0] p = csr.priv;
    unique case (op)
      CboZero:
      return (p == 2'b11 || csr.menvcfg[wh_rv_csr_file::EnvCbze]) &&
          (p != 2'b00 || csr.senvcfg[wh_rv_csr_file::EnvCbze]);
      CboInval:
      return (p == 2'b11 || csr.menvcfg[wh_rv_csr_file::EnvCbieLo+:2] != 2'b00) &&
          (p != 2'b00 || csr.senvcfg[wh_rv_csr_file::EnvCbieLo+:2] != 2'b00);
      default:
      return (p == 2'b11 || csr.menvcfg[wh_rv_csr_file::EnvCbcfe]) &&
          (p != 2'b00 || csr.senvcfg[wh_rv_csr_file::EnvCbcfe]);
    endcase
  endfunction

  protected function bit do_cbo(bit [31:0] ins, bit [63:0] a);
    bit [11:0] op = ins[31:20];
    bit [63:0] pa;
    bit [4:0] cause;
    bit known = op inside {CboInval, CboClean, CboFlush, CboZero};
    if (ins[11:7] != 5'd0 || !known || !cbo_enabled(op)) begin
      illegal();
      return 1'b0;
    end
    if (op == CboZero) begin
      if (!mmu.translate(a, wh_rv_mmu::AccStore, pa, cause)) begin
        take_exception(cause, a);
        return 1'b0;
      end
      pa &= CboBlockMask;
      for (int unsigned i = 0; i < CboBlockBytes; i += 8) mem.write(pa + 64'(i), 8, 64'h0);
      cbo_note_store(pa);
      if (cbo_unknown.size() != 0) void'(cbo_unknown.delete(pa));
      return 1'b1;
    end
    if (!mmu.translate(a, wh_rv_mmu::AccLoad, pa, cause)) begin
      bit [4:0] load_cause = cause;
      if (!mmu.translate(a, wh_rv_mmu::AccStore, pa, cause)) begin
        take_exception((load_cause == 5'd13 && cause == 5'd15) ? 5'd15 : 5'd7, a);
        return 1'b0;
      end
    end
    pa &= CboBlockMask;
    if (op == CboInval && cbo_inval_discards()) begin
      if (!cbo_clean.exists(pa)) cbo_unknown[pa] = 1'b1;
    end else begin
      cbo_clean[pa] = 1'b1;  // clean, flush, or cbo.inval performed as a flush
    end
    return 1'b1;
  endfunction

  protected function bit do_amo(bit [31:0] ins, bit [63:0] a, bit [63:0] b);
    bit [4:0] f5 = ins[31:27];
    bit [2:0] f3 = ins[14:12];
    bit [4:0] rd = ins[11:7];
    int unsigned nbytes = (f3 == 3'b011) ? 8 : 4;
    bit [1:0] size = (f3 == 3'b011) ? 2'b11 : 2'b10;
    bit [63:0] pa;
    bit [4:0] cause;
    bit [63:0] old;
    bit [63:0] nv;
    bit [63:0] mask = (nbytes == 8) ? '1 : 64'hFFFF_FFFF;
    if (!(f3 inside {3'b010, 3'b011}) ||
        !(f5 inside {5'b00010, 5'b00011, 5'b00001, 5'b00000, 5'b00100, 5'b01100, 5'b01000,
                     5'b10000, 5'b10100, 5'b11000, 5'b11100}) ||
        (f5 == 5'b00010 && ins[24:20] != 0)) begin
      illegal();
      return 1'b0;
    end
    // Triggers: LR as a load (address, then its data), SC as a store (address and rs2), an
    // AMO by its address as a load and as a store (no data compare).
    if (f5 == 5'b00010) begin  // lr
      if (data_trigger(wh_rv_triggers::KindLoad, a, nbytes)) return 1'b0;
      if (!data_access(a, nbytes, wh_rv_mmu::AccLoad, 1'b0, pa, cause)) begin
        take_exception(cause, a);
        return 1'b0;
      end
      old = mem.read(pa, nbytes);
      if (data_trigger(wh_rv_triggers::KindLoad, a, nbytes, old, 1'b1)) return 1'b0;
      if (cbo_block_unknown(pa)) r.undef = 1'b1;
      if (nbytes == 4) old = wh_rv_alu::sext32(old[31:0]);
      reservation_valid = 1'b1;
      reservation_addr = pa;
      r.ld_valid = 1'b1;
      r.ld_addr = a;
      write_rd(rd, old);
      return 1'b1;
    end
    if (f5 == 5'b00011) begin
      if (data_trigger(wh_rv_triggers::KindStore, a, nbytes, b, 1'b1)) return 1'b0;
    end else begin
      if (data_trigger(wh_rv_triggers::KindLoad, a, nbytes)) return 1'b0;
      if (data_trigger(wh_rv_triggers::KindStore, a, nbytes)) return 1'b0;
    end
    if (!data_access(a, nbytes, wh_rv_mmu::AccStore, 1'b1, pa, cause)) begin
      take_exception(cause, a);
      return 1'b0;
    end
    if (f5 == 5'b00011) begin  // sc
      bit ok = reservation_valid && reservation_addr == pa;
      reservation_valid = 1'b0;
      if (ok && ext_rd_valid && (rd != 5'd0) && (ext_rd_data == 64'h1)) begin
        ok = 1'b0;
        sc_spurious++;
        sc_spurious_run++;
      end else if (ok) begin
        sc_spurious_run = 0;
      end
      if (ok) begin
        mem.write(pa, nbytes, b);
        cbo_note_store(pa);
        r.st_valid = 1'b1;
        r.st_addr  = a;
        r.st_paddr = pa;
        r.st_data  = b & mask;
        r.st_size  = size;
      end
      write_rd(rd, ok ? 64'h0 : 64'h1);
      return 1'b1;
    end
    old = mem.read(pa, nbytes);
    if (cbo_block_unknown(pa)) r.undef = 1'b1;
    if (nbytes == 4) begin
      old = wh_rv_alu::sext32(old[31:0]);
      b   = wh_rv_alu::sext32(b[31:0]);
    end
    unique case (f5)
      5'b00001: nv = b;  // amoswap
      5'b00000: nv = old + b;  // amoadd
      5'b00100: nv = old ^ b;
      5'b01100: nv = old & b;
      5'b01000: nv = old | b;
      5'b10000: nv = ($signed(old) < $signed(b)) ? old : b;  // amomin
      5'b10100: nv = ($signed(old) > $signed(b)) ? old : b;  // amomax
      5'b11000: nv = (old < b) ? old : b;  // amominu
      default:  nv = (old > b) ? old : b;  // amomaxu
    endcase
    mem.write(pa, nbytes, nv);
    cbo_note_store(pa);
    r.ld_valid = 1'b1;
    r.ld_addr  = a;
    r.st_valid = 1'b1;
    r.st_addr  = a;
    r.st_paddr = pa;
    r.st_data  = nv & mask;
    r.st_size  = size;
    write_rd(rd, old);
    return 1'b1;
  endfunction

  protected function bit do_system(bit [31:0] ins);
    bit [2:0] f3 = ins[14:12];
    bit [4:0] rd = ins[11:7];
    bit [4:0] rs1 = ins[19:15];
    bit [11:0] addr = ins[31:20];
    bit [1:0] priv = csr.priv;
    bit s_mode = (priv == 2'b01);
    bit tsr = csr.mstatus[wh_rv_csr_file::StTsr];
    bit tw = csr.mstatus[wh_rv_csr_file::StTw];
    bit tvm = csr.mstatus[wh_rv_csr_file::StTvm];
    if (f3 == 3'b000) begin
      if (ins == 32'h0000_0073) begin  // ecall
        take_exception((priv == 2'b00) ? 5'd8 : (priv == 2'b01) ? 5'd9 : 5'd11, 64'h0);
        return 1'b0;
      end
      if (ins == 32'h0010_0073) begin  // ebreak
        if (!csr.debug_mode && csr.ebreak_to_debug()) begin
          r = debug_entry(DbgCauseEbreak);
          return 1'b0;
        end
        take_exception(5'd3, r.pc);
        return 1'b0;
      end
      if (ins == DretEncoding && csr.debug_mode) begin  // dret: illegal outside debug mode
        next_pc = csr.dret();
        return 1'b1;
      end
      if (ins == 32'h3020_0073 && priv == 2'b11) begin  // mret
        next_pc = csr.mret();
        return 1'b1;
      end
      // sret: M, or S unless mstatus.TSR.
      if (ins == 32'h1020_0073 && (priv == 2'b11 || (s_mode && !tsr))) begin
        next_pc = csr.sret();
        return 1'b1;
      end
      // wfi: M, or S unless mstatus.TW; no effect on the model (in debug mode the hart is in
      // M-mode).
      if (ins == 32'h1050_0073 && (priv == 2'b11 || (s_mode && !tw))) return 1'b1;
      // sfence.vma: M, or S unless mstatus.TVM; the model has no TLB.
      if (ins[31:25] == 7'b0001001 && ins[11:7] == 0 && (priv == 2'b11 || (s_mode && !tvm))) begin
        return 1'b1;
      end
      illegal();
      return 1'b0;
    end
    if (f3 == 3'b100) begin
      illegal();
      return 1'b0;
    end
    begin
      bit [63:0] src = f3[2] ? {59'h0, rs1} : x[rs1];
      bit do_write = (f3[1:0] == 2'b01) || (rs1 != 0);
      bit do_read = (f3[1:0] != 2'b01) || (rd != 0);
      bit [63:0] old;
      bit [63:0] nv;
      if (!csr.access_ok(addr, do_write)) begin
        illegal();
        return 1'b0;
      end
      old = csr.read(addr);
      unique case (f3[1:0])
        2'b01:   nv = src;
        2'b10:   nv = csr.rmw_base(addr) | src;
        default: nv = csr.rmw_base(addr) & ~src;
      endcase
      if (csr_undef.exists(addr) && csr_undef[addr]) r.undef = 1'b1;
      if (do_write) begin
        csr.write(addr, nv);
        csr_undef[addr] = (!f3[2] && x_undef[rs1]) ||
            (f3[1:0] != 2'b01 && csr_undef.exists(addr) && csr_undef[addr]);
      end
      r.loose = wh_rv_csr_file::is_counter(addr) || wh_rv_csr_file::is_impl_id(addr);
      if (do_read) write_rd(rd, old);
    end
    return 1'b1;
  endfunction

endclass
