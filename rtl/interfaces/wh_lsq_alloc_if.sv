// Rename to load-store unit: allocation of load and store queue entries in program order.
// The LSU presents the next free indices and how many entries are free; rename allocates
// only what fits, in the same cycle it writes the ROB. A load records sq_tail (the store-queue
// position after its youngest older store); a store records its own sq index. `pc` is each
// slot's instruction address, which indexes the store-set predictor; `br_mask` its branch
// mask (wh_pkg::br_mask_t), which the queue entry keeps current with wh_flush_if.
interface wh_lsq_alloc_if;
  import wh_pkg::*;
  import wh_cfg_pkg::*;

  logic     [DecodeWidth-1:0] load_valid;
  logic     [DecodeWidth-1:0] store_valid;
  rob_id_t  [DecodeWidth-1:0] rob_id;
  xlen_t    [DecodeWidth-1:0] pc;
  br_mask_t [DecodeWidth-1:0] br_mask;
  lq_idx_t                    lq_tail;  // index the first allocated load receives
  sq_idx_t                    sq_tail;  // index the first allocated store receives
  logic     [   LqIdxWidth:0] lq_free;  // free entries
  logic     [   SqIdxWidth:0] sq_free;

  modport rename(
      output load_valid,
      output store_valid,
      output rob_id,
      output pc,
      output br_mask,
      input lq_tail,
      input sq_tail,
      input lq_free,
      input sq_free
  );
  modport lsu(
      input load_valid,
      input store_valid,
      input rob_id,
      input pc,
      input br_mask,
      output lq_tail,
      output sq_tail,
      output lq_free,
      output sq_free
  );
endinterface
