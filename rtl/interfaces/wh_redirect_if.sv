// A redirect of fetch. Three instances exist: from the branch unit (mispredict), from decode
// (a prediction decode can correct: a taken prediction on a non-branch, or a JAL target), and
// from commit (trap, return, serialising instruction, refetch after an ordering violation).
// `valid` is a one-cycle pulse; fetch starts at `pc` in the same cycle (next-PC select), which
// is the cycle after the redirecting instruction resolved. `ftq_idx` names the fetch block of
// the redirecting instruction, from which fetch repairs global history and the return stack;
// `taken` and `kind` say how that instruction actually went.
interface wh_redirect_if;
  import wh_pkg::*;

  logic     valid;
  xlen_t    pc;
  ftq_idx_t ftq_idx;
  logic     taken;
  br_kind_e kind;

  modport source(output valid, output pc, output ftq_idx, output taken, output kind);
  modport fetch(input valid, input pc, input ftq_idx, input taken, input kind);
  // A unit that follows where fetch restarts (decode's MOP table lookup).
  modport sink(input valid, input pc);
endinterface
