// Load pipes to scheduler: speculative wakeup of load consumers assuming an L1 hit.
// For a load selected in S on load pipe n (0 MEM0, 1 MEM1), bus[n] carries its destination tag
// in S+2 (its address stage); consumers may then be selected in S+3 and execute in S+5, when
// the load's data is on the load write-back bypass. cancel[n] high in cycle C withdraws the
// broadcast that bus[n] carried in C-2 (the same load, now in its response stage S+4): the
// load missed, was nacked, missed the DTLB, waits on a store, faulted or was killed. With
// cancel[n] low in C that broadcast is confirmed and the data arrives in C+1. A cancelled load
// replays from the load queue and later broadcasts on the non-speculative load wakeup bus
// (wh_wakeup_if); a confirmed one also broadcasts there in C, so units that must never see a
// speculative ready bit (the rename busy table) listen only to that bus.
interface wh_spec_wakeup_if #(
    parameter int unsigned N = 2
);
  import wh_pkg::*;

  wakeup_t [N-1:0] bus;     // speculative tag broadcast, per load pipe, in S+2
  logic    [N-1:0] cancel;  // in C: bus[n] of C-2 is withdrawn

  modport source(output bus, output cancel);
  modport sink(input bus, input cancel);
endinterface
