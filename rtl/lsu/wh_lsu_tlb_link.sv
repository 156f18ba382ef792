// Link of one memory pipe's translation port to the unit's DTLB port: the pipes are
// instantiated from one generate loop over an array of wh_tlb_if, and each element is joined
// here to the MMU port of its pipe. Wires only: no logic, no latency.
module wh_lsu_tlb_link (
    wh_tlb_if.mmu pipe_i,  // the pipe's requests
    wh_tlb_if.req mmu_o    // the unit's port to the MMU
);

  // Request
  assign mmu_o.req_valid          = pipe_i.req_valid;
  assign mmu_o.req_vaddr          = pipe_i.req_vaddr;
  assign mmu_o.req_store          = pipe_i.req_store;
  assign mmu_o.req_exec           = pipe_i.req_exec;
  assign mmu_o.req_dirty_ok       = pipe_i.req_dirty_ok;
  // Response, same cycle
  assign pipe_i.resp_hit          = mmu_o.resp_hit;
  assign pipe_i.resp_paddr        = mmu_o.resp_paddr;
  assign pipe_i.resp_page_fault   = mmu_o.resp_page_fault;
  assign pipe_i.resp_access_fault = mmu_o.resp_access_fault;
  assign pipe_i.resp_cacheable    = mmu_o.resp_cacheable;
  assign pipe_i.resp_dirty_wait   = mmu_o.resp_dirty_wait;
  assign pipe_i.refill            = mmu_o.refill;

endmodule
