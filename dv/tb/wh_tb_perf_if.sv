// Bench copy of the core's merged performance-event vector (core clock domain): per cycle,
// each event's increment (doc/registers.rst, "Performance events"), read by the counter
// check of the scoreboard's commit stream.
interface wh_tb_perf_if (
    input logic clk
);
  logic                         rst;  // the bench's core reset: the increments mean nothing then
  wh_pkg::perf_inc_t            inc;
  // The bench classifier's top-down slot counts of the cycle whose classification inc holds
  // (events EV_TD_DISPATCHED to EV_TD_CORE, in that order).
  logic              [4:0][2:0] td_expect;
endinterface
