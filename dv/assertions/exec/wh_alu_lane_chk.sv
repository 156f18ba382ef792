// Checker for wh_alu_lane, bound by module type: the scheduler leaves the lane empty in the
// cycle after a pair, pairs arrive only on lanes with a waiting station, a pair's head is an
// ALU operation and its tail an ALU operation, a branch or a store that takes at least one
// operand from the head.
module wh_alu_lane_chk
  import wh_pkg::*;
#(
    parameter bit HasPair = 1'b1
) (
    input logic      clk_i,
    input logic      rst_i,
    input logic      issue_valid_i,
    input exec_uop_t issue_uop_i,
    input logic      issue_is_pair_i,
    input exec_uop_t issue_tail_i,
    input logic      ws_valid_q,
    input logic      wb_valid_q,
    input logic      ex_valid_q
);

  logic pair_issue;

  assign pair_issue = issue_valid_i && issue_is_pair_i;

  LaneEmptyAfterPair_A :
  assert property (@(posedge clk_i) disable iff (rst_i) ws_valid_q |-> !issue_valid_i);
  LanePairNeedsStation_A :
  assert property (@(posedge clk_i) disable iff (rst_i) pair_issue |-> HasPair);
  LanePairHeadAlu_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    pair_issue |-> (issue_uop_i.fu == FU_ALU) && issue_uop_i.rd_valid);
  LanePairTailKind_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    pair_issue |-> (issue_tail_i.fu inside {FU_ALU, FU_BRU, FU_ST}));
  LanePairTailUsesHead_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    pair_issue |-> (issue_tail_i.rs1_from_head || issue_tail_i.rs2_from_head));
  LaneStationFollowsPair_A :
  assert property (@(posedge clk_i) disable iff (rst_i) ws_valid_q |-> $past(pair_issue));
  LaneIssueKnown_A :
  assert property (@(posedge clk_i) disable iff (rst_i) !$isunknown(issue_valid_i));
  LaneStateKnown_A :
  assert property (@(posedge clk_i) disable iff (rst_i) !$isunknown(
      {ws_valid_q, ex_valid_q, wb_valid_q}
  ));

endmodule
