// Checker for wh_age_matrix, bound by module type: oldest_o is one-hot when any entry requests,
// zero otherwise, and selects only a requesting entry.
module wh_age_matrix_chk #(
    parameter int unsigned N = 4
) (
    input logic         clk_i,
    input logic         rst_i,
    input logic [N-1:0] req_i,
    input logic [N-1:0] oldest_o
);

  AgeMatrixOneHot_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (|req_i) |-> $onehot(oldest_o));
  AgeMatrixNoneWithoutRequest_A :
  assert property (@(posedge clk_i) disable iff (rst_i) !(|req_i) |-> (oldest_o == '0));
  AgeMatrixOnlyRequester_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (oldest_o & ~req_i) == '0);

endmodule
