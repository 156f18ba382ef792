// Address translation request to the MMU (one instance for fetch, one per load-store pipe).
// A request in cycle T is answered combinationally in T on a TLB hit or when translation is
// off (M-mode, or satp.MODE Bare): `resp_hit` with `paddr`, the page fault bit for the
// access type and privilege, and `cacheable` from the physical memory attributes. On a TLB
// miss `resp_hit` is low; the MMU starts a walk and raises `refill` when any walk finishes,
// after which the requester retries. req_dirty_ok: a store that will commit (the oldest
// unretired instruction), whose walk may set D; a store without it whose page has D clear is
// answered with resp_dirty_wait (resp_hit low, no walk for D) and asks again with it.
interface wh_tlb_if;
  import wh_pkg::*;

  logic   req_valid;
  xlen_t  req_vaddr;
  logic   req_store;  // store or AMO (write permission, dirty bit)
  logic   req_exec;  // instruction fetch
  logic   req_dirty_ok;  // store that will commit: its walk may set D
  logic   resp_hit;
  paddr_t resp_paddr;
  logic   resp_page_fault;
  logic   resp_access_fault;  // address outside every physical region
  logic   resp_cacheable;
  logic   resp_dirty_wait;  // store without req_dirty_ok to a page with D clear
  logic   refill;

  modport req(
      output req_valid,
      output req_vaddr,
      output req_store,
      output req_exec,
      output req_dirty_ok,
      input resp_hit,
      input resp_paddr,
      input resp_page_fault,
      input resp_access_fault,
      input resp_cacheable,
      input resp_dirty_wait,
      input refill
  );
  modport mmu(
      input req_valid,
      input req_vaddr,
      input req_store,
      input req_exec,
      input req_dirty_ok,
      output resp_hit,
      output resp_paddr,
      output resp_page_fault,
      output resp_access_fault,
      output resp_cacheable,
      output resp_dirty_wait,
      output refill
  );
endinterface
