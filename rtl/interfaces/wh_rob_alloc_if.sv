// Rename to ROB: allocation of up to DecodeWidth entries a cycle, one per instruction (each
// half of a pair has its own entry). The ROB presents `tail_id`, the identifier the first
// valid slot receives (slot i gets tail_id + i among the valid slots, which are contiguous),
// and `ready` when DecodeWidth entries are free. Rename writes only when `ready` is high.
interface wh_rob_alloc_if;
  import wh_pkg::*;
  import wh_cfg_pkg::*;

  logic       [DecodeWidth-1:0] valid;
  rob_alloc_t [DecodeWidth-1:0] entry;
  logic                         ready;
  rob_id_t                      tail_id;

  modport rename(output valid, output entry, input ready, input tail_id);
  modport rob(input valid, input entry, output ready, output tail_id);
endinterface
