// Integer arithmetic of the reference model: the RV64I register and immediate operations and
// the M extension, with the W forms computed on the low 32 bits and sign-extended. Division
// by zero and signed overflow return the values the M extension chapter defines.
class wh_rv_alu;

  static function bit [63:0] sext32(bit [31:0] v);
    return {{32{v[31]}}, v};
  endfunction

  // funct3 and the alternate bit (instr[30]) of OP / OP-IMM; `word` selects the W forms.
  static function bit [63:0] alu(bit [2:0] f3, bit alt, bit [63:0] a, bit [63:0] b, bit word);
    bit [63:0] r;
    bit [ 5:0] sh = word ? {1'b0, b[4:0]} : b[5:0];
    unique case (f3)
      3'b000:  r = alt ? a - b : a + b;
      3'b001:  r = a << sh;
      3'b010:  r = 64'($signed(a) < $signed(b));
      3'b011:  r = 64'(a < b);
      3'b100:  r = a ^ b;
      3'b101: begin
        if (word && alt) begin
          bit signed [31:0] sa = a[31:0];
          sa = sa >>> sh;
          r  = {32'h0, sa};
        end else if (word) begin
          r = {32'h0, a[31:0] >> sh};
        end else if (alt) begin
          bit signed [63:0] sa = a;
          sa = sa >>> sh;
          r  = sa;
        end else begin
          r = a >> sh;
        end
      end
      3'b110:  r = a | b;
      default: r = a & b;
    endcase
    return word ? sext32(r[31:0]) : r;
  endfunction

  static function bit [63:0] muldiv(bit [2:0] f3, bit [63:0] a, bit [63:0] b, bit word);
    bit [127:0] as = {{64{a[63]}}, a};
    bit [127:0] bs = {{64{b[63]}}, b};
    bit [127:0] au = {64'h0, a};
    bit [127:0] bu = {64'h0, b};
    bit [ 63:0] r;
    if (word) begin
      bit [31:0] a32 = a[31:0];
      bit [31:0] b32 = b[31:0];
      bit [31:0] r32;
      unique case (f3)
        3'b000:  r32 = a32 * b32;
        3'b100: begin  // divw
          if (b32 == 0) r32 = '1;
          else if (a32 == 32'h8000_0000 && b32 == '1) r32 = a32;
          else r32 = $signed(a32) / $signed(b32);
        end
        3'b101:  r32 = (b32 == 0) ? '1 : a32 / b32;  // divuw
        3'b110: begin  // remw
          if (b32 == 0) r32 = a32;
          else if (a32 == 32'h8000_0000 && b32 == '1) r32 = '0;
          else r32 = $signed(a32) % $signed(b32);
        end
        3'b111:  r32 = (b32 == 0) ? a32 : a32 % b32;  // remuw
        default: r32 = '0;  // not an RV64M W encoding; rejected by the decoder
      endcase
      return sext32(r32);
    end
    unique case (f3)
      3'b000:  r = a * b;
      3'b001: begin  // mulh
        bit [127:0] p = as * bs;
        r = p[127:64];
      end
      3'b010: begin  // mulhsu
        bit [127:0] p = as * bu;
        r = p[127:64];
      end
      3'b011: begin  // mulhu
        bit [127:0] p = au * bu;
        r = p[127:64];
      end
      3'b100: begin  // div
        if (b == 0) r = '1;
        else if (a == 64'h8000_0000_0000_0000 && b == '1) r = a;
        else r = $signed(a) / $signed(b);
      end
      3'b101:  r = (b == 0) ? '1 : a / b;  // divu
      3'b110: begin  // rem
        if (b == 0) r = a;
        else if (a == 64'h8000_0000_0000_0000 && b == '1) r = '0;
        else r = $signed(a) % $signed(b);
      end
      default: r = (b == 0) ? a : a % b;  // remu
    endcase
    return r;
  endfunction

  static function bit branch_taken(bit [2:0] f3, bit [63:0] a, bit [63:0] b);
    unique case (f3)
      3'b000:  return a == b;
      3'b001:  return a != b;
      3'b100:  return $signed(a) < $signed(b);
      3'b101:  return $signed(a) >= $signed(b);
      3'b110:  return a < b;
      default: return a >= b;
    endcase
  endfunction

endclass
