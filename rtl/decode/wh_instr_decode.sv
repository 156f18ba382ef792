// 32-bit instruction decoder for RV64IMA, Zicsr, Zifencei, Zicbom, Zicboz and Zicbop
// (prefetch.r/w become a load-class hint, prefetch.i stays the ORI to x0 it encodes).
// Combinational, no handshake. Fills the decode fields of a uop_t (operation, operands,
// immediate, serialisation, branch kind); pc, instr, exceptions, prediction and pairing fields
// are left zero for the caller. `illegal_o` flags every encoding outside the supported
// extensions; the fields are then zero except the register numbers.
// CSR packing: imm = {20'b0, csr}; the immediate forms set src2_imm and leave the uimm in the
// rs1 field with rs1_valid clear.
module wh_instr_decode
  import wh_pkg::*;
(
    input  logic [31:0] instr_i,
    output uop_t        uop_o,
    output logic        illegal_o
);

  localparam logic [6:0] F7Zero = 7'b0000000;
  localparam logic [6:0] F7Alt = 7'b0100000;
  localparam logic [6:0] F7Mul = 7'b0000001;
  localparam logic [5:0] F6Zero = 6'b000000;
  localparam logic [5:0] F6Alt = 6'b010000;
  localparam logic [6:0] F7SfenceVma = 7'b0001001;

  // Cache-block operations: MISC-MEM, funct3 010, rd 0, the operation in imm[11:0]
  localparam logic [2:0] F3Cbo = 3'b010;
  localparam logic [11:0] CboInval = 12'd0;
  localparam logic [11:0] CboClean = 12'd1;
  localparam logic [11:0] CboFlush = 12'd2;
  localparam logic [11:0] CboZero = 12'd4;
  // Prefetch hints: ORI with rd 0, the hint in imm[4:0], the offset in imm[11:5]
  localparam logic [2:0] F3Ori = 3'b110;
  localparam logic [4:0] PrefetchR = 5'd1;
  localparam logic [4:0] PrefetchW = 5'd3;

  localparam logic [31:0] InstrEcall = 32'h0000_0073;
  localparam logic [31:0] InstrEbreak = 32'h0010_0073;
  localparam logic [31:0] InstrSret = 32'h1020_0073;
  localparam logic [31:0] InstrMret = 32'h3020_0073;
  localparam logic [31:0] InstrDret = 32'h7b20_0073;
  localparam logic [31:0] InstrWfi = 32'h1050_0073;

  // AMO funct5 values (instr[31:27]).
  localparam logic [4:0] Amo5Lr = 5'b00010;
  localparam logic [4:0] Amo5Sc = 5'b00011;
  localparam logic [4:0] Amo5Swap = 5'b00001;
  localparam logic [4:0] Amo5Add = 5'b00000;
  localparam logic [4:0] Amo5Xor = 5'b00100;
  localparam logic [4:0] Amo5And = 5'b01100;
  localparam logic [4:0] Amo5Or = 5'b01000;
  localparam logic [4:0] Amo5Min = 5'b10000;
  localparam logic [4:0] Amo5Max = 5'b10100;
  localparam logic [4:0] Amo5Minu = 5'b11000;
  localparam logic [4:0] Amo5Maxu = 5'b11100;

  localparam areg_t RegRa = 5'd1;
  localparam areg_t RegT0 = 5'd5;

  logic  [6:0] opcode;
  logic  [2:0] funct3;
  logic  [6:0] funct7;
  areg_t       rd;
  areg_t       rs1;
  areg_t       rs2;

  assign opcode = instr_i[6:0];
  assign funct3 = instr_i[14:12];
  assign funct7 = instr_i[31:25];
  assign rd     = instr_i[11:7];
  assign rs1    = instr_i[19:15];
  assign rs2    = instr_i[24:20];

  logic [31:0] imm_i;
  logic [31:0] imm_s;
  logic [31:0] imm_b;
  logic [31:0] imm_u;
  logic [31:0] imm_j;

  assign imm_i = {{20{instr_i[31]}}, instr_i[31:20]};
  assign imm_s = {{20{instr_i[31]}}, instr_i[31:25], instr_i[11:7]};
  assign imm_b = {{19{instr_i[31]}}, instr_i[31], instr_i[7], instr_i[30:25], instr_i[11:8], 1'b0};
  assign imm_u = {instr_i[31:12], 12'b0};
  assign imm_j = {
    {11{instr_i[31]}}, instr_i[31], instr_i[19:12], instr_i[20], instr_i[30:21], 1'b0
  };

  logic rd_link;
  logic rs1_link;

  assign rd_link  = (rd == RegRa) || (rd == RegT0);
  assign rs1_link = (rs1 == RegRa) || (rs1 == RegT0);

  // Register-register and register-immediate ALU operation from funct3 (and the alternate
  // funct7 bit for SUB/SRA).
  function automatic op_e alu_op(logic [2:0] f3, logic alt);
    unique case (f3)
      3'b000:  return alt ? OP_SUB : OP_ADD;
      3'b001:  return OP_SLL;
      3'b010:  return OP_SLT;
      3'b011:  return OP_SLTU;
      3'b100:  return OP_XOR;
      3'b101:  return alt ? OP_SRA : OP_SRL;
      3'b110:  return OP_OR;
      default: return OP_AND;
    endcase
  endfunction

  function automatic op_e muldiv_op(logic [2:0] f3);
    unique case (f3)
      3'b000:  return OP_MUL;
      3'b001:  return OP_MULH;
      3'b010:  return OP_MULHSU;
      3'b011:  return OP_MULHU;
      3'b100:  return OP_DIV;
      3'b101:  return OP_DIVU;
      3'b110:  return OP_REM;
      default: return OP_REMU;
    endcase
  endfunction

  function automatic op_e branch_op(logic [2:0] f3);
    unique case (f3)
      3'b000:  return OP_BEQ;
      3'b001:  return OP_BNE;
      3'b100:  return OP_BLT;
      3'b101:  return OP_BGE;
      3'b110:  return OP_BLTU;
      default: return OP_BGEU;
    endcase
  endfunction

  // AMO operation and legality of funct5 (LR with rs2 != 0 is reserved).
  op_e  amo_op;
  logic amo_legal;
  fu_e  amo_fu;

  always_comb begin
    amo_op    = OP_AMOADD;
    amo_legal = 1'b1;
    amo_fu    = FU_ST;
    unique case (instr_i[31:27])
      Amo5Lr: begin
        amo_op    = OP_LR;
        amo_fu    = FU_LD;
        amo_legal = (rs2 == '0);
      end
      Amo5Sc:   amo_op = OP_SC;
      Amo5Swap: amo_op = OP_AMOSWAP;
      Amo5Add:  amo_op = OP_AMOADD;
      Amo5Xor:  amo_op = OP_AMOXOR;
      Amo5And:  amo_op = OP_AMOAND;
      Amo5Or:   amo_op = OP_AMOOR;
      Amo5Min:  amo_op = OP_AMOMIN;
      Amo5Max:  amo_op = OP_AMOMAX;
      Amo5Minu: amo_op = OP_AMOMINU;
      Amo5Maxu: amo_op = OP_AMOMAXU;
      default:  amo_legal = 1'b0;
    endcase
  end

  // Shift-immediate legality: RV64 allows shamt[5] for 64-bit shifts (funct6), the *W forms
  // need funct7 with shamt[5] clear.
  logic shift_imm_legal;
  logic shift_imm32_legal;
  logic shift_alt;

  assign shift_alt = instr_i[30];
  assign shift_imm_legal   = (instr_i[31:26] == F6Zero) ||
                             (instr_i[31:26] == F6Alt && funct3 == 3'b101);
  assign shift_imm32_legal = (funct7 == F7Zero) || (funct7 == F7Alt && funct3 == 3'b101);

  // Main decode. Every branch sets what differs from the all-zero default.
  uop_t d;
  logic ill;

  always_comb begin
    d           = '0;
    d.fu        = FU_SYS;
    d.op        = OP_FENCE;
    d.rd        = rd;
    d.rs1       = rs1;
    d.rs2       = rs2;
    d.br_kind   = BR_NONE;
    d.mem_size  = MEM_B;
    d.exc_cause = EXC_ILLEGAL_INSTR;
    ill         = 1'b0;
    unique case (opcode)
      OPC_LUI: begin
        d.fu       = FU_ALU;
        d.op       = OP_LUI;
        d.rd_valid = 1'b1;
        d.src2_imm = 1'b1;
        d.imm      = imm_u;
      end
      OPC_AUIPC: begin
        d.fu       = FU_ALU;
        d.op       = OP_AUIPC;
        d.rd_valid = 1'b1;
        d.src1_pc  = 1'b1;
        d.src2_imm = 1'b1;
        d.imm      = imm_u;
      end
      OPC_JAL: begin
        d.fu       = FU_BRU;
        d.op       = OP_JAL;
        d.rd_valid = 1'b1;
        d.src1_pc  = 1'b1;
        d.src2_imm = 1'b1;
        d.imm      = imm_j;
        d.br_kind  = rd_link ? BR_CALL : BR_JUMP;
      end
      OPC_JALR: begin
        d.fu        = FU_BRU;
        d.op        = OP_JALR;
        d.rd_valid  = 1'b1;
        d.rs1_valid = 1'b1;
        d.src2_imm  = 1'b1;
        d.imm       = imm_i;
        // Return-address stack hints of the unprivileged specification (JALR): both link
        // registers and different is a coroutine swap (pop, then push); rd a link register is
        // a push, rs1 alone a pop.
        if (rd_link && rs1_link && (rd != rs1)) begin
          d.br_kind = BR_CORET;
        end else begin
          d.br_kind = rd_link ? BR_CALL : (rs1_link ? BR_RET : BR_INDIR);
        end
        ill = (funct3 != 3'b000);
      end
      OPC_BRANCH: begin
        d.fu        = FU_BRU;
        d.op        = branch_op(funct3);
        d.rs1_valid = 1'b1;
        d.rs2_valid = 1'b1;
        d.imm       = imm_b;
        d.br_kind   = BR_COND;
        ill         = (funct3 == 3'b010) || (funct3 == 3'b011);
      end
      OPC_LOAD: begin
        d.fu         = FU_LD;
        d.op         = OP_LOAD;
        d.rd_valid   = 1'b1;
        d.rs1_valid  = 1'b1;
        d.src2_imm   = 1'b1;
        d.imm        = imm_i;
        d.mem_size   = mem_size_e'(funct3[1:0]);
        d.mem_signed = !funct3[2];
        ill          = (funct3 == 3'b111);
      end
      OPC_STORE: begin
        d.fu        = FU_ST;
        d.op        = OP_STORE;
        d.rs1_valid = 1'b1;
        d.rs2_valid = 1'b1;
        d.src2_imm  = 1'b1;
        d.imm       = imm_s;
        d.mem_size  = mem_size_e'(funct3[1:0]);
        ill         = funct3[2];
      end
      OPC_OP_IMM: begin
        d.fu        = FU_ALU;
        d.op        = alu_op(funct3, shift_alt && (funct3 == 3'b101));
        d.rd_valid  = 1'b1;
        d.rs1_valid = 1'b1;
        d.src2_imm  = 1'b1;
        d.imm       = (funct3[1:0] == 2'b01) ? {26'b0, instr_i[25:20]} : imm_i;
        ill         = (funct3[1:0] == 2'b01) && !shift_imm_legal;
        if ((funct3 == F3Ori) && (rd == '0) &&
            ((instr_i[24:20] == PrefetchR) || (instr_i[24:20] == PrefetchW))) begin
          // No register result: a hint the load-store unit passes to the data cache
          d.fu       = FU_LD;
          d.op       = OP_PREFETCH;
          d.rd_valid = 1'b0;
          d.imm      = {imm_i[31:5], 5'b0};
        end
      end
      OPC_OP_IMM32: begin
        d.fu = FU_ALU;
        d.op = alu_op(funct3, shift_alt && (funct3 == 3'b101));
        d.is_word = 1'b1;
        d.rd_valid = 1'b1;
        d.rs1_valid = 1'b1;
        d.src2_imm = 1'b1;
        d.imm = (funct3[1:0] == 2'b01) ? {27'b0, instr_i[24:20]} : imm_i;
        ill         = !((funct3 == 3'b000) ||
                        ((funct3 == 3'b001 || funct3 == 3'b101) && shift_imm32_legal));
      end
      OPC_OP: begin
        d.fu        = FU_ALU;
        d.op        = alu_op(funct3, funct7 == F7Alt);
        d.rd_valid  = 1'b1;
        d.rs1_valid = 1'b1;
        d.rs2_valid = 1'b1;
        if (funct7 == F7Mul) begin
          d.fu = funct3[2] ? FU_DIV : FU_MUL;
          d.op = muldiv_op(funct3);
        end
        ill = !((funct7 == F7Zero) || (funct7 == F7Mul) ||
                (funct7 == F7Alt && (funct3 == 3'b000 || funct3 == 3'b101)));
      end
      OPC_OP32: begin
        d.fu        = FU_ALU;
        d.op        = alu_op(funct3, funct7 == F7Alt);
        d.is_word   = 1'b1;
        d.rd_valid  = 1'b1;
        d.rs1_valid = 1'b1;
        d.rs2_valid = 1'b1;
        if (funct7 == F7Mul) begin
          d.fu = funct3[2] ? FU_DIV : FU_MUL;
          d.op = muldiv_op(funct3);
          ill  = (funct3 != 3'b000) && !funct3[2];  // only MULW among the multiplies
        end else begin
          ill = !(((funct7 == F7Zero) || (funct7 == F7Alt)) && (funct3 == 3'b000 ||
                  funct3 == 3'b101)) && !((funct7 == F7Zero) && (funct3 == 3'b001));
        end
      end
      OPC_AMO: begin
        d.fu         = amo_fu;
        d.op         = amo_op;
        d.rd_valid   = 1'b1;
        d.rs1_valid  = 1'b1;
        d.rs2_valid  = (amo_op != OP_LR);
        d.mem_size   = funct3[0] ? MEM_D : MEM_W;
        d.mem_signed = 1'b1;
        d.aq         = instr_i[26];
        d.rl         = instr_i[25];
        ill          = !amo_legal || !(funct3 == 3'b010 || funct3 == 3'b011);
      end
      OPC_MISC_MEM: begin
        d.fu = FU_SYS;
        unique case (funct3)
          3'b000:  d.op = OP_FENCE;
          3'b001: begin
            d.op        = OP_FENCE_I;
            d.serialize = 1'b1;
          end
          F3Cbo: begin
            // A store-class operation on rs1's block, no offset and no data
            d.fu        = FU_ST;
            d.rs1_valid = 1'b1;
            d.mem_size  = MEM_D;
            ill         = (rd != '0);
            unique case (instr_i[31:20])
              CboInval: d.op = OP_CBO_INVAL;
              CboClean: d.op = OP_CBO_CLEAN;
              CboFlush: d.op = OP_CBO_FLUSH;
              CboZero:  d.op = OP_CBO_ZERO;
              default:  ill = 1'b1;
            endcase
          end
          default: ill = 1'b1;
        endcase
      end
      OPC_SYSTEM: begin
        if (funct3 == 3'b000) begin
          d.fu = FU_SYS;
          if (instr_i == InstrEcall) begin
            d.op = OP_ECALL;
          end else if (instr_i == InstrEbreak) begin
            d.op = OP_EBREAK;
          end else if (instr_i == InstrMret) begin
            d.op        = OP_MRET;
            d.serialize = 1'b1;
          end else if (instr_i == InstrSret) begin
            d.op        = OP_SRET;
            d.serialize = 1'b1;
          end else if (instr_i == InstrDret) begin
            d.op        = OP_DRET;
            d.serialize = 1'b1;
          end else if (instr_i == InstrWfi) begin
            d.op        = OP_WFI;
            d.serialize = 1'b1;
          end else if (funct7 == F7SfenceVma && rd == '0) begin
            d.op        = OP_SFENCE_VMA;
            d.rs1_valid = 1'b1;
            d.rs2_valid = 1'b1;
            d.serialize = 1'b1;
          end else begin
            ill = 1'b1;
          end
        end else if (funct3 == 3'b100) begin
          ill = 1'b1;
        end else begin
          d.fu        = FU_CSR;
          d.rd_valid  = 1'b1;
          d.rs1_valid = !funct3[2];
          d.src2_imm  = funct3[2];
          d.imm       = {20'b0, instr_i[31:20]};
          d.serialize = 1'b1;
          unique case (funct3[1:0])
            2'b01:   d.op = OP_CSRRW;
            2'b10:   d.op = OP_CSRRS;
            default: d.op = OP_CSRRC;
          endcase
        end
      end
      default: ill = 1'b1;
    endcase
  end

  // x0 operands are not dependences. An illegal instruction keeps no operands.
  always_comb begin
    uop_o = d;
    uop_o.rd_valid = d.rd_valid && (rd != '0) && !ill;
    uop_o.rs1_valid = d.rs1_valid && (rs1 != '0) && !ill;
    uop_o.rs2_valid = d.rs2_valid && (rs2 != '0) && !ill;
    if (ill) begin
      uop_o.is_word    = 1'b0;
      uop_o.mem_size   = MEM_B;
      uop_o.mem_signed = 1'b0;
      uop_o.aq         = 1'b0;
      uop_o.rl         = 1'b0;
      uop_o.fu         = FU_SYS;
      uop_o.op         = OP_FENCE;
      uop_o.imm        = '0;
      uop_o.src1_pc    = 1'b0;
      uop_o.src2_imm   = 1'b0;
      uop_o.serialize  = 1'b0;
      uop_o.br_kind    = BR_NONE;
    end
    uop_o.exc_valid = ill;
  end

  assign illegal_o = ill;

endmodule
