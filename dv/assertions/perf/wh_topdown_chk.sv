// Checker for wh_topdown, bound to the module type: every cycle the slot counts of the
// classified (registered) cycle add up to DecodeWidth, at most one empty-slot category is
// non-zero, the combined event is the sum of dispatched and recovery slots, and rename
// dispatched nothing in a kill or flush cycle (the recovery accounting relies on it), and no
// slot is front-end bound in a cycle in which rename was not ready for decode's input
// (front-end bound slots are those the back end could have taken), and recovery outside a kill
// cycle counts only while RN2 is empty. Cover points: each category counts at least once, a
// back-end stall counts while decode offers nothing, and the cycle of a group still in RN1
// with RN2 empty counts front-end bound.
module wh_topdown_chk
  import wh_pkg::*;
  import wh_cfg_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_i,
    input logic                   kill,
    input logic [DecodeWidth-1:0] dispatch,
    input logic                   decode_valid_q,
    input logic                   decode_ready_q,
    input logic                   rn2_valid_q,
    input logic [            2:0] disp_inc,
    input logic [            2:0] rec_inc,
    input logic [            2:0] fe_inc,
    input logic [            2:0] mem_inc,
    input logic [            2:0] core_inc,
    input logic [            2:0] disp_rec_inc
);

  logic started_q;  // the registered counts hold a classified cycle

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  logic [4:0] sum;
  assign sum = 5'(disp_inc) + 5'(rec_inc) + 5'(fe_inc) + 5'(mem_inc) + 5'(core_inc);

  TdSlotsAddUp_A :
  assert property (@(posedge clk_i) disable iff (rst_i) started_q |-> (sum == 5'(DecodeWidth)));
  TdOneEmptyCategory_A :
  assert property (@(posedge clk_i) disable iff (rst_i) $countones(
      {rec_inc != 0, fe_inc != 0, mem_inc != 0, core_inc != 0}
  ) <= 1);
  TdDispRecovery_A :
  assert property (@(posedge clk_i) disable iff (rst_i) disp_rec_inc == 3'(disp_inc + rec_inc));
  TdFrontendOnlyWhenReady_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (fe_inc != 0) |-> decode_ready_q);
  TdRecoveryOnlyRn2Empty_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (rec_inc != 0) && !kill |-> !rn2_valid_q);
  TdNoDispatchOnKill_A :
  assert property (@(posedge clk_i) disable iff (rst_i) kill |-> (dispatch == '0));

  TdDispatched_C :
  cover property (@(posedge clk_i) disable iff (rst_i) disp_inc != 0);
  TdRecovery_C :
  cover property (@(posedge clk_i) disable iff (rst_i) rec_inc != 0);
  TdFrontend_C :
  cover property (@(posedge clk_i) disable iff (rst_i) fe_inc != 0);
  TdMemory_C :
  cover property (@(posedge clk_i) disable iff (rst_i) mem_inc != 0);
  TdBackendWithoutInput_C :
  cover property (@(posedge clk_i) disable iff (rst_i)
    !decode_valid_q && !decode_ready_q && ((mem_inc != 0) || (core_inc != 0)));
  TdFrontendGroupInRn1_C :
  cover property (@(posedge clk_i) disable iff (rst_i)
    decode_valid_q && decode_ready_q && !rn2_valid_q && (fe_inc != 0));
  TdCore_C :
  cover property (@(posedge clk_i) disable iff (rst_i) core_inc != 0);

endmodule
