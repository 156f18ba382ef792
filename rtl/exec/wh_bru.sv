// Branch resolution: direction of BEQ..BGEU, targets of JAL and JALR, and the mispredict
// decision against the prediction fetch made.
// Latency: combinational, within the EX stage. The register-read stage supplies pc + imm,
// the fall-through PC and the compare of pc + imm with the predicted target, so only the
// operand compare and the JALR target add remain in EX.
// A resolution mispredicts when the direction differs from pred_taken_i or the branch is
// taken to a target other than the predicted one. The correct next PC is the target when taken,
// the fall-through otherwise.
module wh_bru
  import wh_pkg::*;
(
    input  op_e      op_i,
    input  xlen_t    rs1_i,
    input  xlen_t    rs2_i,
    input  xlen_t    imm_i,             // sign-extended immediate
    input  xlen_t    pc_imm_i,          // pc + imm: conditional branch and JAL target
    input  xlen_t    fall_through_i,    // pc + 2 (compressed) or pc + 4; also the link value
    input  logic     pc_imm_is_pred_i,  // pc_imm_i equals the predicted target
    input  xlen_t    jalr_pred_rs1_i,   // predicted target - imm: the rs1 that reaches it
    input  logic     pred_taken_i,
    input  logic     jalr_pred_even_i,  // bit 0 of the predicted target is clear
    input  br_kind_e br_kind_i,         // kind written by decode
    output br_kind_e kind_o,            // kind reported to fetch
    output logic     taken_o,
    output xlen_t    target_o,
    output xlen_t    next_pc_o,
    output logic     mispredict_o
);

  logic  equal;
  logic  less_signed;
  logic  less_unsigned;
  xlen_t jalr_sum;
  xlen_t jalr_target;
  logic  jalr_is_pred;
  logic  target_is_pred;

  assign equal = rs1_i == rs2_i;
  assign less_signed = $signed(rs1_i) < $signed(rs2_i);
  assign less_unsigned = rs1_i < rs2_i;
  assign jalr_sum = rs1_i + imm_i;
  assign jalr_target = jalr_sum & ~xlen_t'(1);

  // (rs1 + imm) with bit 0 cleared equals an even predicted target P exactly when rs1 is
  // P - imm or P - imm + 1. Comparing rs1 with the precomputed P - imm keeps the JALR add out
  // of the mispredict decision.
  assign jalr_is_pred  = jalr_pred_even_i && ((rs1_i == jalr_pred_rs1_i) ||
                                               (rs1_i == jalr_pred_rs1_i + xlen_t'(1)));

  always_comb begin
    unique case (op_i)
      OP_BEQ:  taken_o = equal;
      OP_BNE:  taken_o = !equal;
      OP_BLT:  taken_o = less_signed;
      OP_BGE:  taken_o = !less_signed;
      OP_BLTU: taken_o = less_unsigned;
      OP_BGEU: taken_o = !less_unsigned;
      OP_JAL:  taken_o = 1'b1;
      OP_JALR: taken_o = 1'b1;
      default: taken_o = 1'b0;
    endcase
  end

  // Conditional branches are always BR_COND; a jump keeps decode's kind (call, return,
  // indirect) and falls back to the plain jump kinds when decode left it empty.
  always_comb begin
    unique case (op_i)
      OP_JAL:  kind_o = (br_kind_i == BR_NONE) ? BR_JUMP : br_kind_i;
      OP_JALR: kind_o = (br_kind_i == BR_NONE) ? BR_INDIR : br_kind_i;
      default: kind_o = BR_COND;
    endcase
  end

  assign target_o       = (op_i == OP_JALR) ? jalr_target : pc_imm_i;
  assign target_is_pred = (op_i == OP_JALR) ? jalr_is_pred : pc_imm_is_pred_i;
  assign next_pc_o      = taken_o ? target_o : fall_through_i;
  assign mispredict_o   = (taken_o != pred_taken_i) || (taken_o && !target_is_pred);

endmodule
