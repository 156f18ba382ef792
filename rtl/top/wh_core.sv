// Whistler-CPU core top level: an out-of-order RV64IMAC hart with macro-op scheduling.
//
// Instantiates every unit and connects them by name through the interfaces of
// rtl/interfaces/. The configuration (vision-host or bringup-min) is chosen by the file list,
// which selects wh_cfg_pkg::Cfg; this module checks it, and the memory map MemMap (regions
// and their attributes; integration guide, "Memory map"), at elaboration.
// Clocks: clk_i runs the core (400 MHz); sys_clk_i runs the AXI port (250 MHz). Two units
// cross between them, both through the common cells' asynchronous FIFOs: the bus interface
// unit (every AXI channel) and wh_csr_time (the platform time).
// Resets: rst_i and sys_rst_i are active high and may be asynchronous: each passes through a
// wh_rst_sync of its domain (asynchronous assertion, synchronous release) before any use.
// Interrupt lines may be asynchronous (synchronized in the CSR file); time_i is in the
// sys_clk_i domain and crosses into the core clock domain in wh_csr_time.
// The AXI port is the only path to memory outside the debug memory region, which the debug
// module serves inside the IP. The commit trace is registered in the ROB, the instruction
// trace ingress port (wh_etrace) one cycle later.
// Debug: the JTAG transport (DmiPort = 0, tck domain, crossed into clk_i in wh_dtm) or the
// flat DMI ports (DmiPort = 1) reach the debug module. The hart's reset (rst or ndmreset: all
// units but the debug unit) and ndmreset_o are registers, one clk_i cycle after their source.
module wh_core
  import wh_pkg::*;
  import wh_cfg_pkg::*;
#(
    parameter bit              DmiPort         = 1'b0,           // 0: JTAG transport, 1: flat DMI
    parameter logic     [31:0] JtagIdcode      = 32'h0000_0001,  // IEEE 1149.1 IDCODE
    // Physical memory map: regions with their attributes, and the debug region's base
    parameter mem_map_t        MemMap          = DefaultMemMap,
    // Reset value of mtvec: boot_addr_i (MtvecResetBoot = 1) or MtvecResetValue
    parameter bit              MtvecResetBoot  = 1'b1,
    parameter logic     [63:0] MtvecResetValue = 64'h0,
    // AxPROT[1] of every AXI access: 0 secure, 1 non-secure
    parameter bit              AxiNonSecure    = 1'b0
) (
    // Core clock domain
    input  logic                            clk_i,
    input  logic                            rst_i,
    // AXI system clock domain
    input  logic                            sys_clk_i,
    input  logic                            sys_rst_i,
    // Hart configuration, static after reset
    input  logic [              63:0]       hart_id_i,
    input  logic [              63:0]       boot_addr_i,
    // Interrupt lines (level, any clock) and platform time (sys_clk_i domain)
    input  logic                            irq_m_ext_i,
    input  logic                            irq_m_timer_i,
    input  logic                            irq_m_soft_i,
    input  logic                            irq_s_ext_i,
    input  logic [              63:0]       time_i,
    // Debug transport: JTAG (its own clock domain; used when DmiPort = 0)
    input  logic                            jtag_tck_i,
    input  logic                            jtag_tms_i,
    input  logic                            jtag_tdi_i,
    input  logic                            jtag_trst_ni,           // asynchronous
    output logic                            jtag_tdo_o,             // falling edge
    output logic                            jtag_tdo_oe_o,          // Shift-xR
    // Debug transport: flat DMI (core clock domain; used when DmiPort = 1)
    input  logic                            dmi_req_valid_i,
    output logic                            dmi_req_ready_o,
    input  logic [               6:0]       dmi_req_addr_i,
    input  logic [              31:0]       dmi_req_data_i,
    input  logic [               1:0]       dmi_req_op_i,
    output logic                            dmi_resp_valid_o,
    input  logic                            dmi_resp_ready_i,
    output logic [              31:0]       dmi_resp_data_o,
    output logic [               1:0]       dmi_resp_op_o,
    // Debug module: ndmreset for the rest of the SoC (core clock domain, active high)
    output logic                            ndmreset_o,
    // Debug and power status
    output logic                            halted_o,
    output logic                            wfi_o,
    // AXI4 master: write address channel (sys_clk_i domain)
    output logic                            axi_aw_valid_o,
    input  logic                            axi_aw_ready_i,
    output logic [    AxiIdWidth-1:0]       axi_aw_id_o,
    output logic [    PAddrWidth-1:0]       axi_aw_addr_o,
    output logic [               7:0]       axi_aw_len_o,
    output logic [               2:0]       axi_aw_size_o,
    output logic [               1:0]       axi_aw_burst_o,
    output logic                            axi_aw_lock_o,
    output logic [               3:0]       axi_aw_cache_o,
    output logic [               2:0]       axi_aw_prot_o,
    // AXI4 master: write data channel
    output logic                            axi_w_valid_o,
    input  logic                            axi_w_ready_i,
    output logic [  AxiDataWidth-1:0]       axi_w_data_o,
    output logic [AxiDataWidth/8-1:0]       axi_w_strb_o,
    output logic                            axi_w_last_o,
    // AXI4 master: write response channel
    input  logic                            axi_b_valid_i,
    output logic                            axi_b_ready_o,
    input  logic [    AxiIdWidth-1:0]       axi_b_id_i,
    input  logic [               1:0]       axi_b_resp_i,
    // AXI4 master: read address channel
    output logic                            axi_ar_valid_o,
    input  logic                            axi_ar_ready_i,
    output logic [    AxiIdWidth-1:0]       axi_ar_id_o,
    output logic [    PAddrWidth-1:0]       axi_ar_addr_o,
    output logic [               7:0]       axi_ar_len_o,
    output logic [               2:0]       axi_ar_size_o,
    output logic [               1:0]       axi_ar_burst_o,
    output logic                            axi_ar_lock_o,
    output logic [               3:0]       axi_ar_cache_o,
    output logic [               2:0]       axi_ar_prot_o,
    // AXI4 master: read data channel
    input  logic                            axi_r_valid_i,
    output logic                            axi_r_ready_o,
    input  logic [    AxiIdWidth-1:0]       axi_r_id_i,
    input  logic [  AxiDataWidth-1:0]       axi_r_data_i,
    input  logic [               1:0]       axi_r_resp_i,
    input  logic                            axi_r_last_i,
    // Commit trace, per retirement group (core clock domain, registered)
    output logic                            trace_valid_o,
    output logic [               2:0]       trace_iretire_o,
    output logic                            trace_trap_o,
    output logic                            trace_interrupt_o,
    output logic [               4:0]       trace_cause_o,
    output logic [              63:0]       trace_tval_o,
    output logic [              63:0]       trace_trap_pc_o,
    output logic [               1:0]       trace_priv_o,
    // Commit trace, per retired instruction (slots contiguous from 0, in program order)
    output logic [   CommitWidth-1:0]       trace_slot_valid_o,
    output logic [   CommitWidth-1:0][63:0] trace_slot_pc_o,
    output logic [   CommitWidth-1:0][31:0] trace_slot_instr_o,
    output logic [   CommitWidth-1:0]       trace_slot_rvc_o,
    output logic [   CommitWidth-1:0][ 3:0] trace_slot_itype_o,
    output logic [   CommitWidth-1:0]       trace_slot_rd_valid_o,
    output logic [   CommitWidth-1:0][ 4:0] trace_slot_rd_o,
    // Commit trace, the memory write of the group's store
    output logic                            trace_mem_valid_o,
    output logic [               1:0]       trace_mem_slot_o,
    output logic [              63:0]       trace_mem_addr_o,
    output logic [              63:0]       trace_mem_data_o,
    output logic [               1:0]       trace_mem_size_o,
    // Instruction trace ingress port of "Efficient Trace for RISC-V" (multiple retirement:
    // CommitWidth blocks a cycle, block 0 the oldest; registered, three cycles after the
    // commit decision; widths of wh_etrace_pkg)
    output logic [   CommitWidth-1:0][ 3:0] etrace_itype_o,
    output logic [   CommitWidth-1:0][ 3:0] etrace_iretire_o,
    output logic [   CommitWidth-1:0]       etrace_ilastsize_o,
    output logic [   CommitWidth-1:0][63:0] etrace_iaddr_o,
    output logic [               4:0]       etrace_cause_o,
    output logic [              63:0]       etrace_tval_o,
    output logic [               2:0]       etrace_priv_o,
    output logic [              15:0]       etrace_context_o
);

  // ---------------------------------------------------------------------------------------
  // Elaboration-time checks of the selected configuration
  // ---------------------------------------------------------------------------------------
  if (FetchWidth != DecodeWidth) begin : gen_chk_width
    $error("wh_core: FetchWidth must equal DecodeWidth");
  end
  if (CommitWidth < 2 || CommitWidth > 4) begin : gen_chk_commit
    $error("wh_core: CommitWidth must be 2..4 (trace_iretire_o is 3 bits)");
  end
  if (PhysRegs < 32 + 2 * DecodeWidth) begin : gen_chk_pregs
    $error("wh_core: PhysRegs leaves fewer free registers than two rename groups");
  end
  if ((FtqEntries & (FtqEntries - 1)) != 0 || (BranchCkpts & (BranchCkpts - 1)) != 0)
  begin : gen_chk_pow2
    $error("wh_core: FtqEntries and BranchCkpts must be powers of two");
  end
  if ((DcacheBytes / DcacheWays) > 4096) begin : gen_chk_caches
    $error("wh_core: a data-cache way must not exceed the 4 KiB page (untranslated index)");
  end
  if (DcacheMshrs > 8 || DcacheMshrs < 1) begin : gen_chk_mshr
    $error("wh_core: DcacheMshrs must be 1..8 (one AXI read ID each at most)");
  end
  if (IqEntries < DecodeWidth || LqEntries < 2 || SqEntries < 2) begin : gen_chk_queues
    $error("wh_core: queue sizes below the dispatch width");
  end
  if (!map_sizes_ok(MemMap.region)) begin : gen_chk_map_size
    $error("wh_core: MemMap: every region's size must be a power of two of at least 4 KiB");
  end
  if (!map_aligned_ok(MemMap)) begin : gen_chk_map_align
    $error("wh_core: MemMap: every region's base must be a multiple of its size");
  end
  if (!map_disjoint_ok(MemMap.region)) begin : gen_chk_map_overlap
    $error("wh_core: MemMap: regions must not overlap");
  end
  // The debug module's ROM and the debug entry addresses are built for wh_cfg_pkg's DebugBase.
  if (MemMap.debug_base != DebugBase) begin : gen_chk_map_debug
    $error("wh_core: MemMap: the debug region's base must be wh_cfg_pkg::DebugBase");
  end

  // ---------------------------------------------------------------------------------------
  // Interfaces between the units
  // ---------------------------------------------------------------------------------------
  // Front end
  wh_fetch_if fetch_decode ();
  wh_icache_if fetch_icache ();
  wh_tlb_if itlb ();
  wh_decode_if decode_rename ();
  wh_redirect_if br_redirect ();
  wh_redirect_if dec_redirect ();
  wh_redirect_if commit_redirect ();
  wh_bp_update_if bp_update ();
  wh_mop_lookup_if mop_lookup ();
  // Rename and dispatch
  wh_rob_alloc_if rob_alloc ();
  wh_dispatch_if dispatch ();
  wh_lsq_alloc_if lsq_alloc ();
  // Scheduler, execute, memory pipes
  wh_issue_if issue ();
  wh_wakeup_if #(.N(4)) sched_wakeup ();
  wh_wakeup_if #(.N(1)) exec_wakeup ();
  wh_wakeup_if #(.N(2)) lsu_wakeup ();
  wh_spec_wakeup_if #(.N(2)) lsu_spec_wakeup ();
  wh_agu_if agu ();
  wh_regwrite_if #(.N(2)) load_writeback ();
  wh_complete_if #(.N(4)) exec_complete ();
  wh_complete_if #(.N(3)) lsu_complete ();
  // Kills, commit, machine state
  wh_flush_if flush ();
  wh_commit_if commit ();
  wh_csr_if csr ();
  wh_ctrl_if ctrl ();
  wh_hpm_if hpm ();
  wh_sys_if sys ();
  wh_dbg_if dbg ();
  trig_set_t trig_cfg;  // load/store address triggers, ROB to LSU
  wh_trace_if trace ();
  wh_prf_read_if #(.N(2)) sfence_prf_read ();  // SFENCE.VMA operands, ROB to execute
  wh_store_info_if store_info ();
  // Memory system
  wh_tlb_if dtlb0 ();
  wh_tlb_if dtlb1 ();
  wh_dc_load_if dc_load0 ();
  wh_dc_load_if dc_load1 ();
  wh_dc_load_if dc_ptw ();
  wh_dc_store_if dc_store ();
  wh_pte_update_if pte_update ();
  wh_dc_clean_if dc_clean ();
  wh_mem_if icache_mem ();
  wh_mem_if dcache_mem ();
  wh_mem_if icache_biu ();  // instruction cache port after the debug-region router
  wh_mem_if dcache_biu ();  // data cache port after the debug-region router

  wh_mem_if dbg_sba ();  // debug module system bus access
  wh_bus_err_if dcache_bus_err ();  // data cache to bus interface (merged there with its own)
  wh_bus_err_if bus_err ();  // bus interface to the CSR file (bus-error record)
  // Performance events, one vector per unit
  wh_perf_if fetch_perf ();
  wh_perf_if icache_perf ();
  wh_perf_if decode_perf ();
  wh_perf_if rename_perf ();
  wh_perf_if sched_perf ();
  wh_perf_if exec_perf ();
  wh_perf_if lsu_perf ();
  wh_perf_if dcache_perf ();
  wh_perf_if mmu_perf ();
  wh_perf_if rob_perf ();
  wh_perf_if biu_perf ();
  wh_perf_if topdown_perf ();
  localparam int unsigned NumPerfSources = 12;  // the vectors above, summed by the monitor

  // ---------------------------------------------------------------------------------------
  // Resets and platform time
  // ---------------------------------------------------------------------------------------
  logic rst;  // rst_i synchronized to clk_i
  logic sys_rst;  // sys_rst_i synchronized to sys_clk_i
  logic hart_rst;  // rst or the debug module's ndmreset, registered: every unit but debug
  logic ndmreset;  // the debug module's ndmreset, decoded from its registers
  logic ndmreset_q;  // ndmreset, registered: ndmreset_o

  wh_rst_sync u_rst_sync (
      .clk_i      (clk_i),
      .rst_async_i(rst_i),
      .rst_o      (rst)
  );

  wh_rst_sync u_sys_rst_sync (
      .clk_i      (sys_clk_i),
      .rst_async_i(sys_rst_i),
      .rst_o      (sys_rst)
  );

  // Both levels leave the core clock domain (hart_rst through the bus interface's FIFO reset
  // into sys_clk_i, ndmreset_o to the SoC), so each is a register: ndmreset is decoded from
  // the debug module's counter and can pulse low between edges while it counts down. The
  // hart's reset follows rst and ndmreset one cycle later, in step with ndmreset_o.
  always_ff @(posedge clk_i) begin
    if (rst) begin
      hart_rst   <= 1'b1;
      ndmreset_q <= 1'b0;
    end else begin
      hart_rst   <= ndmreset;
      ndmreset_q <= ndmreset;
    end
  end

  wh_csr_time u_time (
      .clk_i    (clk_i),
      .rst_i    (rst),
      .time_o   (sys.time_value),
      .sys_clk_i(sys_clk_i),
      .sys_rst_i(sys_rst),
      .time_i   (time_i)
  );

  // ---------------------------------------------------------------------------------------
  // Front end: fetch with branch prediction, instruction cache, decode
  // ---------------------------------------------------------------------------------------
  wh_fetch u_fetch (
      .clk_i            (clk_i),
      .rst_i            (hart_rst),
      .boot_addr_i      (boot_addr_i),
      .fetch_o          (fetch_decode),
      .icache_o         (fetch_icache),
      .itlb_o           (itlb),
      .br_redirect_i    (br_redirect),
      .dec_redirect_i   (dec_redirect),
      .commit_redirect_i(commit_redirect),
      .bp_update_i      (bp_update),
      .commit_i         (commit),
      .mop_o            (mop_lookup),
      .perf_o           (fetch_perf)
  );

  wh_icache u_icache (
      .clk_i  (clk_i),
      .rst_i  (hart_rst),
      .fetch_i(fetch_icache),
      .mem_o  (icache_mem),
      .ctrl_i (ctrl),
      .perf_o (icache_perf)
  );

  wh_decode u_decode (
      .clk_i       (clk_i),
      .rst_i       (hart_rst),
      .fetch_i     (fetch_decode),
      .decode_o    (decode_rename),
      .redirect_o  (dec_redirect),
      .flush_i     (flush),
      .mop_lookup_i(mop_lookup),
      .ctrl_i      (ctrl),
      .perf_o      (decode_perf)
  );

  // ---------------------------------------------------------------------------------------
  // Rename with macro-op formation; scheduler; execute
  // ---------------------------------------------------------------------------------------
  wh_rename u_rename (
      .clk_i         (clk_i),
      .rst_i         (hart_rst),
      .decode_i      (decode_rename),
      .rob_o         (rob_alloc),
      .iq_o          (dispatch),
      .lsq_o         (lsq_alloc),
      .commit_i      (commit),
      .flush_i       (flush),
      .sched_wakeup_i(sched_wakeup),
      .exec_wakeup_i (exec_wakeup),
      .lsu_wakeup_i  (lsu_wakeup),
      .perf_o        (rename_perf)
  );

  wh_sched u_sched (
      .clk_i        (clk_i),
      .rst_i        (hart_rst),
      .dispatch_i   (dispatch),
      .issue_o      (issue),
      .wakeup_o     (sched_wakeup),
      .exec_wakeup_i(exec_wakeup),
      .lsu_wakeup_i (lsu_wakeup),
      .spec_wakeup_i(lsu_spec_wakeup),
      .commit_i     (commit),
      .flush_i      (flush),
      .perf_o       (sched_perf)
  );

  wh_exec u_exec (
      .clk_i      (clk_i),
      .rst_i      (hart_rst),
      .issue_i    (issue),
      .agu_o      (agu),
      .ldwb_i     (load_writeback),
      .complete_o (exec_complete),
      .wakeup_o   (exec_wakeup),
      .flush_o    (flush),
      .redirect_o (br_redirect),
      .bp_update_o(bp_update),
      .csr_o      (csr),
      .sfence_rd_i(sfence_prf_read),
      .perf_o     (exec_perf)
  );

  // ---------------------------------------------------------------------------------------
  // Memory: load-store unit, MMU, data cache, bus interface
  // ---------------------------------------------------------------------------------------
  wh_lsu #(
      .MemMap(MemMap)
  ) u_lsu (
      .clk_i        (clk_i),
      .rst_i        (hart_rst),
      .alloc_i      (lsq_alloc),
      .agu_i        (agu),
      .ldwb_o       (load_writeback),
      .wakeup_o     (lsu_wakeup),
      .spec_wakeup_o(lsu_spec_wakeup),
      .complete_o   (lsu_complete),
      .commit_i     (commit),
      .flush_i      (flush),
      .dtlb0_o      (dtlb0),
      .dtlb1_o      (dtlb1),
      .dc_ld0_o     (dc_load0),
      .dc_ld1_o     (dc_load1),
      .dc_st_o      (dc_store),
      .store_info_o (store_info),
      .ctrl_i       (ctrl),
      .trig_i       (trig_cfg),
      .perf_o       (lsu_perf)
  );

  wh_mmu #(
      .MemMap(MemMap)
  ) u_mmu (
      .clk_i       (clk_i),
      .rst_i       (hart_rst),
      .debug_mode_i(sys.halted),
      .itlb_i      (itlb),
      .dtlb0_i     (dtlb0),
      .dtlb1_i     (dtlb1),
      .ptw_o       (dc_ptw),
      .pte_upd_o   (pte_update),
      .ctrl_i      (ctrl),
      .perf_o      (mmu_perf)
  );

  wh_dcache #(
      .MemMap(MemMap)
  ) u_dcache (
      .clk_i    (clk_i),
      .rst_i    (hart_rst),
      .ld0_i    (dc_load0),
      .ld1_i    (dc_load1),
      .ptw_i    (dc_ptw),
      .st_i     (dc_store),
      .pte_upd_i(pte_update),
      .clean_o  (dc_clean),
      .mem_o    (dcache_mem),
      .bus_err_o(dcache_bus_err),
      .ctrl_i   (ctrl),
      .perf_o   (dcache_perf)
  );

  wh_biu #(
      .ProtNonSecure(AxiNonSecure)
  ) u_biu (
      .clk_i         (clk_i),
      .rst_i         (hart_rst),
      .sys_clk_i     (sys_clk_i),
      .sys_rst_i     (sys_rst),
      .icache_i      (icache_biu),
      .dcache_i      (dcache_biu),
      .debug_i       (dbg_sba),
      .dcache_err_i  (dcache_bus_err),
      .bus_err_o     (bus_err),
      .perf_o        (biu_perf),
      .axi_aw_valid_o(axi_aw_valid_o),
      .axi_aw_ready_i(axi_aw_ready_i),
      .axi_aw_id_o   (axi_aw_id_o),
      .axi_aw_addr_o (axi_aw_addr_o),
      .axi_aw_len_o  (axi_aw_len_o),
      .axi_aw_size_o (axi_aw_size_o),
      .axi_aw_burst_o(axi_aw_burst_o),
      .axi_aw_lock_o (axi_aw_lock_o),
      .axi_aw_cache_o(axi_aw_cache_o),
      .axi_aw_prot_o (axi_aw_prot_o),
      .axi_w_valid_o (axi_w_valid_o),
      .axi_w_ready_i (axi_w_ready_i),
      .axi_w_data_o  (axi_w_data_o),
      .axi_w_strb_o  (axi_w_strb_o),
      .axi_w_last_o  (axi_w_last_o),
      .axi_b_valid_i (axi_b_valid_i),
      .axi_b_ready_o (axi_b_ready_o),
      .axi_b_id_i    (axi_b_id_i),
      .axi_b_resp_i  (axi_b_resp_i),
      .axi_ar_valid_o(axi_ar_valid_o),
      .axi_ar_ready_i(axi_ar_ready_i),
      .axi_ar_id_o   (axi_ar_id_o),
      .axi_ar_addr_o (axi_ar_addr_o),
      .axi_ar_len_o  (axi_ar_len_o),
      .axi_ar_size_o (axi_ar_size_o),
      .axi_ar_burst_o(axi_ar_burst_o),
      .axi_ar_lock_o (axi_ar_lock_o),
      .axi_ar_cache_o(axi_ar_cache_o),
      .axi_ar_prot_o (axi_ar_prot_o),
      .axi_r_valid_i (axi_r_valid_i),
      .axi_r_ready_o (axi_r_ready_o),
      .axi_r_id_i    (axi_r_id_i),
      .axi_r_data_i  (axi_r_data_i),
      .axi_r_resp_i  (axi_r_resp_i),
      .axi_r_last_i  (axi_r_last_i)
  );

  // ---------------------------------------------------------------------------------------
  // Debug unit: transport, debug module, debug-region routers in front of the BIU
  // ---------------------------------------------------------------------------------------
  wh_dbg #(
      .DmiPort   (DmiPort),
      .JtagIdcode(JtagIdcode)
  ) u_dbg (
      .clk_i           (clk_i),
      .rst_i           (rst),
      .jtag_tck_i      (jtag_tck_i),
      .jtag_tms_i      (jtag_tms_i),
      .jtag_tdi_i      (jtag_tdi_i),
      .jtag_trst_ni    (jtag_trst_ni),
      .jtag_tdo_o      (jtag_tdo_o),
      .jtag_tdo_oe_o   (jtag_tdo_oe_o),
      .dmi_req_valid_i (dmi_req_valid_i),
      .dmi_req_ready_o (dmi_req_ready_o),
      .dmi_req_addr_i  (dmi_req_addr_i),
      .dmi_req_data_i  (dmi_req_data_i),
      .dmi_req_op_i    (dmi_req_op_i),
      .dmi_resp_valid_o(dmi_resp_valid_o),
      .dmi_resp_ready_i(dmi_resp_ready_i),
      .dmi_resp_data_o (dmi_resp_data_o),
      .dmi_resp_op_o   (dmi_resp_op_o),
      .dbg_o           (dbg),
      .ndmreset_o      (ndmreset),
      .icache_i        (icache_mem),
      .dcache_i        (dcache_mem),
      .icache_o        (icache_biu),
      .dcache_o        (dcache_biu),
      .sba_o           (dbg_sba)
  );

  assign dbg.hart_in_reset = hart_rst;

  assign ndmreset_o        = ndmreset_q;

  // ---------------------------------------------------------------------------------------
  // ROB, commit, CSRs and traps; performance monitor
  // ---------------------------------------------------------------------------------------
  wh_rob #(
      .MtvecResetBoot (MtvecResetBoot),
      .MtvecResetValue(MtvecResetValue)
  ) u_rob (
      .clk_i          (clk_i),
      .rst_i          (hart_rst),
      .alloc_i        (rob_alloc),
      .exec_complete_i(exec_complete),
      .lsu_complete_i (lsu_complete),
      .commit_o       (commit),
      .flush_o        (flush),
      .redirect_o     (commit_redirect),
      .br_redirect_i  (br_redirect),
      .csr_i          (csr),
      .ctrl_o         (ctrl),
      .hpm_o          (hpm),
      .sys_i          (sys),
      .trace_o        (trace),
      .prf_o          (sfence_prf_read),
      .store_i        (store_info),
      .clean_i        (dc_clean),
      .bus_err_i      (bus_err),
      .perf_o         (rob_perf),
      .dbg_i          (dbg),
      .trig_o         (trig_cfg)
  );

  // Top-down slot accounting from the signals between decode, rename, the ROB and the LSU.
  wh_topdown u_topdown (
      .clk_i         (clk_i),
      .rst_i         (hart_rst),
      .decode_valid_i(decode_rename.valid[0]),
      .decode_ready_i(decode_rename.ready),
      .dispatch_i    (rob_alloc.valid),
      .br_kill_i     (flush.br_kill),
      .flush_all_i   (flush.flush_all),
      .head_valid_i  (commit.head_valid),
      .head_mem_i    (commit.is_load[0] || commit.is_store[0]),
      .head_retire_i (commit.valid[0]),
      .lsq_stall_i   (rename_perf.inc[EV_LSQ_FULL] != '0),
      .perf_o        (topdown_perf)
  );

  // Each event has one owning unit, which sums its own sources; the monitor registers every
  // unit's vector at its input and adds them event by event.
  wh_hpm #(
      .NumSources(NumPerfSources)
  ) u_hpm (
      .clk_i(clk_i),
      .rst_i(hart_rst),
      .csr_i(hpm),
      .events_i({
        fetch_perf.inc,
        icache_perf.inc,
        decode_perf.inc,
        rename_perf.inc,
        sched_perf.inc,
        exec_perf.inc,
        lsu_perf.inc,
        dcache_perf.inc,
        mmu_perf.inc,
        rob_perf.inc,
        biu_perf.inc,
        topdown_perf.inc
      })
  );

  // ---------------------------------------------------------------------------------------
  // Flat ports to and from the system interface and the trace
  // ---------------------------------------------------------------------------------------
  assign sys.irq_m_ext         = irq_m_ext_i;
  assign sys.irq_m_timer       = irq_m_timer_i;
  assign sys.irq_m_soft        = irq_m_soft_i;
  assign sys.irq_s_ext         = irq_s_ext_i;
  assign sys.hart_id           = hart_id_i;
  assign sys.boot_addr         = boot_addr_i;
  assign halted_o              = sys.halted;
  assign wfi_o                 = sys.wfi_sleep;

  assign trace_valid_o         = trace.valid;
  assign trace_iretire_o       = trace.iretire;
  assign trace_trap_o          = trace.trap;
  assign trace_interrupt_o     = trace.interrupt;
  assign trace_cause_o         = trace.cause;
  assign trace_tval_o          = trace.tval;
  assign trace_trap_pc_o       = trace.trap_pc;
  assign trace_priv_o          = trace.priv;
  assign trace_slot_valid_o    = trace.slot_valid;
  assign trace_slot_pc_o       = trace.slot_pc;
  assign trace_slot_instr_o    = trace.slot_instr;
  assign trace_slot_rvc_o      = trace.slot_rvc;
  assign trace_slot_itype_o    = trace.slot_itype;
  assign trace_slot_rd_valid_o = trace.slot_rd_valid;
  assign trace_slot_rd_o       = trace.slot_rd;
  assign trace_mem_valid_o     = trace.mem_valid;
  assign trace_mem_slot_o      = trace.mem_slot;
  assign trace_mem_addr_o      = trace.mem_addr;
  assign trace_mem_data_o      = trace.mem_data;
  assign trace_mem_size_o      = trace.mem_size;

  // Instruction trace ingress port, built from the commit trace register.
  wh_etrace u_etrace (
      .clk_i       (clk_i),
      .rst_i       (hart_rst),
      .trace_i     (trace),
      .asid_i      (ctrl.satp[wh_etrace_pkg::SatpAsidLsb+:wh_etrace_pkg::ContextWidth]),
      .debug_mode_i(sys.halted),
      .itype_o     (etrace_itype_o),
      .iretire_o   (etrace_iretire_o),
      .ilastsize_o (etrace_ilastsize_o),
      .iaddr_o     (etrace_iaddr_o),
      .cause_o     (etrace_cause_o),
      .tval_o      (etrace_tval_o),
      .priv_o      (etrace_priv_o),
      .context_o   (etrace_context_o)
  );

endmodule
