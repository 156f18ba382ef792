// Checker for wh_rr_arb, bound by module type: the grant is one-hot or zero, goes only to a
// requester, and is never zero while some requester asks. Fairness: a requester that keeps
// requesting sees at most N - 1 accepted grants to others before its own (the bound the
// formal proof shows), counted per requester and reset when it stops requesting.
module wh_rr_arb_chk #(
    parameter int unsigned N = 2
) (
    input logic         clk_i,
    input logic         rst_i,
    input logic [N-1:0] req_i,
    input logic [N-1:0] gnt_o,
    input logic         advance_i
);

  localparam int unsigned WaitWidth = $clog2(N + 1) + 1;

  logic [N-1:0][WaitWidth-1:0] waits_q;

  for (genvar i = 0; i < N; i++) begin : gen_wait
    always_ff @(posedge clk_i) begin
      if (rst_i || !req_i[i] || (advance_i && gnt_o[i])) begin
        waits_q[i] <= '0;
      end else if (advance_i && (|gnt_o)) begin
        waits_q[i] <= waits_q[i] + 1'b1;
      end
    end

    RrArbFair_A :
    assert property (@(posedge clk_i) disable iff (rst_i) waits_q[i] < WaitWidth'(N));
  end

  RrArbGrantOneHot_A :
  assert property (@(posedge clk_i) disable iff (rst_i) $onehot0(gnt_o));
  RrArbGrantToRequester_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (gnt_o & ~req_i) == '0);
  RrArbGrantWhenRequest_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (|req_i) |-> (|gnt_o));

endmodule
