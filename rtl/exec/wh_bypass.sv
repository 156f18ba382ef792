// Operand bypass: selects the value of physical register preg_i from the write-back sources
// that hold it this cycle, or the fallback value (register-file read or an earlier stage's
// operand) when no source matches.
// Latency: combinational. Sources are one-hot by construction (one producer per register in
// flight); the select is an AND-OR multiplexer, and the checker asserts the one-hot property.
module wh_bypass
  import wh_pkg::*;
  import wh_exec_pkg::*;
#(
    parameter int unsigned NumSrc = NumWbSources
) (
    input  logic                 en_i,        // the operand is a register; otherwise no compare
    input  preg_t                preg_i,
    input  xlen_t                fallback_i,
    input  bypass_t [NumSrc-1:0] src_i,
    output xlen_t                data_o
);

  if (NumSrc == 0) begin : gen_param_check
    $error("wh_bypass: NumSrc must be at least 1");
  end

  logic  [NumSrc-1:0] match;
  logic               hit;
  xlen_t              bypass_data;

  always_comb begin
    bypass_data = '0;
    for (int unsigned s = 0; s < NumSrc; s++) begin
      match[s] = en_i && src_i[s].valid && (src_i[s].preg == preg_i);
      bypass_data = bypass_data | ({XLEN{match[s]}} & src_i[s].data);
    end
  end

  assign hit    = |match;
  assign data_o = hit ? bypass_data : fallback_i;

endmodule
