// Machine and supervisor CSRs, privilege, trap entry and return state. Interrupt registers
// (wh_csr_irq), PMP (wh_csr_pmp), the bus-error record (wh_csr_buserr) and the trigger
// module (wh_csr_trig) are submodules;
// the interrupt lines pass through synchronizers in wh_csr_irq before any use.
// Read: csr_i is answered combinationally in the cycle of the access (the instruction is the
// ROB head, so it sees every older effect); the access is held as the pending
// write with its legality until the instruction commits (csr_commit_i) or a flush drops it.
// Counters and event selectors are read from and written to the performance monitor through
// hpm_o. Trap entry (trap_i), MRET/SRET and CSR writes update the state at the end of the
// commit cycle, but for the interrupt registers (wh_csr_irq), written one cycle later from
// flops (every write to them restarts fetch, so no instruction sees the gap); SFENCE.VMA
// raises its ctrl_o pulse in the following cycle, FENCE.I two cycles later.
// Debug mode: a halt request (halt_req_i, latched until the entry), an EBREAK with
// dcsr.ebreakX, a trigger or the end of a single step enters it (debug_entry_i) at the end of
// the commit cycle; DRET leaves it. dcsr, dpc, dscratch0 and dscratch1 are accessible only in
// debug mode. dcsr.stoptime holds the time CSR's view in debug mode.
module wh_csr_file
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_csr_pkg::*;
#(
    parameter bit    MtvecResetBoot  = 1'b1,  // 1: mtvec resets to boot_addr_i
    parameter xlen_t MtvecResetValue = '0     // mtvec's reset value when MtvecResetBoot = 0
) (
    input logic clk_i,
    input logic rst_i,
    input xlen_t boot_addr_i,  // reset address (static while rst_i is high)
    wh_csr_if.csr csr_i,  // access from the MDU port
    wh_hpm_if.csr hpm_o,  // counters in the performance monitor
    wh_ctrl_if.csr ctrl_o,  // state for the other units
    wh_bus_err_if.sink bus_err_i,  // imprecise bus errors from the memory system
    // System inputs
    input logic [3:0] irq_i,  // {m_ext, m_timer, m_soft, s_ext}, not synchronized
    input xlen_t time_i,  // platform time in the core clock domain
    input xlen_t hart_id_i,
    // Commit events
    input logic flush_i,
    input logic trap_i,
    input logic trap_interrupt_i,
    input logic [4:0] trap_cause_i,
    input xlen_t trap_tval_i,
    input xlen_t trap_epc_i,
    input logic mret_i,
    input logic sret_i,
    input logic csr_commit_i,
    input logic fence_i_i,
    input logic sfence_i,
    input logic sfence_use_vaddr_i,
    input xlen_t sfence_vaddr_i,
    input logic sfence_use_asid_i,
    input logic [15:0] sfence_asid_i,
    input logic [2:0] instret_i,
    input logic [2:0] instret_bcast_i,  // the retirements of the commit broadcast (minstret)
    input logic halt_req_i,  // halt request from the debug module (a level)
    input logic reset_halt_i,  // ... it is a halt on reset (dcsr.cause 5)
    input logic debug_entry_i,
    input dbg_cause_e debug_cause_i,
    input logic dret_i,
    // State for the commit decision
    output priv_e priv_o,
    output logic irq_valid_o,  // an enabled interrupt is pending
    output logic [4:0] irq_cause_o,
    output logic wfi_wake_o,  // mip & mie is not zero
    output logic tsr_o,
    output logic tvm_o,
    output logic tw_o,
    output xlen_t trap_vector_o,  // target of the trap request on trap_*_i
    output xlen_t mepc_o,
    output xlen_t sepc_o,
    output logic pend_valid_o,  // a CSR access waits for its commit
    output rob_id_t pend_rob_id_o,
    output logic pend_illegal_o,
    output logic pend_write_o,
    // Debug state for the commit decision
    output logic debug_mode_o,
    output logic halt_req_o,  // a halt request waits for an instruction boundary
    output logic step_one_o,  // single-stepping: at most one instruction retires
    output logic step_done_o,  // the step's instruction retired or trapped
    output logic ebreak_debug_o,  // EBREAK enters debug mode at this privilege
    output dbg_cause_e halt_cause_o,  // dcsr.cause of the latched halt request
    output xlen_t dpc_o,
    // Triggers
    output trig_set_t trig_cfg_o,  // address-match triggers for the units
    input logic icount_taken_i,  // the icount trigger's action is taken
    output logic icount_fire_o,  // the icount trigger fires before the next instruction
    output logic icount_debug_o  // ... with action 1 (enter debug mode)
);

  // ------------------------------------------------------------------------------------
  // State
  // ------------------------------------------------------------------------------------
  priv_e           priv_q;
  xlen_t           mstatus_q;
  xlen_t           mtvec_q;
  // Reset value of mtvec: direct mode (bits 1:0 zero), so a trap taken before firmware sets
  // mtvec lands on the reset address (or the configured vector), not in the debug region.
  xlen_t           mtvec_reset;
  xlen_t           stvec_q;
  xlen_t           mscratch_q;
  xlen_t           sscratch_q;
  xlen_t           mepc_q;
  xlen_t           sepc_q;
  xlen_t           mcause_q;
  xlen_t           scause_q;
  xlen_t           mtval_q;
  xlen_t           stval_q;
  logic     [15:0] medeleg_q;
  logic     [31:0] mcounteren_q;
  logic     [31:0] scounteren_q;
  logic     [31:0] mcountinhibit_q;
  xlen_t           satp_q;
  xlen_t           menvcfg_q;
  xlen_t           senvcfg_q;
  logic     [63:0] mwhctl_q;
  logic     [31:0] dcsr_q;
  xlen_t           dpc_q;
  xlen_t           dscratch0_q;
  xlen_t           dscratch1_q;
  logic            debug_mode_q;

  // ------------------------------------------------------------------------------------
  // Read and legality of the access on csr_i
  // ------------------------------------------------------------------------------------
  xlen_t           rdata;
  xlen_t           rmw_data;
  logic            exists;
  logic            read_only;
  logic            priv_ok;
  logic            counter_ok;
  logic            tvm_block;
  logic            stimecmp_block;

  xlen_t           irq_rdata;
  xlen_t           irq_rmw;
  logic            irq_hit;
  xlen_t           pmp_rdata;
  logic            pmp_hit;
  xlen_t           buserr_rdata;
  logic            buserr_hit;
  xlen_t           trig_rdata;
  logic            trig_hit;
  xlen_t           time_view;
  logic            wr_en;
  irq_vec_t        mideleg;
  logic     [31:0] ovf_visible;  // scountovf bits readable at this privilege

  // Sscofpmf: below M, scountovf shows the OF bits of the counters enabled in mcounteren.
  assign ovf_visible   = (priv_q == PRIV_M) ? '1 : mcounteren_q;

  assign hpm_o.rd_addr = csr_i.addr;

  always_comb begin
    rdata  = '0;
    exists = 1'b1;
    unique case (csr_i.addr)
      CSR_SSTATUS:       rdata = mstatus_q & SstatusRMask;
      CSR_STVEC:         rdata = stvec_q;
      CSR_SCOUNTEREN:    rdata = 64'(scounteren_q);
      CSR_SSCRATCH:      rdata = sscratch_q;
      CSR_SEPC:          rdata = sepc_q;
      CSR_SCAUSE:        rdata = scause_q;
      CSR_STVAL:         rdata = stval_q;
      CSR_SENVCFG:       rdata = senvcfg_q;
      CSR_SATP:          rdata = satp_q;
      CSR_MSTATUS:       rdata = mstatus_q;
      CSR_MISA:          rdata = MisaValue;
      CSR_MEDELEG:       rdata = 64'(medeleg_q);
      CSR_MTVEC:         rdata = mtvec_q;
      CSR_MCOUNTEREN:    rdata = 64'(mcounteren_q);
      CSR_MCOUNTINHIBIT: rdata = 64'(mcountinhibit_q);
      CSR_MSCRATCH:      rdata = mscratch_q;
      CSR_MEPC:          rdata = mepc_q;
      CSR_MCAUSE:        rdata = mcause_q;
      CSR_MTVAL:         rdata = mtval_q;
      CSR_MENVCFG:       rdata = menvcfg_q;
      CSR_SCOUNTOVF:     rdata = 64'(hpm_o.ovf & ovf_visible);
      CSR_DCSR:          rdata = 64'(dcsr_q);
      CSR_DPC:           rdata = dpc_q;
      CSR_DSCRATCH0:     rdata = dscratch0_q;
      CSR_DSCRATCH1:     rdata = dscratch1_q;
      CSR_MWHCTL:        rdata = mwhctl_q;
      CSR_TIME:          rdata = time_view;
      CSR_MVENDORID:     rdata = '0;
      CSR_MARCHID:       rdata = MarchidValue;
      CSR_MIMPID:        rdata = MimpidValue;
      CSR_MHARTID:       rdata = hart_id_i;
      CSR_MCONFIGPTR:    rdata = '0;
      default: begin
        rdata  = irq_rdata | pmp_rdata | buserr_rdata | trig_rdata | hpm_o.rd_data;
        exists = irq_hit || pmp_hit || buserr_hit || trig_hit || hpm_o.rd_hit;
      end
    endcase
    rmw_data = irq_hit ? irq_rmw : rdata;
  end

  // Privilege: address bits [9:8] give the lowest privilege; [11:10] == 3 is read-only.
  // User counters also need the counter-enable bit of every more privileged level.
  always_comb begin
    logic [4:0] cnt;
    cnt        = csr_i.addr[4:0];
    read_only  = (csr_i.addr[11:10] == 2'b11);
    priv_ok    = (2'(priv_q) >= csr_i.addr[9:8]);
    counter_ok = 1'b1;
    if (csr_i.addr[11:5] == CSR_CYCLE[11:5]) begin
      counter_ok = ((priv_q == PRIV_M) || mcounteren_q[cnt]) &&
                   ((priv_q != PRIV_U) || scounteren_q[cnt]);
    end
    tvm_block = (csr_i.addr == CSR_SATP) && (priv_q == PRIV_S) && mstatus_q[MstatusTvm];
    // Sstc: below M, stimecmp needs menvcfg.STCE and mcounteren.TM.
    stimecmp_block = (csr_i.addr == CSR_STIMECMP) && (priv_q != PRIV_M) &&
                     !(menvcfg_q[EnvStce] && mcounteren_q[CounterTm]);
  end

  logic illegal;
  assign illegal = !exists || !priv_ok || !counter_ok || tvm_block || stimecmp_block ||
                   (csr_i.write && read_only) ||
                   ((csr_i.addr inside {CSR_DCSR, CSR_DPC, CSR_DSCRATCH0, CSR_DSCRATCH1}) &&
                    !debug_mode_q);

  assign csr_i.rdata = rdata;
  assign csr_i.illegal = illegal;

  // ------------------------------------------------------------------------------------
  // Pending access, applied at commit
  // ------------------------------------------------------------------------------------
  logic      pend_valid_q;
  rob_id_t   pend_rob_id_q;
  logic      pend_illegal_q;
  logic      pend_write_q;
  csr_addr_t pend_addr_q;
  xlen_t     pend_value_q;
  xlen_t     new_value;

  always_comb begin
    unique case (csr_i.op)
      OP_CSRRS: new_value = rmw_data | csr_i.wdata;
      OP_CSRRC: new_value = rmw_data & ~csr_i.wdata;
      default:  new_value = csr_i.wdata;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      pend_valid_q <= 1'b0;
    end else if (flush_i || csr_commit_i) begin
      pend_valid_q <= 1'b0;
    end else if (csr_i.valid) begin
      pend_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (csr_i.valid) begin
      pend_rob_id_q  <= csr_i.rob_id;
      pend_illegal_q <= illegal;
      pend_write_q   <= csr_i.write;
      pend_addr_q    <= csr_i.addr;
      pend_value_q   <= new_value;
    end
  end

  assign pend_valid_o = pend_valid_q;
  assign pend_rob_id_o = pend_rob_id_q;
  assign pend_illegal_o = pend_illegal_q;
  assign pend_write_o = pend_write_q;

  assign wr_en = csr_commit_i && pend_valid_q && pend_write_q && !pend_illegal_q;

  assign hpm_o.wr_valid = wr_en;
  assign hpm_o.wr_addr = pend_addr_q;
  assign hpm_o.wr_data = pend_value_q;
  assign hpm_o.instret = instret_bcast_i;
  assign hpm_o.priv = priv_q;
  // dcsr.stopcount stops every counter in debug mode, as if mcountinhibit were all ones.
  assign hpm_o.inhibit = mcountinhibit_q | {32{debug_mode_q && dcsr_q[DcsrStopcount]}};

  // ------------------------------------------------------------------------------------
  // Interrupts, PMP, bus-error record
  // ------------------------------------------------------------------------------------
  // No interrupt is taken in debug mode, nor during a single step with dcsr.stepie clear.
  logic      stepping;
  logic      icount_one;  // the icount trigger counts: retire one instruction at most
  logic      irq_wr_q;  // the commit's write to the interrupt registers, one cycle later
  csr_addr_t irq_waddr_q;
  xlen_t     irq_wdata_q;
  logic      irq_masked;
  logic      buserr_pending;
  assign stepping   = dcsr_q[DcsrStep] && !debug_mode_q;
  assign irq_masked = debug_mode_q || (stepping && !dcsr_q[DcsrStepie]);

  // The commit decision reaches the interrupt state only through these flops.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      irq_wr_q <= 1'b0;
    end else begin
      irq_wr_q <= wr_en;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_en) begin
      irq_waddr_q <= pend_addr_q;
      irq_wdata_q <= pend_value_q;
    end
  end

  wh_csr_irq i_irq (
      .clk_i        (clk_i),
      .rst_i        (rst_i),
      .irq_m_ext_i  (irq_i[3]),
      .irq_m_timer_i(irq_i[2]),
      .irq_m_soft_i (irq_i[1]),
      .irq_s_ext_i  (irq_i[0]),
      .time_i       (time_i),
      .stce_i       (menvcfg_q[EnvStce]),
      .lcofi_set_i  (hpm_o.ovf_set),
      .bus_err_i    (buserr_pending),
      .priv_i       (priv_q),
      .mstatus_mie_i(mstatus_q[MstatusMie]),
      .mstatus_sie_i(mstatus_q[MstatusSie]),
      .masked_i     (irq_masked),
      .rd_valid_i   (csr_i.valid),
      .rd_addr_i    (csr_i.addr),
      .rd_data_o    (irq_rdata),
      .rmw_data_o   (irq_rmw),
      .rd_hit_o     (irq_hit),
      .wr_valid_i   (irq_wr_q),
      .wr_addr_i    (irq_waddr_q),
      .wr_data_i    (irq_wdata_q),
      .irq_valid_o  (irq_valid_o),
      .irq_cause_o  (irq_cause_o),
      .wfi_wake_o   (wfi_wake_o),
      .mideleg_o    (mideleg)
  );

  wh_csr_pmp i_pmp (
      .clk_i     (clk_i),
      .rst_i     (rst_i),
      .rd_addr_i (csr_i.addr),
      .rd_data_o (pmp_rdata),
      .rd_hit_o  (pmp_hit),
      .wr_valid_i(wr_en),
      .wr_addr_i (pend_addr_q),
      .wr_data_i (pend_value_q),
      .pmp_cfg_o (ctrl_o.pmp_cfg),
      .pmp_addr_o(ctrl_o.pmp_addr)
  );

  wh_csr_buserr i_buserr (
      .clk_i     (clk_i),
      .rst_i     (rst_i),
      .bus_err_i (bus_err_i),
      .rd_addr_i (csr_i.addr),
      .rd_data_o (buserr_rdata),
      .rd_hit_o  (buserr_hit),
      .wr_valid_i(wr_en),
      .wr_addr_i (pend_addr_q),
      .wr_data_i (pend_value_q),
      .pending_o (buserr_pending)
  );

  // ------------------------------------------------------------------------------------
  // Time CSR view: held in debug mode with dcsr.stoptime
  // ------------------------------------------------------------------------------------
  logic  time_hold;
  xlen_t time_held_q;

  assign time_hold = debug_mode_q && dcsr_q[DcsrStoptime];
  assign time_view = time_hold ? time_held_q : time_i;

  always_ff @(posedge clk_i) begin
    if (!time_hold) begin
      time_held_q <= time_i;
    end
  end

  // ------------------------------------------------------------------------------------
  // Debug mode: halt request, single step
  // ------------------------------------------------------------------------------------
  logic       halt_req_q;
  dbg_cause_e halt_cause_q;
  logic       step_done_q;

  // The debug module holds its request until the hart halts. A request seen outside debug
  // mode is latched until the entry; one seen in the entry cycle or in debug mode is dropped.
  // The request of a halt on reset is seen in the first cycle after reset, long before the
  // first instruction reaches the head, so that instruction does not retire.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      halt_req_q <= 1'b0;
    end else if (debug_entry_i || debug_mode_q) begin
      halt_req_q <= 1'b0;
    end else if (halt_req_i) begin
      halt_req_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (halt_req_i && !halt_req_q) begin
      halt_cause_q <= reset_halt_i ? DBG_CAUSE_RESETHALT : DBG_CAUSE_HALTREQ;
    end
  end

  // The step ends when one instruction retires or a trap is taken; debug mode is entered
  // before the next instruction (the first of the handler after a trap).
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      step_done_q <= 1'b0;
    end else if (debug_entry_i || !stepping) begin
      step_done_q <= 1'b0;
    end else if ((instret_i != '0) || trap_i) begin
      step_done_q <= 1'b1;
    end
  end

  always_comb begin
    unique case (priv_q)
      PRIV_M:  ebreak_debug_o = dcsr_q[DcsrEbreakm];
      PRIV_S:  ebreak_debug_o = dcsr_q[DcsrEbreaks];
      default: ebreak_debug_o = dcsr_q[DcsrEbreaku];
    endcase
  end

  assign debug_mode_o = debug_mode_q;
  assign halt_req_o   = halt_req_q;
  assign step_one_o   = (stepping && !step_done_q) || icount_one;
  assign halt_cause_o = halt_cause_q;
  assign step_done_o  = step_done_q;
  assign dpc_o        = dpc_q;

  // ------------------------------------------------------------------------------------
  // Trap target
  // ------------------------------------------------------------------------------------
  // The interrupt's target depends on registers only (the interrupt to take, its delegation,
  // the vector base), so it is computed beside the commit decision, adder included; the
  // exception's needs the decision's cause but no add. trap_interrupt_i selects at the end.
  logic  trap_to_s;
  logic  irq_to_s;
  logic  exc_to_s;
  xlen_t irq_tvec;
  xlen_t exc_tvec;
  xlen_t irq_vector;

  assign irq_to_s = (priv_q != PRIV_M) && mideleg[irq_cause_o] && (irq_cause_o[4] == 1'b0);
  assign exc_to_s = (priv_q != PRIV_M) && medeleg_q[trap_cause_i[3:0]] && (trap_cause_i[4] == 1'b0);
  assign trap_to_s = trap_interrupt_i ? irq_to_s : exc_to_s;
  assign irq_tvec = irq_to_s ? stvec_q : mtvec_q;
  assign exc_tvec = exc_to_s ? stvec_q : mtvec_q;
  assign irq_vector = (irq_tvec & ~64'd3) + (irq_tvec[0] ? {57'd0, irq_cause_o, 2'b00} : '0);
  assign trap_vector_o = trap_interrupt_i ? irq_vector : (exc_tvec & ~64'd3);

  assign mepc_o = mepc_q;
  assign sepc_o = sepc_q;
  assign priv_o = priv_q;
  assign tsr_o = mstatus_q[MstatusTsr];
  assign tvm_o = mstatus_q[MstatusTvm];
  assign tw_o = mstatus_q[MstatusTw];

  // ------------------------------------------------------------------------------------
  // Trigger module
  // ------------------------------------------------------------------------------------
  wh_csr_trig i_trig (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .rd_addr_i     (csr_i.addr),
      .rd_data_o     (trig_rdata),
      .rd_hit_o      (trig_hit),
      .wr_valid_i    (wr_en),
      .wr_addr_i     (pend_addr_q),
      .wr_data_i     (pend_value_q),
      .priv_i        (priv_q),
      .debug_mode_i  (debug_mode_q),
      .mie_i         (mstatus_q[MstatusMie]),
      .sie_i         (mstatus_q[MstatusSie]),
      .bkpt_deleg_i  (medeleg_q[EXC_BREAKPOINT[3:0]]),
      .instret_i     (instret_i),
      .taken_i       (icount_taken_i),
      .icount_one_o  (icount_one),
      .icount_fire_o (icount_fire_o),
      .icount_debug_o(icount_debug_o),
      .cfg_o         (trig_cfg_o)
  );

  // ------------------------------------------------------------------------------------
  // Updates: trap entry, MRET/SRET, and the pending write at commit (mutually exclusive)
  // ------------------------------------------------------------------------------------
  xlen_t     wv;
  csr_addr_t wa;
  assign wv = pend_value_q;
  assign wa = pend_addr_q;

  assign mtvec_reset = MtvecResetBoot ? {boot_addr_i[XLEN-1:2], 2'b00} :
                                        {MtvecResetValue[XLEN-1:2], 2'b00};
  logic unused_boot_low;  // the reset address is 4-byte aligned (integration guide)
  assign unused_boot_low = ^boot_addr_i[1:0];

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      priv_q          <= PRIV_M;
      mstatus_q       <= MstatusFixed;
      mtvec_q         <= mtvec_reset;
      stvec_q         <= '0;
      mscratch_q      <= '0;
      sscratch_q      <= '0;
      mepc_q          <= '0;
      sepc_q          <= '0;
      mcause_q        <= '0;
      scause_q        <= '0;
      mtval_q         <= '0;
      stval_q         <= '0;
      medeleg_q       <= '0;
      mcounteren_q    <= '0;
      scounteren_q    <= '0;
      mcountinhibit_q <= '0;
      satp_q          <= '0;
      menvcfg_q       <= '0;
      senvcfg_q       <= '0;
      mwhctl_q        <= '0;
      dcsr_q          <= DcsrReset;
      dpc_q           <= '0;
      dscratch0_q     <= '0;
      dscratch1_q     <= '0;
    end else if (debug_entry_i) begin
      dpc_q                           <= trap_epc_i;
      dcsr_q[DcsrCauseHi:DcsrCauseLo] <= debug_cause_i;
      dcsr_q[DcsrPrvHi:DcsrPrvLo]     <= priv_q;
      priv_q                          <= PRIV_M;
    end else if (dret_i) begin
      priv_q <= priv_e'(dcsr_q[DcsrPrvHi:DcsrPrvLo]);
      if (dcsr_q[DcsrPrvHi:DcsrPrvLo] != PRIV_M) begin
        mstatus_q[MstatusMprv] <= 1'b0;
      end
    end else if (trap_i) begin
      if (trap_to_s) begin
        sepc_q                 <= trap_epc_i;
        scause_q               <= {trap_interrupt_i, 58'd0, trap_cause_i};
        stval_q                <= trap_tval_i;
        mstatus_q[MstatusSpie] <= mstatus_q[MstatusSie];
        mstatus_q[MstatusSie]  <= 1'b0;
        mstatus_q[MstatusSpp]  <= priv_q[0];
        priv_q                 <= PRIV_S;
      end else begin
        mepc_q                               <= trap_epc_i;
        mcause_q                             <= {trap_interrupt_i, 58'd0, trap_cause_i};
        mtval_q                              <= trap_tval_i;
        mstatus_q[MstatusMpie]               <= mstatus_q[MstatusMie];
        mstatus_q[MstatusMie]                <= 1'b0;
        mstatus_q[MstatusMppHi:MstatusMppLo] <= priv_q;
        priv_q                               <= PRIV_M;
      end
    end else if (mret_i) begin
      priv_q                               <= priv_e'(mstatus_q[MstatusMppHi:MstatusMppLo]);
      mstatus_q[MstatusMie]                <= mstatus_q[MstatusMpie];
      mstatus_q[MstatusMpie]               <= 1'b1;
      mstatus_q[MstatusMppHi:MstatusMppLo] <= PRIV_U;
      if (mstatus_q[MstatusMppHi:MstatusMppLo] != PRIV_M) begin
        mstatus_q[MstatusMprv] <= 1'b0;
      end
    end else if (sret_i) begin
      priv_q                 <= mstatus_q[MstatusSpp] ? PRIV_S : PRIV_U;
      mstatus_q[MstatusSie]  <= mstatus_q[MstatusSpie];
      mstatus_q[MstatusSpie] <= 1'b1;
      mstatus_q[MstatusSpp]  <= 1'b0;
      mstatus_q[MstatusMprv] <= 1'b0;
    end else if (wr_en) begin
      unique case (wa)
        CSR_SSTATUS: mstatus_q <= mstatus_write(mstatus_q, wv, SstatusWMask);
        CSR_STVEC: stvec_q <= {wv[63:2], 1'b0, wv[0]};
        CSR_SCOUNTEREN: scounteren_q <= wv[31:0];
        CSR_SSCRATCH: sscratch_q <= wv;
        CSR_SEPC: sepc_q <= {wv[63:1], 1'b0};
        CSR_SCAUSE: scause_q <= wv;
        CSR_STVAL: stval_q <= wv;
        CSR_SENVCFG: senvcfg_q <= envcfg_write(senvcfg_q[EnvCbieHi:EnvCbieLo], wv, SenvcfgWMask);
        CSR_SATP: begin
          if (wv[63:60] inside {SatpModeBare, SatpModeSv39}) begin
            satp_q <= wv;
          end
        end
        CSR_MSTATUS: mstatus_q <= mstatus_write(mstatus_q, wv, MstatusWMask);
        CSR_MEDELEG: medeleg_q <= wv[15:0] & MedelegMask;
        CSR_MENVCFG: menvcfg_q <= envcfg_write(menvcfg_q[EnvCbieHi:EnvCbieLo], wv, MenvcfgWMask);
        CSR_MTVEC: mtvec_q <= {wv[63:2], 1'b0, wv[0]};
        CSR_MCOUNTEREN: mcounteren_q <= wv[31:0];
        CSR_MCOUNTINHIBIT: mcountinhibit_q <= wv[31:0] & InhibitMask;
        CSR_MSCRATCH: mscratch_q <= wv;
        CSR_MEPC: mepc_q <= {wv[63:1], 1'b0};
        CSR_MCAUSE: mcause_q <= wv;
        CSR_MTVAL: mtval_q <= wv;
        CSR_DCSR: dcsr_q <= dcsr_write(dcsr_q, wv[31:0]);
        CSR_DPC: dpc_q <= {wv[63:1], 1'b0};
        CSR_DSCRATCH0: dscratch0_q <= wv;
        CSR_DSCRATCH1: dscratch1_q <= wv;
        CSR_MWHCTL: mwhctl_q <= {63'd0, wv[MwhctlGroupingOff]};
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      debug_mode_q <= 1'b0;
    end else if (debug_entry_i) begin
      debug_mode_q <= 1'b1;
    end else if (dret_i) begin
      debug_mode_q <= 1'b0;
    end
  end

  // ------------------------------------------------------------------------------------
  // Outputs to the units
  // ------------------------------------------------------------------------------------
  logic         fence_i_q;
  logic         fence_i_q2;
  logic         sfence_q;
  logic         sfence_use_vaddr_q;
  xlen_t        sfence_vaddr_q;
  logic         sfence_use_asid_q;
  logic  [15:0] sfence_asid_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      fence_i_q  <= 1'b0;
      fence_i_q2 <= 1'b0;
      sfence_q   <= 1'b0;
    end else begin
      fence_i_q  <= fence_i_i;
      fence_i_q2 <= fence_i_q;
      sfence_q   <= sfence_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sfence_i) begin
      sfence_use_vaddr_q <= sfence_use_vaddr_i;
      sfence_vaddr_q     <= sfence_vaddr_i;
      sfence_use_asid_q  <= sfence_use_asid_i;
      sfence_asid_q      <= sfence_asid_i;
    end
  end

  assign ctrl_o.priv = priv_q;
  // dcsr.mprven is 0: mstatus.MPRV does not apply in debug mode.
  assign ctrl_o.ld_st_priv       = (mstatus_q[MstatusMprv] && !debug_mode_q) ?
                                   priv_e'(mstatus_q[12:11]) : priv_q;
  assign ctrl_o.satp = satp_q;
  assign ctrl_o.sum = mstatus_q[MstatusSum];
  assign ctrl_o.mxr = mstatus_q[MstatusMxr];
  assign ctrl_o.grouping_off = mwhctl_q[MwhctlGroupingOff];
  // FENCE.I pulses two cycles after its commit, the cycle after the flush broadcast, so that
  // the instruction cache and the MOP table are invalidated once fetch has stopped (a refill
  // started in the broadcast cycle would otherwise escape the invalidation).
  assign ctrl_o.fence_i = fence_i_q2;
  assign ctrl_o.sfence_vma = sfence_q;
  assign ctrl_o.sfence_use_vaddr = sfence_use_vaddr_q;
  assign ctrl_o.sfence_vaddr = sfence_vaddr_q;
  assign ctrl_o.sfence_use_asid = sfence_use_asid_q;
  assign ctrl_o.sfence_asid = sfence_asid_q;
  assign ctrl_o.menvcfg = menvcfg_q;
  assign ctrl_o.senvcfg = senvcfg_q;

endmodule
