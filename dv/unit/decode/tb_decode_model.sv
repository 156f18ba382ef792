// Reference model of the decoder, written from the RISC-V unprivileged and privileged
// specifications and the decode unit specification: instructions are recognised by mask and
// match values of their encodings, compressed instructions are expanded from their format
// tables, and the expected uop_t decode fields are built per instruction.
class tb_decode_model;

  // One recognised 32-bit instruction.
  typedef struct {
    bit [31:0] mask;
    bit [31:0] match;
    fu_e       fu;
    op_e       op;
    string     fmt;    // operand format: R, I, SH, S, B, U, J, AMO, CSR, CSRI, NONE, SFENCE
  } pattern_t;

  pattern_t pats          [$];

  // Checked instructions per pattern, and compressed ones per quadrant and funct3.
  int       pat_hits[int];
  int       rvc_hits[int];

  function void add(bit [31:0] mask, bit [31:0] match, fu_e fu, op_e op, string fmt);
    pattern_t p;
    p.mask  = mask;
    p.match = match;
    p.fu    = fu;
    p.op    = op;
    p.fmt   = fmt;
    pats.push_back(p);
  endfunction

  function new();
    add(32'h0000007f, 32'h00000037, FU_ALU, OP_LUI, "U");
    add(32'h0000007f, 32'h00000017, FU_ALU, OP_AUIPC, "U");
    add(32'h0000007f, 32'h0000006f, FU_BRU, OP_JAL, "J");
    add(32'h0000707f, 32'h00000067, FU_BRU, OP_JALR, "I");
    add(32'h0000707f, 32'h00000063, FU_BRU, OP_BEQ, "B");
    add(32'h0000707f, 32'h00001063, FU_BRU, OP_BNE, "B");
    add(32'h0000707f, 32'h00004063, FU_BRU, OP_BLT, "B");
    add(32'h0000707f, 32'h00005063, FU_BRU, OP_BGE, "B");
    add(32'h0000707f, 32'h00006063, FU_BRU, OP_BLTU, "B");
    add(32'h0000707f, 32'h00007063, FU_BRU, OP_BGEU, "B");
    for (int f3 = 0; f3 < 7; f3++) begin
      add(32'h0000707f, 32'h00000003 | (f3 << 12), FU_LD, OP_LOAD, "I");
    end
    for (int f3 = 0; f3 < 4; f3++) begin
      add(32'h0000707f, 32'h00000023 | (f3 << 12), FU_ST, OP_STORE, "S");
    end
    add(32'h0000707f, 32'h00000013, FU_ALU, OP_ADD, "I");
    add(32'h0000707f, 32'h00002013, FU_ALU, OP_SLT, "I");
    add(32'h0000707f, 32'h00003013, FU_ALU, OP_SLTU, "I");
    add(32'h0000707f, 32'h00004013, FU_ALU, OP_XOR, "I");
    // Zicbop: ORI to x0 with imm[4:0] 1 or 3 is prefetch.r / prefetch.w (a load-class hint)
    add(32'h01f07fff, 32'h00106013, FU_LD, OP_PREFETCH, "PF");
    add(32'h01f07fff, 32'h00306013, FU_LD, OP_PREFETCH, "PF");
    add(32'h0000707f, 32'h00006013, FU_ALU, OP_OR, "I");
    add(32'h0000707f, 32'h00007013, FU_ALU, OP_AND, "I");
    add(32'hfc00707f, 32'h00001013, FU_ALU, OP_SLL, "SH");
    add(32'hfc00707f, 32'h00005013, FU_ALU, OP_SRL, "SH");
    add(32'hfc00707f, 32'h40005013, FU_ALU, OP_SRA, "SH");
    add(32'h0000707f, 32'h0000001b, FU_ALU, OP_ADD, "IW");
    add(32'hfe00707f, 32'h0000101b, FU_ALU, OP_SLL, "SHW");
    add(32'hfe00707f, 32'h0000501b, FU_ALU, OP_SRL, "SHW");
    add(32'hfe00707f, 32'h4000501b, FU_ALU, OP_SRA, "SHW");
    add(32'hfe00707f, 32'h00000033, FU_ALU, OP_ADD, "R");
    add(32'hfe00707f, 32'h40000033, FU_ALU, OP_SUB, "R");
    add(32'hfe00707f, 32'h00001033, FU_ALU, OP_SLL, "R");
    add(32'hfe00707f, 32'h00002033, FU_ALU, OP_SLT, "R");
    add(32'hfe00707f, 32'h00003033, FU_ALU, OP_SLTU, "R");
    add(32'hfe00707f, 32'h00004033, FU_ALU, OP_XOR, "R");
    add(32'hfe00707f, 32'h00005033, FU_ALU, OP_SRL, "R");
    add(32'hfe00707f, 32'h40005033, FU_ALU, OP_SRA, "R");
    add(32'hfe00707f, 32'h00006033, FU_ALU, OP_OR, "R");
    add(32'hfe00707f, 32'h00007033, FU_ALU, OP_AND, "R");
    add(32'hfe00707f, 32'h02000033, FU_MUL, OP_MUL, "R");
    add(32'hfe00707f, 32'h02001033, FU_MUL, OP_MULH, "R");
    add(32'hfe00707f, 32'h02002033, FU_MUL, OP_MULHSU, "R");
    add(32'hfe00707f, 32'h02003033, FU_MUL, OP_MULHU, "R");
    add(32'hfe00707f, 32'h02004033, FU_DIV, OP_DIV, "R");
    add(32'hfe00707f, 32'h02005033, FU_DIV, OP_DIVU, "R");
    add(32'hfe00707f, 32'h02006033, FU_DIV, OP_REM, "R");
    add(32'hfe00707f, 32'h02007033, FU_DIV, OP_REMU, "R");
    add(32'hfe00707f, 32'h0000003b, FU_ALU, OP_ADD, "RW");
    add(32'hfe00707f, 32'h4000003b, FU_ALU, OP_SUB, "RW");
    add(32'hfe00707f, 32'h0000103b, FU_ALU, OP_SLL, "RW");
    add(32'hfe00707f, 32'h0000503b, FU_ALU, OP_SRL, "RW");
    add(32'hfe00707f, 32'h4000503b, FU_ALU, OP_SRA, "RW");
    add(32'hfe00707f, 32'h0200003b, FU_MUL, OP_MUL, "RW");
    add(32'hfe00707f, 32'h0200403b, FU_DIV, OP_DIV, "RW");
    add(32'hfe00707f, 32'h0200503b, FU_DIV, OP_DIVU, "RW");
    add(32'hfe00707f, 32'h0200603b, FU_DIV, OP_REM, "RW");
    add(32'hfe00707f, 32'h0200703b, FU_DIV, OP_REMU, "RW");
    add(32'h0000707f, 32'h0000000f, FU_SYS, OP_FENCE, "NONE");
    add(32'h0000707f, 32'h0000100f, FU_SYS, OP_FENCE_I, "NONE");
    // Zicbom, Zicboz: MISC-MEM funct3 010, rd 0, the operation in imm[11:0]
    add(32'hfff07fff, 32'h0000200f, FU_ST, OP_CBO_INVAL, "CBO");
    add(32'hfff07fff, 32'h0010200f, FU_ST, OP_CBO_CLEAN, "CBO");
    add(32'hfff07fff, 32'h0020200f, FU_ST, OP_CBO_FLUSH, "CBO");
    add(32'hfff07fff, 32'h0040200f, FU_ST, OP_CBO_ZERO, "CBO");
    add(32'hffffffff, 32'h00000073, FU_SYS, OP_ECALL, "NONE");
    add(32'hffffffff, 32'h00100073, FU_SYS, OP_EBREAK, "NONE");
    add(32'hffffffff, 32'h30200073, FU_SYS, OP_MRET, "NONE");
    add(32'hffffffff, 32'h10200073, FU_SYS, OP_SRET, "NONE");
    add(32'hffffffff, 32'h7b200073, FU_SYS, OP_DRET, "NONE");
    add(32'hffffffff, 32'h10500073, FU_SYS, OP_WFI, "NONE");
    add(32'hfe007fff, 32'h12000073, FU_SYS, OP_SFENCE_VMA, "SFENCE");
    add(32'h0000707f, 32'h00001073, FU_CSR, OP_CSRRW, "CSR");
    add(32'h0000707f, 32'h00002073, FU_CSR, OP_CSRRS, "CSR");
    add(32'h0000707f, 32'h00003073, FU_CSR, OP_CSRRC, "CSR");
    add(32'h0000707f, 32'h00005073, FU_CSR, OP_CSRRW, "CSRI");
    add(32'h0000707f, 32'h00006073, FU_CSR, OP_CSRRS, "CSRI");
    add(32'h0000707f, 32'h00007073, FU_CSR, OP_CSRRC, "CSRI");
    for (int d = 0; d < 2; d++) begin
      bit [31:0] w;
      w = d ? 32'h0000302f : 32'h0000202f;
      add(32'hf9f0707f, w | 32'h10000000, FU_LD, OP_LR, "AMO");
      add(32'hf800707f, w | 32'h18000000, FU_ST, OP_SC, "AMO");
      add(32'hf800707f, w | 32'h08000000, FU_ST, OP_AMOSWAP, "AMO");
      add(32'hf800707f, w | 32'h00000000, FU_ST, OP_AMOADD, "AMO");
      add(32'hf800707f, w | 32'h20000000, FU_ST, OP_AMOXOR, "AMO");
      add(32'hf800707f, w | 32'h60000000, FU_ST, OP_AMOAND, "AMO");
      add(32'hf800707f, w | 32'h40000000, FU_ST, OP_AMOOR, "AMO");
      add(32'hf800707f, w | 32'h80000000, FU_ST, OP_AMOMIN, "AMO");
      add(32'hf800707f, w | 32'ha0000000, FU_ST, OP_AMOMAX, "AMO");
      add(32'hf800707f, w | 32'hc0000000, FU_ST, OP_AMOMINU, "AMO");
      add(32'hf800707f, w | 32'he0000000, FU_ST, OP_AMOMAXU, "AMO");
    end
  endfunction

  // A random word that matches pattern `idx` (the free bits random).
  function bit [31:0] random_of(int idx);
    bit [31:0] r;
    r = $urandom();
    return (r & ~pats[idx].mask) | pats[idx].match;
  endfunction

  function bit is_link(bit [4:0] r);
    return (r == 1) || (r == 5);
  endfunction

  // Expected decode of a 32-bit word.
  function uop_t decode32(bit [31:0] w);
    uop_t u;
    int hit;
    bit [4:0] rd;
    bit [4:0] rs1;
    bit [4:0] rs2;
    rd  = w[11:7];
    rs1 = w[19:15];
    rs2 = w[24:20];
    hit = -1;
    foreach (pats[i]) begin
      if (hit < 0 && (w & pats[i].mask) == pats[i].match) begin
        hit = i;
      end
    end
    u = '0;
    u.rd = rd;
    u.rs1 = rs1;
    u.rs2 = rs2;
    u.exc_cause = EXC_ILLEGAL_INSTR;
    if (hit < 0) begin
      u.fu        = FU_SYS;
      u.op        = OP_FENCE;
      u.exc_valid = 1'b1;
      return u;
    end
    u.fu = pats[hit].fu;
    u.op = pats[hit].op;
    case (pats[hit].fmt)
      "U": begin
        u.rd_valid = 1;
        u.src2_imm = 1;
        u.src1_pc  = (u.op == OP_AUIPC);
        u.imm      = {w[31:12], 12'b0};
      end
      "J": begin
        u.rd_valid = 1;
        u.src1_pc  = 1;
        u.src2_imm = 1;
        u.imm      = {{11{w[31]}}, w[31], w[19:12], w[20], w[30:21], 1'b0};
        u.br_kind  = is_link(rd) ? BR_CALL : BR_JUMP;
      end
      "I", "IW": begin
        u.rd_valid  = 1;
        u.rs1_valid = 1;
        u.src2_imm  = 1;
        u.imm       = {{20{w[31]}}, w[31:20]};
        u.is_word   = (pats[hit].fmt == "IW");
        if (u.op == OP_JALR) begin
          // Return-address stack hints (unprivileged specification, JALR): rd and rs1 both
          // link registers and different pop, then push.
          if (is_link(rd) && is_link(rs1) && rd != rs1) u.br_kind = BR_CORET;
          else u.br_kind = is_link(rd) ? BR_CALL : (is_link(rs1) ? BR_RET : BR_INDIR);
        end
      end
      "SH", "SHW": begin
        u.rd_valid  = 1;
        u.rs1_valid = 1;
        u.src2_imm  = 1;
        u.is_word   = (pats[hit].fmt == "SHW");
        u.imm       = u.is_word ? {27'b0, w[24:20]} : {26'b0, w[25:20]};
      end
      "S": begin
        u.rs1_valid = 1;
        u.rs2_valid = 1;
        u.src2_imm  = 1;
        u.imm       = {{20{w[31]}}, w[31:25], w[11:7]};
      end
      "B": begin
        u.rs1_valid = 1;
        u.rs2_valid = 1;
        u.imm       = {{19{w[31]}}, w[31], w[7], w[30:25], w[11:8], 1'b0};
        u.br_kind   = BR_COND;
      end
      "R", "RW": begin
        u.rd_valid  = 1;
        u.rs1_valid = 1;
        u.rs2_valid = 1;
        u.is_word   = (pats[hit].fmt == "RW");
      end
      "AMO": begin
        u.rd_valid   = 1;
        u.rs1_valid  = 1;
        u.rs2_valid  = (u.op != OP_LR);
        u.aq         = w[26];
        u.rl         = w[25];
        u.mem_signed = 1;
        u.mem_size   = w[12] ? MEM_D : MEM_W;
      end
      "CSR", "CSRI": begin
        u.rd_valid  = 1;
        u.rs1_valid = (pats[hit].fmt == "CSR");
        u.src2_imm  = (pats[hit].fmt == "CSRI");
        u.imm       = {20'b0, w[31:20]};
        u.serialize = 1;
      end
      "CBO": begin
        u.rs1_valid = 1;
        u.mem_size  = MEM_D;
      end
      "PF": begin
        u.rs1_valid = 1;
        u.src2_imm  = 1;
        u.imm       = {{20{w[31]}}, w[31:25], 5'b0};
      end
      "SFENCE": begin
        u.rs1_valid = 1;
        u.rs2_valid = 1;
        u.serialize = 1;
      end
      default: ;
    endcase
    if (u.fu == FU_LD && u.op == OP_LOAD) begin
      u.mem_size   = mem_size_e'(w[13:12]);
      u.mem_signed = !w[14];
    end
    if (u.fu == FU_ST && u.op == OP_STORE) begin
      u.mem_size = mem_size_e'(w[13:12]);
    end
    if (u.op inside {OP_FENCE_I, OP_MRET, OP_SRET, OP_DRET, OP_WFI}) begin
      u.serialize = 1;
    end
    if (rd == 0) u.rd_valid = 0;
    if (rs1 == 0) u.rs1_valid = 0;
    if (rs2 == 0) u.rs2_valid = 0;
    return u;
  endfunction

  // RVC expansion from the format tables of the C extension (RV64). Returns 0 for a reserved
  // or unsupported encoding.
  function bit expand16(bit [15:0] c, output bit [31:0] w);
    bit [ 4:0] r_hi;  // [11:7]
    bit [ 4:0] r_lo;  // [6:2]
    bit [ 4:0] rp_a;  // x8 + [9:7]
    bit [ 4:0] rp_b;  // x8 + [4:2]
    bit [11:0] imm;
    bit [20:0] joff;
    bit [12:0] boff;
    bit [ 2:0] f3;
    r_hi = c[11:7];
    r_lo = c[6:2];
    rp_a = 5'd8 + c[9:7];
    rp_b = 5'd8 + c[4:2];
    f3   = c[15:13];
    w    = 0;
    if (c[1:0] == 2'b00) begin
      case (f3)
        3'd0: begin
          imm = 0;
          imm[5:4] = c[12:11];
          imm[9:6] = c[10:7];
          imm[2] = c[6];
          imm[3] = c[5];
          if (imm == 0) return 0;
          w = {imm, 5'd2, 3'b000, rp_b, 7'h13};
        end
        3'd2, 3'd6: begin
          imm = 0;
          imm[5:3] = c[12:10];
          imm[2] = c[6];
          imm[6] = c[5];
          if (f3 == 2) w = {imm, rp_a, 3'b010, rp_b, 7'h03};
          else w = {imm[11:5], rp_b, rp_a, 3'b010, imm[4:0], 7'h23};
        end
        3'd3, 3'd7: begin
          imm = 0;
          imm[5:3] = c[12:10];
          imm[7:6] = c[6:5];
          if (f3 == 3) w = {imm, rp_a, 3'b011, rp_b, 7'h03};
          else w = {imm[11:5], rp_b, rp_a, 3'b011, imm[4:0], 7'h23};
        end
        default: return 0;
      endcase
      return 1;
    end
    if (c[1:0] == 2'b01) begin
      imm = {{7{c[12]}}, c[6:2]};
      case (f3)
        3'd0: w = {imm, r_hi, 3'b000, r_hi, 7'h13};
        3'd1: begin
          if (r_hi == 0) return 0;
          w = {imm, r_hi, 3'b000, r_hi, 7'h1b};
        end
        3'd2: w = {imm, 5'd0, 3'b000, r_hi, 7'h13};
        3'd3: begin
          if (r_hi == 2) begin
            bit [11:0] s;
            s = 0;
            s[9] = c[12];
            s[4] = c[6];
            s[6] = c[5];
            s[8:7] = c[4:3];
            s[5] = c[2];
            s[11:10] = {2{c[12]}};
            if (s == 0) return 0;
            w = {s, 5'd2, 3'b000, 5'd2, 7'h13};
          end else begin
            if ({c[12], c[6:2]} == 0) return 0;
            w = {{14{c[12]}}, c[12], c[6:2], r_hi, 7'h37};
          end
        end
        3'd4: begin
          case (c[11:10])
            2'd0: w = {6'b000000, c[12], c[6:2], rp_a, 3'b101, rp_a, 7'h13};
            2'd1: w = {6'b010000, c[12], c[6:2], rp_a, 3'b101, rp_a, 7'h13};
            2'd2: w = {imm, rp_a, 3'b111, rp_a, 7'h13};
            default: begin
              case ({
                c[12], c[6:5]
              })
                3'b000:  w = {7'h20, rp_b, rp_a, 3'b000, rp_a, 7'h33};
                3'b001:  w = {7'h00, rp_b, rp_a, 3'b100, rp_a, 7'h33};
                3'b010:  w = {7'h00, rp_b, rp_a, 3'b110, rp_a, 7'h33};
                3'b011:  w = {7'h00, rp_b, rp_a, 3'b111, rp_a, 7'h33};
                3'b100:  w = {7'h20, rp_b, rp_a, 3'b000, rp_a, 7'h3b};
                3'b101:  w = {7'h00, rp_b, rp_a, 3'b000, rp_a, 7'h3b};
                default: return 0;
              endcase
            end
          endcase
        end
        3'd5: begin
          joff = 0;
          joff[11] = c[12];
          joff[4] = c[11];
          joff[9:8] = c[10:9];
          joff[10] = c[8];
          joff[6] = c[7];
          joff[7] = c[6];
          joff[3:1] = c[5:3];
          joff[5] = c[2];
          joff[20:12] = {9{c[12]}};
          w = {joff[20], joff[10:1], joff[11], joff[19:12], 5'd0, 7'h6f};
        end
        default: begin
          boff = 0;
          boff[8] = c[12];
          boff[4:3] = c[11:10];
          boff[7:6] = c[6:5];
          boff[2:1] = c[4:3];
          boff[5] = c[2];
          boff[12:9] = {4{c[12]}};
          w = {
            boff[12],
            boff[10:5],
            5'd0,
            rp_a,
            (f3 == 6) ? 3'b000 : 3'b001,
            boff[4:1],
            boff[11],
            7'h63
          };
        end
      endcase
      return 1;
    end
    if (c[1:0] == 2'b10) begin
      case (f3)
        3'd0: w = {6'b0, c[12], c[6:2], r_hi, 3'b001, r_hi, 7'h13};
        3'd2: begin
          if (r_hi == 0) return 0;
          imm = 0;
          imm[5] = c[12];
          imm[4:2] = c[6:4];
          imm[7:6] = c[3:2];
          w = {imm, 5'd2, 3'b010, r_hi, 7'h03};
        end
        3'd3: begin
          if (r_hi == 0) return 0;
          imm = 0;
          imm[5] = c[12];
          imm[4:3] = c[6:5];
          imm[8:6] = c[4:2];
          w = {imm, 5'd2, 3'b011, r_hi, 7'h03};
        end
        3'd4: begin
          if (!c[12]) begin
            if (r_lo == 0) begin
              if (r_hi == 0) return 0;
              w = {12'b0, r_hi, 3'b000, 5'd0, 7'h67};
            end else begin
              w = {7'h00, r_lo, 5'd0, 3'b000, r_hi, 7'h33};
            end
          end else begin
            if (r_lo == 0 && r_hi == 0) w = 32'h00100073;
            else if (r_lo == 0) w = {12'b0, r_hi, 3'b000, 5'd1, 7'h67};
            else w = {7'h00, r_lo, r_hi, 3'b000, r_hi, 7'h33};
          end
        end
        3'd6: begin
          imm = 0;
          imm[5:2] = c[12:9];
          imm[7:6] = c[8:7];
          w = {imm[11:5], r_lo, 5'd2, 3'b010, imm[4:0], 7'h23};
        end
        3'd7: begin
          imm = 0;
          imm[5:3] = c[12:10];
          imm[8:6] = c[9:7];
          w = {imm[11:5], r_lo, 5'd2, 3'b011, imm[4:0], 7'h23};
        end
        default: return 0;
      endcase
      return 1;
    end
    return 0;
  endfunction

  // Expected uop of one fetch slot (decode fields, pc, instr, prediction, exceptions).
  function uop_t decode_slot(fetch_slot_t s);
    uop_t        u;
    bit   [31:0] w;
    bit          ok;
    if (s.is_rvc) begin
      ok = expand16(s.instr[15:0], w);
      if (ok) begin
        u = decode32(w);
      end else begin
        u = decode32(32'h0);  // any illegal word gives the illegal uop
        u.rd = s.instr[11:7];
        u.rs1 = 5'd0;
        u.rs2 = 5'd0;
      end
    end else begin
      u = decode32(s.instr);
    end
    if (s.exc_valid) begin
      u           = '0;
      u.fu        = FU_SYS;
      u.op        = OP_FENCE;
      u.exc_valid = 1;
      u.exc_cause = s.exc_cause;
      u.exc_upper = s.exc_upper;
    end
    u.pc          = s.pc;
    u.instr       = s.is_rvc ? {16'b0, s.instr[15:0]} : s.instr;
    u.is_rvc      = s.is_rvc;
    u.pred_taken  = s.pred_taken;
    u.pred_target = s.pred_target;
    u.ftq_idx     = s.ftq_idx;
    return u;
  endfunction

  // Whether a fetch slot holds a branch or jump opcode (a reserved compressed encoding holds
  // none). Decode redirects on a predicted-taken slot only when it does not.
  function bit is_ctrl(fetch_slot_t s);
    bit [31:0] w;
    if (s.exc_valid) return 0;
    if (s.is_rvc) begin
      if (!expand16(s.instr[15:0], w)) return 0;
    end else begin
      w = s.instr;
    end
    return w[6:0] inside {7'h63, 7'h67, 7'h6f};
  endfunction

  // Decode's check of a JAL prediction: taken, target equal in bits 20..1, and bits 63..21 of
  // the prediction equal to those of the pc (a target across a 2 MiB boundary counts as
  // unpredicted; a wrong prediction caught only at execute is allowed by the specification).
  function bit jal_predicted(uop_t u);
    xlen_t t;
    t = jal_target(u);
    return u.pred_taken && u.pred_target[20:1] == t[20:1] && u.pred_target[63:21] == u.pc[63:21];
  endfunction

  // Target of a JAL uop.
  function xlen_t jal_target(uop_t u);
    return u.pc + {{32{u.imm[31]}}, u.imm};
  endfunction

  function xlen_t fall_through(uop_t u);
    return u.pc + (u.is_rvc ? 2 : 4);
  endfunction

  // Records a checked instruction for the coverage summary.
  function void note_checked(uop_t exp);
    if (exp.is_rvc) begin
      int k;
      k = int'({exp.instr[1:0], exp.instr[15:13]});
      rvc_hits[k] = rvc_hits.exists(k) ? rvc_hits[k] + 1 : 1;
    end else begin
      foreach (pats[i]) begin
        if ((exp.instr & pats[i].mask) == pats[i].match) begin
          pat_hits[i] = pat_hits.exists(i) ? pat_hits[i] + 1 : 1;
          break;
        end
      end
    end
  endfunction

  // Number of patterns, and of compressed quadrant/funct3 classes, never checked.
  function int uncovered();
    int n;
    n = 0;
    foreach (pats[i]) if (!pat_hits.exists(i)) n++;
    for (int k = 0; k < 24; k++) if (!rvc_hits.exists(k)) n++;
    return n;
  endfunction

  // Fields compared between model and design. Register numbers are compared where they carry
  // meaning: when the operand is valid, and for CSR instructions (rd, and rs1 as the uimm).
  function string compare(uop_t exp, uop_t got);
    string m;
    m = "";
    if (exp.pc != got.pc) m = {m, " pc"};
    if (exp.instr != got.instr) m = {m, " instr"};
    if (exp.is_rvc != got.is_rvc) m = {m, " is_rvc"};
    if (exp.exc_valid != got.exc_valid) m = {m, " exc_valid"};
    if (exp.exc_valid && exp.exc_cause != got.exc_cause) m = {m, " exc_cause"};
    if (exp.exc_upper != got.exc_upper) m = {m, " exc_upper"};
    if (exp.fu != got.fu) m = {m, " fu"};
    if (exp.op != got.op) m = {m, " op"};
    if (exp.is_word != got.is_word) m = {m, " is_word"};
    if ((exp.fu == FU_LD || exp.fu == FU_ST) && exp.mem_size != got.mem_size) m = {m, " size"};
    if ((exp.fu == FU_LD || exp.fu == FU_ST) && exp.mem_signed != got.mem_signed && exp.op !=
        OP_STORE)
      m = {m, " signed"};
    if (exp.aq != got.aq || exp.rl != got.rl) m = {m, " aqrl"};
    if (exp.rd_valid != got.rd_valid) m = {m, " rd_valid"};
    if (exp.rs1_valid != got.rs1_valid) m = {m, " rs1_valid"};
    if (exp.rs2_valid != got.rs2_valid) m = {m, " rs2_valid"};
    if ((exp.rd_valid || exp.fu == FU_CSR) && exp.rd != got.rd) m = {m, " rd"};
    if ((exp.rs1_valid || exp.fu == FU_CSR) && exp.rs1 != got.rs1) m = {m, " rs1"};
    if (exp.rs2_valid && exp.rs2 != got.rs2) m = {m, " rs2"};
    if (exp.src1_pc != got.src1_pc) m = {m, " src1_pc"};
    if (exp.src2_imm != got.src2_imm) m = {m, " src2_imm"};
    if (exp.imm != got.imm) m = {m, " imm"};
    if (exp.serialize != got.serialize) m = {m, " serialize"};
    if (exp.br_kind != got.br_kind) m = {m, " br_kind"};
    if (exp.pred_taken != got.pred_taken) m = {m, " pred_taken"};
    if (exp.pred_taken && exp.pred_target != got.pred_target) m = {m, " pred_target"};
    if (exp.ftq_idx != got.ftq_idx) m = {m, " ftq_idx"};
    return m;
  endfunction

endclass
