// Single-cycle integer ALU: RV64I register and immediate operations, their 32-bit word forms,
// LUI and AUIPC.
// Latency: combinational, within the EX stage. Operand A is rs1 or the PC, operand B is rs2
// or the sign-extended immediate, chosen by the caller. AUIPC takes pc + imm, which the
// register-read stage computes, so the EX adder serves only register operands.
module wh_alu
  import wh_pkg::*;
(
    input  op_e   op_i,
    input  logic  is_word_i,  // 32-bit operation, result sign-extended from bit 31
    input  xlen_t a_i,
    input  xlen_t b_i,
    input  xlen_t pc_imm_i,   // pc + sext(imm), for AUIPC
    output xlen_t result_o
);

  localparam int unsigned ShamtWidth = 6;
  localparam int unsigned ShamtWidthW = 5;

  xlen_t                  sum;
  xlen_t                  diff;
  logic                   less_signed;
  logic                   less_unsigned;
  logic  [ShamtWidth-1:0] shamt;
  xlen_t                  shift_left;
  xlen_t                  shift_right_l;
  xlen_t                  shift_right_a;
  logic  [          31:0] shift_left_w;
  logic  [          31:0] shift_right_lw;
  logic  [          31:0] shift_right_aw;
  xlen_t                  result_d;

  assign sum            = a_i + b_i;
  assign diff           = a_i - b_i;

  assign less_signed    = $signed(a_i) < $signed(b_i);
  assign less_unsigned  = a_i < b_i;

  // Shifts: the word forms use five bits of the amount and the low word of operand A.
  assign shamt          = b_i[ShamtWidth-1:0];
  assign shift_left     = a_i << shamt;
  assign shift_right_l  = a_i >> shamt;
  assign shift_right_a  = xlen_t'($signed(a_i) >>> shamt);
  assign shift_left_w   = a_i[31:0] << b_i[ShamtWidthW-1:0];
  assign shift_right_lw = a_i[31:0] >> b_i[ShamtWidthW-1:0];
  assign shift_right_aw = $signed(a_i[31:0]) >>> b_i[ShamtWidthW-1:0];

  always_comb begin
    unique case (op_i)
      OP_ADD:   result_d = is_word_i ? sext32(sum[31:0]) : sum;
      OP_SUB:   result_d = is_word_i ? sext32(diff[31:0]) : diff;
      OP_SLL:   result_d = is_word_i ? sext32(shift_left_w) : shift_left;
      OP_SRL:   result_d = is_word_i ? sext32(shift_right_lw) : shift_right_l;
      OP_SRA:   result_d = is_word_i ? sext32(shift_right_aw) : shift_right_a;
      OP_SLT:   result_d = xlen_t'(less_signed);
      OP_SLTU:  result_d = xlen_t'(less_unsigned);
      OP_XOR:   result_d = a_i ^ b_i;
      OP_OR:    result_d = a_i | b_i;
      OP_AND:   result_d = a_i & b_i;
      OP_LUI:   result_d = b_i;
      OP_AUIPC: result_d = pc_imm_i;
      default:  result_d = sum;
    endcase
  end

  assign result_o = result_d;

endmodule
