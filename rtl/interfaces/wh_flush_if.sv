// Pipeline kills, broadcast to every unit that holds speculative state.
//   br_kill:   the oldest mispredicted branch of the previous cycle's execute stage. Every
//              operation strictly younger than br_rob_id is removed this cycle; rename
//              restores checkpoint br_ckpt. Driven by the execute unit.
//   flush_all: commit discards everything in flight (trap, interrupt, serialising
//              instruction, ordering violation); rename restores the committed map. Driven by
//              the ROB from a flop, the cycle after its decision (the ROB is already empty
//              and has taken that cycle's retirements). When both are high, flush_all wins.
interface wh_flush_if;
  import wh_pkg::*;

  logic    br_kill;
  rob_id_t br_rob_id;
  ckpt_t   br_ckpt;
  logic    flush_all;

  modport branch(output br_kill, output br_rob_id, output br_ckpt, input flush_all);
  modport commit(output flush_all, input br_kill, input br_rob_id, input br_ckpt);
  modport sink(input br_kill, input br_rob_id, input br_ckpt, input flush_all);
endinterface
