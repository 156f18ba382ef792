// AMO reference of the data-cache and load-store unit benches, written from the A extension:
// the value an AMO writes, from the old memory word and the operand (both aligned to their
// 8-byte word). A word AMO operates on the half addressed by `hi`, with sign extension for the
// signed comparisons, and the result is placed in both halves (the byte mask keeps one).
package tb_amo_ref_pkg;

  import wh_pkg::*;

  function automatic logic [63:0] amo_ref(op_e op, mem_size_e size, logic hi, logic [63:0] old,
                                          logic [63:0] src);
    logic signed [63:0] a;
    logic signed [63:0] b;
    logic [63:0] r;
    if (size == MEM_W) begin
      a = hi ? {{32{old[63]}}, old[63:32]} : {{32{old[31]}}, old[31:0]};
      b = hi ? {{32{src[63]}}, src[63:32]} : {{32{src[31]}}, src[31:0]};
    end else begin
      a = old;
      b = src;
    end
    unique case (op)
      OP_AMOADD: r = a + b;
      OP_AMOXOR: r = a ^ b;
      OP_AMOAND: r = a & b;
      OP_AMOOR: r = a | b;
      OP_AMOMIN: r = (a < b) ? a : b;
      OP_AMOMAX: r = (a > b) ? a : b;
      OP_AMOMINU:
      r = (size == MEM_W) ? ((a[31:0] < b[31:0]) ? a : b) : (($unsigned(a) < $unsigned(b)) ? a : b);
      OP_AMOMAXU:
      r = (size == MEM_W) ? ((a[31:0] > b[31:0]) ? a : b) : (($unsigned(a) > $unsigned(b)) ? a : b);
      default: r = b;
    endcase
    if (size == MEM_W) begin
      r = {r[31:0], r[31:0]};
    end
    return r;
  endfunction

endpackage
