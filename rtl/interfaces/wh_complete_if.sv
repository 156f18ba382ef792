// Completion reports to the ROB, one per write-back port. A pair reports its head and its
// tail on consecutive cycles of the same port. Exceptions are recorded in the ROB entry and
// taken when it reaches the head.
interface wh_complete_if #(
    parameter int unsigned N = 1
);
  import wh_pkg::*;

  complete_t [N-1:0] port;

  modport source(output port);
  modport rob(input port);
endinterface
