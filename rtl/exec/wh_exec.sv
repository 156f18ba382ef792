// Execute block: physical register file, write-back bypass network, ALU lanes 0 and 1 and the
// branch port (branches, single ALU operations and pairs), each with a waiting station, the
// multiply/divide unit with the CSR port, and the register-read stage of the memory ports.
// Latency (operation selected in S, in RR here in S+1): EX in S+2, write-back in S+3 with
// completion and the register-file write at the end of the cycle; multiply write-back in
// S+5; divide write-back one cycle after its tag broadcast; memory operations leave on agu_o
// in S+1, store tails in S+3 of their pair. The branches resolved in cycle C drive, from
// flops in C+1, br_kill with kill_mask, br_rob_id and br_ckpt, resolve_mask, and the fetch
// redirect. Every stage that holds an operation keeps its branch mask current and kills by
// mask, in the cycle of the broadcast.
// Handshakes: issue_i.div_busy holds divides back while the divider is occupied, and
// issue_i.port_block[3] the whole MDU port while a divide result waits for write-back; [4:5]
// pass the LSU's agu_o.port_block. ldwb_i writes the register file and feeds the bypass in the
// cycle it is valid. sfence_rd_i reads the register file in the cycle it is addressed, on the
// MDU port's two read ports, in a cycle without an MDU operation in register read (the
// SFENCE.VMA that uses it is alone in the machine).
module wh_exec
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_exec_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_i,
    // Issue ports in their register-read stage
          wh_issue_if.exec       issue_i,
    // Memory operations with their operands to the LSU
          wh_agu_if.exec         agu_o,
    // Load results from the LSU (N=2)
          wh_regwrite_if.exec    ldwb_i,
    // Completions of ALU0, ALU1, BRU, MDU (N=4)
          wh_complete_if.source  complete_o,
    // Divider and CSR tag broadcast (N=1)
          wh_wakeup_if.source    wakeup_o,
    // Branch kill and resolve broadcast from the resolutions; flush_all from commit
          wh_flush_if.branch     flush_o,
    // Mispredict redirect to fetch
          wh_redirect_if.source  redirect_o,
    // Predictor training
          wh_bp_update_if.source bp_update_o,
    // CSR file access of port MDU
          wh_csr_if.exec         csr_o,
    // SFENCE.VMA operand reads (N=2) for commit
          wh_prf_read_if.prf     sfence_rd_i,
    // Performance events
          wh_perf_if.source      perf_o
);

  // Issue port numbers.
  localparam int unsigned PortAlu0 = 0;
  localparam int unsigned PortAlu1 = 1;
  localparam int unsigned PortBru = 2;
  localparam int unsigned PortMdu = 3;
  localparam int unsigned PortMem0 = 4;
  localparam int unsigned PortMem1 = 5;

  // Write-back sources, in bypass and register-file write-port order.
  localparam int unsigned WbAlu0 = 0;
  localparam int unsigned WbAlu1 = 1;
  localparam int unsigned WbBru = 2;
  localparam int unsigned WbMdu = 3;
  localparam int unsigned WbLd0 = 4;  // WbLd0 + 1 is the second load port

  // Register-file read ports: two each for ALU0, ALU1, BRU, MDU and MEM0, one for MEM1 (loads
  // have no rs2). The SFENCE.VMA operands are read on the MDU's pair.
  localparam int unsigned RdAlu0 = 0;
  localparam int unsigned RdAlu1 = 2;
  localparam int unsigned RdBru = 4;
  localparam int unsigned RdMdu = 6;
  localparam int unsigned RdMem0 = 8;
  localparam int unsigned RdMem1 = 10;
  localparam int unsigned NumRead = RdMem1 + 1;
  localparam int unsigned NumWrite = NumWbSources;

  // Memory ports compare against the write-back sources and the tail results of ALU0, ALU1
  // and BRU.
  localparam int unsigned NumMemBypass = NumWbSources + 3;

  // Branch resolutions in training priority order.
  localparam int unsigned ResBru = 0;
  localparam int unsigned ResAlu0 = 1;
  localparam int unsigned ResAlu1 = 2;
  localparam int unsigned NumRes = 3;

  if (IssuePorts != 6 || sfence_rd_i.N != 2) begin : gen_param_check
    $error("wh_exec: six issue ports and two SFENCE.VMA read ports are required");
  end

  // ---------------------------------------------------------------------------------------
  // Kills: this cycle's kill and resolve masks (flops of the branch arbiter) and flush_all.
  // The RR stages also apply the previous cycle's broadcast, merged with this one from flops
  // in one OR, for an operation the scheduler selected in the cycle of that broadcast.
  // ---------------------------------------------------------------------------------------
  kill_t kill;
  kill_t kill_prev_q;
  kill_t kill_rr;
  br_mask_t resolve_prev_q;
  br_mask_t resolve_rr;
  logic br_kill;
  rob_id_t br_rob_id;
  ckpt_t br_ckpt;
  br_mask_t kill_mask;
  br_mask_t resolve_mask;

  assign kill.kill_mask = kill_mask;
  assign kill.flush_all = flush_o.flush_all;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      kill_prev_q    <= '0;
      resolve_prev_q <= '0;
    end else begin
      kill_prev_q    <= kill;
      resolve_prev_q <= resolve_mask;
    end
  end

  assign kill_rr.kill_mask = kill.kill_mask | kill_prev_q.kill_mask;
  assign kill_rr.flush_all = kill.flush_all || kill_prev_q.flush_all;
  assign resolve_rr        = resolve_mask | resolve_prev_q;

  // ---------------------------------------------------------------------------------------
  // Register file
  // ---------------------------------------------------------------------------------------
  preg_t [NumRead-1:0] rf_addr;
  xlen_t [NumRead-1:0] rf_data;
  logic [NumWrite-1:0] rf_wr_en;
  preg_t [NumWrite-1:0] rf_wr_addr;
  xlen_t [NumWrite-1:0] rf_wr_data;
  bypass_t [NumWbSources-1:0] wb_src;

  for (genvar w = 0; w < NumWrite; w++) begin : gen_rf_write
    assign rf_wr_en[w]   = wb_src[w].valid;
    assign rf_wr_addr[w] = wb_src[w].preg;
    assign rf_wr_data[w] = wb_src[w].data;
  end

  wh_prf #(
      .NumRead (NumRead),
      .NumWrite(NumWrite)
  ) i_prf (
      .clk_i    (clk_i),
      .rd_addr_i(rf_addr),
      .rd_data_o(rf_data),
      .wr_en_i  (rf_wr_en),
      .wr_addr_i(rf_wr_addr),
      .wr_data_i(rf_wr_data)
  );

  // Load write-back ports act as write-back registers in the cycle they are valid.
  for (genvar l = 0; l < 2; l++) begin : gen_load_wb
    assign wb_src[WbLd0+l].valid = ldwb_i.valid[l];
    assign wb_src[WbLd0+l].preg  = ldwb_i.preg[l];
    assign wb_src[WbLd0+l].data  = ldwb_i.data[l];
  end

  // ---------------------------------------------------------------------------------------
  // ALU lanes and the branch port
  // ---------------------------------------------------------------------------------------
  br_res_t   [NumRes-1:0] br_res;
  bypass_t   [       2:0] tail_fwd;
  logic      [       1:0] st_valid;
  exec_uop_t [       1:0] st_uop;
  exec_uop_t [       1:0] mem_uop;
  xlen_t     [       1:0] st_rs1;
  xlen_t     [       1:0] st_rs2;

  for (genvar k = 0; k < 2; k++) begin : gen_alu_lane
    localparam int unsigned Port = (k == 0) ? PortAlu0 : PortAlu1;
    localparam int unsigned Rd = (k == 0) ? RdAlu0 : RdAlu1;
    localparam int unsigned Wb = (k == 0) ? WbAlu0 : WbAlu1;
    localparam int unsigned Res = (k == 0) ? ResAlu0 : ResAlu1;

    wh_alu_lane #(
        .HasAlu   (1'b1),
        .HasPair  (1'b1),
        .NumBypass(NumWbSources)
    ) i_lane (
        .clk_i          (clk_i),
        .rst_i          (rst_i),
        .kill_i         (kill),
        .resolve_i      (resolve_mask),
        .kill_rr_i      (kill_rr),
        .resolve_rr_i   (resolve_rr),
        .issue_valid_i  (issue_i.valid[Port]),
        .issue_uop_i    (issue_i.uop[Port]),
        .issue_is_pair_i(issue_i.is_pair[k]),
        .issue_tail_i   (issue_i.tail[k]),
        .rf_addr_o      (rf_addr[Rd+:2]),
        .rf_data_i      (rf_data[Rd+:2]),
        .bypass_i       (wb_src),
        .wb_o           (wb_src[Wb]),
        .complete_o     (complete_o.port[Port]),
        .br_res_o       (br_res[Res]),
        .tail_fwd_o     (tail_fwd[k]),
        .st_valid_o     (st_valid[k]),
        .st_uop_o       (st_uop[k]),
        .st_rs1_o       (st_rs1[k]),
        .st_rs2_o       (st_rs2[k])
    );
  end

  logic      unused_bru_st_valid;
  exec_uop_t unused_bru_st_uop;
  xlen_t     unused_bru_st_rs1;
  xlen_t     unused_bru_st_rs2;

  // The BRU port executes branches and, when no branch is ready, single ALU operations and
  // pairs. A pair with a store tail never arrives here (the scheduler steers it to ALU0), so
  // its store outputs stay unused: agu slot 0 takes store tails of ALU0 and ALU1 only.
  wh_alu_lane #(
      .HasAlu   (1'b1),
      .HasPair  (1'b1),
      .NumBypass(NumWbSources)
  ) i_bru_lane (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .kill_i         (kill),
      .resolve_i      (resolve_mask),
      .kill_rr_i      (kill_rr),
      .resolve_rr_i   (resolve_rr),
      .issue_valid_i  (issue_i.valid[PortBru]),
      .issue_uop_i    (issue_i.uop[PortBru]),
      .issue_is_pair_i(issue_i.is_pair[PortBru]),
      .issue_tail_i   (issue_i.tail[PortBru]),
      .rf_addr_o      (rf_addr[RdBru+:2]),
      .rf_data_i      (rf_data[RdBru+:2]),
      .bypass_i       (wb_src),
      .wb_o           (wb_src[WbBru]),
      .complete_o     (complete_o.port[PortBru]),
      .br_res_o       (br_res[ResBru]),
      .tail_fwd_o     (tail_fwd[PortBru]),
      .st_valid_o     (unused_bru_st_valid),
      .st_uop_o       (unused_bru_st_uop),
      .st_rs1_o       (unused_bru_st_rs1),
      .st_rs2_o       (unused_bru_st_rs2)
  );

  // ---------------------------------------------------------------------------------------
  // Multiply/divide unit and CSR port
  // ---------------------------------------------------------------------------------------
  logic mdu_port_block;
  preg_t [1:0] mdu_rf_addr;

  // The SFENCE.VMA at the ROB head is the only instruction in flight (it drains before and
  // after it), so the MDU port has no operation in register read while commit reads its
  // operands.
  assign rf_addr[RdMdu+:2] = issue_i.valid[PortMdu] ? mdu_rf_addr : sfence_rd_i.addr;
  assign sfence_rd_i.data  = rf_data[RdMdu+:2];

  wh_mdu #(
      .NumBypass(NumWbSources)
  ) i_mdu (
      .clk_i        (clk_i),
      .rst_i        (rst_i),
      .kill_i       (kill),
      .resolve_i    (resolve_mask),
      .kill_rr_i    (kill_rr),
      .resolve_rr_i (resolve_rr),
      .issue_valid_i(issue_i.valid[PortMdu]),
      .issue_uop_i  (issue_i.uop[PortMdu]),
      .port_block_o (mdu_port_block),
      .div_busy_o   (issue_i.div_busy),
      .rf_addr_o    (mdu_rf_addr),
      .rf_data_i    (rf_data[RdMdu+:2]),
      .bypass_i     (wb_src),
      .csr_valid_o  (csr_o.valid),
      .csr_op_o     (csr_o.op),
      .csr_addr_o   (csr_o.addr),
      .csr_wdata_o  (csr_o.wdata),
      .csr_write_o  (csr_o.write),
      .csr_rob_id_o (csr_o.rob_id),
      .csr_rdata_i  (csr_o.rdata),
      .csr_illegal_i(csr_o.illegal),
      .wakeup_o     (wakeup_o.bus[0]),
      .wb_o         (wb_src[WbMdu]),
      .complete_o   (complete_o.port[PortMdu])
  );

  assign issue_i.port_block[PortAlu0] = 1'b0;
  assign issue_i.port_block[PortAlu1] = 1'b0;
  assign issue_i.port_block[PortBru]  = 1'b0;
  assign issue_i.port_block[PortMdu]  = mdu_port_block;
  assign issue_i.port_block[PortMem0] = agu_o.port_block[0];
  assign issue_i.port_block[PortMem1] = agu_o.port_block[1];

  // ---------------------------------------------------------------------------------------
  // Memory ports: register read in RR, sent to the LSU in the same cycle. A pair tail's
  // result is still in its lane's EX stage two cycles after the pair's broadcast, so it is
  // forwarded here as well.
  // ---------------------------------------------------------------------------------------
  bypass_t [NumMemBypass-1:0] mem_bypass;
  logic    [             1:0] mem_live;
  xlen_t   [             1:0] mem_rs1;
  xlen_t   [             1:0] mem_rs2;
  xlen_t                      mem1_rf_rs2;
  preg_t                      unused_mem1_rs2_addr;

  assign mem_bypass  = {tail_fwd, wb_src};
  assign mem1_rf_rs2 = '0;

  for (genvar m = 0; m < 2; m++) begin : gen_mem_port
    localparam int unsigned Port = PortMem0 + m;
    assign mem_live[m] = issue_i.valid[Port] && !op_killed(kill_rr, issue_i.uop[Port].br_mask);

    // The LSU receives the mask with this cycle's and the previous cycle's resolves applied.
    always_comb begin
      mem_uop[m]         = issue_i.uop[Port];
      mem_uop[m].br_mask = br_mask_resolve(issue_i.uop[Port].br_mask, resolve_rr);
    end
  end

  wh_operand_read #(
      .NumBypass(NumMemBypass)
  ) i_mem0_operands (
      .rs1_valid_i(issue_i.uop[PortMem0].rs1_valid),
      .rs1_preg_i (issue_i.uop[PortMem0].rs1_preg),
      .rs2_valid_i(issue_i.uop[PortMem0].rs2_valid),
      .rs2_preg_i (issue_i.uop[PortMem0].rs2_preg),
      .rf_addr_o  (rf_addr[RdMem0+:2]),
      .rf_data_i  (rf_data[RdMem0+:2]),
      .bypass_i   (mem_bypass),
      .rs1_o      (mem_rs1[0]),
      .rs2_o      (mem_rs2[0])
  );

  wh_operand_read #(
      .NumBypass(NumMemBypass)
  ) i_mem1_operands (
      .rs1_valid_i(issue_i.uop[PortMem1].rs1_valid),
      .rs1_preg_i (issue_i.uop[PortMem1].rs1_preg),
      .rs2_valid_i(issue_i.uop[PortMem1].rs2_valid),
      .rs2_preg_i (issue_i.uop[PortMem1].rs2_preg),
      .rf_addr_o  ({unused_mem1_rs2_addr, rf_addr[RdMem1]}),
      .rf_data_i  ({mem1_rf_rs2, rf_data[RdMem1]}),
      .bypass_i   (mem_bypass),
      .rs1_o      (mem_rs1[1]),
      .rs2_o      (mem_rs2[1])
  );

  // Slot 0 carries MEM0's operation (with the store parts the scheduler names) or a store
  // tail (address and data together); the scheduler keeps them apart.
  always_comb begin
    agu_o.valid[0]    = mem_live[0] || st_valid[0] || st_valid[1];
    agu_o.uop[0]      = mem_uop[0];
    agu_o.rs1_data[0] = mem_rs1[0];
    agu_o.rs2_data[0] = mem_rs2[0];
    agu_o.st_addr     = issue_i.st_addr;
    agu_o.st_data     = issue_i.st_data;
    for (int unsigned k = 0; k < 2; k++) begin
      if (st_valid[k]) begin
        agu_o.uop[0]      = st_uop[k];
        agu_o.rs1_data[0] = st_rs1[k];
        agu_o.rs2_data[0] = st_rs2[k];
        agu_o.st_addr     = 1'b1;
        agu_o.st_data     = 1'b1;
      end
    end
  end

  assign agu_o.valid[1]    = mem_live[1];
  assign agu_o.uop[1]      = mem_uop[1];
  assign agu_o.rs1_data[1] = mem_rs1[1];
  assign agu_o.rs2_data[1] = mem_rs2[1];

  // ---------------------------------------------------------------------------------------
  // Mispredict arbitration, redirect and predictor update
  // ---------------------------------------------------------------------------------------
  logic [1:0] br_resolved_count;
  logic       br_mispredict;

  wh_branch_arb #(
      .NumRes(NumRes)
  ) i_branch_arb (
      .clk_i              (clk_i),
      .rst_i              (rst_i),
      .flush_all_i        (flush_o.flush_all),
      .res_i              (br_res),
      .br_kill_o          (br_kill),
      .br_rob_id_o        (br_rob_id),
      .br_ckpt_o          (br_ckpt),
      .kill_mask_o        (kill_mask),
      .resolve_mask_o     (resolve_mask),
      .redirect_valid_o   (redirect_o.valid),
      .redirect_pc_o      (redirect_o.pc),
      .redirect_ftq_idx_o (redirect_o.ftq_idx),
      .redirect_taken_o   (redirect_o.taken),
      .redirect_kind_o    (redirect_o.kind),
      .update_valid_o     (bp_update_o.valid),
      .update_pc_o        (bp_update_o.pc),
      .update_ftq_idx_o   (bp_update_o.ftq_idx),
      .update_kind_o      (bp_update_o.kind),
      .update_taken_o     (bp_update_o.taken),
      .update_target_o    (bp_update_o.target),
      .update_mispredict_o(bp_update_o.mispredict),
      .resolved_count_o   (br_resolved_count),
      .mispredict_o       (br_mispredict)
  );

  assign flush_o.br_kill   = br_kill;
  assign flush_o.br_rob_id = br_rob_id;
  assign flush_o.br_ckpt   = br_ckpt;
  assign flush_o.kill_mask    = kill_mask;
  assign flush_o.resolve_mask = resolve_mask;

  // ---------------------------------------------------------------------------------------
  // Performance events
  // ---------------------------------------------------------------------------------------
  always_comb begin
    perf_o.inc                   = '0;
    perf_o.inc[EV_BR_RESOLVED]   = 3'(br_resolved_count);
    perf_o.inc[EV_BR_MISPREDICT] = 3'(br_mispredict);
  end

endmodule
