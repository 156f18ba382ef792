// Types shared by the modules of the execute block: write-back bypass sources, the kill
// request seen by every stage, and the branch resolution a lane reports from its EX stage.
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

  // Kill request applied by every stage in the cycle it is high.
  typedef struct packed {
    logic    br_kill;    // remove operations strictly younger than br_rob_id
    rob_id_t br_rob_id;
    logic    flush_all;  // remove everything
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

  function automatic logic is_killed(kill_t kill, rob_id_t rob_id);
    return kill.flush_all || (kill.br_kill && rob_younger(rob_id, kill.br_rob_id));
  endfunction

endpackage
