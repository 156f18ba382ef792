// AMO arithmetic on one aligned 8-byte word (combinational).
//
// old_i is the memory word, src_i the operand aligned like it (byte i in [8i+7:8i]); a word
// AMO operates on the 32-bit half selected by word_hi_i, with sign extension for the signed
// comparisons. The result is returned in the same lane; the caller writes only the lanes of
// its byte mask. OP_SC and OP_AMOSWAP return the operand.
module wh_dcache_amo
  import wh_pkg::*;
(
    input  op_e              op_i,
    input  mem_size_e        size_i,
    input  logic             word_hi_i,
    input  logic      [63:0] old_i,
    input  logic      [63:0] src_i,
    output logic      [63:0] result_o
);

  logic        is_word;
  logic [63:0] a;
  logic [63:0] b;
  logic [63:0] r;
  logic        lt_signed;
  logic        lt_unsigned;

  assign is_word = (size_i == MEM_W);

  // Operands: a word AMO uses the addressed half, sign-extended
  always_comb begin
    if (is_word) begin
      a = word_hi_i ? sext32(old_i[63:32]) : sext32(old_i[31:0]);
      b = word_hi_i ? sext32(src_i[63:32]) : sext32(src_i[31:0]);
    end else begin
      a = old_i;
      b = src_i;
    end
  end

  assign lt_signed   = $signed(a) < $signed(b);
  assign lt_unsigned = is_word ? (a[31:0] < b[31:0]) : (a < b);

  always_comb begin
    unique case (op_i)
      OP_AMOADD:  r = a + b;
      OP_AMOXOR:  r = a ^ b;
      OP_AMOAND:  r = a & b;
      OP_AMOOR:   r = a | b;
      OP_AMOMIN:  r = lt_signed ? a : b;
      OP_AMOMAX:  r = lt_signed ? b : a;
      OP_AMOMINU: r = lt_unsigned ? a : b;
      OP_AMOMAXU: r = lt_unsigned ? b : a;
      default:    r = b;  // OP_AMOSWAP, OP_SC, OP_STORE
    endcase
  end

  // A word result is placed in both halves; the byte mask keeps the addressed one.
  assign result_o = is_word ? {2{r[31:0]}} : r;

endmodule
