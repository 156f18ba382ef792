// Predictor training from the branch unit: at most one resolved control-flow instruction per
// cycle, one cycle after it executes. Fetch reads the FTQ entry for the history used at
// prediction and writes the BTB and the direction counters.
interface wh_bp_update_if;
  import wh_pkg::*;

  logic     valid;
  xlen_t    pc;
  ftq_idx_t ftq_idx;
  br_kind_e kind;
  logic     taken;
  xlen_t    target;
  logic     mispredict;

  modport source(
      output valid,
      output pc,
      output ftq_idx,
      output kind,
      output taken,
      output target,
      output mispredict
  );
  modport fetch(
      input valid,
      input pc,
      input ftq_idx,
      input kind,
      input taken,
      input target,
      input mispredict
  );
endinterface
