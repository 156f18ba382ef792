// Reorder buffer, commit, traps and CSRs. Allocates up to DecodeWidth entries a cycle from
// rename, records completions and exceptions, and retires up to CommitWidth instructions a
// cycle in order (at most one store), each half of a macro-op pair as its own instruction.
// Latency: an entry completed in cycle C can retire in C+1; allocation to retirement is at
// least two cycles (the head slots are read from RAM banks one cycle ahead). Traps,
// returns, refetches and serialising instructions with side effects are decided at the
// head in cycle C, which empties the ROB and updates the CSRs at the end of C; the units see
// flush_o.flush_all and redirect_o from flops in C+1. FENCE.I first waits at
// the head for the data cache's clean (clean_i.done), SFENCE.VMA for the TLB update (two
// cycles). A branch kill moves the tail to br_rob_id + 1 in the cycle it arrives, and the
// branch unit's redirect of that cycle gives the branch's direction to the trace. Debug mode
// (halt request from the debug module, EBREAK, trigger, single step, DRET) is entered and
// left at the head like a trap. Execute triggers are compared with each instruction's pc at
// allocation and the result kept with the entry; the load/store triggers (trig_o) are
// compared by the load-store unit, which reports a hit as the instruction's exception.
module wh_rob
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_csr_pkg::*;
#(
    parameter bit    MtvecResetBoot  = 1'b1,  // 1: mtvec resets to the boot address
    parameter xlen_t MtvecResetValue = '0     // mtvec's reset value when MtvecResetBoot = 0
) (
    input logic clk_i,
    input logic rst_i,
    wh_rob_alloc_if.rob alloc_i,  // allocation from rename
    wh_complete_if.rob exec_complete_i,  // N=4: ALU0, ALU1, BRU, MDU
    wh_complete_if.rob lsu_complete_i,  // N=3: load pipe 0, load pipe 1, store/AMO
    wh_commit_if.rob commit_o,  // retirement
    wh_flush_if.commit flush_o,  // drives flush_all; sees br_kill
    wh_redirect_if.source redirect_o,  // commit redirect to fetch
    wh_redirect_if.fetch br_redirect_i,  // branch unit's redirect: direction of a mispredict
    wh_csr_if.csr csr_i,  // CSR access from the MDU port
    wh_ctrl_if.csr ctrl_o,  // machine state for the units
    wh_hpm_if.csr hpm_o,  // counters in the performance monitor
    wh_sys_if.core sys_i,  // interrupts, time, hart id, status
    wh_dbg_if.hart dbg_i,  // halt request from the debug module, halted status
    wh_trace_if.rob trace_o,  // commit trace
    wh_prf_read_if.reader prf_o,  // N=2: the operands of SFENCE.VMA
    wh_store_info_if.rob store_i,  // memory write of a retiring store
    wh_dc_clean_if.rob clean_i,  // the data cache's FENCE.I clean is done
    wh_bus_err_if.sink bus_err_i,  // imprecise bus errors, recorded in mbuserr
    wh_perf_if.source perf_o,  // EV_INSTRET, EV_EXCEPTION, EV_INTERRUPT, EV_CYCLES
    output trig_set_t trig_o  // load/store triggers for the load-store unit
);

  localparam int unsigned NumComplete = 7;

  if (CommitWidth < 2 || CommitWidth > 7 || prf_o.N != 2) begin : gen_width_check
    $error("wh_rob: CommitWidth must be 2..7 and prf_o must have two read ports");
  end

  // ------------------------------------------------------------------------------------
  // Storage
  // ------------------------------------------------------------------------------------
  complete_t  [NumComplete-1:0] reports;
  logic       [CommitWidth-1:0] head_valid;
  rob_id_t    [CommitWidth-1:0] head_id;
  rob_alloc_t [CommitWidth-1:0] head_entry;
  logic       [CommitWidth-1:0] head_done;
  logic       [CommitWidth-1:0] head_exc;
  exc_cause_e                   head_cause;
  xlen_t                        head_tval;
  logic       [CommitWidth-1:0] head_refetch;
  logic       [CommitWidth-1:0] head_after;
  logic       [CommitWidth-1:0] head_taken;
  logic       [CommitWidth-1:0] head_trig;
  logic                         head_trig_debug;
  trig_hit_t  [DecodeWidth-1:0] alloc_trig;
  trig_set_t                    trig_cfg;
  logic       [            2:0] commit_count;  // width of a performance-event increment
  logic       [            2:0] bc_count_q;  // ... of the commit broadcast
  logic       [CommitWidth-1:0] retire;
  logic                         flush;
  logic                         flush_bcast_q;  // the flush of the last cycle, to the units
  logic                         occupied;

  assign reports = {lsu_complete_i.port, exec_complete_i.port};

  // Execute triggers, compared in the allocation cycle from rename's registered pc; the
  // result is written with the entry, so the compare stays off the commit path.
  always_comb begin
    for (int j = 0; j < DecodeWidth; j++) begin
      alloc_trig[j] = trig_match(
        trig_cfg,
        alloc_i.entry[j].pc,
        TRIG_EXECUTE,
        alloc_i.entry[j].is_rvc ? TRIG_SIZE_16 : TRIG_SIZE_32
      );
    end
  end

  wh_rob_core #(
      .NumComplete(NumComplete)
  ) i_core (
      .clk_i            (clk_i),
      .rst_i            (rst_i),
      .alloc_valid_i    (alloc_i.valid),
      .alloc_entry_i    (alloc_i.entry),
      .alloc_trig_i     (alloc_trig),
      .alloc_ready_o    (alloc_i.ready),
      .tail_id_o        (alloc_i.tail_id),
      .complete_i       (reports),
      .br_kill_i        (flush_o.br_kill),
      .br_rob_id_i      (flush_o.br_rob_id),
      .br_valid_i       (br_redirect_i.valid),
      .br_taken_i       (br_redirect_i.taken),
      .flush_i          (flush),
      .flush_gap_i      (flush_bcast_q),
      .occupied_o       (occupied),
      .head_valid_o     (head_valid),
      .head_id_o        (head_id),
      .head_entry_o     (head_entry),
      .head_done_o      (head_done),
      .head_exc_o       (head_exc),
      .head_cause_o     (head_cause),
      .head_tval_o      (head_tval),
      .head_refetch_o   (head_refetch),
      .head_after_o     (head_after),
      .head_taken_o     (head_taken),
      .head_trig_o      (head_trig),
      .head_trig_debug_o(head_trig_debug),
      .commit_count_i   (commit_count)
  );

  // ------------------------------------------------------------------------------------
  // Commit decision and CSR file
  // ------------------------------------------------------------------------------------
  priv_e            priv;
  logic             irq_valid;
  logic       [4:0] irq_cause;
  logic             wfi_wake;
  logic             tsr;
  logic             tvm;
  logic             tw;
  xlen_t            trap_vector;
  xlen_t            mepc;
  xlen_t            sepc;
  logic             pend_valid;
  rob_id_t          pend_rob_id;
  logic             pend_illegal;
  logic             pend_write;
  logic             trap;
  logic             trap_interrupt;
  xlen_t            trap_epc;
  logic       [4:0] trap_cause;
  xlen_t            trap_tval;
  logic             mret;
  logic             sret;
  logic             csr_commit;
  logic             fence_i;
  logic             fence_i_clean;
  logic             clean_wait_q;  // the FENCE.I at the head requested its clean
  logic             clean_ready_q;  // ... and it is done
  logic             clean_extra_q;  // a clean no FENCE.I waits for is outstanding
  logic             clean_wait_d;
  logic             clean_ready_d;
  logic             clean_extra_d;
  logic             sfence;
  logic             sfence_wait_q;  // the SFENCE.VMA at the head requested the TLB update
  logic             sfence_ready_q;  // ... and the TLBs have taken it
  logic             sfence_wait_d;
  logic             sfence_ready_d;
  logic             wfi_wait;
  xlen_t            redirect_pc;
  logic             debug_mode;
  logic             halt_req;
  logic             step_one;
  logic             step_done;
  logic             ebreak_debug;
  xlen_t            dpc;
  logic             debug_entry;
  dbg_cause_e       debug_cause;
  logic             debug_exc;
  logic             dret;
  dbg_cause_e       halt_cause;
  logic             icount_fire;
  logic             icount_debug;
  logic             icount_taken;
  logic             head_hold;

  wh_trap i_trap (
      .head_valid_i       (head_valid),
      .head_id_i          (head_id[0]),
      .head_entry_i       (head_entry),
      .head_done_i        (head_done),
      .head_exc_i         (head_exc),
      .head_cause_i       (head_cause),
      .head_tval_i        (head_tval),
      .head_refetch_i     (head_refetch),
      .head_flush_after_i (head_after),
      .head_trig_i        (head_trig),
      .head_trig_debug_i  (head_trig_debug),
      .priv_i             (priv),
      .irq_valid_i        (irq_valid),
      .irq_cause_i        (irq_cause),
      .wfi_wake_i         (wfi_wake),
      .tsr_i              (tsr),
      .tvm_i              (tvm),
      .tw_i               (tw),
      .trap_vector_i      (trap_vector),
      .mepc_i             (mepc),
      .sepc_i             (sepc),
      .pend_valid_i       (pend_valid),
      .pend_rob_id_i      (pend_rob_id),
      .pend_illegal_i     (pend_illegal),
      .pend_write_i       (pend_write),
      .debug_mode_i       (debug_mode),
      .halt_req_i         (halt_req),
      .step_one_i         (step_one),
      .step_done_i        (step_done),
      .ebreak_debug_i     (ebreak_debug),
      .halt_cause_i       (halt_cause),
      .dpc_i              (dpc),
      .icount_fire_i      (icount_fire),
      .icount_debug_i     (icount_debug),
      .clean_outstanding_i(clean_wait_q || clean_extra_q),
      .clean_ready_i      (clean_ready_q),
      .sfence_pending_i   (sfence_wait_q),
      .sfence_ready_i     (sfence_ready_q),
      .retire_o           (retire),
      .trap_o             (trap),
      .trap_interrupt_o   (trap_interrupt),
      .trap_epc_o         (trap_epc),
      .trap_cause_o       (trap_cause),
      .trap_tval_o        (trap_tval),
      .mret_o             (mret),
      .sret_o             (sret),
      .debug_entry_o      (debug_entry),
      .debug_cause_o      (debug_cause),
      .debug_exc_o        (debug_exc),
      .icount_taken_o     (icount_taken),
      .dret_o             (dret),
      .csr_commit_o       (csr_commit),
      .fence_i_o          (fence_i),
      .fence_i_clean_o    (fence_i_clean),
      .sfence_o           (sfence),
      .wfi_wait_o         (wfi_wait),
      .flush_o            (flush),
      .redirect_pc_o      (redirect_pc)
  );

  // FENCE.I interlock. The FENCE.I at the head raises fence_i (the load-store unit drains the
  // older stores and sends OP_FENCE_I) and waits for clean_i.done; then it retires with a
  // second fence_i, which invalidates the instruction cache and the MOP table after the clean
  // and makes the load-store unit clean once more. A flush of the waiting FENCE.I (interrupt,
  // debug halt) and the second clean leave a clean outstanding that no FENCE.I waits for; the
  // next FENCE.I requests its own only after that one is done, so every request is matched by
  // exactly one done.
  always_comb begin
    clean_wait_d  = clean_wait_q || fence_i_clean;
    clean_ready_d = clean_ready_q || (clean_wait_q && clean_i.done);
    clean_extra_d = clean_extra_q && !(!clean_wait_q && clean_i.done);
    if (flush) begin
      clean_wait_d  = 1'b0;
      clean_ready_d = 1'b0;
      if (fence_i) begin
        clean_extra_d = 1'b1;
      end else if (clean_wait_q && !clean_ready_q && !clean_i.done) begin
        clean_extra_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      clean_wait_q  <= 1'b0;
      clean_ready_q <= 1'b0;
      clean_extra_q <= 1'b0;
    end else begin
      clean_wait_q  <= clean_wait_d;
      clean_ready_q <= clean_ready_d;
      clean_extra_q <= clean_extra_d;
    end
  end

  // SFENCE.VMA interlock. The request (sfence) in cycle C makes the CSR file pulse
  // ctrl_o.sfence_vma in C+1, and the TLBs apply it at the end of C+1; the SFENCE.VMA retires
  // and restarts fetch in C+2, so no fetch after it is translated with the old entries. A
  // flush while it waits (interrupt, halt request) drops the request: the SFENCE.VMA executes
  // again when it returns to the head, and a second update is harmless.
  assign sfence_wait_d  = !flush && (sfence_wait_q || sfence);
  assign sfence_ready_d = !flush && sfence_wait_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      sfence_wait_q  <= 1'b0;
      sfence_ready_q <= 1'b0;
    end else begin
      sfence_wait_q  <= sfence_wait_d;
      sfence_ready_q <= sfence_ready_d;
    end
  end

  always_comb begin
    commit_count = '0;
    for (int k = 0; k < CommitWidth; k++) begin
      commit_count = commit_count + 3'(retire[k]);
    end
  end

  wh_csr_file #(
      .MtvecResetBoot (MtvecResetBoot),
      .MtvecResetValue(MtvecResetValue)
  ) i_csr (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .boot_addr_i(sys_i.boot_addr),
      .csr_i(csr_i),
      .hpm_o(hpm_o),
      .ctrl_o(ctrl_o),
      .bus_err_i(bus_err_i),
      .irq_i({sys_i.irq_m_ext, sys_i.irq_m_timer, sys_i.irq_m_soft, sys_i.irq_s_ext}),
      .time_i(sys_i.time_value),
      .hart_id_i(sys_i.hart_id),
      .flush_i(flush || flush_bcast_q),
      .trap_i(trap),
      .trap_interrupt_i(trap_interrupt),
      .trap_cause_i(trap_cause),
      .trap_tval_i(trap_tval),
      .trap_epc_i(trap_epc),
      .mret_i(mret),
      .sret_i(sret),
      .csr_commit_i(csr_commit),
      .fence_i_i(fence_i),
      .sfence_i(sfence),
      .sfence_use_vaddr_i(head_entry[0].instr[19:15] != 5'd0),
      .sfence_vaddr_i(prf_o.data[0]),
      .sfence_use_asid_i(head_entry[0].instr[24:20] != 5'd0),
      .sfence_asid_i(prf_o.data[1][15:0]),
      .instret_i(commit_count),
      .instret_bcast_i(bc_count_q),
      .halt_req_i(dbg_i.halt_req),
      .reset_halt_i(dbg_i.reset_halt),
      .debug_entry_i(debug_entry),
      .debug_cause_i(debug_cause),
      .dret_i(dret),
      .priv_o(priv),
      .irq_valid_o(irq_valid),
      .irq_cause_o(irq_cause),
      .wfi_wake_o(wfi_wake),
      .tsr_o(tsr),
      .tvm_o(tvm),
      .tw_o(tw),
      .trap_vector_o(trap_vector),
      .mepc_o(mepc),
      .sepc_o(sepc),
      .pend_valid_o(pend_valid),
      .pend_rob_id_o(pend_rob_id),
      .pend_illegal_o(pend_illegal),
      .pend_write_o(pend_write),
      .debug_mode_o(debug_mode),
      .halt_req_o(halt_req),
      .step_one_o(step_one),
      .step_done_o(step_done),
      .ebreak_debug_o(ebreak_debug),
      .halt_cause_o(halt_cause),
      .dpc_o(dpc),
      .trig_cfg_o(trig_cfg),
      .icount_taken_i(icount_taken),
      .icount_fire_o(icount_fire),
      .icount_debug_o(icount_debug)
  );

  assign trig_o = trig_cfg;

  // ------------------------------------------------------------------------------------
  // Commit broadcast: the retirements decided in cycle C, registered, reach the units in
  // C+1 together with the flush and redirect of that decision. The register also holds what
  // the trace and the counters take from the retirement, so that both see the cycle the
  // units see: the load-store unit presents the memory write of the oldest store it has not
  // yet marked committed, which in C+1 is the store retiring in this broadcast.
  // ------------------------------------------------------------------------------------
  logic     [CommitWidth-1:0]       bc_valid_q;
  logic     [CommitWidth-1:0]       bc_rd_valid_q;
  areg_t    [CommitWidth-1:0]       bc_rd_q;
  preg_t    [CommitWidth-1:0]       bc_rd_preg_q;
  preg_t    [CommitWidth-1:0]       bc_old_preg_q;
  logic     [CommitWidth-1:0]       bc_has_ckpt_q;
  ckpt_t    [CommitWidth-1:0]       bc_ckpt_q;
  logic     [CommitWidth-1:0]       bc_is_load_q;
  logic     [CommitWidth-1:0]       bc_is_store_q;
  ftq_idx_t [CommitWidth-1:0]       bc_ftq_idx_q;
  logic     [CommitWidth-1:0]       bc_taken_q;  // branch direction, for the trace
  logic     [CommitWidth-1:0]       bc_cond_q;  // a conditional branch, for the trace
  xlen_t    [CommitWidth-1:0]       bc_pc_q;
  logic     [CommitWidth-1:0][31:0] bc_instr_q;
  logic     [CommitWidth-1:0]       bc_rvc_q;
  rob_id_t  [CommitWidth-1:0]       bc_id_q;  // ROB identifiers of the slots
  logic                             bc_trap_q;
  logic                             bc_interrupt_q;
  logic     [            4:0]       bc_cause_q;
  xlen_t                            bc_tval_q;
  xlen_t                            bc_trap_pc_q;
  priv_e                            bc_priv_q;
  logic                             bc_exception_q;  // EV_EXCEPTION of the decision
  logic                             bc_irq_taken_q;  // EV_INTERRUPT of the decision
  logic                             bc_record;
  logic                             trace_trap;
  logic                             trace_interrupt;
  logic     [            4:0]       trace_cause;
  xlen_t                            trace_tval;

  // Trace of a trap: an exception or interrupt, an exception in debug mode (cause and tval
  // as for a trap, no CSR updated), or a debug-mode entry shown as an interrupt with cause
  // TraceDebugCause + dcsr.cause and tval 0.
  assign trace_trap      = trap || debug_exc || debug_entry;
  assign trace_interrupt = trap_interrupt || debug_entry;
  assign trace_cause     = debug_entry ? (TraceDebugCause + 5'(debug_cause)) : trap_cause;
  assign trace_tval      = debug_entry ? '0 : trap_tval;
  assign bc_record       = (retire != '0) || trace_trap;

  function automatic logic is_cond_branch(fu_e fu, op_e op);
    return (fu == FU_BRU) && (op inside {OP_BEQ, OP_BNE, OP_BLT, OP_BGE, OP_BLTU, OP_BGEU});
  endfunction

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      bc_valid_q     <= '0;
      bc_count_q     <= '0;
      bc_trap_q      <= 1'b0;
      bc_exception_q <= 1'b0;
      bc_irq_taken_q <= 1'b0;
    end else begin
      bc_valid_q     <= retire;
      bc_count_q     <= commit_count;
      bc_trap_q      <= trace_trap;
      bc_exception_q <= (trap && !trap_interrupt) || debug_exc;
      bc_irq_taken_q <= trap && trap_interrupt;
    end
  end

  // Slot fields: the head entries of every cycle the ROB holds an instruction, retiring or
  // not (the units qualify them with valid; the top-down accounting reads slot 0 of a head
  // that did not retire).
  always_ff @(posedge clk_i) begin
    if (occupied) begin
      for (int k = 0; k < CommitWidth; k++) begin
        bc_rd_valid_q[k] <= head_entry[k].rd_valid;
        bc_rd_q[k]       <= head_entry[k].rd;
        bc_rd_preg_q[k]  <= head_entry[k].rd_preg;
        bc_old_preg_q[k] <= head_entry[k].old_preg;
        bc_has_ckpt_q[k] <= head_entry[k].has_ckpt;
        bc_ckpt_q[k]     <= head_entry[k].ckpt;
        bc_is_load_q[k]  <= head_entry[k].is_load;
        bc_is_store_q[k] <= head_entry[k].is_store;
        bc_ftq_idx_q[k]  <= head_entry[k].ftq_idx;
        bc_taken_q[k]    <= head_taken[k];
        bc_cond_q[k]     <= is_cond_branch(head_entry[k].fu, head_entry[k].op);
        bc_pc_q[k]       <= head_entry[k].pc;
        bc_instr_q[k]    <= head_entry[k].instr;
        bc_rvc_q[k]      <= head_entry[k].is_rvc;
      end
      bc_id_q <= head_id;
    end
  end

  // Trap fields of the trace: written in every cycle that retires or traps.
  always_ff @(posedge clk_i) begin
    if (bc_record) begin
      bc_interrupt_q <= trace_interrupt;
      bc_cause_q     <= trace_cause;
      bc_tval_q      <= trace_tval;
      bc_trap_pc_q   <= trap_epc;
      bc_priv_q      <= priv;
    end
  end

  assign commit_o.valid      = bc_valid_q;
  assign commit_o.rd_valid   = bc_rd_valid_q;
  assign commit_o.rd         = bc_rd_q;
  assign commit_o.rd_preg    = bc_rd_preg_q;
  assign commit_o.old_preg   = bc_old_preg_q;
  assign commit_o.has_ckpt   = bc_has_ckpt_q;
  assign commit_o.ckpt       = bc_ckpt_q;
  assign commit_o.is_load    = bc_is_load_q;
  assign commit_o.is_store   = bc_is_store_q;
  assign commit_o.ftq_idx    = bc_ftq_idx_q;

  // The entry of SFENCE.VMA carries its rs1 and rs2 registers (see rename).
  assign prf_o.addr[0]       = head_entry[0].rd_preg;
  assign prf_o.addr[1]       = head_entry[0].old_preg;

  // Head: the oldest instruction at the end of the previous cycle, from flops (the occupancy
  // and the trigger mark of the head entry are registered in wh_rob_core).
  assign commit_o.head_id    = head_id[0];
  assign commit_o.head_valid = occupied && !head_hold;

  // A head instruction that the decision flushes before it executes (a trigger mark, an
  // icount fire, the end of a step) is hidden from the load-store unit, which would otherwise
  // start it as a head operation before the registered flush reaches it. The three signals
  // come from flops.
  assign head_hold           = head_trig[0] || icount_fire || step_done;

  // Flush and redirect broadcast: the decision of cycle C reaches the units from flops in
  // C+1. In C the ROB has already dropped the entries in flight, so nothing retires, and no
  // head operation starts (head_hold above, or the head waits for its memory access before a
  // flush), while the units keep working on the discarded path; in C+1 the ROB ignores their
  // reports, allocations and branch kills (wh_rob_core), and the CSR file their accesses.
  xlen_t    redirect_pc_q;
  ftq_idx_t redirect_ftq_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      flush_bcast_q <= 1'b0;
    end else begin
      flush_bcast_q <= flush;
    end
  end

  always_ff @(posedge clk_i) begin
    if (flush) begin
      redirect_pc_q  <= redirect_pc;
      redirect_ftq_q <= head_entry[0].ftq_idx;
    end
  end

  assign flush_o.flush_all  = flush_bcast_q;
  assign redirect_o.valid   = flush_bcast_q;
  assign redirect_o.pc      = redirect_pc_q;
  assign redirect_o.ftq_idx = redirect_ftq_q;
  assign redirect_o.taken   = 1'b0;
  assign redirect_o.kind    = BR_NONE;

  // The reset address is used by fetch and, as mtvec's reset value, by the CSR file.
  assign sys_i.halted       = debug_mode;
  assign dbg_i.hart_halted  = debug_mode;
  assign sys_i.wfi_sleep    = wfi_wait;

  // The branch unit's redirect is read for its direction only.
  logic unused_br_redirect;
  assign unused_br_redirect = ^{br_redirect_i.pc, br_redirect_i.ftq_idx, br_redirect_i.kind};

  // Commit trace, registered from the broadcast: it shows in C+2 what retired or trapped in C.
  wh_rob_trace i_trace (
      .clk_i      (clk_i),
      .rst_i      (rst_i),
      .retire_i   (bc_valid_q),
      .id_i       (bc_id_q),
      .pc_i       (bc_pc_q),
      .instr_i    (bc_instr_q),
      .rvc_i      (bc_rvc_q),
      .cond_i     (bc_cond_q),
      .taken_i    (bc_taken_q),
      .rd_valid_i (bc_rd_valid_q),
      .rd_i       (bc_rd_q),
      .is_store_i (bc_is_store_q),
      .trap_i     (bc_trap_q),
      .interrupt_i(bc_interrupt_q),
      .cause_i    (bc_cause_q),
      .tval_i     (bc_tval_q),
      .trap_pc_i  (bc_trap_pc_q),
      .priv_i     (bc_priv_q),
      .store_i    (store_i),
      .trace_o    (trace_o)
  );

  // Events of retirements and traps are taken from the broadcast register, a cycle after the
  // decision; the monitor registers them again at its input.
  always_comb begin
    perf_o.inc               = '0;
    perf_o.inc[EV_CYCLES]    = 3'd1;
    perf_o.inc[EV_INSTRET]   = bc_count_q;
    perf_o.inc[EV_EXCEPTION] = 3'(bc_exception_q);
    perf_o.inc[EV_INTERRUPT] = 3'(bc_irq_taken_q);
  end

endmodule
