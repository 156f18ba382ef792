// Checker for wh_mdu, bound by module type: the write-back register has at most one source
// per cycle, the scheduler honours port_block and div_busy (no divide reaches RR the cycle
// after div_busy), a divide's result enters write-back the cycle after its tag broadcast, and
// a CSR operation in EX never meets a multiply result entering write-back (younger multiplies
// and divides may be in flight: the CSR operation executes at the ROB head).
module wh_mdu_chk (
    input logic clk_i,
    input logic rst_i,
    input logic issue_valid_i,
    input logic port_block_o,
    input logic div_busy_o,
    input logic issue_is_div,
    input logic ex_is_csr,
    input logic mul_valid,
    input logic mul_busy,
    input logic div_accept,
    input logic div_busy,
    input logic wb_valid_q
);

  MduWbOneSource_A :
  assert property (@(posedge clk_i) disable iff (rst_i) $onehot0(
      {ex_is_csr, mul_valid, div_accept}
  ));
  MduPortBlockHonoured_A :
  assert property (@(posedge clk_i) disable iff (rst_i) port_block_o |=> !issue_valid_i);
  MduDivBusyHonoured_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    div_busy_o |=> !(issue_valid_i && issue_is_div));
  MduDivWbAfterWakeup_A :
  assert property (@(posedge clk_i) disable iff (rst_i) div_accept |=> wb_valid_q);
  MduCsrNoMulResult_A :
  assert property (@(posedge clk_i) disable iff (rst_i) ex_is_csr |-> !mul_valid);
  // Younger multiplies and divides in flight beside a CSR operation (not required).
  MduCsrBesideMul_C :
  cover property (@(posedge clk_i) disable iff (rst_i) ex_is_csr && (mul_busy || div_busy));

endmodule
