// Load-store unit to ROB: the oldest store-queue entry not yet committed, presented so that
// the commit trace can carry the memory write of a retiring store (at most one store retires
// per cycle). `valid` is high once the entry's address and data are known.
interface wh_store_info_if;
  import wh_pkg::*;

  logic             valid;
  rob_id_t          rob_id;
  xlen_t            vaddr;
  logic      [63:0] data;  // store data in the low bytes, as the instruction wrote it
  mem_size_e        size;

  modport lsu(output valid, output rob_id, output vaddr, output data, output size);
  modport rob(input valid, input rob_id, input vaddr, input data, input size);
endinterface
