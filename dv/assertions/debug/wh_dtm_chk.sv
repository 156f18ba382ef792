// Checker for wh_dtm, bound by module type. Core side: the DMI master has at most one request
// in flight, presents a request only with none in flight and never while the core's reset is
// seen, and holds it until accepted; a response is forwarded for the request in flight, every
// response finds room, one the debug module did not give is a failure, and a request in
// flight ends only with its response. tck side: a request is sent only when none is in flight
// and no sticky error is set; busy ends only with a response and a sticky error only with
// dmireset (the core's reset changes neither). TDO: the output enable is 0 while TRST is
// asserted (sampled on the core clock, so also while tck is stopped) and otherwise equals
// the TAP being in Shift-IR or Shift-DR at each rising edge of tck.
module wh_dtm_chk
  import wh_dbg_pkg::*;
(
    input logic       clk_i,
    input logic       tck_i,
    input logic       xing_rst_clk,
    input logic       xing_rst_tck,
    input logic       core_rst_clk,
    input logic       req_valid,
    input logic       req_ready,
    input logic [6:0] req_addr,
    input logic       resp_valid,
    input logic       resp_ready,
    input logic       outstanding_q,
    input logic       resp_push,
    input logic       resp_push_ready,
    input logic [1:0] resp_push_op,
    input logic       req_push,
    input logic       resp_pop_valid,
    input logic       dmireset,
    input logic       busy_q,
    input logic [1:0] sticky_q,
    input logic       trst_ni,
    input logic       tap_rst,
    input logic       tap_shift,
    input logic       tdo_oe_o
);

  logic dm_resp;  // the debug module's response for the request in flight

  assign dm_resp = resp_valid && outstanding_q;

  DtmReqOnlyIdle_A :
  assert property (@(posedge clk_i) disable iff (xing_rst_clk) req_valid |-> !outstanding_q);
  DtmNoReqInCoreReset_A :
  assert property (@(posedge clk_i) disable iff (xing_rst_clk) core_rst_clk |-> !req_valid);
  DtmReqHeld_A :
  assert property (@(posedge clk_i) disable iff (xing_rst_clk || core_rst_clk)
    (req_valid && !req_ready) |=> (req_valid && $stable(
      req_addr
  )));
  DtmRespTaken_A :
  assert property (@(posedge clk_i) disable iff (xing_rst_clk)
    (resp_valid && resp_ready && outstanding_q) |-> resp_push);
  DtmRespRoom_A :
  assert property (@(posedge clk_i) disable iff (xing_rst_clk) resp_push |-> resp_push_ready);
  DtmRespFailedWithoutDm_A :
  assert property (@(posedge clk_i) disable iff (xing_rst_clk)
    (resp_push && !dm_resp) |-> (resp_push_op == DmiRespFailed));
  DtmOutstandingEnds_A :
  assert property (@(posedge clk_i) disable iff (xing_rst_clk)
    (outstanding_q && !resp_push) |=> outstanding_q);
  DtmPushIdle_A :
  assert property (@(posedge tck_i) disable iff (xing_rst_tck)
    req_push |-> (!busy_q && (sticky_q == 2'd0)));
  DtmBusyEnds_A :
  assert property (@(posedge tck_i) disable iff (xing_rst_tck)
    (busy_q && !resp_pop_valid) |=> busy_q);
  DtmStickyKept_A :
  assert property (@(posedge tck_i) disable iff (xing_rst_tck)
    ((sticky_q != 2'd0) && !dmireset) |=> $stable(
      sticky_q
  ));
  DtmTdoOffInTrst_A :
  assert property (@(posedge clk_i) !trst_ni |-> !tdo_oe_o);
  DtmTdoOnlyInShift_A :
  assert property (@(posedge tck_i) disable iff (tap_rst) tdo_oe_o == tap_shift);

endmodule
