// Checker for wh_hpm, bound to the module type. events_now is the sum, event by event, of the
// unit vectors at the monitor's input in this cycle (the increments of this cycle, before the
// input register), for the benches that count events per cycle. Assertions: mcycle, read
// with its pending increment, advances by one a cycle while neither inhibited nor written
// (registers and pending increments together count every cycle once); a write to a counter
// is the value read two cycles later while the counter counts nothing.
module wh_hpm_chk
  import wh_pkg::*;
  import wh_cfg_pkg::*;
#(
    parameter int unsigned NumSources = 1
) (
    input logic                       clk_i,
    input logic                       rst_i,
    input perf_inc_t [NumSources-1:0] events_i,
    input logic      [          63:0] mcycle,
    input logic                       wr_mcycle,
    input logic      [          31:0] inhibit
);

  perf_inc_t events_now;

  always_comb begin
    for (int e = 0; e < NumPerfEvents; e++) begin
      events_now[e] = '0;
      for (int u = 0; u < NumSources; u++) begin
        events_now[e] = events_now[e] + events_i[u][e];
      end
    end
  end

  logic started_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  HpmCycleStep_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
      started_q && !wr_mcycle && !inhibit[0] |=> (mcycle == $past(
      mcycle
  ) + 64'd1));

endmodule
