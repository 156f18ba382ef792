// RV64C expansion: maps a 16-bit instruction to the 32-bit instruction it stands for, from
// the compressed instruction set chapter of the RISC-V unprivileged specification. Reserved
// encodings and the floating-point forms (no F or D in this machine) are illegal.
class wh_rvc_expander;

  localparam bit [6:0] OpcLoad = 7'b0000011;
  localparam bit [6:0] OpcStore = 7'b0100011;
  localparam bit [6:0] OpcOpImm = 7'b0010011;
  localparam bit [6:0] OpcOpImm32 = 7'b0011011;
  localparam bit [6:0] OpcOp = 7'b0110011;
  localparam bit [6:0] OpcOp32 = 7'b0111011;
  localparam bit [6:0] OpcLui = 7'b0110111;
  localparam bit [6:0] OpcBranch = 7'b1100011;
  localparam bit [6:0] OpcJal = 7'b1101111;
  localparam bit [6:0] OpcJalr = 7'b1100111;

  static function bit [31:0] i_type(bit [11:0] imm, bit [4:0] rs1, bit [2:0] f3, bit [4:0] rd,
                                    bit [6:0] opc);
    return {imm, rs1, f3, rd, opc};
  endfunction

  static function bit [31:0] s_type(bit [11:0] imm, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3,
                                    bit [6:0] opc);
    return {imm[11:5], rs2, rs1, f3, imm[4:0], opc};
  endfunction

  static function bit [31:0] r_type(bit [6:0] f7, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3,
                                    bit [4:0] rd, bit [6:0] opc);
    return {f7, rs2, rs1, f3, rd, opc};
  endfunction

  static function bit [31:0] b_type(bit [12:0] off, bit [4:0] rs2, bit [4:0] rs1, bit [2:0] f3);
    return {off[12], off[10:5], rs2, rs1, f3, off[4:1], off[11], OpcBranch};
  endfunction

  static function bit [31:0] j_type(bit [20:0] off, bit [4:0] rd);
    return {off[20], off[10:1], off[11], off[19:12], rd, OpcJal};
  endfunction

  // Returns the 32-bit form; `legal` is cleared for reserved and unsupported encodings.
  static function bit [31:0] expand(bit [15:0] c, output bit legal);
    bit [ 4:0] rd = c[11:7];
    bit [ 4:0] rs2 = c[6:2];
    bit [ 4:0] rdp = {2'b01, c[4:2]};  // rd' / rs2'
    bit [ 4:0] rs1p = {2'b01, c[9:7]};  // rs1' / rd'
    bit [11:0] imm6 = {{7{c[12]}}, c[6:2]};
    bit [ 5:0] shamt = {c[12], c[6:2]};
    bit [12:0] boff = {{5{c[12]}}, c[6:5], c[2], c[11:10], c[4:3], 1'b0};
    bit [20:0] joff = {{10{c[12]}}, c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0};
    legal = 1'b1;
    unique case ({
      c[1:0], c[15:13]
    })
      // Quadrant 0
      5'b00_000: begin  // c.addi4spn
        bit [9:0] nzuimm = {c[10:7], c[12:11], c[5], c[6], 2'b00};
        legal = (nzuimm != 0);
        return i_type({2'b00, nzuimm}, 5'd2, 3'b000, rdp, OpcOpImm);
      end
      5'b00_010: begin  // c.lw
        return i_type({5'b0, c[5], c[12:10], c[6], 2'b00}, rs1p, 3'b010, rdp, OpcLoad);
      end
      5'b00_011: begin  // c.ld
        return i_type({4'b0, c[6:5], c[12:10], 3'b000}, rs1p, 3'b011, rdp, OpcLoad);
      end
      5'b00_110: begin  // c.sw
        return s_type({5'b0, c[5], c[12:10], c[6], 2'b00}, rdp, rs1p, 3'b010, OpcStore);
      end
      5'b00_111: begin  // c.sd
        return s_type({4'b0, c[6:5], c[12:10], 3'b000}, rdp, rs1p, 3'b011, OpcStore);
      end
      // Quadrant 1
      5'b01_000: begin  // c.addi (c.nop when rd = 0)
        return i_type(imm6, rd, 3'b000, rd, OpcOpImm);
      end
      5'b01_001: begin  // c.addiw
        legal = (rd != 0);
        return i_type(imm6, rd, 3'b000, rd, OpcOpImm32);
      end
      5'b01_010: begin  // c.li
        return i_type(imm6, 5'd0, 3'b000, rd, OpcOpImm);
      end
      5'b01_011: begin
        if (rd == 5'd2) begin  // c.addi16sp
          bit [11:0] imm = {{3{c[12]}}, c[4:3], c[5], c[2], c[6], 4'b0000};
          legal = (imm != 0);
          return i_type(imm, 5'd2, 3'b000, 5'd2, OpcOpImm);
        end else begin  // c.lui
          legal = (imm6 != 0);
          return {{15{c[12]}}, c[6:2], rd, OpcLui};
        end
      end
      5'b01_100: begin
        unique case (c[11:10])
          2'b00: return i_type({6'b000000, shamt}, rs1p, 3'b101, rs1p, OpcOpImm);  // c.srli
          2'b01: return i_type({6'b010000, shamt}, rs1p, 3'b101, rs1p, OpcOpImm);  // c.srai
          2'b10: return i_type(imm6, rs1p, 3'b111, rs1p, OpcOpImm);  // c.andi
          default: begin
            unique case ({
              c[12], c[6:5]
            })
              3'b000: return r_type(7'b0100000, rdp, rs1p, 3'b000, rs1p, OpcOp);  // c.sub
              3'b001: return r_type(7'b0000000, rdp, rs1p, 3'b100, rs1p, OpcOp);  // c.xor
              3'b010: return r_type(7'b0000000, rdp, rs1p, 3'b110, rs1p, OpcOp);  // c.or
              3'b011: return r_type(7'b0000000, rdp, rs1p, 3'b111, rs1p, OpcOp);  // c.and
              3'b100: return r_type(7'b0100000, rdp, rs1p, 3'b000, rs1p, OpcOp32);  // c.subw
              3'b101: return r_type(7'b0000000, rdp, rs1p, 3'b000, rs1p, OpcOp32);  // c.addw
              default: begin
                legal = 1'b0;
                return 32'h0;
              end
            endcase
          end
        endcase
      end
      5'b01_101: return j_type(joff, 5'd0);  // c.j
      5'b01_110: return b_type(boff, 5'd0, rs1p, 3'b000);  // c.beqz
      5'b01_111: return b_type(boff, 5'd0, rs1p, 3'b001);  // c.bnez
      // Quadrant 2
      5'b10_000: return i_type({6'b000000, shamt}, rd, 3'b001, rd, OpcOpImm);  // c.slli
      5'b10_010: begin  // c.lwsp
        legal = (rd != 0);
        return i_type({4'b0, c[3:2], c[12], c[6:4], 2'b00}, 5'd2, 3'b010, rd, OpcLoad);
      end
      5'b10_011: begin  // c.ldsp
        legal = (rd != 0);
        return i_type({3'b0, c[4:2], c[12], c[6:5], 3'b000}, 5'd2, 3'b011, rd, OpcLoad);
      end
      5'b10_100: begin
        if (!c[12]) begin
          if (rs2 == 0) begin  // c.jr
            legal = (rd != 0);
            return i_type(12'h0, rd, 3'b000, 5'd0, OpcJalr);
          end
          return r_type(7'b0, rs2, 5'd0, 3'b000, rd, OpcOp);  // c.mv
        end
        if (rs2 == 0) begin
          if (rd == 0) return 32'h00100073;  // c.ebreak
          return i_type(12'h0, rd, 3'b000, 5'd1, OpcJalr);  // c.jalr
        end
        return r_type(7'b0, rs2, rd, 3'b000, rd, OpcOp);  // c.add
      end
      5'b10_110: begin  // c.swsp
        return s_type({4'b0, c[8:7], c[12:9], 2'b00}, rs2, 5'd2, 3'b010, OpcStore);
      end
      5'b10_111: begin  // c.sdsp
        return s_type({3'b0, c[9:7], c[12:10], 3'b000}, rs2, 5'd2, 3'b011, OpcStore);
      end
      default: begin  // floating-point forms and reserved encodings
        legal = 1'b0;
        return 32'h0;
      end
    endcase
  endfunction

endclass
