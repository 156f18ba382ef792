// Commit decision of the ROB head, combinational. Retires a run of done instructions from
// slot 0 (at most one store; only slot 0 while single-stepping); an interrupt, a debug-mode
// entry, an exception, a refetch request and every system or CSR instruction are handled
// only in slot 0 and end the run:
//   triggers (timing before): an execute trigger marked on slot 0 at allocation, or a fired
//   icount trigger, enters debug mode (action 1) or raises a breakpoint exception (action 0)
//   before slot 0 executes; a load/store trigger arrives as slot 0's exception;
//   debug entry: at the end of a single step before slot 0, whatever it is; on a halt
//   request before slot 0 unless it is a memory access or a WFI (then after it retires);
//   interrupt (pending and enabled): before slot 0 unless it is a memory access (then after
//   it retires) or a legal WFI, which retires in the same cycle (trap_epc_o its successor);
//   exception: trap with the recorded cause, or in debug mode a jump to the debug program
//   without a CSR update; ECALL/EBREAK (EBREAK enters debug mode when dcsr.ebreakX is set),
//   xRET, DRET, WFI, SFENCE.VMA and CSR accesses follow the privilege rules; refetch: flush,
//   restart at slot 0; FENCE.I, SFENCE.VMA, a serialising CSR write and a flush-after request
//   (a store that set D): retire, flush, restart after it; FENCE.I first requests the data
//   cache's clean (fence_i_o without retiring), SFENCE.VMA the TLB update (sfence_o), each
//   waiting at the head until it is done; FENCE and other CSR accesses retire without a
//   flush; WFI: retires once an interrupt or a halt request is pending (at once in debug mode).
// Every trap, return, debug entry and restart raises flush_o with the redirect in the same
// cycle. An instruction with a trigger mark never retires in a run: it reaches slot 0 first.
module wh_trap
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_csr_pkg::*;
(
    // Head slots
    input  logic       [CommitWidth-1:0] head_valid_i,
    input  rob_id_t                      head_id_i,            // slot 0
    input  rob_alloc_t [CommitWidth-1:0] head_entry_i,
    input  logic       [CommitWidth-1:0] head_done_i,
    input  logic       [CommitWidth-1:0] head_exc_i,
    input  exc_cause_e                   head_cause_i,         // slot 0
    input  xlen_t                        head_tval_i,          // slot 0
    input  logic       [CommitWidth-1:0] head_refetch_i,
    input  logic       [CommitWidth-1:0] head_flush_after_i,   // retire, then flush
    input  logic       [CommitWidth-1:0] head_trig_i,          // execute trigger fires
    input  logic                         head_trig_debug_i,    // slot 0: ... with action 1
    // CSR state
    input  priv_e                        priv_i,
    input  logic                         irq_valid_i,
    input  logic       [            4:0] irq_cause_i,
    input  logic                         wfi_wake_i,
    input  logic                         tsr_i,
    input  logic                         tvm_i,
    input  logic                         tw_i,
    input  xlen_t                        trap_vector_i,
    input  xlen_t                        mepc_i,
    input  xlen_t                        sepc_i,
    input  logic                         pend_valid_i,
    input  rob_id_t                      pend_rob_id_i,
    input  logic                         pend_illegal_i,
    input  logic                         pend_write_i,
    // Debug state
    input  logic                         debug_mode_i,
    input  logic                         halt_req_i,           // latched request, not in debug
    input  logic                         step_one_i,           // stepping: retire one at most
    input  logic                         step_done_i,          // the step ended: enter debug
    input  logic                         ebreak_debug_i,       // dcsr.ebreakX of the privilege
    input  dbg_cause_e                   halt_cause_i,         // haltreq or resethaltreq
    input  xlen_t                        dpc_i,
    input  logic                         icount_fire_i,        // icount fires before slot 0
    input  logic                         icount_debug_i,       // ... with action 1
    // FENCE.I interlock (state in wh_rob)
    input  logic                         clean_outstanding_i,  // a clean is not done yet
    input  logic                         clean_ready_i,        // the head's clean is done
    // SFENCE.VMA interlock (state in wh_rob)
    input  logic                         sfence_pending_i,     // requested, TLBs not updated
    input  logic                         sfence_ready_i,       // the TLBs are updated
    // Decision
    output logic       [CommitWidth-1:0] retire_o,
    output logic                         trap_o,
    output logic                         trap_interrupt_o,
    output xlen_t                        trap_epc_o,           // saved pc of the trap
    output logic       [            4:0] trap_cause_o,
    output xlen_t                        trap_tval_o,
    output logic                         mret_o,
    output logic                         sret_o,
    output logic                         debug_entry_o,        // enter debug mode
    output dbg_cause_e                   debug_cause_o,
    output logic                         debug_exc_o,          // exception in debug mode
    output logic                         icount_taken_o,       // the icount fire is taken
    output logic                         dret_o,
    output logic                         csr_commit_o,
    output logic                         fence_i_o,
    output logic                         fence_i_clean_o,      // FENCE.I requests its clean
    output logic                         sfence_o,             // update the TLBs
    output logic                         wfi_wait_o,
    output logic                         flush_o,
    output xlen_t                        redirect_pc_o
);

  rob_alloc_t e0;
  xlen_t      next_pc0;
  xlen_t      instr_tval;
  logic       pend_hit;
  logic       head_mem;
  logic       head_wfi;

  assign e0         = head_entry_i[0];
  assign next_pc0   = e0.pc + (e0.is_rvc ? 64'd2 : 64'd4);
  assign instr_tval = e0.is_rvc ? {48'd0, e0.instr[15:0]} : {32'd0, e0.instr};
  assign pend_hit   = pend_valid_i && (pend_rob_id_i == head_id_i);
  assign head_mem   = e0.is_load || e0.is_store;
  assign head_wfi   = (e0.fu == FU_SYS) && (e0.op == OP_WFI) && !e0.exc_valid;

  // Slot 0 fields this decision does not need.
  logic unused_entry;
  assign unused_entry = ^{e0.rd_valid, e0.rd, e0.rd_preg, e0.old_preg, e0.has_ckpt, e0.ckpt,
                          e0.ftq_idx, e0.mop_head, e0.mop_tail, e0.br_taken};

  // Ordinary instructions that may retire in any slot.
  logic [CommitWidth-1:0] plain;
  always_comb begin
    for (int j = 0; j < CommitWidth; j++) begin
      plain[j] = head_valid_i[j] && head_done_i[j] && !head_exc_i[j] && !head_refetch_i[j] &&
                 !head_flush_after_i[j] && !head_trig_i[j] && (head_entry_i[j].fu != FU_SYS) &&
                 (head_entry_i[j].fu != FU_CSR);
    end
  end

  // Slot 0 handling.
  typedef enum logic [3:0] {
    ACT_NONE,        // nothing at the head, or the head is not done
    ACT_RUN,         // retire a run of ordinary instructions
    ACT_IRQ,         // take an interrupt
    ACT_DEBUG,       // enter debug mode
    ACT_EXC,         // take an exception
    ACT_DEBUG_EXC,   // exception in debug mode: jump to the debug program
    ACT_REFETCH,     // flush and restart at slot 0
    ACT_RETIRE,      // retire slot 0 alone, no flush
    ACT_RETIRE_FL,   // retire slot 0 alone, flush and restart after it
    ACT_MRET,
    ACT_SRET,
    ACT_DRET,
    ACT_WFI_WAIT,
    ACT_RETIRE_IRQ,  // retire slot 0 alone and take the interrupt on its successor
    ACT_CLEAN,       // FENCE.I: request the data-cache clean, stay at the head
    ACT_SFENCE       // SFENCE.VMA: request the TLB update, stay at the head
  } act_e;

  act_e       act;
  exc_cause_e exc_cause;
  xlen_t      exc_tval;
  logic       is_fence_i;
  logic       is_sfence;
  logic       is_csr;
  logic       wfi_legal;
  dbg_cause_e dbg_cause;
  logic       icount_taken;

  // A WFI that may execute at this privilege (else it raises an illegal instruction).
  assign wfi_legal = !((tw_i && (priv_i != PRIV_M)) || (priv_i == PRIV_U));

  always_comb begin
    act          = ACT_NONE;
    dbg_cause    = step_done_i ? DBG_CAUSE_STEP : DBG_CAUSE_HALTREQ;
    exc_cause    = head_cause_i;
    exc_tval     = head_tval_i;
    is_fence_i   = 1'b0;
    is_sfence    = 1'b0;
    is_csr       = 1'b0;
    icount_taken = 1'b0;
    if (halt_req_i) begin
      dbg_cause = halt_cause_i;
    end
    if (!head_valid_i[0]) begin
      act = ACT_NONE;
    end else if ((head_trig_i[0] && head_trig_debug_i) || (icount_fire_i && icount_debug_i)) begin
      // Trigger with action 1: the highest-priority cause of a debug-mode entry. Slot 0 has
      // not started when it reaches the head (the LSU starts a device access there, and this
      // cycle's flush stops it).
      act          = ACT_DEBUG;
      dbg_cause    = DBG_CAUSE_TRIGGER;
      icount_taken = icount_fire_i && icount_debug_i;
    end else if (step_done_i || (halt_req_i && !head_mem && !head_wfi)) begin
      // After a step the next instruction has just reached the head: a memory access there
      // has not started (the LSU starts one at the head, and the flush of this cycle stops
      // it). A halt request waits like an interrupt for a memory access at the head, and lets
      // a waiting WFI retire first, so that dpc is the instruction after it.
      act = ACT_DEBUG;
    end else if (icount_fire_i) begin
      // icount with action 0: a breakpoint exception before the next instruction (tval 0).
      act          = ACT_EXC;
      exc_cause    = EXC_BREAKPOINT;
      exc_tval     = '0;
      icount_taken = 1'b1;
    end else if (irq_valid_i && !head_mem && !(head_wfi && wfi_legal)) begin
      // A memory access at the head may already be under way to a device; the interrupt
      // is taken after it retires, so that it is not performed twice. A WFI retires first
      // (below): the interrupt is taken on the instruction after it.
      act = ACT_IRQ;
    end else if (irq_valid_i && head_mem && plain[0]) begin
      // The memory access at the head is done: it retires alone and the interrupt is taken
      // on its successor in the same decision, so a run of accesses cannot hold the
      // interrupt back (each would otherwise be at the head in its turn).
      act = ACT_RETIRE_IRQ;
    end else if (head_trig_i[0]) begin
      // Execute trigger with action 0: breakpoint exception, tval the instruction's address.
      // It is decided in the first cycle slot 0 is at the head, before a memory access
      // there can start.
      act       = ACT_EXC;
      exc_cause = EXC_BREAKPOINT;
      exc_tval  = e0.pc;
    end else if (!head_done_i[0]) begin
      act = ACT_NONE;
    end else if (head_exc_i[0] && !e0.exc_valid && (head_cause_i == EXC_TRIGGER_DEBUG)) begin
      // Load or store trigger with action 1, reported by the load-store unit.
      act       = ACT_DEBUG;
      dbg_cause = DBG_CAUSE_TRIGGER;
    end else if (head_exc_i[0]) begin
      act = ACT_EXC;
      if (e0.exc_valid) begin
        // Fetch faults report the faulting address: the instruction's, or pc + 2 when only
        // the second half of a 32-bit instruction faulted (privileged specification, "Machine
        // Trap Value Register"); decode faults report the encoding.
        exc_tval = (e0.exc_cause == EXC_ILLEGAL_INSTR) ? instr_tval :
                   e0.exc_upper ? (e0.pc + 64'd2) : e0.pc;
      end else if (head_cause_i == EXC_ILLEGAL_INSTR) begin
        // An execution unit reporting an illegal access does not know the encoding.
        exc_tval = instr_tval;
      end
    end else if (head_refetch_i[0]) begin
      act = ACT_REFETCH;
    end else if (head_flush_after_i[0]) begin
      act = ACT_RETIRE_FL;
    end else if (e0.fu == FU_CSR) begin
      is_csr = 1'b1;
      if (pend_hit && pend_illegal_i) begin
        act       = ACT_EXC;
        exc_cause = EXC_ILLEGAL_INSTR;
        exc_tval  = instr_tval;
      end else begin
        // A write with side effects on fetch, translation, interrupts or the counters'
        // configuration (marked by rename) restarts fetch after it.
        act = (pend_hit && pend_write_i && e0.serialize) ? ACT_RETIRE_FL : ACT_RETIRE;
      end
    end else if (e0.fu == FU_SYS) begin
      act       = ACT_EXC;
      exc_cause = EXC_ILLEGAL_INSTR;
      exc_tval  = instr_tval;
      unique case (e0.op)
        OP_ECALL: begin
          exc_cause = (priv_i == PRIV_M) ? EXC_ECALL_M :
                      (priv_i == PRIV_S) ? EXC_ECALL_S : EXC_ECALL_U;
          exc_tval = '0;
        end
        OP_EBREAK: begin
          exc_cause = EXC_BREAKPOINT;
          exc_tval  = e0.pc;
          if (ebreak_debug_i && !debug_mode_i) begin
            act       = ACT_DEBUG;
            dbg_cause = DBG_CAUSE_EBREAK;
          end
        end
        OP_MRET: begin
          if (priv_i == PRIV_M) act = ACT_MRET;
        end
        OP_SRET: begin
          if ((priv_i == PRIV_M) || ((priv_i == PRIV_S) && !tsr_i)) act = ACT_SRET;
        end
        // Privileged specification, "Wait for Interrupt": an interrupt that wakes the WFI is
        // taken on the following instruction, so mepc or sepc is the WFI's successor.
        OP_WFI: begin
          if (wfi_legal) begin
            if (irq_valid_i) begin
              act = ACT_RETIRE_IRQ;
            end else if (wfi_wake_i || halt_req_i || debug_mode_i) begin
              act = ACT_RETIRE;
            end else begin
              act = ACT_WFI_WAIT;
            end
          end
        end
        OP_DRET: begin
          if (debug_mode_i) act = ACT_DRET;
        end
        // FENCE orders memory accesses only (rename holds the successors it names until
        // the predecessors are done): it retires without a refetch.
        OP_FENCE: act = ACT_RETIRE;
        // FENCE.I retires, and fetch restarts, only after the data cache has written back
        // every dirty line, so the refetch reads the stored instructions from memory.
        OP_FENCE_I: begin
          is_fence_i = 1'b1;
          if (clean_ready_i) begin
            act = ACT_RETIRE_FL;
          end else if (!clean_outstanding_i) begin
            act = ACT_CLEAN;
          end else begin
            act = ACT_NONE;
          end
        end
        // SFENCE.VMA updates the TLBs first and retires only once they are updated, so the
        // refetch after it is translated with the new state.
        OP_SFENCE_VMA: begin
          if ((priv_i == PRIV_M) || ((priv_i == PRIV_S) && !tvm_i)) begin
            is_sfence = 1'b1;
            if (sfence_ready_i) begin
              act = ACT_RETIRE_FL;
            end else if (!sfence_pending_i) begin
              act = ACT_SFENCE;
            end else begin
              act = ACT_NONE;
            end
          end
        end
        default:  ;  // anything else: illegal
      endcase
    end else begin
      act = ACT_RUN;
    end
    // In debug mode an exception updates no CSR; the debug program is restarted.
    if (debug_mode_i && (act == ACT_EXC)) begin
      act = ACT_DEBUG_EXC;
    end
  end

  // Retired slots: a run of ordinary instructions with at most one store.
  always_comb begin
    logic run;
    logic store_seen;
    retire_o   = '0;
    run        = (act == ACT_RUN);
    store_seen = 1'b0;
    for (int j = 0; j < CommitWidth; j++) begin
      run = run && plain[j] && !(store_seen && head_entry_i[j].is_store) &&
            !(step_one_i && (j > 0));
      retire_o[j] = run;
      store_seen = store_seen || head_entry_i[j].is_store;
    end
    if (act inside {ACT_RETIRE, ACT_RETIRE_FL, ACT_MRET, ACT_SRET, ACT_DRET, ACT_RETIRE_IRQ}) begin
      retire_o[0] = 1'b1;
    end
  end

  assign trap_o = (act == ACT_IRQ) || (act == ACT_RETIRE_IRQ) || (act == ACT_EXC);
  assign trap_interrupt_o = (act == ACT_IRQ) || (act == ACT_RETIRE_IRQ);
  assign trap_cause_o = trap_interrupt_o ? irq_cause_i : 5'(exc_cause);
  assign trap_tval_o = trap_interrupt_o ? '0 : exc_tval;
  assign trap_epc_o = (act == ACT_RETIRE_IRQ) ? next_pc0 : e0.pc;
  assign mret_o = (act == ACT_MRET);
  assign sret_o = (act == ACT_SRET);
  assign debug_entry_o = (act == ACT_DEBUG);
  assign debug_cause_o = dbg_cause;
  assign debug_exc_o = (act == ACT_DEBUG_EXC);
  assign icount_taken_o = icount_taken && (act inside {ACT_DEBUG, ACT_EXC});
  assign dret_o = (act == ACT_DRET);
  assign csr_commit_o = is_csr && (act inside {ACT_RETIRE, ACT_RETIRE_FL, ACT_EXC, ACT_DEBUG_EXC});
  assign fence_i_o = is_fence_i && (act inside {ACT_RETIRE_FL, ACT_CLEAN});
  assign fence_i_clean_o = (act == ACT_CLEAN);
  assign sfence_o = is_sfence && (act == ACT_SFENCE);
  assign wfi_wait_o = (act == ACT_WFI_WAIT);
  assign flush_o          = trap_o || (act inside {ACT_REFETCH, ACT_RETIRE_FL, ACT_MRET, ACT_SRET,
                                                ACT_DEBUG, ACT_DEBUG_EXC, ACT_DRET});

  always_comb begin
    unique case (act)
      ACT_IRQ, ACT_RETIRE_IRQ, ACT_EXC: redirect_pc_o = trap_vector_i;
      ACT_MRET:                         redirect_pc_o = mepc_i;
      ACT_SRET:                         redirect_pc_o = sepc_i;
      ACT_DRET:                         redirect_pc_o = dpc_i;
      ACT_DEBUG:                        redirect_pc_o = DebugHaltAddr;
      ACT_DEBUG_EXC: begin
        redirect_pc_o = (exc_cause == EXC_BREAKPOINT) ? DebugHaltAddr : DebugExceptionAddr;
      end
      ACT_REFETCH:                      redirect_pc_o = e0.pc;
      default:                          redirect_pc_o = next_pc0;
    endcase
  end

endmodule
