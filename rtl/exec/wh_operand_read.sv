// Register-read stage operands of one operation: drives the two register-file read addresses
// and returns rs1 and rs2, each taken from a matching write-back bypass source or else from
// the register file, and zero when the operation does not read that register.
// Latency: combinational, within the RR stage.
module wh_operand_read
  import wh_pkg::*;
  import wh_exec_pkg::*;
#(
    parameter int unsigned NumBypass = NumWbSources
) (
    // Source registers of the operation
    input  logic                    rs1_valid_i,
    input  preg_t                   rs1_preg_i,
    input  logic                    rs2_valid_i,
    input  preg_t                   rs2_preg_i,
    // Register-file read ports (rs1, rs2)
    output preg_t   [          1:0] rf_addr_o,
    input  xlen_t   [          1:0] rf_data_i,
    // Write-back bypass sources
    input  bypass_t [NumBypass-1:0] bypass_i,
    // Operand values
    output xlen_t                   rs1_o,
    output xlen_t                   rs2_o
);

  xlen_t rs1_byp;
  xlen_t rs2_byp;

  assign rf_addr_o[0] = rs1_preg_i;
  assign rf_addr_o[1] = rs2_preg_i;

  wh_bypass #(
      .NumSrc(NumBypass)
  ) i_byp_rs1 (
      .en_i      (rs1_valid_i),
      .preg_i    (rs1_preg_i),
      .fallback_i(rf_data_i[0]),
      .src_i     (bypass_i),
      .data_o    (rs1_byp)
  );

  wh_bypass #(
      .NumSrc(NumBypass)
  ) i_byp_rs2 (
      .en_i      (rs2_valid_i),
      .preg_i    (rs2_preg_i),
      .fallback_i(rf_data_i[1]),
      .src_i     (bypass_i),
      .data_o    (rs2_byp)
  );

  assign rs1_o = rs1_valid_i ? rs1_byp : '0;
  assign rs2_o = rs2_valid_i ? rs2_byp : '0;

endmodule
