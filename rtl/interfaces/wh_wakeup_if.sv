// Tag broadcast buses. A tag broadcast in cycle X readies its consumers for select in X+1;
// the value is then readable by the consumer's register-read stage in X+2 or, at the latest,
// by its execute stage in X+3 through the write-back bypass. The scheduler drives the buses of
// fixed-latency operations itself; the divider, the CSR port and the load pipes drive theirs.
interface wh_wakeup_if #(
    parameter int unsigned N = 1
);
  import wh_pkg::*;

  wakeup_t [N-1:0] bus;

  modport source(output bus);
  modport sink(input bus);
endinterface
