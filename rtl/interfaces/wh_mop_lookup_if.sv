// Fetch to decode: the MOP pointer table lookup of a fetch block. Fetch makes it a stage
// before the block reaches decode, from the block address held in a flop, and carries the
// pointers with the block (fetch_slot_t.mop_ptr), so decode receives them registered.
//   Request, cycle t:  `req` with `blk_pc` (any address inside the fetch block).
//   Response, t+1:     `hit` when the table holds a valid entry for that block, and `ptrs`,
//                      the pointer of each 16-bit parcel of the block (offset 0: none).
// A training write in cycle t is seen by a request made in t+1 or later. An invalidation
// (FENCE.I) in cycle t or t+1 makes the response of t+1 a miss, so no pointer read before
// the invalidation reaches decode after it.
interface wh_mop_lookup_if;
  import wh_pkg::*;

  logic                        req;
  xlen_t                       blk_pc;
  logic                        hit;
  mop_ptr_t [FetchParcels-1:0] ptrs;

  modport fetch(output req, output blk_pc, input hit, input ptrs);
  modport mop_table(input req, input blk_pc, output hit, output ptrs);
endinterface
