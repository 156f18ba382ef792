// Checker for wh_rr_arb, bound by module type: the grant is one-hot or zero, goes only to a
// requester, and is never zero while some requester asks.
module wh_rr_arb_chk #(
    parameter int unsigned N = 2
) (
    input logic         clk_i,
    input logic         rst_i,
    input logic [N-1:0] req_i,
    input logic [N-1:0] gnt_o
);

  RrArbGrantOneHot_A :
  assert property (@(posedge clk_i) disable iff (rst_i) $onehot0(gnt_o));
  RrArbGrantToRequester_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (gnt_o & ~req_i) == '0);
  RrArbGrantWhenRequest_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (|req_i) |-> (|gnt_o));

endmodule
