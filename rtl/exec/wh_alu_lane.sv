// Integer execution lane: register read, EX and write-back of one issue port. ALU0, ALU1 and
// port BRU use it with the ALU and the waiting station (BRU never receives a store tail).
// Latency: an operation in RR in cycle R executes in R+1 and is in write-back in R+2, where it
// completes and writes the register file at the end of the cycle. A pair's head follows that
// timing; its tail waits in the waiting station in R, reads its external operands in R+1 on
// this lane's read ports (the scheduler leaves the lane empty in that cycle), executes in R+2
// with the head's result forwarded from this lane's write-back register, and writes back in
// R+3 ("Macro-op Scheduling and Execution", section 8.2.8).
// Handshakes: none; the scheduler guarantees the free RR slot for the tail. A store tail
// leaves on st_*_o in its EX cycle (the scheduler keeps MEM0 free then) and does not complete
// here. Every stage keeps its operation's branch mask current with resolve_i and drops the
// operation when kill_i names it by mask, in the cycle of the broadcast. RR and the
// waiting-station load use kill_rr_i/resolve_rr_i, which add the previous cycle's broadcast,
// so an operation selected in the cycle of a kill or resolve is right whether or not the
// scheduler's grant register applied it.
module wh_alu_lane
  import wh_pkg::*;
  import wh_exec_pkg::*;
#(
    parameter bit          HasAlu    = 1'b1,         // ALU operations; without it only branches
    parameter bit          HasPair   = 1'b1,         // waiting station for pair tails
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
    input  logic                      issue_is_pair_i,
    input  exec_uop_t                 issue_tail_i,
    // Register-file read ports (rs1, rs2) and write-back bypass sources
    output preg_t     [          1:0] rf_addr_o,
    input  xlen_t     [          1:0] rf_data_i,
    input  bypass_t   [NumBypass-1:0] bypass_i,
    // Write-back register: register-file write and bypass source
    output bypass_t                   wb_o,
    output complete_t                 complete_o,
    // Branch resolution in EX
    output br_res_t                   br_res_o,
    // EX result of a pair tail, for the memory ports' register-read stage
    output bypass_t                   tail_fwd_o,
    // Store tail to agu slot 0, in its EX cycle
    output logic                      st_valid_o,
    output exec_uop_t                 st_uop_o,
    output xlen_t                     st_rs1_o,
    output xlen_t                     st_rs2_o
);

  localparam int unsigned RvcBytes = 2;
  localparam int unsigned RviBytes = 4;

  // ---------------------------------------------------------------------------------------
  // Waiting station: holds a pair's tail during the head's RR cycle.
  // ---------------------------------------------------------------------------------------
  logic      ws_valid_q;
  exec_uop_t ws_uop_q;

  // ---------------------------------------------------------------------------------------
  // RR stage
  // ---------------------------------------------------------------------------------------
  logic      rr_from_ws;
  logic      rr_valid;
  exec_uop_t rr_uop;
  exec_uop_t rr_uop_next;  // with the branch mask as EX stores it
  logic      rr_live;
  logic      rr_is_tail;
  xlen_t     rr_rs1;
  xlen_t     rr_rs2;
  logic      rr_a_is_pc;
  logic      rr_b_is_imm;
  xlen_t     rr_imm;
  xlen_t     rr_pc_imm;
  xlen_t     rr_fall_through;

  // ---------------------------------------------------------------------------------------
  // EX stage
  // ---------------------------------------------------------------------------------------
  logic      ex_valid_d;
  logic      ex_valid_q;
  exec_uop_t ex_uop_q;
  logic      ex_is_tail_q;
  xlen_t     ex_a_q;
  xlen_t     ex_b_q;
  logic      ex_a_is_reg_q;  // operand A comes from rs1: compare it in EX
  logic      ex_b_is_reg_q;
  logic      ex_a_from_head_q;  // operand A is the head's result (tail only)
  logic      ex_b_from_head_q;
  xlen_t     ex_pc_imm_q;
  xlen_t     ex_fall_through_q;
  logic      ex_pc_imm_is_pred_q;
  xlen_t     ex_jalr_pred_rs1_q;
  logic      ex_live;
  xlen_t     ex_a_byp;
  xlen_t     ex_b_byp;
  xlen_t     ex_a;
  xlen_t     ex_b;
  xlen_t     ex_alu_result;
  xlen_t     ex_result;
  logic      ex_is_branch;
  logic      ex_is_store;
  logic      ex_taken;
  xlen_t     ex_target;
  xlen_t     ex_next_pc;
  logic      ex_mispredict;
  br_kind_e  ex_kind;

  // ---------------------------------------------------------------------------------------
  // WB stage
  // ---------------------------------------------------------------------------------------
  logic      wb_valid_d;
  logic      wb_valid_q;
  logic      wb_rd_valid_q;
  preg_t     wb_preg_q;
  rob_id_t   wb_rob_id_q;
  br_mask_t  wb_br_mask_q;
  xlen_t     wb_data_q;
  logic      wb_live;

  // ---------------------------------------------------------------------------------------
  // Waiting station control
  // ---------------------------------------------------------------------------------------
  if (HasPair) begin : gen_ws
    logic      ws_load;
    exec_uop_t ws_uop_d;

    assign ws_load = issue_valid_i && issue_is_pair_i && !op_killed(
        kill_rr_i, issue_tail_i.br_mask
    );

    always_comb begin
      ws_uop_d         = issue_tail_i;
      ws_uop_d.br_mask = br_mask_resolve(issue_tail_i.br_mask, resolve_rr_i);
    end

    always_ff @(posedge clk_i) begin
      if (rst_i) begin
        ws_valid_q <= 1'b0;
      end else begin
        ws_valid_q <= ws_load;
      end
    end

    always_ff @(posedge clk_i) begin
      if (ws_load) begin
        ws_uop_q <= ws_uop_d;
      end
    end
  end else begin : gen_no_ws
    // Without a waiting station the pair inputs are ignored.
    logic unused_pair_inputs;

    assign unused_pair_inputs = issue_is_pair_i ^ (^issue_tail_i);
    assign ws_valid_q         = 1'b0;
    assign ws_uop_q           = '0;
  end

  // ---------------------------------------------------------------------------------------
  // RR: the tail in the waiting station takes the read ports in the cycle after its pair.
  // ---------------------------------------------------------------------------------------
  assign rr_from_ws = ws_valid_q;
  assign rr_valid = rr_from_ws || issue_valid_i;
  assign rr_uop = rr_from_ws ? ws_uop_q : issue_uop_i;
  assign rr_is_tail = rr_from_ws;
  assign rr_live = rr_valid && !op_killed(kill_rr_i, rr_uop.br_mask);

  always_comb begin
    rr_uop_next         = rr_uop;
    rr_uop_next.br_mask = br_mask_resolve(rr_uop.br_mask, resolve_rr_i);
  end

  wh_operand_read #(
      .NumBypass(NumBypass)
  ) i_rr_operands (
      .rs1_valid_i(rr_uop.rs1_valid),
      .rs1_preg_i (rr_uop.rs1_preg),
      .rs2_valid_i(rr_uop.rs2_valid),
      .rs2_preg_i (rr_uop.rs2_preg),
      .rf_addr_o  (rf_addr_o),
      .rf_data_i  (rf_data_i),
      .bypass_i   (bypass_i),
      .rs1_o      (rr_rs1),
      .rs2_o      (rr_rs2)
  );

  // Operand selection applies to ALU operations only; branches and stores use the registers.
  assign rr_a_is_pc      = (rr_uop.fu == FU_ALU) && rr_uop.src1_pc;
  assign rr_b_is_imm     = (rr_uop.fu == FU_ALU) && (rr_uop.src2_imm || (rr_uop.op == OP_LUI));
  assign rr_imm          = sext32(rr_uop.imm);

  // PC-relative values: AUIPC result, branch and JAL target, fall-through and link.
  assign rr_pc_imm       = rr_uop.pc + rr_imm;
  assign rr_fall_through = rr_uop.pc + (rr_uop.is_rvc ? xlen_t'(RvcBytes) : xlen_t'(RviBytes));

  // ---------------------------------------------------------------------------------------
  // RR to EX registers
  // ---------------------------------------------------------------------------------------
  assign ex_valid_d      = rr_live;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ex_valid_q <= 1'b0;
    end else begin
      ex_valid_q <= ex_valid_d;
    end
  end

  // Operands and PC-relative values as they enter EX. An operand taken from the head is not
  // compared in EX: the local forward is its only source.
  xlen_t rr_a;
  xlen_t rr_b;
  logic  rr_a_is_reg;
  logic  rr_b_is_reg;
  logic  rr_a_from_head;
  logic  rr_b_from_head;
  logic  rr_pc_imm_is_pred;
  xlen_t rr_jalr_pred_rs1;

  assign rr_a              = rr_a_is_pc ? rr_uop.pc : rr_rs1;
  assign rr_b              = rr_b_is_imm ? rr_imm : rr_rs2;
  assign rr_a_from_head    = rr_is_tail && rr_uop.rs1_from_head;
  assign rr_b_from_head    = rr_is_tail && rr_uop.rs2_from_head;
  assign rr_a_is_reg       = rr_uop.rs1_valid && !rr_a_is_pc && !rr_a_from_head;
  assign rr_b_is_reg       = rr_uop.rs2_valid && !rr_b_is_imm && !rr_b_from_head;
  assign rr_pc_imm_is_pred = rr_pc_imm == rr_uop.pred_target;
  assign rr_jalr_pred_rs1  = rr_uop.pred_target - rr_imm;

  always_ff @(posedge clk_i) begin
    if (rr_live) begin
      ex_uop_q            <= rr_uop_next;
      ex_is_tail_q        <= rr_is_tail;
      ex_a_q              <= rr_a;
      ex_b_q              <= rr_b;
      ex_a_is_reg_q       <= rr_a_is_reg;
      ex_b_is_reg_q       <= rr_b_is_reg;
      ex_a_from_head_q    <= rr_a_from_head;
      ex_b_from_head_q    <= rr_b_from_head;
      ex_pc_imm_q         <= rr_pc_imm;
      ex_fall_through_q   <= rr_fall_through;
      ex_pc_imm_is_pred_q <= rr_pc_imm_is_pred;
      ex_jalr_pred_rs1_q  <= rr_jalr_pred_rs1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // EX: second bypass compare, then local forwarding of the head's result for a tail.
  // ---------------------------------------------------------------------------------------
  assign ex_live = ex_valid_q && !op_killed(kill_i, ex_uop_q.br_mask);

  wh_bypass #(
      .NumSrc(NumBypass)
  ) i_ex_byp_a (
      .en_i      (ex_a_is_reg_q),
      .preg_i    (ex_uop_q.rs1_preg),
      .fallback_i(ex_a_q),
      .src_i     (bypass_i),
      .data_o    (ex_a_byp)
  );

  wh_bypass #(
      .NumSrc(NumBypass)
  ) i_ex_byp_b (
      .en_i      (ex_b_is_reg_q),
      .preg_i    (ex_uop_q.rs2_preg),
      .fallback_i(ex_b_q),
      .src_i     (bypass_i),
      .data_o    (ex_b_byp)
  );

  // The head is in this lane's write-back register while its tail is in EX.
  assign ex_a = ex_a_from_head_q ? wb_data_q : ex_a_byp;
  assign ex_b = ex_b_from_head_q ? wb_data_q : ex_b_byp;

  if (HasAlu) begin : gen_alu
    wh_alu i_alu (
        .op_i     (ex_uop_q.op),
        .is_word_i(ex_uop_q.is_word),
        .a_i      (ex_a),
        .b_i      (ex_b),
        .pc_imm_i (ex_pc_imm_q),
        .result_o (ex_alu_result)
    );
  end else begin : gen_no_alu
    assign ex_alu_result = '0;
  end

  wh_bru i_bru (
      .op_i            (ex_uop_q.op),
      .rs1_i           (ex_a),
      .rs2_i           (ex_b),
      .imm_i           (sext32(ex_uop_q.imm)),
      .pc_imm_i        (ex_pc_imm_q),
      .fall_through_i  (ex_fall_through_q),
      .pc_imm_is_pred_i(ex_pc_imm_is_pred_q),
      .jalr_pred_rs1_i (ex_jalr_pred_rs1_q),
      .pred_taken_i    (ex_uop_q.pred_taken),
      .jalr_pred_even_i(!ex_uop_q.pred_target[0]),
      .br_kind_i       (ex_uop_q.br_kind),
      .kind_o          (ex_kind),
      .taken_o         (ex_taken),
      .target_o        (ex_target),
      .next_pc_o       (ex_next_pc),
      .mispredict_o    (ex_mispredict)
  );

  assign ex_is_branch = ex_uop_q.fu == FU_BRU;
  assign ex_is_store  = HasPair && (ex_uop_q.fu == FU_ST);
  assign ex_result    = ex_is_branch ? ex_fall_through_q : ex_alu_result;

  always_comb begin
    br_res_o            = '0;
    br_res_o.valid      = ex_live && ex_is_branch;
    br_res_o.mispredict = ex_mispredict;
    br_res_o.rob_id     = ex_uop_q.rob_id;
    br_res_o.has_ckpt   = ex_uop_q.has_ckpt;
    br_res_o.ckpt       = ex_uop_q.ckpt;
    br_res_o.br_mask    = ex_uop_q.br_mask;
    br_res_o.pc         = ex_uop_q.pc;
    br_res_o.ftq_idx    = ex_uop_q.ftq_idx;
    br_res_o.kind       = ex_kind;
    br_res_o.taken      = ex_taken;
    br_res_o.target     = ex_target;
    br_res_o.next_pc    = ex_next_pc;
  end

  // Store tail: no computation here; the LSU adds the immediate in the next cycle. Its mask
  // leaves with this cycle's resolves applied.
  assign st_valid_o = ex_live && ex_is_store;
  always_comb begin
    st_uop_o         = ex_uop_q;
    st_uop_o.br_mask = br_mask_resolve(ex_uop_q.br_mask, resolve_i);
  end
  assign st_rs1_o = ex_a;
  assign st_rs2_o = ex_b;

  assign tail_fwd_o.valid = ex_live && ex_is_tail_q && !ex_is_store && ex_uop_q.rd_valid;
  assign tail_fwd_o.preg = ex_uop_q.rd_preg;
  assign tail_fwd_o.data = ex_result;

  // ---------------------------------------------------------------------------------------
  // EX to WB registers
  // ---------------------------------------------------------------------------------------
  assign wb_valid_d = ex_live && !ex_is_store;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      wb_valid_q <= 1'b0;
    end else begin
      wb_valid_q <= wb_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ex_live) begin
      wb_rd_valid_q <= ex_uop_q.rd_valid;
      wb_preg_q     <= ex_uop_q.rd_preg;
      wb_rob_id_q   <= ex_uop_q.rob_id;
      wb_br_mask_q  <= br_mask_resolve(ex_uop_q.br_mask, resolve_i);
      wb_data_q     <= ex_result;
    end
  end

  // ---------------------------------------------------------------------------------------
  // WB: completion and register-file write, dropped when killed in this cycle.
  // ---------------------------------------------------------------------------------------
  assign wb_live = wb_valid_q && !op_killed(kill_i, wb_br_mask_q);

  assign wb_o.valid = wb_live && wb_rd_valid_q;
  assign wb_o.preg = wb_preg_q;
  assign wb_o.data = wb_data_q;

  always_comb begin
    complete_o        = '0;
    complete_o.valid  = wb_live;
    complete_o.rob_id = wb_rob_id_q;
  end

endmodule
