// Hardware A/D update of a page-table entry: page walkers (MMU) to the L1 data cache.
// A request asks the data cache to OR req_bits atomically into the 8-byte PTE at req_paddr
// (cacheable main memory, 8-byte aligned). valid/ready: the request and its fields are held
// until the cycle req_valid && req_ready; at most one request is outstanding, so the next
// request waits for the response. The data cache performs the update on its store port like
// an AMOOR.D (read the word, OR, write it while holding the port; a miss first allocates the
// line). Latency from acceptance in A: resp_valid for one cycle in A+3 on a hit, later on a
// miss (after the refill) or while the port finishes older work. resp_pte is the PTE value
// after the update, which the walker re-checks and caches; resp_err reports a bus error on
// the line (the walk ends in an access fault).
interface wh_pte_update_if;
  import wh_pkg::*;

  logic          req_valid;
  logic          req_ready;
  paddr_t        req_paddr;
  logic   [63:0] req_bits;  // bits to set: A, and D for a store
  logic          resp_valid;
  logic   [63:0] resp_pte;
  logic          resp_err;

  modport walker(
      output req_valid,
      input req_ready,
      output req_paddr,
      output req_bits,
      input resp_valid,
      input resp_pte,
      input resp_err
  );
  modport dcache(
      input req_valid,
      output req_ready,
      input req_paddr,
      input req_bits,
      output resp_valid,
      output resp_pte,
      output resp_err
  );
endinterface
