// Rename to scheduler: up to DecodeWidth issue-queue entries a cycle (a pair is one entry).
// The scheduler raises `ready` when DecodeWidth entries are free; rename writes only then.
// Source ready bits already include the wakeups broadcast in the dispatch cycle.
interface wh_dispatch_if;
  import wh_pkg::*;
  import wh_cfg_pkg::*;

  logic         [DecodeWidth-1:0] valid;
  iq_dispatch_t [DecodeWidth-1:0] entry;
  logic                           ready;

  modport rename(output valid, output entry, input ready);
  modport sched(input valid, input entry, output ready);
endinterface
