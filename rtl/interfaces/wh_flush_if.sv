// Pipeline kills, broadcast to every unit that holds speculative state. Every signal comes
// from a flop of its driver, so a unit spends at most one or two levels of logic on a kill.
//   br_kill:      the oldest mispredicted branch of the previous cycle's execute stage.
//                 Every operation strictly younger than br_rob_id is removed this cycle;
//                 rename restores checkpoint br_ckpt. Driven by the execute unit.
//   kill_mask:    with br_kill, the checkpoint bits of the mispredicted branches of the
//                 previous cycle (zero without br_kill). An operation whose br_mask shares a
//                 bit with it is removed: the same set as the br_rob_id compare, found with
//                 one AND-OR (wh_pkg::br_mask_killed). Units that hold no br_mask (the ROB,
//                 rename's checkpoints) use br_rob_id.
//   resolve_mask: the checkpoint bits of the branches of the previous cycle's execute stage
//                 that resolved as predicted and are not killed. Every holder clears them
//                 from its masks this cycle (wh_pkg::br_mask_resolve), entries written this
//                 cycle included; rename frees those checkpoints at the end of this cycle.
//   flush_all:    commit discards everything in flight (trap, interrupt, serialising
//                 instruction, ordering violation); rename restores the committed map. Driven
//                 by the ROB from a flop, the cycle after its decision (the ROB is already
//                 empty and has taken that cycle's retirements). When both are high,
//                 flush_all wins.
interface wh_flush_if;
  import wh_pkg::*;

  logic     br_kill;
  rob_id_t  br_rob_id;
  ckpt_t    br_ckpt;
  br_mask_t kill_mask;
  br_mask_t resolve_mask;
  logic     flush_all;

  modport branch(
      output br_kill,
      output br_rob_id,
      output br_ckpt,
      output kill_mask,
      output resolve_mask,
      input flush_all
  );
  modport commit(
      output flush_all,
      input br_kill,
      input br_rob_id,
      input br_ckpt,
      input kill_mask,
      input resolve_mask
  );
  modport sink(
      input br_kill,
      input br_rob_id,
      input br_ckpt,
      input kill_mask,
      input resolve_mask,
      input flush_all
  );
endinterface
