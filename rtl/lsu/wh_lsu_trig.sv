// Load and store triggers of one memory pipe's address stage (RISC-V External Debug Support,
// "Trigger Module", mcontrol6, timing before). Combinational: the virtual address of the
// access is compared with the address triggers of cfg_i (enables already qualified by the
// privilege and debug mode in the CSR file), and an address chain that fires becomes the
// access's exception, taking priority over misalignment and faults as the privileged
// specification orders a load/store address breakpoint: a breakpoint exception (action 0,
// tval the address) or EXC_TRIGGER_DEBUG (action 1, the ROB enters debug mode). An AMO is
// both a load and a store; LR is a load, SC a store. The access compares its first byte's
// address. A store's data part (st_data_i) is compared here too, with the data triggers:
// rs2 cut to the store's size (an AMO's data is not compared). The match bits before the
// chains are given out for the chains that mix address and data triggers, which are
// evaluated once both are known: ld_match_o (load address matches, carried to the load's
// data compare), st_match_o (store address matches, address half of the store-queue entry)
// and st_dmatch_o (store data matches, data half). The results are registered with the
// access at the end of the stage and do not gate the cache request.
module wh_lsu_trig
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_lsu_pkg::*;
(
    input  trig_set_t         cfg_i,
    input  xlen_t             vaddr_i,
    input  logic              load_i,       // a load, LR or a replayed load
    input  logic              store_i,      // a store, SC, AMO or their replay
    input  op_e               op_i,
    input  mem_size_e         size_i,
    input  logic       [63:0] st_data_i,    // a store's rs2
    input  logic              st_dpart_i,   // ... the operation carries the store's data part
    output logic              exc_valid_o,
    output exc_cause_e        exc_cause_o,
    output trig_vec_t         ld_match_o,
    output trig_vec_t         st_match_o,
    output trig_vec_t         st_dmatch_o
);

  logic       amo;
  logic       ld_access;
  trig_size_e size;
  trig_hit_t  ld_hit;
  trig_hit_t  st_hit;
  logic       debug;

  assign amo = store_i && !(op_i inside {OP_STORE, OP_SC});
  assign ld_access = load_i || amo;
  assign size = trig_mem_size(size_i);
  assign ld_match_o = ld_access ? trig_vec(cfg_i, vaddr_i, TRIG_LOAD, size, 1'b0) : '0;
  assign st_match_o = store_i ? trig_vec(cfg_i, vaddr_i, TRIG_STORE, size, 1'b0) : '0;
  assign st_dmatch_o = (store_i && st_dpart_i && !amo) ? trig_vec(
      cfg_i, trig_data(st_data_i, size_i), TRIG_STORE, size, 1'b1
  ) : '0;
  assign ld_hit = trig_chain(cfg_i, ld_match_o);
  assign st_hit = trig_chain(cfg_i, st_match_o);
  assign exc_valid_o = ld_hit.fire || st_hit.fire;
  assign debug = (ld_hit.fire && ld_hit.debug) || (st_hit.fire && st_hit.debug);
  assign exc_cause_o = trig_cause(debug);

endmodule
