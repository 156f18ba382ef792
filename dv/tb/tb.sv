// Top-level bench: wh_core as `dut` with its flat ports, the 400 MHz core clock and the
// 250 MHz AXI clock, both resets held for ResetCycles core cycles, and the test class.
// At the end it reads the core's counters by hierarchical name (dut.u_hpm.mcycle and
// dut.u_hpm.minstret, register plus pending increment; with minstret and three event
// increments for the E-Trace checker, the merged event vector for the counter check and the
// destination values of the bound wh_rd_value_mon, the slot counts of the bound
// wh_topdown_mon and the CSR file's synchronized interrupt lines: the bench's only
// hierarchical references)
// and prints the one RESULT line. Plusargs:
// those of wh_test, plus +config=<name> for the RESULT line. With
// +reset_at=<cycle> both resets are asserted again once, in the middle of AXI traffic, and
// the test restarts the program. With +boot_addr_low=<n> (0 to 3) the core's boot_addr_i
// carries n in bits 1:0, which the core ignores: the model still starts at the aligned
// address. The core's AxiNonSecure is the define WH_AXI_NONSECURE (0 by default), which the
// AXI checker expects in AxPROT[1]. The JTAG pins are driven by the test's debug agent or,
// with +jtag_port=<n>, by a debugger through the remote_bitbang server; the flat DMI port is
// unused (the core is built with DmiPort = 0). The debug module's ndmreset_o resets the
// bench's side of the SoC (see wh_test) and hides the trace while it is high.
`timescale 1ps / 1ps
`ifndef WH_AXI_NONSECURE
`define WH_AXI_NONSECURE 0
`endif
module tb;
  import wh_model_pkg::*;
  import wh_dv_pkg::*;
  import wh_cfg_pkg::*;

  localparam int unsigned CoreHalfPeriodPs = 1250;  // 400 MHz
  localparam int unsigned SysHalfPeriodPs = 2000;  // 250 MHz
  localparam int unsigned ResetCycles = 20;
  localparam int unsigned ResetWaitCycles = 10000;
  localparam bit AxiNonSecure = 1'(`WH_AXI_NONSECURE);

  logic clk = 1'b0;
  logic sys_clk = 1'b0;
  logic rst = 1'b0;
  logic sys_rst = 1'b0;
  logic [63:0] boot_addr = '0;

  // Power-on reset: both resets rise 1 ps into the run, before the first clock edge, so the
  // reset synchronizers' asynchronous set sees an edge (a level that is high from time zero
  // has no event to trigger it in simulation).
  initial begin : power_on_reset
    #1;
    rst = 1'b1;
    sys_rst = 1'b1;
  end

  // A reset synchronizer whose asynchronous input is a combination that is already high at
  // time zero from random initial state (the JTAG transport's, from trst_n, the core's
  // synchronized reset and a tck-domain flop) sees no edge, so its output is set only at the
  // first edge of its clock, as the cell's level-sensitive set does in silicon at once. The
  // assertions are therefore off during the power-on reset (the JTAG agent clocks tck with
  // trst_n low through it, so every domain has seen its reset by its end) and on from its
  // release for the rest of the run, the later resets of a run included.
  initial begin : assertions_after_power_on
    $assertoff;
    wait (rst === 1'b1);
    wait (rst === 1'b0);
    $asserton;
  end

  always #(CoreHalfPeriodPs) clk = ~clk;
  always #(SysHalfPeriodPs) sys_clk = ~sys_clk;

  wh_tb_axi_if axi (.clk(sys_clk));
  wh_tb_irq_if irq (.clk(clk));
  wh_tb_trace_if trace (.clk(clk));
  wh_tb_jtag_if jtag (.clk(clk));
  wh_tb_etrace_if etrace (.clk(clk));
  wh_tb_perf_if perf (.clk(clk));

  // The commit monitor ignores the trace while the core is in reset (registers without a
  // reset hold random values in a run from random initial state).
  assign trace.rst = rst || (jtag.ndmreset === 1'b1);
  assign jtag.rst = rst;
  // The AXI fabric's reset: the system reset, or the core's ndmreset_o (which the integration
  // guide wires to the resets of the rest of the SoC, the fabric included).
  assign axi.rst = sys_rst || (jtag.ndmreset === 1'b1);
  // The E-Trace checker's counter values: minstret and three event increments, by
  // hierarchical name like the end-of-run counter reads.
  assign etrace.rst = trace.rst;
  // Destination values of the retiring instructions: the core's trace carries none; the
  // monitor bound into the core (wh_rd_value_mon) reads its copy of the register file.
  assign trace.slot_rd_data = dut.u_rd_value_mon.rd_data_q;
  assign etrace.minstret = dut.u_hpm.minstret;
  // The event increments of each cycle: the units' vectors at the monitor's input, summed by
  // the monitor's bound checker.
  assign etrace.ev_instret = dut.u_hpm.i_wh_hpm_chk.events_now[wh_pkg::EV_INSTRET];
  assign etrace.ev_exception = dut.u_hpm.i_wh_hpm_chk.events_now[wh_pkg::EV_EXCEPTION];
  assign etrace.ev_interrupt = dut.u_hpm.i_wh_hpm_chk.events_now[wh_pkg::EV_INTERRUPT];
  // The counter check's event increments, likewise.
  assign perf.rst = trace.rst;
  assign perf.inc = dut.u_hpm.i_wh_hpm_chk.events_now;
  // The interrupt lines as the CSR file sees them (after its synchronizer) and its read strobe:
  // the model gives a CSR read the levels the core's read had.
  assign irq.csr_lines = dut.u_rob.i_csr.i_irq.lines;
  assign irq.csr_read = dut.u_rob.i_csr.i_irq.rd_valid_i;
  // The bench's own top-down slot classification (wh_topdown_mon, bound into the core).
  assign perf.td_expect = dut.u_topdown_mon.slots_q;

  // AXI4 handshake and stability rules at the core's master port.
  wh_tb_axi_chk #(.NonSecure(AxiNonSecure)) u_axi_chk (.axi(axi));

  // The core's memory map on this platform (wh_platform): the shipped default plus the high
  // ROM window above 4 GiB as an executable device region.
  localparam mem_map_t BenchMemMap = '{
      region: '{
          NoRegion,
          '{
              valid: 1'b1,
              base: 40'h01_0000_0000,
              size: 40'h00_0001_0000,
              cacheable: 1'b0,
              executable: 1'b1
          },
          DefaultMemMap.region[1],
          DefaultMemMap.region[0]
      },
      debug_base: DefaultMemMap.debug_base
  };

  wh_core #(
      .MemMap      (BenchMemMap),
      .AxiNonSecure(AxiNonSecure)
  ) dut (
      .clk_i                (clk),
      .rst_i                (rst),
      .sys_clk_i            (sys_clk),
      .sys_rst_i            (sys_rst),
      .hart_id_i            (64'h0),
      .boot_addr_i          (boot_addr),
      .irq_m_ext_i          (irq.m_ext),
      .irq_m_timer_i        (irq.m_timer),
      .irq_m_soft_i         (irq.m_soft),
      .irq_s_ext_i          (irq.s_ext),
      .time_i               (irq.mtime),
      .jtag_tck_i           (jtag.tck),
      .jtag_tms_i           (jtag.tms),
      .jtag_tdi_i           (jtag.tdi),
      .jtag_trst_ni         (jtag.trst_n),
      .jtag_tdo_o           (jtag.tdo),
      .jtag_tdo_oe_o        (jtag.tdo_oe),
      .dmi_req_valid_i      (1'b0),
      .dmi_req_ready_o      (),
      .dmi_req_addr_i       (7'h0),
      .dmi_req_data_i       (32'h0),
      .dmi_req_op_i         (2'b00),
      .dmi_resp_valid_o     (),
      .dmi_resp_ready_i     (1'b1),
      .dmi_resp_data_o      (),
      .dmi_resp_op_o        (),
      .ndmreset_o           (jtag.ndmreset),
      .halted_o             (jtag.halted),
      .wfi_o                (irq.wfi),
      .axi_aw_valid_o       (axi.aw_valid),
      .axi_aw_ready_i       (axi.aw_ready),
      .axi_aw_id_o          (axi.aw_id),
      .axi_aw_addr_o        (axi.aw_addr),
      .axi_aw_len_o         (axi.aw_len),
      .axi_aw_size_o        (axi.aw_size),
      .axi_aw_burst_o       (axi.aw_burst),
      .axi_aw_lock_o        (axi.aw_lock),
      .axi_aw_cache_o       (axi.aw_cache),
      .axi_aw_prot_o        (axi.aw_prot),
      .axi_w_valid_o        (axi.w_valid),
      .axi_w_ready_i        (axi.w_ready),
      .axi_w_data_o         (axi.w_data),
      .axi_w_strb_o         (axi.w_strb),
      .axi_w_last_o         (axi.w_last),
      .axi_b_valid_i        (axi.b_valid),
      .axi_b_ready_o        (axi.b_ready),
      .axi_b_id_i           (axi.b_id),
      .axi_b_resp_i         (axi.b_resp),
      .axi_ar_valid_o       (axi.ar_valid),
      .axi_ar_ready_i       (axi.ar_ready),
      .axi_ar_id_o          (axi.ar_id),
      .axi_ar_addr_o        (axi.ar_addr),
      .axi_ar_len_o         (axi.ar_len),
      .axi_ar_size_o        (axi.ar_size),
      .axi_ar_burst_o       (axi.ar_burst),
      .axi_ar_lock_o        (axi.ar_lock),
      .axi_ar_cache_o       (axi.ar_cache),
      .axi_ar_prot_o        (axi.ar_prot),
      .axi_r_valid_i        (axi.r_valid),
      .axi_r_ready_o        (axi.r_ready),
      .axi_r_id_i           (axi.r_id),
      .axi_r_data_i         (axi.r_data),
      .axi_r_resp_i         (axi.r_resp),
      .axi_r_last_i         (axi.r_last),
      .trace_valid_o        (trace.valid),
      .trace_iretire_o      (trace.iretire),
      .trace_trap_o         (trace.trap),
      .trace_interrupt_o    (trace.interrupt),
      .trace_cause_o        (trace.cause),
      .trace_tval_o         (trace.tval),
      .trace_trap_pc_o      (trace.trap_pc),
      .trace_priv_o         (trace.priv),
      .trace_slot_valid_o   (trace.slot_valid),
      .trace_slot_pc_o      (trace.slot_pc),
      .trace_slot_instr_o   (trace.slot_instr),
      .trace_slot_rvc_o     (trace.slot_rvc),
      .trace_slot_itype_o   (trace.slot_itype),
      .trace_slot_rd_valid_o(trace.slot_rd_valid),
      .trace_slot_rd_o      (trace.slot_rd),
      .trace_mem_valid_o    (trace.mem_valid),
      .trace_mem_slot_o     (trace.mem_slot),
      .trace_mem_addr_o     (trace.mem_addr),
      .trace_mem_data_o     (trace.mem_data),
      .trace_mem_size_o     (trace.mem_size),
      .etrace_itype_o       (etrace.itype),
      .etrace_iretire_o     (etrace.iretire),
      .etrace_ilastsize_o   (etrace.ilastsize),
      .etrace_iaddr_o       (etrace.iaddr),
      .etrace_cause_o       (etrace.cause),
      .etrace_tval_o        (etrace.tval),
      .etrace_priv_o        (etrace.priv),
      .etrace_context_o     (etrace.context_id)
  );

  task automatic finish_run(wh_test test, string config_name, real t_start);
    longint unsigned mcycle;
    longint unsigned minstret;
    real wall;
    real ipc;
    real speed;
    // The counters are read between clock edges: at the edge that ends the run, the read would
    // race their registers' update, and mcycle and minstret could be taken on either side.
    @(negedge clk);
    mcycle = dut.u_hpm.mcycle;
    minstret = dut.u_hpm.minstret;
    wall = wh_wall_seconds() - t_start;
    ipc = (mcycle == 0) ? 0.0 : real'(minstret) / real'(mcycle);
    speed = (wall <= 0.0) ? 0.0 : real'(test.mon.cycles) / wall;
    if (test.prog.perf_addr != 0) begin
      $display("PERF %s %s", test.elf_path, wh_perf_report::format(test.model_mem,
                                                                   test.prog.perf_addr));
    end
    $display("RESULT %s %s config=%s grouping=%s cycles=%0d instret=%0d ipc=%.3f sim_speed=%0d %s",
             test.pass ? "pass" : "fail", test.elf_path, config_name, test.grouping, mcycle,
             minstret, ipc, longint'(speed), test.reason);
  endtask

  // The test's per-cycle work runs in these static processes (function calls at the clock
  // edges), which cost the simulator far less than class processes waking every cycle.
  wh_test test;
  bit run_ended = 1'b0;

  always @(posedge clk) begin
    if (test != null && test.started && test.tick_core()) run_ended = 1'b1;
  end

  always @(negedge clk) begin
    if (test != null && test.started) test.tick_core_fall();
  end

  always @(posedge sys_clk) begin
    if (test != null && test.started) test.tick_sys();
  end

  always @(negedge sys_clk) begin
    if (test != null && test.started) test.tick_sys_fall();
  end

  initial begin : main
    static string config_name = "vision-host";
    static real   t_start = wh_wall_seconds();
    static bit    [1:0] boot_addr_low = '0;
    test = new(axi, irq, trace, jtag);
    test.etrace_vif = etrace;
    test.perf_vif = perf;
    void'($value$plusargs("config=%s", config_name));
    if (!test.configure()) begin
      $display("RESULT fail %s config=%s grouping=%s cycles=0 instret=0 ipc=0.000 sim_speed=0 %s",
               test.elf_path, config_name, test.grouping, test.reason);
      $fatal(1);
    end
    boot_addr = test.prog.boot_addr;
    if ($value$plusargs("boot_addr_low=%d", boot_addr_low)) boot_addr[1:0] = boot_addr_low;
    fork
      begin
        repeat (ResetCycles) @(posedge clk);
        rst <= 1'b0;
        sys_rst <= 1'b0;
        if (test.reset_at != 0) begin
          repeat (test.reset_at) @(posedge clk);
          test.wait_axi_busy(ResetWaitCycles);
          $display("RESET %0t asserted, AXI busy %0d", $time, test.axi.busy());
          rst <= 1'b1;
          sys_rst <= 1'b1;
          // Let the last records before the reset reach the scoreboard.
          repeat (2) @(posedge clk);
          test.restart();
          repeat (ResetCycles) @(posedge clk);
          rst <= 1'b0;
          sys_rst <= 1'b0;
        end
      end
    join_none
    test.start();
    wait (run_ended);
    test.finish();
    finish_run(test, config_name, t_start);
    if (!test.pass) $fatal(1);
    $finish;
  end
endmodule
