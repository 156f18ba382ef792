// Translation response of one wh_tlb_if port, combinational in the request cycle.
// Translation off (effective privilege M, or satp.MODE other than Sv39): the physical address
// is the virtual address, checked against the physical memory attributes and PMP (pmp_i, the
// check of this page at this privilege). Translation on: a non-canonical address is a page
// fault; a walk result that ended in a fault for this port answers once (fault_hit_i); an L1
// TLB hit gives the address, the permission check and the PMP result cached with the entry;
// anything else is a miss (resp_hit low, miss_o high) and the MMU walks.
// A hit whose entry permits the access but lacks A, or D for a store, or has a memory type
// while menvcfg.PBMTE is clear, is a miss: the walk updates the PTE (Svadu) or ends in a page
// fault (Svade, or the memory type). With ADUE set, a store that may not set D (no
// req_dirty_ok) whose permitted entry has D clear gets resp_dirty_wait_o instead (no walk).
// Faults: page fault for a failed permission check; access fault for an address outside
// every region of the memory map (MemMap), above the physical address width, in the debug
// region outside debug mode, an instruction fetch from a region that is not executable or
// through a Svpbmt NC or IO page (the instruction cache reads only executable regions), or an
// access PMP does not permit. Svpbmt NC and IO pages are not cacheable.
module wh_mmu_check
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_mmu_pkg::*;
#(
    parameter mem_map_t MemMap = DefaultMemMap  // physical memory map
) (
    // Request
    input  logic      req_valid_i,
    input  xlen_t     req_vaddr_i,
    input  access_t   req_access_i,
    // Translation state
    input  logic      translate_i,
    input  priv_e     priv_i,
    input  logic      sum_i,
    input  logic      mxr_i,
    input  logic      debug_mode_i,         // the hart is in debug mode: the debug region is open
    // L1 TLB lookup of this port
    input  logic      tlb_hit_i,
    input  ppn_t      tlb_ppn_i,
    input  level_t    tlb_level_i,
    input  pte_perm_t tlb_perm_i,
    input  pbmt_e     tlb_pbmt_i,
    input  pmp_perm_t tlb_pmp_i,
    input  logic      pbmte_i,
    input  logic      adue_i,
    // PMP check of the untranslated address
    input  pmp_perm_t pmp_i,
    // Walk result held for this port: a fault to report on the retry
    input  logic      fault_hit_i,
    input  logic      fault_page_i,
    input  logic      fault_access_i,
    // Response
    output logic      resp_hit_o,
    output paddr_t    resp_paddr_o,
    output logic      resp_page_fault_o,
    output logic      resp_access_fault_o,
    output logic      resp_cacheable_o,
    output logic      resp_dirty_wait_o,
    output logic      miss_o
);

  paddr_t pa;
  pma_t   pma;
  logic   pa_in_range;
  logic   pma_fault;
  logic   pbmt_ok;
  logic   exec_pbmt_fault;

  // Address: identity or from the TLB entry.
  always_comb begin
    if (translate_i) begin
      pa          = tlb_paddr(tlb_ppn_i, tlb_level_i, req_vaddr_i[GigaOffsetWidth-1:0]);
      pa_in_range = 1'b1;
    end else begin
      pa          = req_vaddr_i[PAddrWidth-1:0];
      pa_in_range = (req_vaddr_i[XLEN-1:PAddrWidth] == '0);
    end
  end

  assign pma             = pma_lookup(MemMap, pa, debug_mode_i);
  assign pbmt_ok         = pbmte_i || (tlb_pbmt_i == PBMT_PMA);
  assign pma_fault       = !pa_in_range || !pma.ok || (req_access_i.exec && !pma.executable);
  assign exec_pbmt_fault = translate_i && req_access_i.exec && (tlb_pbmt_i != PBMT_PMA);

  always_comb begin
    resp_hit_o          = 1'b1;
    resp_page_fault_o   = 1'b0;
    resp_access_fault_o = 1'b0;
    resp_dirty_wait_o   = 1'b0;
    miss_o              = 1'b0;
    if (!translate_i) begin
      resp_access_fault_o = pma_fault || !pmp_ok(pmp_i, req_access_i);
    end else if (!sv39_canonical(req_vaddr_i[XLEN-1:VaddrWidth-1])) begin
      resp_page_fault_o = 1'b1;
    end else if (fault_hit_i) begin
      resp_page_fault_o   = fault_page_i;
      resp_access_fault_o = fault_access_i;
    end else if (tlb_hit_i && !perm_ok(tlb_perm_i, req_access_i, priv_i, sum_i, mxr_i)) begin
      resp_page_fault_o = 1'b1;
    end else if (tlb_hit_i && pbmt_ok && adue_i && dirty_wait(tlb_perm_i, req_access_i)) begin
      resp_hit_o        = 1'b0;
      resp_dirty_wait_o = 1'b1;
    end else if (tlb_hit_i && ad_ok(tlb_perm_i, req_access_i) && pbmt_ok) begin
      resp_access_fault_o = pma_fault || exec_pbmt_fault || !pmp_ok(tlb_pmp_i, req_access_i);
    end else begin
      resp_hit_o = 1'b0;
      miss_o     = req_valid_i;
    end
  end

  assign resp_paddr_o     = pa;
  assign resp_cacheable_o = pma.cacheable && (!translate_i || (tlb_pbmt_i == PBMT_PMA));

endmodule
