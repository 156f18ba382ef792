// Memory management unit: Sv39 translation, PMP and physical memory attributes for fetch and
// the two load-store pipes.
// Lookup: combinational in the request cycle on an L1 TLB hit or with translation off (see
// wh_mmu_check), always with the privilege, satp, SUM, MXR, menvcfg and PMP of that cycle
// (fetch at the current privilege, loads and stores at the effective one). On a miss one walk
// per cycle is started (round robin over the ports, one walker per VPN and TLB side); the
// walkers (wh_mmu_walks) probe the shared L2 TLB, then read the PTEs through the data cache.
// Completion: one walker per cycle fills the L1 TLB of its side or, on a fault, holds the
// fault for the requesting port; `refill` is raised on every port in the next cycle and the
// requesters retry.
// D bit: set only by the walk of a store with req_dirty_ok (it will commit); another store to
// a page whose cached leaf has D clear is answered resp_dirty_wait (see wh_mmu_check).
// Context: a change of privilege, satp, SUM, MXR or the menvcfg bits the MMU uses drops the
// held faults at once and makes every walk in flight stale (no result, no A/D update), so no
// answer is ever computed under another context than the one of its cycle.
// sfence.vma (ctrl_i.sfence_vma): clears the L1 and L2 TLB entries it names and the page-walk
// cache entries of its ASID (not for an address: those are non-leaf), drops held faults, and
// marks walks in flight stale.
module wh_mmu
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_mmu_pkg::*;
#(
    parameter mem_map_t MemMap = DefaultMemMap  // physical memory map
) (
    input logic                   clk_i,
    input logic                   rst_i,
    // Debug mode of the hart (the debug region is accessible only in debug mode)
    input logic                   debug_mode_i,
    // Translation requests: instruction fetch, load-store pipes 0 and 1
          wh_tlb_if.mmu           itlb_i,
          wh_tlb_if.mmu           dtlb0_i,
          wh_tlb_if.mmu           dtlb1_i,
    // Page-table reads through the data cache
          wh_dc_load_if.req       ptw_o,
    // A/D updates of leaf PTEs through the data cache's store port
          wh_pte_update_if.walker pte_upd_o,
    // Privilege, translation and protection controls
          wh_ctrl_if.sink         ctrl_i,
    // Performance events: EV_ITLB_MISS, EV_DTLB_WALK, EV_PAGE_WALK
          wh_perf_if.source       perf_o
);

  localparam int unsigned NumPorts = 3;
  localparam int unsigned PortI = 0;
  localparam int unsigned PortWidth = 2;
  localparam int unsigned Walkers = PageWalkers;
  localparam int unsigned L2Ways = 4;
  localparam int unsigned PwcEntries = 8;
  localparam int unsigned WalkerIdxWidth = (Walkers > 1) ? $clog2(Walkers) : 1;

  typedef logic [PortWidth-1:0] port_t;

  // Translation context: what a lookup and a walk depend on besides the page tables.
  typedef struct packed {
    priv_e       priv;
    priv_e       ld_st_priv;
    logic [63:0] satp;
    logic        sum;
    logic        mxr;
    logic        adue;
    logic        pbmte;
  } ctx_t;

  if (Walkers < 1) begin : gen_walkers_check
    $error("wh_mmu: PageWalkers must be at least 1");
  end
  // A leaf whose PPN exceeds the physical address width is mapped to the all-ones page.
  if (pma_lookup(MemMap, '1, 1'b1).ok) begin : gen_pma_check
    $error("wh_mmu: the top page of the physical address space must be outside every region");
  end

  // Ports gathered into arrays
  logic [NumPorts-1:0] req_valid;
  xlen_t req_vaddr[NumPorts];
  access_t req_access[NumPorts];
  vpn_t req_vpn[NumPorts];
  priv_e req_priv[NumPorts];
  logic [NumPorts-1:0] translate;
  logic [NumPorts-1:0] tlb_hit;
  tlb_entry_t tlb_entry[NumPorts];
  pmp_perm_t port_pmp[NumPorts];
  logic [NumPorts-1:0] unused_port_uniform;  // single pages are always uniform
  logic [NumPorts-1:0] resp_hit;
  paddr_t resp_paddr[NumPorts];
  logic [NumPorts-1:0] resp_page_fault;
  logic [NumPorts-1:0] resp_access_fault;
  logic [NumPorts-1:0] resp_cacheable;
  logic [NumPorts-1:0] resp_dirty_wait;
  logic [NumPorts-1:0] miss;
  logic refill_q;

  // Context
  ctx_t ctx;
  ctx_t ctx_q;
  logic ctx_change;
  satp_t satp;
  asid_t asid;
  logic sv39;
  vpn_t sfence_vpn;
  logic unused_sfence_vaddr;
  logic unused_envcfg;

  // Held faults, one per port
  logic [NumPorts-1:0] fault_valid_q;
  vpn_t fault_vpn_q[NumPorts];
  asid_t fault_asid_q[NumPorts];
  access_t fault_access_q[NumPorts];
  logic [NumPorts-1:0] fault_page_q;
  logic [NumPorts-1:0] fault_hit;

  // Walk allocation
  logic [NumPorts-1:0] covered;
  logic [NumPorts-1:0] new_miss;
  logic [NumPorts-1:0] miss_gnt;
  port_t miss_port;
  logic [Walkers-1:0] walker_busy;
  vpn_t walker_vpn[Walkers];
  asid_t walker_asid[Walkers];
  port_t walker_port[Walkers];
  logic [Walkers-1:0] walker_free_onehot;
  logic walker_free;
  logic [WalkerIdxWidth-1:0] unused_walker_idx;  // one-hot used
  logic alloc;
  logic [Walkers-1:0] walker_start;
  logic [Walkers-1:0] walk_start;

  // Completion
  logic complete;
  logic c_stale;
  logic c_page_fault;
  logic c_access_fault;
  tlb_entry_t c_entry;
  vpn_t c_vpn;
  asid_t c_asid;
  port_t c_port;
  access_t c_access;
  logic c_fault;
  logic itlb_fill;
  logic dtlb_fill;

  // ---------------------------------------------------------------------------------------
  // Ports
  // ---------------------------------------------------------------------------------------
  assign req_valid = {dtlb1_i.req_valid, dtlb0_i.req_valid, itlb_i.req_valid};
  assign req_vaddr = '{itlb_i.req_vaddr, dtlb0_i.req_vaddr, dtlb1_i.req_vaddr};
  assign req_access = '{
          '{exec: itlb_i.req_exec, store: itlb_i.req_store, dirty_ok: itlb_i.req_dirty_ok},
          '{exec: dtlb0_i.req_exec, store: dtlb0_i.req_store, dirty_ok: dtlb0_i.req_dirty_ok},
          '{exec: dtlb1_i.req_exec, store: dtlb1_i.req_store, dirty_ok: dtlb1_i.req_dirty_ok}
      };

  assign itlb_i.resp_hit = resp_hit[0];
  assign itlb_i.resp_paddr = resp_paddr[0];
  assign itlb_i.resp_page_fault = resp_page_fault[0];
  assign itlb_i.resp_access_fault = resp_access_fault[0];
  assign itlb_i.resp_cacheable = resp_cacheable[0];
  assign itlb_i.resp_dirty_wait = resp_dirty_wait[0];
  assign itlb_i.refill = refill_q;
  assign dtlb0_i.resp_hit = resp_hit[1];
  assign dtlb0_i.resp_paddr = resp_paddr[1];
  assign dtlb0_i.resp_page_fault = resp_page_fault[1];
  assign dtlb0_i.resp_access_fault = resp_access_fault[1];
  assign dtlb0_i.resp_cacheable = resp_cacheable[1];
  assign dtlb0_i.resp_dirty_wait = resp_dirty_wait[1];
  assign dtlb0_i.refill = refill_q;
  assign dtlb1_i.resp_hit = resp_hit[2];
  assign dtlb1_i.resp_paddr = resp_paddr[2];
  assign dtlb1_i.resp_page_fault = resp_page_fault[2];
  assign dtlb1_i.resp_access_fault = resp_access_fault[2];
  assign dtlb1_i.resp_cacheable = resp_cacheable[2];
  assign dtlb1_i.resp_dirty_wait = resp_dirty_wait[2];
  assign dtlb1_i.refill = refill_q;

  // ---------------------------------------------------------------------------------------
  // Context
  // ---------------------------------------------------------------------------------------
  assign ctx = '{
          priv: ctrl_i.priv,
          ld_st_priv: ctrl_i.ld_st_priv,
          satp: ctrl_i.satp,
          sum: ctrl_i.sum,
          mxr: ctrl_i.mxr,
          adue: ctrl_i.menvcfg[MenvcfgAdue],
          pbmte: ctrl_i.menvcfg[MenvcfgPbmte]
      };

  // ctx_q is the context of the previous cycle: a held fault or a walk result belongs to it.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ctx_q <= '0;
    end else begin
      ctx_q <= ctx;
    end
  end

  assign ctx_change = (ctx != ctx_q);
  assign unused_envcfg = ^{ctrl_i.menvcfg[XLEN-1:MenvcfgPbmte+1],
                           ctrl_i.menvcfg[MenvcfgAdue-1:0], ctrl_i.senvcfg};

  assign satp = satp_t'(ctrl_i.satp);
  // sfence.vma names a page: the offset and the bits above Sv39 play no part.
  assign sfence_vpn = ctrl_i.sfence_vaddr[VaddrWidth-1:PageOffsetWidth];
  assign unused_sfence_vaddr = ^{ctrl_i.sfence_vaddr[XLEN-1:VaddrWidth],
                                 ctrl_i.sfence_vaddr[PageOffsetWidth-1:0]};
  assign asid = satp.asid;
  assign sv39 = (satp.mode == SatpModeSv39);

  // Instruction fetch translates at the current privilege (MPRV does not apply), loads and
  // stores at the effective one (MPRV applied by the CSR file).
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port
    assign req_vpn[p] = req_vaddr[p][VaddrWidth-1:PageOffsetWidth];
    assign req_priv[p] = req_access[p].exec ? ctrl_i.priv : ctrl_i.ld_st_priv;
    assign translate[p] = sv39 && (req_priv[p] != PRIV_M);
    assign fault_hit[p] = fault_valid_q[p] && !ctx_change && (fault_vpn_q[p] == req_vpn[p]) &&
                          (fault_asid_q[p] == asid) && (fault_access_q[p] == req_access[p]);

    // PMP of the untranslated address (translated accesses use the TLB entry's result).
    wh_mmu_pmp #(
        .Entries(PmpRegions)
    ) i_pmp (
        .pmp_cfg_i (ctrl_i.pmp_cfg),
        .pmp_addr_i(ctrl_i.pmp_addr),
        .ppn_i     (req_vaddr[p][PAddrWidth-1:PageOffsetWidth]),
        .level_i   (2'd0),
        .m_mode_i  (req_priv[p] == PRIV_M),
        .perm_o    (port_pmp[p]),
        .uniform_o (unused_port_uniform[p])
    );

    wh_mmu_check #(
        .MemMap(MemMap)
    ) i_check (
        .req_valid_i        (req_valid[p]),
        .req_vaddr_i        (req_vaddr[p]),
        .req_access_i       (req_access[p]),
        .translate_i        (translate[p]),
        .priv_i             (req_priv[p]),
        .sum_i              (ctrl_i.sum),
        .mxr_i              (ctrl_i.mxr),
        .debug_mode_i       (debug_mode_i),
        .tlb_hit_i          (tlb_hit[p]),
        .tlb_ppn_i          (tlb_entry[p].ppn),
        .tlb_level_i        (tlb_entry[p].level),
        .tlb_perm_i         (tlb_entry[p].perm),
        .tlb_pbmt_i         (tlb_entry[p].pbmt),
        .tlb_pmp_i          (tlb_entry[p].pmp),
        .pbmte_i            (ctx.pbmte),
        .adue_i             (ctx.adue),
        .pmp_i              (port_pmp[p]),
        .fault_hit_i        (fault_hit[p]),
        .fault_page_i       (fault_page_q[p]),
        .fault_access_i     (!fault_page_q[p]),
        .resp_hit_o         (resp_hit[p]),
        .resp_paddr_o       (resp_paddr[p]),
        .resp_page_fault_o  (resp_page_fault[p]),
        .resp_access_fault_o(resp_access_fault[p]),
        .resp_cacheable_o   (resp_cacheable[p]),
        .resp_dirty_wait_o  (resp_dirty_wait[p]),
        .miss_o             (miss[p])
    );
  end

  // ---------------------------------------------------------------------------------------
  // L1 TLBs
  // ---------------------------------------------------------------------------------------
  wh_mmu_tlb #(
      .Entries(ItlbEntries),
      .Ports  (1)
  ) i_itlb (
      .clk_i            (clk_i),
      .rst_i            (rst_i),
      .lookup_vpn_i     (req_vpn[0:0]),
      .lookup_asid_i    (asid),
      .lookup_hit_o     (tlb_hit[0:0]),
      .lookup_entry_o   (tlb_entry[0:0]),
      .fill_i           (itlb_fill),
      .fill_entry_i     (c_entry),
      .sfence_i         (ctrl_i.sfence_vma),
      .sfence_use_vpn_i (ctrl_i.sfence_use_vaddr),
      .sfence_vpn_i     (sfence_vpn),
      .sfence_use_asid_i(ctrl_i.sfence_use_asid),
      .sfence_asid_i    (ctrl_i.sfence_asid)
  );

  wh_mmu_tlb #(
      .Entries(DtlbEntries),
      .Ports  (2)
  ) i_dtlb (
      .clk_i            (clk_i),
      .rst_i            (rst_i),
      .lookup_vpn_i     (req_vpn[1:2]),
      .lookup_asid_i    (asid),
      .lookup_hit_o     (tlb_hit[2:1]),
      .lookup_entry_o   (tlb_entry[1:2]),
      .fill_i           (dtlb_fill),
      .fill_entry_i     (c_entry),
      .sfence_i         (ctrl_i.sfence_vma),
      .sfence_use_vpn_i (ctrl_i.sfence_use_vaddr),
      .sfence_vpn_i     (sfence_vpn),
      .sfence_use_asid_i(ctrl_i.sfence_use_asid),
      .sfence_asid_i    (ctrl_i.sfence_asid)
  );

  // ---------------------------------------------------------------------------------------
  // Walk allocation: a miss already being walked for the same VPN, ASID and TLB side waits.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      covered[p] = 1'b0;
      for (int unsigned w = 0; w < Walkers; w++) begin
        if (walker_busy[w] && (walker_vpn[w] == req_vpn[p]) && (walker_asid[w] == asid) &&
            ((walker_port[w] == port_t'(PortI)) == (p == PortI))) begin
          covered[p] = 1'b1;
        end
      end
    end
  end

  assign new_miss = miss & ~covered;

  wh_rr_arb #(
      .N(NumPorts)
  ) i_miss_arb (
      .clk_i    (clk_i),
      .rst_i    (rst_i),
      .req_i    (new_miss),
      .gnt_o    (miss_gnt),
      .advance_i(alloc)
  );

  always_comb begin
    miss_port = '0;
    for (int unsigned p = 0; p < NumPorts; p++) begin
      if (miss_gnt[p]) miss_port = miss_port | port_t'(p);
    end
  end

  wh_prio_enc #(
      .N(Walkers)
  ) i_walker_free (
      .req_i   (~walker_busy),
      .onehot_o(walker_free_onehot),
      .idx_o   (unused_walker_idx),
      .valid_o (walker_free)
  );

  assign alloc        = (|miss_gnt) && walker_free && !ctrl_i.sfence_vma;
  assign walker_start = alloc ? walker_free_onehot : '0;

  wh_mmu_walks #(
      .MemMap    (MemMap),
      .Walkers   (Walkers),
      .L2Entries (L2TlbEntries),
      .L2Ways    (L2Ways),
      .PwcEntries(PwcEntries),
      .PortWidth (PortWidth)
  ) i_walks (
      .clk_i            (clk_i),
      .rst_i            (rst_i),
      .start_i          (walker_start),
      .start_vpn_i      (req_vpn[miss_port]),
      .start_asid_i     (asid),
      .start_root_i     (satp.ppn),
      .start_port_i     (miss_port),
      .start_access_i   (req_access[miss_port]),
      .start_priv_i     (req_priv[miss_port]),
      .start_sum_i      (ctrl_i.sum),
      .start_mxr_i      (ctrl_i.mxr),
      .busy_o           (walker_busy),
      .walker_vpn_o     (walker_vpn),
      .walker_asid_o    (walker_asid),
      .walker_port_o    (walker_port),
      .adue_i           (ctx.adue),
      .pbmte_i          (ctx.pbmte),
      .pmp_cfg_i        (ctrl_i.pmp_cfg),
      .pmp_addr_i       (ctrl_i.pmp_addr),
      .ctx_change_i     (ctx_change),
      .sfence_i         (ctrl_i.sfence_vma),
      .sfence_use_vpn_i (ctrl_i.sfence_use_vaddr),
      .sfence_vpn_i     (sfence_vpn),
      .sfence_use_asid_i(ctrl_i.sfence_use_asid),
      .sfence_asid_i    (ctrl_i.sfence_asid),
      .complete_o       (complete),
      .c_stale_o        (c_stale),
      .c_page_fault_o   (c_page_fault),
      .c_access_fault_o (c_access_fault),
      .c_entry_o        (c_entry),
      .c_vpn_o          (c_vpn),
      .c_asid_o         (c_asid),
      .c_port_o         (c_port),
      .c_access_o       (c_access),
      .walk_start_o     (walk_start),
      .ptw_o            (ptw_o),
      .pte_upd_o        (pte_upd_o)
  );

  // ---------------------------------------------------------------------------------------
  // Completion
  // ---------------------------------------------------------------------------------------
  assign c_fault   = c_page_fault || c_access_fault;
  assign itlb_fill = complete && !c_stale && !c_fault && (c_port == port_t'(PortI));
  assign dtlb_fill = complete && !c_stale && !c_fault && (c_port != port_t'(PortI));

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      refill_q <= 1'b0;
    end else begin
      refill_q <= complete;
    end
  end

  // Held faults: written by a completing walk that faulted, consumed by the port's retry,
  // dropped by sfence.vma and by a change of context.
  for (genvar p = 0; p < NumPorts; p++) begin : gen_fault
    logic fault_set;
    assign fault_set = complete && !c_stale && c_fault && (c_port == port_t'(p));

    always_ff @(posedge clk_i) begin
      if (rst_i || ctrl_i.sfence_vma || ctx_change) begin
        fault_valid_q[p] <= 1'b0;
      end else if (fault_set) begin
        fault_valid_q[p] <= 1'b1;
      end else if (req_valid[p] && translate[p] && fault_hit[p]) begin
        fault_valid_q[p] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (fault_set) begin
        fault_vpn_q[p]    <= c_vpn;
        fault_asid_q[p]   <= c_asid;
        fault_access_q[p] <= c_access;
        fault_page_q[p]   <= c_page_fault;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Performance events: walks started for the fetch side (ITLB misses) and for the data side,
  // and walks that read the page tables, each summed over the walkers.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    perf_o.inc = '0;
    perf_o.inc[EV_ITLB_MISS] = (miss_port == port_t'(PortI)) ? 3'($countones(walker_start)) : '0;
    perf_o.inc[EV_DTLB_WALK] = (miss_port != port_t'(PortI)) ? 3'($countones(walker_start)) : '0;
    perf_o.inc[EV_PAGE_WALK] = 3'($countones(walk_start));
  end

endmodule
