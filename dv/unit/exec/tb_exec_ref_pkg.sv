// Reference arithmetic for the execute-block benches, written from the RV64I and M extension
// definitions: integer operations, branch decisions and targets, multiplication (products of
// the sign- or zero-extended operands in 128 bits) and division with the rules for division
// by zero and signed overflow. Used by the exec, mul and div benches.
package tb_exec_ref_pkg;
  import wh_pkg::*;

  function automatic xlen_t sx32(logic [31:0] v);
    return {{32{v[31]}}, v};
  endfunction

  // Integer register and immediate operations; b is rs2 or the sign-extended immediate.
  function automatic xlen_t ref_alu(op_e op, logic is_word, xlen_t a, xlen_t b, xlen_t pc);
    logic        [31:0] aw;
    logic signed [63:0] sa;
    logic signed [31:0] saw;
    aw  = a[31:0];
    sa  = a;
    saw = aw;
    unique case (op)
      OP_ADD:   return is_word ? sx32(aw + b[31:0]) : a + b;
      OP_SUB:   return is_word ? sx32(aw - b[31:0]) : a - b;
      OP_SLL:   return is_word ? sx32(aw << b[4:0]) : a << b[5:0];
      OP_SRL:   return is_word ? sx32(aw >> b[4:0]) : a >> b[5:0];
      // Arithmetic shifts on signed variables: in a conditional expression with an unsigned
      // operand, >>> would shift logically.
      OP_SRA: begin
        if (is_word) return sx32(saw >>> b[4:0]);
        return sa >>> b[5:0];
      end
      OP_SLT:   return ($signed(a) < $signed(b)) ? 64'd1 : 64'd0;
      OP_SLTU:  return (a < b) ? 64'd1 : 64'd0;
      OP_XOR:   return a ^ b;
      OP_OR:    return a | b;
      OP_AND:   return a & b;
      OP_LUI:   return b;
      OP_AUIPC: return pc + b;
      default:  return 'x;
    endcase
  endfunction

  function automatic logic ref_taken(op_e op, xlen_t a, xlen_t b);
    unique case (op)
      OP_BEQ:  return a == b;
      OP_BNE:  return a != b;
      OP_BLT:  return $signed(a) < $signed(b);
      OP_BGE:  return $signed(a) >= $signed(b);
      OP_BLTU: return a < b;
      OP_BGEU: return a >= b;
      default: return 1'b1;  // JAL, JALR
    endcase
  endfunction

  function automatic xlen_t ref_target(op_e op, xlen_t a, xlen_t pc, xlen_t imm);
    xlen_t t;
    if (op == OP_JALR) begin
      t = a + imm;
      t[0] = 1'b0;
      return t;
    end
    return pc + imm;
  endfunction

  function automatic xlen_t ref_mul(op_e op, logic is_word, xlen_t a, xlen_t b);
    logic signed [127:0] sa;
    logic signed [127:0] sb;
    logic        [127:0] ua;
    logic        [127:0] ub;
    logic        [127:0] p;
    sa = {{64{a[63]}}, a};
    sb = {{64{b[63]}}, b};
    ua = {64'b0, a};
    ub = {64'b0, b};
    unique case (op)
      OP_MUL: begin
        p = ua * ub;
        return is_word ? sx32(p[31:0]) : p[63:0];
      end
      OP_MULH: begin
        p = sa * sb;
        return p[127:64];
      end
      OP_MULHSU: begin
        p = sa * $signed(ub);
        return p[127:64];
      end
      OP_MULHU: begin
        p = ua * ub;
        return p[127:64];
      end
      default: return 'x;
    endcase
  endfunction

  // Quotient rounds toward zero; x / 0 = -1, x % 0 = x; most negative / -1 = most negative
  // with remainder 0. Word forms use the low 32 bits and sign-extend the 32-bit result.
  function automatic xlen_t ref_div(op_e op, logic is_word, xlen_t a, xlen_t b);
    longint          sa;
    longint          sb;
    longint unsigned ua;
    longint unsigned ub;
    int              wa;
    int              wb;
    int unsigned     uwa;
    int unsigned     uwb;
    int              wr;
    if (!is_word) begin
      sa = a;
      sb = b;
      ua = a;
      ub = b;
      unique case (op)
        OP_DIV:
        return (sb == 0) ? '1 : ((sa == 64'sh8000_0000_0000_0000 && sb == -1) ? a :
                        xlen_t'(sa / sb));
        OP_DIVU: return (ub == 0) ? '1 : xlen_t'(ua / ub);
        OP_REM:
        return (sb == 0) ? a : ((sa == 64'sh8000_0000_0000_0000 && sb == -1) ? '0 :
                        xlen_t'(sa % sb));
        OP_REMU: return (ub == 0) ? a : xlen_t'(ua % ub);
        default: return 'x;
      endcase
    end
    wa  = a[31:0];
    wb  = b[31:0];
    uwa = a[31:0];
    uwb = b[31:0];
    unique case (op)
      OP_DIV:  wr = (wb == 0) ? -1 : ((wa == 32'sh8000_0000 && wb == -1) ? wa : wa / wb);
      OP_DIVU: wr = (uwb == 0) ? -1 : int'(uwa / uwb);
      OP_REM:  wr = (wb == 0) ? wa : ((wa == 32'sh8000_0000 && wb == -1) ? 0 : wa % wb);
      OP_REMU: wr = (uwb == 0) ? int'(uwa) : int'(uwa % uwb);
      default: wr = 'x;
    endcase
    return sx32(wr);
  endfunction

  // Operands for arithmetic tests: corner values, powers of two, small and random values.
  function automatic xlen_t pick_operand();
    xlen_t corners[12];
    corners = '{
        64'h0,
        64'h1,
        '1,
        64'h8000_0000_0000_0000,
        64'h7fff_ffff_ffff_ffff,
        64'hffff_ffff,
        64'h8000_0000,
        64'h7fff_ffff,
        64'hffff_ffff_8000_0000,
        64'h2,
        64'h3,
        64'hffff_0000_ffff_0000
    };
    unique case ($urandom_range(
        4
    ))
      0: return corners[$urandom_range(11)];
      1: return xlen_t'(1) << $urandom_range(63);
      2: return xlen_t'($urandom_range(1000));
      default: return {$urandom, $urandom};
    endcase
  endfunction

endpackage
