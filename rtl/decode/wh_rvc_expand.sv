// RVC expansion: maps a 16-bit RV64C instruction to its 32-bit equivalent.
// Combinational, no handshake. `illegal_o` flags reserved encodings (the all-zero parcel,
// zero immediates where the specification reserves them, rd or rs1 x0 where reserved) and the
// compressed floating-point loads and stores, which this core does not implement. HINT
// encodings are legal and expand to their base instruction. `instr_o` is meaningful only
// when `illegal_o` is low.
module wh_rvc_expand
  import wh_pkg::*;
(
    input  logic [15:0] instr_i,
    output logic [31:0] instr_o,
    output logic        illegal_o
);

  localparam logic [1:0] QuadC0 = 2'b00;
  localparam logic [1:0] QuadC1 = 2'b01;
  localparam logic [1:0] QuadC2 = 2'b10;

  localparam logic [2:0] F3Add = 3'b000;
  localparam logic [2:0] F3Sll = 3'b001;
  localparam logic [2:0] F3W = 3'b010;
  localparam logic [2:0] F3D = 3'b011;
  localparam logic [2:0] F3Xor = 3'b100;
  localparam logic [2:0] F3Sr = 3'b101;
  localparam logic [2:0] F3Or = 3'b110;
  localparam logic [2:0] F3And = 3'b111;
  localparam logic [2:0] F3Beq = 3'b000;
  localparam logic [2:0] F3Bne = 3'b001;

  localparam logic [6:0] F7Zero = 7'b0000000;
  localparam logic [6:0] F7Alt = 7'b0100000;

  localparam areg_t RegZero = 5'd0;
  localparam areg_t RegRa = 5'd1;
  localparam areg_t RegSp = 5'd2;

  logic  [ 2:0] funct3;
  areg_t        rd_full;  // [11:7]
  areg_t        rs2_full;  // [6:2]
  areg_t        rd_prime;  // x8..x15 from [4:2]
  areg_t        rs1_prime;  // x8..x15 from [9:7]

  // Immediates, zero- or sign-extended to 12 or 20 bits as the target format needs.
  logic  [11:0] imm_ci;  // C.ADDI, C.LI, C.ADDIW, C.ANDI: sext(imm[5:0])
  logic  [11:0] uimm_addi4spn;
  logic  [11:0] uimm_lw;
  logic  [11:0] uimm_ld;
  logic  [11:0] uimm_lwsp;
  logic  [11:0] uimm_ldsp;
  logic  [11:0] uimm_swsp;
  logic  [11:0] uimm_sdsp;
  logic  [11:0] imm_addi16sp;
  logic  [19:0] imm_lui;  // upper immediate of LUI: sext(nzimm[17:12])
  logic  [20:1] imm_j;  // C.J offset
  logic  [12:1] imm_b;  // C.BEQZ/C.BNEZ offset
  logic  [ 5:0] shamt;

  assign funct3 = instr_i[15:13];
  assign rd_full = instr_i[11:7];
  assign rs2_full = instr_i[6:2];
  assign rd_prime = {2'b01, instr_i[4:2]};
  assign rs1_prime = {2'b01, instr_i[9:7]};
  assign shamt = {instr_i[12], instr_i[6:2]};

  assign imm_ci = {{7{instr_i[12]}}, instr_i[6:2]};
  assign uimm_addi4spn = {2'b0, instr_i[10:7], instr_i[12:11], instr_i[5], instr_i[6], 2'b0};
  assign uimm_lw = {5'b0, instr_i[5], instr_i[12:10], instr_i[6], 2'b0};
  assign uimm_ld = {4'b0, instr_i[6:5], instr_i[12:10], 3'b0};
  assign uimm_lwsp = {4'b0, instr_i[3:2], instr_i[12], instr_i[6:4], 2'b0};
  assign uimm_ldsp = {3'b0, instr_i[4:2], instr_i[12], instr_i[6:5], 3'b0};
  assign uimm_swsp = {4'b0, instr_i[8:7], instr_i[12:9], 2'b0};
  assign uimm_sdsp = {3'b0, instr_i[9:7], instr_i[12:10], 3'b0};
  assign imm_addi16sp = {{3{instr_i[12]}}, instr_i[4:3], instr_i[5], instr_i[2], instr_i[6], 4'b0};
  assign imm_lui = {{15{instr_i[12]}}, instr_i[6:2]};
  assign imm_j = {
    {10{instr_i[12]}},
    instr_i[8],
    instr_i[10:9],
    instr_i[6],
    instr_i[7],
    instr_i[2],
    instr_i[11],
    instr_i[5:3]
  };
  assign imm_b = {{5{instr_i[12]}}, instr_i[6:5], instr_i[2], instr_i[11:10], instr_i[4:3]};

  // 32-bit format builders.
  function automatic logic [31:0] fmt_i(logic [11:0] imm, areg_t rs1, logic [2:0] f3, areg_t rd,
                                        logic [6:0] opc);
    return {imm, rs1, f3, rd, opc};
  endfunction

  function automatic logic [31:0] fmt_s(logic [11:0] imm, areg_t rs2, areg_t rs1, logic [2:0] f3,
                                        logic [6:0] opc);
    return {imm[11:5], rs2, rs1, f3, imm[4:0], opc};
  endfunction

  function automatic logic [31:0] fmt_r(logic [6:0] f7, areg_t rs2, areg_t rs1, logic [2:0] f3,
                                        areg_t rd, logic [6:0] opc);
    return {f7, rs2, rs1, f3, rd, opc};
  endfunction

  function automatic logic [31:0] fmt_b(logic [12:1] imm, areg_t rs2, areg_t rs1, logic [2:0] f3);
    return {imm[12], imm[10:5], rs2, rs1, f3, imm[4:1], imm[11], OPC_BRANCH};
  endfunction

  // Quadrant 0: stack-pointer-based add and register-based loads and stores.
  logic [31:0] q0_instr;
  logic        q0_illegal;

  always_comb begin
    q0_instr   = '0;
    q0_illegal = 1'b0;
    unique case (funct3)
      3'b000: begin  // C.ADDI4SPN; a zero immediate (and the all-zero parcel) is reserved
        q0_instr   = fmt_i(uimm_addi4spn, RegSp, F3Add, rd_prime, OPC_OP_IMM);
        q0_illegal = (uimm_addi4spn == '0);
      end
      3'b010:  q0_instr = fmt_i(uimm_lw, rs1_prime, F3W, rd_prime, OPC_LOAD);  // C.LW
      3'b011:  q0_instr = fmt_i(uimm_ld, rs1_prime, F3D, rd_prime, OPC_LOAD);  // C.LD
      3'b110:  q0_instr = fmt_s(uimm_lw, rd_prime, rs1_prime, F3W, OPC_STORE);  // C.SW
      3'b111:  q0_instr = fmt_s(uimm_ld, rd_prime, rs1_prime, F3D, OPC_STORE);  // C.SD
      default: q0_illegal = 1'b1;  // C.FLD, C.FSD, reserved
    endcase
  end

  // Quadrant 1: immediates, arithmetic on x8..x15, jumps and branches.
  logic [31:0] q1_instr;
  logic        q1_illegal;
  logic [31:0] q1_arith;
  logic        q1_arith_illegal;

  // C.SRLI, C.SRAI, C.ANDI and the register-register group.
  always_comb begin
    q1_arith         = '0;
    q1_arith_illegal = 1'b0;
    unique case (instr_i[11:10])
      2'b00: q1_arith = fmt_i({F7Zero[6:1], shamt}, rs1_prime, F3Sr, rs1_prime, OPC_OP_IMM);
      2'b01: q1_arith = fmt_i({F7Alt[6:1], shamt}, rs1_prime, F3Sr, rs1_prime, OPC_OP_IMM);
      2'b10: q1_arith = fmt_i(imm_ci, rs1_prime, F3And, rs1_prime, OPC_OP_IMM);
      default: begin
        unique case ({
          instr_i[12], instr_i[6:5]
        })
          3'b000:  q1_arith = fmt_r(F7Alt, rd_prime, rs1_prime, F3Add, rs1_prime, OPC_OP);
          3'b001:  q1_arith = fmt_r(F7Zero, rd_prime, rs1_prime, F3Xor, rs1_prime, OPC_OP);
          3'b010:  q1_arith = fmt_r(F7Zero, rd_prime, rs1_prime, F3Or, rs1_prime, OPC_OP);
          3'b011:  q1_arith = fmt_r(F7Zero, rd_prime, rs1_prime, F3And, rs1_prime, OPC_OP);
          3'b100:  q1_arith = fmt_r(F7Alt, rd_prime, rs1_prime, F3Add, rs1_prime, OPC_OP32);
          3'b101:  q1_arith = fmt_r(F7Zero, rd_prime, rs1_prime, F3Add, rs1_prime, OPC_OP32);
          default: q1_arith_illegal = 1'b1;  // reserved
        endcase
      end
    endcase
  end

  always_comb begin
    q1_instr   = '0;
    q1_illegal = 1'b0;
    unique case (funct3)
      3'b000:  q1_instr = fmt_i(imm_ci, rd_full, F3Add, rd_full, OPC_OP_IMM);  // C.ADDI, C.NOP
      3'b001: begin  // C.ADDIW; rd x0 is reserved
        q1_instr   = fmt_i(imm_ci, rd_full, F3Add, rd_full, OPC_OP_IMM32);
        q1_illegal = (rd_full == RegZero);
      end
      3'b010:  q1_instr = fmt_i(imm_ci, RegZero, F3Add, rd_full, OPC_OP_IMM);  // C.LI
      3'b011: begin
        if (rd_full == RegSp) begin  // C.ADDI16SP; a zero immediate is reserved
          q1_instr   = fmt_i(imm_addi16sp, RegSp, F3Add, RegSp, OPC_OP_IMM);
          q1_illegal = (imm_addi16sp == '0);
        end else begin  // C.LUI; a zero immediate is reserved
          q1_instr   = {imm_lui, rd_full, OPC_LUI};
          q1_illegal = (shamt == '0);
        end
      end
      3'b100: begin
        q1_instr   = q1_arith;
        q1_illegal = q1_arith_illegal;
      end
      3'b101:  q1_instr = {imm_j[20], imm_j[10:1], imm_j[11], imm_j[19:12], RegZero, OPC_JAL};
      3'b110:  q1_instr = fmt_b(imm_b, RegZero, rs1_prime, F3Beq);  // C.BEQZ
      3'b111:  q1_instr = fmt_b(imm_b, RegZero, rs1_prime, F3Bne);  // C.BNEZ
      default: q1_illegal = 1'b1;
    endcase
  end

  // Quadrant 2: shifts, stack-pointer-based loads and stores, moves, jumps through registers.
  logic [31:0] q2_instr;
  logic        q2_illegal;
  logic [31:0] q2_move;
  logic        q2_move_illegal;

  // C.JR, C.MV, C.EBREAK, C.JALR, C.ADD.
  always_comb begin
    q2_move         = '0;
    q2_move_illegal = 1'b0;
    if (!instr_i[12]) begin
      if (rs2_full == RegZero) begin  // C.JR; rs1 x0 is reserved
        q2_move         = fmt_i('0, rd_full, F3Add, RegZero, OPC_JALR);
        q2_move_illegal = (rd_full == RegZero);
      end else begin  // C.MV
        q2_move = fmt_r(F7Zero, rs2_full, RegZero, F3Add, rd_full, OPC_OP);
      end
    end else begin
      if (rs2_full == RegZero && rd_full == RegZero) begin  // C.EBREAK
        q2_move = 32'h0010_0073;
      end else if (rs2_full == RegZero) begin  // C.JALR
        q2_move = fmt_i('0, rd_full, F3Add, RegRa, OPC_JALR);
      end else begin  // C.ADD
        q2_move = fmt_r(F7Zero, rs2_full, rd_full, F3Add, rd_full, OPC_OP);
      end
    end
  end

  always_comb begin
    q2_instr   = '0;
    q2_illegal = 1'b0;
    unique case (funct3)
      3'b000:  q2_instr = fmt_i({6'b0, shamt}, rd_full, F3Sll, rd_full, OPC_OP_IMM);  // C.SLLI
      3'b010: begin  // C.LWSP; rd x0 is reserved
        q2_instr   = fmt_i(uimm_lwsp, RegSp, F3W, rd_full, OPC_LOAD);
        q2_illegal = (rd_full == RegZero);
      end
      3'b011: begin  // C.LDSP; rd x0 is reserved
        q2_instr   = fmt_i(uimm_ldsp, RegSp, F3D, rd_full, OPC_LOAD);
        q2_illegal = (rd_full == RegZero);
      end
      3'b100: begin
        q2_instr   = q2_move;
        q2_illegal = q2_move_illegal;
      end
      3'b110:  q2_instr = fmt_s(uimm_swsp, rs2_full, RegSp, F3W, OPC_STORE);  // C.SWSP
      3'b111:  q2_instr = fmt_s(uimm_sdsp, rs2_full, RegSp, F3D, OPC_STORE);  // C.SDSP
      default: q2_illegal = 1'b1;  // C.FLDSP, C.FSDSP
    endcase
  end

  always_comb begin
    unique case (instr_i[1:0])
      QuadC0: begin
        instr_o   = q0_instr;
        illegal_o = q0_illegal;
      end
      QuadC1: begin
        instr_o   = q1_instr;
        illegal_o = q1_illegal;
      end
      QuadC2: begin
        instr_o   = q2_instr;
        illegal_o = q2_illegal;
      end
      default: begin  // not a compressed instruction
        instr_o   = '0;
        illegal_o = 1'b1;
      end
    endcase
  end

endmodule
