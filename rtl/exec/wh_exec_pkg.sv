// Types shared by the modules of the execute block: write-back bypass sources, the kill
// broadcast seen by every stage, and the branch resolution a lane reports from its EX stage.
package wh_exec_pkg;

  import wh_pkg::*;

  // Number of write-back registers every operand is compared against: ALU0, ALU1, BRU, MDU
  // and the two load write-back ports.
  localparam int unsigned NumWbSources = 6;

  // A write-back register offered on the bypass network and written to the register file.
  typedef struct packed {
    logic  valid;
    preg_t preg;
    xlen_t data;
  } bypass_t;

  // Kill broadcast, applied by every stage in the cycle it is high (architecture document,
  // "Timing rules that cross units", "Branch masks"): a stage drops its operation when the
  // operation's branch mask shares a bit with kill_mask, or on flush_all. The resolve mask of
  // the same broadcast travels beside it: every mask a stage writes has its bits cleared
  // (wh_pkg::br_mask_resolve).
  typedef struct packed {
    br_mask_t kill_mask;  // checkpoints of the branches that mispredicted
    logic     flush_all;  // remove everything
  } kill_t;

  // Branch resolution of one EX stage.
  typedef struct packed {
    logic     valid;       // a live branch resolved this cycle
    logic     mispredict;  // direction or target differs from the prediction
    rob_id_t  rob_id;
    logic     has_ckpt;    // the branch owns checkpoint ckpt (its bit in younger masks)
    ckpt_t    ckpt;
    br_mask_t br_mask;     // checkpoints of the unresolved branches older than this one
    xlen_t    pc;
    ftq_idx_t ftq_idx;
    br_kind_e kind;
    logic     taken;
    xlen_t    target;      // computed target, taken or not
    xlen_t    next_pc;     // target when taken, fall-through otherwise
  } br_res_t;

  // The operation with branch mask mask is removed by this broadcast: one AND of the mask
  // with kill_mask and an OR of its bits.
  function automatic logic op_killed(kill_t kill, br_mask_t mask);
    return kill.flush_all || br_mask_killed(mask, kill.kill_mask);
  endfunction

endpackage
