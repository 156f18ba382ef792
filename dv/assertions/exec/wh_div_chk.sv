// Checker for wh_div, bound by module type: operations are captured only while idle, a
// result offered is held until accepted or killed, the divider leaves its busy state within
// the longest division, and the held branch mask never keeps a bit of the previous cycle's
// resolve broadcast (the checkpoint may be reused from this cycle on).
module wh_div_chk
  import wh_pkg::*;
(
    input logic     clk_i,
    input logic     rst_i,
    input logic     in_valid_i,
    input logic     busy_o,
    input logic     done_valid_o,
    input logic     done_ready_i,
    input logic     live,
    input br_mask_t br_mask_q,
    input br_mask_t resolve_mask
);

  // Capture, magnitude, normalisation, 64 steps, sign fix, offer.
  localparam int unsigned MaxBusy = 70;

  DivNoCaptureWhileBusy_A :
  assert property (@(posedge clk_i) disable iff (rst_i) in_valid_i |-> !busy_o);
  DivDoneHeld_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    (done_valid_o && !done_ready_i) |=> (done_valid_o || !$past(
      live
  ) || !live));
  DivDoneLeavesBusy_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (done_valid_o && done_ready_i) |=> !busy_o);
  DivMaskResolved_A :
  assert property (@(posedge clk_i) disable iff (rst_i) busy_o |-> (br_mask_q & $past(
      resolve_mask
  )) == '0);
  DivBusyBounded_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    (busy_o && !done_valid_o) [*MaxBusy] |-> 1'b0);

endmodule
