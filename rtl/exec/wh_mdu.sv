// Multiply/divide unit on issue port MDU: register read, EX, the pipelined multiplier, the
// iterative divider, the CSR port and one write-back register shared by all three.
// Latency (operation in RR in cycle R): CSR request in R+1 with its tag broadcast on
// wakeup_o, write-back in R+2; multiply EX1..EX3 in R+1..R+3, write-back in R+4 (the
// scheduler broadcasts its tag); divide captured in R+1, tag broadcast in the cycle X the
// divider's result is accepted, write-back in X+1.
// Handshakes: div_busy_o is high while a divide is in EX or in the divider (the scheduler
// itself blocks divides in the divide's RR cycle), so no second divide is selected then;
// multiplies keep issuing while a divide iterates. The divider's result is accepted only in a
// cycle in which no multiply result enters write-back; while it waits, port_block_o stops all
// selects for the port, so the multiplies in flight drain within the multiplier's depth. A CSR
// operation executes at the ROB head (the scheduler selects it only there), so no older
// operation is in flight; the scheduler keeps it off the write-back cycle of a younger
// multiply, and a finished divide waits for it. Every stage, the multiplier's and the
// divider's included, keeps its operation's branch mask current with resolve_i and drops it
// when kill_i names it by mask; RR uses kill_rr_i/resolve_rr_i, which add the previous
// cycle's broadcast.
module wh_mdu
  import wh_pkg::*;
  import wh_exec_pkg::*;
#(
    parameter int unsigned NumBypass = NumWbSources
) (
    input  logic                      clk_i,
    input  logic                      rst_i,
    // Kill and resolve broadcast of this cycle; for RR, merged with the previous cycle's
    input  kill_t                     kill_i,
    input  br_mask_t                  resolve_i,
    input  kill_t                     kill_rr_i,
    input  br_mask_t                  resolve_rr_i,
    // Issue port, register-read stage
    input  logic                      issue_valid_i,
    input  exec_uop_t                 issue_uop_i,
    output logic                      port_block_o,
    output logic                      div_busy_o,
    // Register-file read ports (rs1, rs2) and write-back bypass sources
    output preg_t     [          1:0] rf_addr_o,
    input  xlen_t     [          1:0] rf_data_i,
    input  bypass_t   [NumBypass-1:0] bypass_i,
    // CSR file request in EX; rdata and illegal return in the same cycle
    output logic                      csr_valid_o,
    output op_e                       csr_op_o,
    output csr_addr_t                 csr_addr_o,
    output xlen_t                     csr_wdata_o,
    output logic                      csr_write_o,
    output rob_id_t                   csr_rob_id_o,
    input  xlen_t                     csr_rdata_i,
    input  logic                      csr_illegal_i,
    // Tag broadcast of divide and CSR results
    output wakeup_t                   wakeup_o,
    // Write-back register: register-file write and bypass source
    output bypass_t                   wb_o,
    output complete_t                 complete_o
);

  localparam int unsigned CsrAddrLsb = 0;
  localparam int unsigned CsrUimmLsb = 12;
  localparam int unsigned UimmWidth = 5;

  // ---------------------------------------------------------------------------------------
  // RR stage
  // ---------------------------------------------------------------------------------------
  logic  rr_live;
  xlen_t rr_rs1;
  xlen_t rr_rs2;

  assign rr_live = issue_valid_i && !op_killed(kill_rr_i, issue_uop_i.br_mask);

  wh_operand_read #(
      .NumBypass(NumBypass)
  ) i_rr_operands (
      .rs1_valid_i(issue_uop_i.rs1_valid),
      .rs1_preg_i (issue_uop_i.rs1_preg),
      .rs2_valid_i(issue_uop_i.rs2_valid),
      .rs2_preg_i (issue_uop_i.rs2_preg),
      .rf_addr_o  (rf_addr_o),
      .rf_data_i  (rf_data_i),
      .bypass_i   (bypass_i),
      .rs1_o      (rr_rs1),
      .rs2_o      (rr_rs2)
  );

  // Fields of the issue port that a multiply, divide or CSR operation does not use.
  logic unused_issue_fields;

  assign unused_issue_fields = ^{issue_uop_i.pc, issue_uop_i.is_rvc, issue_uop_i.mem_size,
                                 issue_uop_i.mem_signed, issue_uop_i.aq, issue_uop_i.rl,
                                 issue_uop_i.src1_pc, issue_uop_i.rs1_from_head,
                                 issue_uop_i.rs2_from_head, issue_uop_i.lq_idx,
                                 issue_uop_i.sq_idx, issue_uop_i.has_ckpt, issue_uop_i.ckpt,
                                 issue_uop_i.br_kind,
                                 issue_uop_i.pred_taken, issue_uop_i.pred_target,
                                 issue_uop_i.ftq_idx};

  // ---------------------------------------------------------------------------------------
  // RR to EX registers
  // ---------------------------------------------------------------------------------------
  // The fields of the operation this unit uses after RR.
  typedef struct packed {
    fu_e         fu;
    op_e         op;
    logic        is_word;
    logic        src2_imm;
    logic [31:0] imm;
    logic        rs1_valid;
    preg_t       rs1_preg;
    logic        rs2_valid;
    preg_t       rs2_preg;
    logic        rd_valid;
    preg_t       rd_preg;
    rob_id_t     rob_id;
    br_mask_t    br_mask;
  } mdu_op_t;

  logic    ex_valid_q;
  mdu_op_t ex_uop_q;
  xlen_t   ex_rs1_q;
  xlen_t   ex_rs2_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ex_valid_q <= 1'b0;
    end else begin
      ex_valid_q <= rr_live;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rr_live) begin
      ex_uop_q.fu        <= issue_uop_i.fu;
      ex_uop_q.op        <= issue_uop_i.op;
      ex_uop_q.is_word   <= issue_uop_i.is_word;
      ex_uop_q.src2_imm  <= issue_uop_i.src2_imm;
      ex_uop_q.imm       <= issue_uop_i.imm;
      ex_uop_q.rs1_valid <= issue_uop_i.rs1_valid;
      ex_uop_q.rs1_preg  <= issue_uop_i.rs1_preg;
      ex_uop_q.rs2_valid <= issue_uop_i.rs2_valid;
      ex_uop_q.rs2_preg  <= issue_uop_i.rs2_preg;
      ex_uop_q.rd_valid  <= issue_uop_i.rd_valid;
      ex_uop_q.rd_preg   <= issue_uop_i.rd_preg;
      ex_uop_q.rob_id    <= issue_uop_i.rob_id;
      ex_uop_q.br_mask   <= br_mask_resolve(issue_uop_i.br_mask, resolve_rr_i);
      ex_rs1_q           <= rr_rs1;
      ex_rs2_q           <= rr_rs2;
    end
  end

  // ---------------------------------------------------------------------------------------
  // EX: second bypass compare, then dispatch to the multiplier, divider or CSR file.
  // ---------------------------------------------------------------------------------------
  logic                     ex_live;
  xlen_t                    ex_rs1;
  xlen_t                    ex_rs2;
  logic                     ex_is_mul;
  logic                     ex_is_div;
  logic                     ex_is_csr;
  logic     [UimmWidth-1:0] ex_uimm;
  br_mask_t                 ex_br_mask_next;

  assign ex_live = ex_valid_q && !op_killed(kill_i, ex_uop_q.br_mask);
  assign ex_br_mask_next = br_mask_resolve(ex_uop_q.br_mask, resolve_i);

  wh_bypass #(
      .NumSrc(NumBypass)
  ) i_ex_byp_rs1 (
      .en_i      (ex_uop_q.rs1_valid),
      .preg_i    (ex_uop_q.rs1_preg),
      .fallback_i(ex_rs1_q),
      .src_i     (bypass_i),
      .data_o    (ex_rs1)
  );

  wh_bypass #(
      .NumSrc(NumBypass)
  ) i_ex_byp_rs2 (
      .en_i      (ex_uop_q.rs2_valid),
      .preg_i    (ex_uop_q.rs2_preg),
      .fallback_i(ex_rs2_q),
      .src_i     (bypass_i),
      .data_o    (ex_rs2)
  );

  assign ex_is_mul = ex_live && (ex_uop_q.fu == FU_MUL);
  assign ex_is_div = ex_live && (ex_uop_q.fu == FU_DIV);
  assign ex_is_csr = ex_live && (ex_uop_q.fu == FU_CSR);

  // ---------------------------------------------------------------------------------------
  // CSR port. Decode packs imm as {15'b0, uimm[4:0], csr[11:0]}; src2_imm marks CSRRWI,
  // CSRRSI and CSRRCI. CSRRS and CSRRC write only when their source is not x0 or zero.
  // ---------------------------------------------------------------------------------------
  assign ex_uimm = ex_uop_q.imm[CsrUimmLsb+:UimmWidth];

  assign csr_valid_o = ex_is_csr;
  assign csr_op_o = ex_uop_q.op;
  assign csr_addr_o = ex_uop_q.imm[CsrAddrLsb+:$bits(csr_addr_t)];
  assign csr_wdata_o = ex_uop_q.src2_imm ? xlen_t'(ex_uimm) : ex_rs1;
  assign csr_write_o  = (ex_uop_q.op == OP_CSRRW) ||
                        (ex_uop_q.src2_imm ? (ex_uimm != '0) : ex_uop_q.rs1_valid);
  assign csr_rob_id_o = ex_uop_q.rob_id;

  // ---------------------------------------------------------------------------------------
  // Multiplier
  // ---------------------------------------------------------------------------------------
  logic     mul_valid;
  rob_id_t  mul_rob_id;
  br_mask_t mul_br_mask;
  logic     mul_rd_valid;
  preg_t    mul_rd_preg;
  xlen_t    mul_result;

  wh_mul i_mul (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .kill_i        (kill_i),
      .resolve_i     (resolve_i),
      .in_valid_i    (ex_is_mul),
      .in_op_i       (ex_uop_q.op),
      .in_is_word_i  (ex_uop_q.is_word),
      .in_a_i        (ex_rs1),
      .in_b_i        (ex_rs2),
      .in_rob_id_i   (ex_uop_q.rob_id),
      .in_br_mask_i  (ex_br_mask_next),
      .in_rd_valid_i (ex_uop_q.rd_valid),
      .in_rd_preg_i  (ex_uop_q.rd_preg),
      .out_valid_o   (mul_valid),
      .out_rob_id_o  (mul_rob_id),
      .out_br_mask_o (mul_br_mask),
      .out_rd_valid_o(mul_rd_valid),
      .out_rd_preg_o (mul_rd_preg),
      .out_result_o  (mul_result)
  );

  // ---------------------------------------------------------------------------------------
  // Divider
  // ---------------------------------------------------------------------------------------
  logic    div_busy;
  logic    div_done_valid;
  logic    div_done_ready;
  logic    div_accept;
  rob_id_t div_rob_id;
  br_mask_t div_br_mask;
  logic    div_rd_valid;
  preg_t   div_rd_preg;
  xlen_t   div_result;

  // The write-back register is free for the divider when no multiply or CSR result enters it.
  assign div_done_ready = !mul_valid && !ex_is_csr;
  assign div_accept     = div_done_valid && div_done_ready;

  wh_div i_div (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .kill_i         (kill_i),
      .resolve_i      (resolve_i),
      .in_valid_i     (ex_is_div),
      .in_op_i        (ex_uop_q.op),
      .in_is_word_i   (ex_uop_q.is_word),
      .in_a_i         (ex_rs1),
      .in_b_i         (ex_rs2),
      .in_rob_id_i    (ex_uop_q.rob_id),
      .in_br_mask_i   (ex_br_mask_next),
      .in_rd_valid_i  (ex_uop_q.rd_valid),
      .in_rd_preg_i   (ex_uop_q.rd_preg),
      .busy_o         (div_busy),
      .done_valid_o   (div_done_valid),
      .done_ready_i   (div_done_ready),
      .done_rob_id_o  (div_rob_id),
      .done_br_mask_o (div_br_mask),
      .done_rd_valid_o(div_rd_valid),
      .done_rd_preg_o (div_rd_preg),
      .done_result_o  (div_result)
  );

  // No second divide while one is in EX or in the divider. Both terms come from registers.
  assign div_busy_o   = (ex_valid_q && (ex_uop_q.fu == FU_DIV)) || div_busy;
  // A finished divide waiting for a multiply result to leave write-back stops the port, so
  // the stream of multiplies cannot hold it back for more than the multiplier's depth.
  assign port_block_o = div_done_valid && !div_done_ready;

  // ---------------------------------------------------------------------------------------
  // Tag broadcast: CSR in EX, divide in its accept cycle (mutually exclusive).
  // ---------------------------------------------------------------------------------------
  always_comb begin
    wakeup_o = '0;
    if (ex_is_csr) begin
      wakeup_o.valid = ex_uop_q.rd_valid;
      wakeup_o.tag   = ex_uop_q.rd_preg;
    end else if (div_accept) begin
      wakeup_o.valid = div_rd_valid;
      wakeup_o.tag   = div_rd_preg;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Write-back register: one source per cycle.
  // ---------------------------------------------------------------------------------------
  logic    wb_load;
  logic    wb_valid_q;
  logic    wb_rd_valid_q;
  preg_t   wb_preg_q;
  rob_id_t wb_rob_id_q;
  br_mask_t wb_br_mask_q;
  xlen_t   wb_data_q;
  logic    wb_illegal_q;
  logic    wb_rd_valid_d;
  preg_t   wb_preg_d;
  rob_id_t wb_rob_id_d;
  br_mask_t wb_br_mask_d;
  xlen_t   wb_data_d;
  logic    wb_illegal_d;
  logic    wb_live;

  assign wb_load = ex_is_csr || mul_valid || div_accept;

  always_comb begin
    wb_rd_valid_d = mul_rd_valid;
    wb_preg_d     = mul_rd_preg;
    wb_rob_id_d   = mul_rob_id;
    wb_br_mask_d  = mul_br_mask;
    wb_data_d     = mul_result;
    wb_illegal_d  = 1'b0;
    if (ex_is_csr) begin
      wb_rd_valid_d = ex_uop_q.rd_valid;
      wb_preg_d     = ex_uop_q.rd_preg;
      wb_rob_id_d   = ex_uop_q.rob_id;
      wb_br_mask_d  = ex_uop_q.br_mask;
      wb_data_d     = csr_rdata_i;
      wb_illegal_d  = csr_illegal_i;
    end else if (div_accept) begin
      wb_rd_valid_d = div_rd_valid;
      wb_preg_d     = div_rd_preg;
      wb_rob_id_d   = div_rob_id;
      wb_br_mask_d  = div_br_mask;
      wb_data_d     = div_result;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= wb_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_load) begin
      wb_rd_valid_q <= wb_rd_valid_d;
      wb_preg_q     <= wb_preg_d;
      wb_rob_id_q   <= wb_rob_id_d;
      wb_br_mask_q  <= br_mask_resolve(wb_br_mask_d, resolve_i);
      wb_data_q     <= wb_data_d;
      wb_illegal_q  <= wb_illegal_d;
    end
  end

  assign wb_live = wb_valid_q && !op_killed(kill_i, wb_br_mask_q);

  assign wb_o.valid = wb_live && wb_rd_valid_q;
  assign wb_o.preg = wb_preg_q;
  assign wb_o.data = wb_data_q;

  // An illegal CSR access completes with the exception; the ROB holds the instruction bits,
  // so tval is zero here.
  always_comb begin
    complete_o           = '0;
    complete_o.valid     = wb_live;
    complete_o.rob_id    = wb_rob_id_q;
    complete_o.exc_valid = wb_illegal_q;
    complete_o.exc_cause = EXC_ILLEGAL_INSTR;
  end

endmodule
