// In-order port of the L1 data cache, used for non-speculative work only: committed stores
// from the store queue, AMOs, LR and SC (performed when oldest), and device (uncached) loads
// and stores, which go to the bus as single transfers. valid/ready request handshake. A
// cacheable store is answered in the cycle of its acceptance (resp_valid with req_ready, no
// error; one a cycle, performed in order: a later load sees it); a miss merges its bytes into
// an MSHR (write-allocate), and a refill error that loses them is imprecise. Every other
// request is in service alone, answered by a one-cycle `resp_valid` with the old memory value
// (loads, AMOs, LR), the SC result in rdata (0 success, 1 failure), and `resp_err` for a bus
// error (access fault). req_pending: committed stores wait in the store queue (the cache
// holds page-table reads after an SFENCE.VMA until they have drained). OP_CBO_* (cache-block
// operations on the line of req_paddr) are answered by resp_valid once performed. req_priv:
// the access is privileged (AxPROT[0]), for a store the mode it executed in.
interface wh_dc_store_if;
  import wh_pkg::*;

  logic             req_valid;
  logic             req_ready;
  op_e              req_op;  // OP_STORE, OP_LOAD (device), OP_LR, OP_SC, OP_AMO*, OP_CBO_*
  logic             req_uncached;  // address outside the cacheable regions
  paddr_t           req_paddr;
  mem_size_e        req_size;
  logic      [63:0] req_wdata;  // aligned to the 8-byte word: byte i of the word in [8i+7:8i]
  logic      [ 7:0] req_mask;  // bytes written within the 8-byte word
  logic             req_priv;  // M or S mode
  logic             req_pending;  // committed stores not yet presented or answered
  logic             resp_valid;
  logic      [63:0] resp_rdata;  // aligned like req_wdata
  logic             resp_err;

  modport req(
      output req_valid,
      input req_ready,
      output req_op,
      output req_uncached,
      output req_paddr,
      output req_size,
      output req_wdata,
      output req_mask,
      output req_priv,
      output req_pending,
      input resp_valid,
      input resp_rdata,
      input resp_err
  );
  modport dcache(
      input req_valid,
      output req_ready,
      input req_op,
      input req_uncached,
      input req_paddr,
      input req_size,
      input req_wdata,
      input req_mask,
      input req_priv,
      input req_pending,
      output resp_valid,
      output resp_rdata,
      output resp_err
  );
endinterface
