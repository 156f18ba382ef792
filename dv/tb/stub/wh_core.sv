// Stand-in for wh_core used to develop the bench before the RTL runs: the same flat ports.
// It steps its own copy of the reference model over the same program and drives the commit
// trace with groups of 0..CommitWidth retirements, and it exercises the AXI slave agent with
// line reads of the program (data checked against its own image) and writes of a scratch
// area read back later. It never enters the product file lists.
module wh_core
  import wh_pkg::*;
  import wh_cfg_pkg::*;
(
    // Core clock domain
    input  logic                            clk_i,
    input  logic                            rst_i,
    // AXI system clock domain
    input  logic                            sys_clk_i,
    input  logic                            sys_rst_i,
    // Hart configuration, static after reset
    input  logic [              63:0]       hart_id_i,
    input  logic [              63:0]       boot_addr_i,
    // Interrupt lines (level, core clock domain) and platform time
    input  logic                            irq_m_ext_i,
    input  logic                            irq_m_timer_i,
    input  logic                            irq_m_soft_i,
    input  logic                            irq_s_ext_i,
    input  logic                            irq_s_timer_i,
    input  logic                            irq_s_soft_i,
    input  logic [              63:0]       time_i,
    // Debug request and status
    input  logic                            debug_req_i,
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
    output logic [   CommitWidth-1:0][63:0] trace_slot_rd_data_o,
    // Commit trace, the memory write of the group's store
    output logic                            trace_mem_valid_o,
    output logic [               1:0]       trace_mem_slot_o,
    output logic [              63:0]       trace_mem_addr_o,
    output logic [              63:0]       trace_mem_data_o,
    output logic [               1:0]       trace_mem_size_o
);

  wh_stub_hpm u_hpm (
      .clk_i   (clk_i),
      .rst_i   (rst_i),
      .instret_i(trace_iretire_o)
  );

  assign halted_o = 1'b0;
  assign wfi_o = 1'b0;
  assign axi_aw_lock_o = 1'b0;
  assign axi_aw_cache_o = 4'b0011;
  assign axi_aw_prot_o = 3'b000;
  assign axi_ar_lock_o = 1'b0;
  assign axi_ar_cache_o = 4'b0011;
  assign axi_ar_prot_o = 3'b000;
  assign axi_aw_len_o = 8'd3;
  assign axi_aw_size_o = 3'd4;
  assign axi_aw_burst_o = 2'b01;
  assign axi_ar_len_o = 8'd3;
  assign axi_ar_size_o = 3'd4;
  assign axi_ar_burst_o = 2'b01;
  assign axi_r_ready_o = 1'b1;
  assign axi_b_ready_o = 1'b1;

  wh_stub_axi u_axi (
      .sys_clk_i     (sys_clk_i),
      .sys_rst_i     (sys_rst_i),
      .axi_aw_valid_o(axi_aw_valid_o),
      .axi_aw_ready_i(axi_aw_ready_i),
      .axi_aw_id_o   (axi_aw_id_o),
      .axi_aw_addr_o (axi_aw_addr_o),
      .axi_w_valid_o (axi_w_valid_o),
      .axi_w_ready_i (axi_w_ready_i),
      .axi_w_data_o  (axi_w_data_o),
      .axi_w_strb_o  (axi_w_strb_o),
      .axi_w_last_o  (axi_w_last_o),
      .axi_b_valid_i (axi_b_valid_i),
      .axi_ar_valid_o(axi_ar_valid_o),
      .axi_ar_ready_i(axi_ar_ready_i),
      .axi_ar_id_o   (axi_ar_id_o),
      .axi_ar_addr_o (axi_ar_addr_o),
      .axi_r_valid_i (axi_r_valid_i),
      .axi_r_id_i    (axi_r_id_i),
      .axi_r_data_i  (axi_r_data_i),
      .axi_r_last_i  (axi_r_last_i)
  );

  wh_stub_trace u_trace (
      .clk_i                (clk_i),
      .rst_i                (rst_i),
      .trace_valid_o        (trace_valid_o),
      .trace_iretire_o      (trace_iretire_o),
      .trace_trap_o         (trace_trap_o),
      .trace_interrupt_o    (trace_interrupt_o),
      .trace_cause_o        (trace_cause_o),
      .trace_tval_o         (trace_tval_o),
      .trace_trap_pc_o      (trace_trap_pc_o),
      .trace_priv_o         (trace_priv_o),
      .trace_slot_valid_o   (trace_slot_valid_o),
      .trace_slot_pc_o      (trace_slot_pc_o),
      .trace_slot_instr_o   (trace_slot_instr_o),
      .trace_slot_rvc_o     (trace_slot_rvc_o),
      .trace_slot_itype_o   (trace_slot_itype_o),
      .trace_slot_rd_valid_o(trace_slot_rd_valid_o),
      .trace_slot_rd_o      (trace_slot_rd_o),
      .trace_slot_rd_data_o (trace_slot_rd_data_o),
      .trace_mem_valid_o    (trace_mem_valid_o),
      .trace_mem_slot_o     (trace_mem_slot_o),
      .trace_mem_addr_o     (trace_mem_addr_o),
      .trace_mem_data_o     (trace_mem_data_o),
      .trace_mem_size_o     (trace_mem_size_o)
  );
endmodule
