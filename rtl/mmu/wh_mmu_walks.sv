// Page walks of the MMU: the walkers, the shared L2 TLB, the page-walk cache of non-leaf
// PTEs, and the arbitration of the shared ports (L2 TLB, the data cache's page-walk read port,
// the A/D update port, completion).
// Handshakes: start_i (one-hot over the walkers, only to an idle one) hands a walk over with
// its VPN, ASID, root, requesting port, access and context; the walk completes through
// complete_o (one walker a cycle, round robin) with its result, or stale (no result).
// Latency: see wh_mmu_walker; the L2 TLB and the page-walk port answer one and two cycles
// after a grant, the update port at least three cycles after acceptance.
// Shared ports: the L2 TLB RAM takes a fill from a completing walk, else one probe (round
// robin), none while a fence scrubs it; the page-walk port one PTE read per cycle (round
// robin); one A/D update outstanding; one page-walk cache fill per cycle (lowest walker).
module wh_mmu_walks
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_mmu_pkg::*;
#(
    parameter mem_map_t MemMap = DefaultMemMap,  // physical memory map
    parameter int unsigned Walkers = 2,
    parameter int unsigned L2Entries = 1024,
    parameter int unsigned L2Ways = 4,
    parameter int unsigned PwcEntries = 8,
    parameter int unsigned PortWidth = 2,
    localparam int unsigned PmpCount = (PmpRegions == 0) ? 1 : PmpRegions,
    localparam int unsigned MshrIdWidth = (DcacheMshrs > 1) ? $clog2(DcacheMshrs) : 1
) (
    input  logic                                                       clk_i,
    input  logic                                                       rst_i,
    // Walk start
    input  logic                   [    Walkers-1:0]                   start_i,
    input  vpn_t                                                       start_vpn_i,
    input  asid_t                                                      start_asid_i,
    input  logic                   [PtePpnWidth-1:0]                   start_root_i,
    input  logic                   [  PortWidth-1:0]                   start_port_i,
    input  access_t                                                    start_access_i,
    input  priv_e                                                      start_priv_i,
    input  logic                                                       start_sum_i,
    input  logic                                                       start_mxr_i,
    output logic                   [    Walkers-1:0]                   busy_o,
    output vpn_t                                                       walker_vpn_o     [Walkers],
    output asid_t                                                      walker_asid_o    [Walkers],
    output logic                   [  PortWidth-1:0]                   walker_port_o    [Walkers],
    // Context and invalidation
    input  logic                                                       adue_i,
    input  logic                                                       pbmte_i,
    input  logic                   [   PmpCount-1:0][             7:0] pmp_cfg_i,
    input  logic                   [   PmpCount-1:0][PmpAddrWidth-1:0] pmp_addr_i,
    input  logic                                                       ctx_change_i,
    input  logic                                                       sfence_i,
    input  logic                                                       sfence_use_vpn_i,
    input  vpn_t                                                       sfence_vpn_i,
    input  logic                                                       sfence_use_asid_i,
    input  asid_t                                                      sfence_asid_i,
    // Completion: one walker a cycle
    output logic                                                       complete_o,
    output logic                                                       c_stale_o,
    output logic                                                       c_page_fault_o,
    output logic                                                       c_access_fault_o,
    output tlb_entry_t                                                 c_entry_o,
    output vpn_t                                                       c_vpn_o,
    output asid_t                                                      c_asid_o,
    output logic                   [  PortWidth-1:0]                   c_port_o,
    output access_t                                                    c_access_o,
    // Walks that read page tables this cycle (each walker counted)
    output logic                   [    Walkers-1:0]                   walk_start_o,
    // Page-table reads through the data cache
           wh_dc_load_if.req                                           ptw_o,
    // A/D updates of leaf PTEs through the data cache's store port
           wh_pte_update_if.walker                                     pte_upd_o
);

  typedef logic [PortWidth-1:0] port_t;

  logic       [                            Walkers-1:0] walker_busy;
  vpn_t                                                 walker_vpn                      [Walkers];
  asid_t                                                walker_asid                     [Walkers];
  port_t                                                walker_port_q                   [Walkers];
  access_t                                              walker_access_q                 [Walkers];
  priv_e                                                walker_priv_q                   [Walkers];
  logic       [                            Walkers-1:0] walker_sum_q;
  logic       [                            Walkers-1:0] walker_mxr_q;

  // L2 TLB port
  logic       [                            Walkers-1:0] l2_req;
  level_t                                               l2_level                        [Walkers];
  logic       [                            Walkers-1:0] l2_gnt;
  logic                                                 l2_lookup;
  vpn_t                                                 l2_lookup_vpn;
  asid_t                                                l2_lookup_asid;
  level_t                                               l2_lookup_level;
  logic                                                 l2_hit;
  tlb_entry_t                                           l2_entry;
  logic       [                             L2Ways-1:0] l2_hit_way;
  logic       [                             L2Ways-1:0] l2_fill_way;
  logic                                                 l2_fill;
  logic                                                 l2_busy;
  logic       [                             Levels-1:0] l2_present;

  // Page-walk cache
  logic       [                            Walkers-1:0] pwc_hit;
  level_t                                               pwc_level                       [Walkers];
  ppn_t                                                 pwc_ppn                         [Walkers];
  logic       [                            Walkers-1:0] pwc_global;
  logic       [                            Walkers-1:0] pwc_offer;
  level_t                                               pwc_offer_level                 [Walkers];
  logic       [                            Walkers-1:0] pwc_offer_global;
  ppn_t                                                 pwc_offer_ppn                   [Walkers];
  logic       [                            Walkers-1:0] pwc_sel;
  logic                                                 pwc_fill;
  logic       [(Walkers > 1 ? $clog2(Walkers) : 1)-1:0] unused_pwc_idx;  // one-hot used
  vpn_t                                                 pwc_fill_vpn;
  asid_t                                                pwc_fill_asid;
  level_t                                               pwc_fill_level;
  logic                                                 pwc_fill_global;
  ppn_t                                                 pwc_fill_ppn;

  // Page-walk port
  logic       [                            Walkers-1:0] pte_req;
  paddr_t                                               pte_addr                        [Walkers];
  logic       [                            Walkers-1:0] pte_gnt;
  logic       [                            Walkers-1:0] pte_t1_q;
  logic       [                            Walkers-1:0] pte_t2_q;

  // A/D update port
  logic       [                            Walkers-1:0] upd_req;
  logic       [                            Walkers-1:0] upd_sel;
  logic       [                            Walkers-1:0] upd_gnt;
  logic       [                            Walkers-1:0] upd_owner_q;
  logic                                                 upd_busy_q;
  logic                                                 upd_accept;
  logic       [                                   63:0] upd_bits                        [Walkers];
  logic       [                                   63:0] upd_expect                      [Walkers];

  // Completion
  logic       [                            Walkers-1:0] done;
  logic       [                            Walkers-1:0] done_gnt;
  logic       [                            Walkers-1:0] done_stale;
  logic       [                            Walkers-1:0] done_from_l2;
  logic       [                            Walkers-1:0] done_page_fault;
  logic       [                            Walkers-1:0] done_access_fault;
  tlb_entry_t                                           done_entry                      [Walkers];
  logic       [                             L2Ways-1:0] done_l2_way                     [Walkers];
  logic                                                 c_from_l2;

  if (Walkers < 1) begin : gen_walkers_check
    $error("wh_mmu_walks: Walkers must be at least 1");
  end

  // ---------------------------------------------------------------------------------------
  // Walkers and the origin of their walks
  // ---------------------------------------------------------------------------------------
  for (genvar w = 0; w < Walkers; w++) begin : gen_walker
    always_ff @(posedge clk_i) begin
      if (start_i[w]) begin
        walker_port_q[w]   <= start_port_i;
        walker_access_q[w] <= start_access_i;
        walker_priv_q[w]   <= start_priv_i;
        walker_sum_q[w]    <= start_sum_i;
        walker_mxr_q[w]    <= start_mxr_i;
      end
    end

    wh_mmu_walker #(
        .MemMap     (MemMap),
        .MshrIdWidth(MshrIdWidth),
        .PmpEntries (PmpRegions),
        .L2Ways     (L2Ways)
    ) i_walker (
        .clk_i              (clk_i),
        .rst_i              (rst_i),
        .start_i            (start_i[w]),
        .start_vpn_i        (start_vpn_i),
        .start_asid_i       (start_asid_i),
        .start_root_i       (start_root_i),
        .busy_o             (walker_busy[w]),
        .vpn_o              (walker_vpn[w]),
        .asid_o             (walker_asid[w]),
        .access_i           (walker_access_q[w]),
        .priv_i             (walker_priv_q[w]),
        .sum_i              (walker_sum_q[w]),
        .mxr_i              (walker_mxr_q[w]),
        .adue_i             (adue_i),
        .pbmte_i            (pbmte_i),
        .pmp_cfg_i          (pmp_cfg_i),
        .pmp_addr_i         (pmp_addr_i),
        .sfence_i           (sfence_i),
        .ctx_change_i       (ctx_change_i),
        .l2_present_i       (l2_present),
        .l2_req_o           (l2_req[w]),
        .l2_level_o         (l2_level[w]),
        .l2_gnt_i           (l2_gnt[w]),
        .l2_hit_i           (l2_hit),
        .l2_entry_i         (l2_entry),
        .l2_hit_way_i       (l2_hit_way),
        .pwc_hit_i          (pwc_hit[w]),
        .pwc_level_i        (pwc_level[w]),
        .pwc_ppn_i          (pwc_ppn[w]),
        .pwc_global_i       (pwc_global[w]),
        .pwc_fill_o         (pwc_offer[w]),
        .pwc_fill_level_o   (pwc_offer_level[w]),
        .pwc_fill_global_o  (pwc_offer_global[w]),
        .pwc_fill_ppn_o     (pwc_offer_ppn[w]),
        .pte_req_o          (pte_req[w]),
        .pte_addr_o         (pte_addr[w]),
        .pte_gnt_i          (pte_gnt[w]),
        .pte_resp_i         (pte_t2_q[w]),
        .pte_hit_i          (ptw_o.resp_valid && ptw_o.resp_hit),
        .pte_miss_i         (ptw_o.resp_valid && ptw_o.resp_miss),
        .pte_err_i          (ptw_o.resp_valid && ptw_o.resp_err),
        .pte_data_i         (ptw_o.resp_data),
        .pte_mshr_i         (ptw_o.resp_mshr),
        .refill_valid_i     (ptw_o.refill_valid),
        .refill_mshr_i      (ptw_o.refill_mshr),
        .upd_req_o          (upd_req[w]),
        .upd_bits_o         (upd_bits[w]),
        .upd_expect_o       (upd_expect[w]),
        .upd_gnt_i          (upd_gnt[w]),
        .upd_resp_i         (pte_upd_o.resp_valid && upd_owner_q[w]),
        .upd_err_i          (pte_upd_o.resp_err),
        .upd_pte_i          (pte_upd_o.resp_pte),
        .upd_changed_i      (pte_upd_o.resp_changed),
        .done_o             (done[w]),
        .done_gnt_i         (done_gnt[w]),
        .done_stale_o       (done_stale[w]),
        .done_from_l2_o     (done_from_l2[w]),
        .done_page_fault_o  (done_page_fault[w]),
        .done_access_fault_o(done_access_fault[w]),
        .done_entry_o       (done_entry[w]),
        .done_l2_way_o      (done_l2_way[w]),
        .walk_start_o       (walk_start_o[w])
    );
  end

  assign busy_o        = walker_busy;
  assign walker_vpn_o  = walker_vpn;
  assign walker_asid_o = walker_asid;
  assign walker_port_o = walker_port_q;

  // ---------------------------------------------------------------------------------------
  // L2 TLB: a fill from a completing walk has the RAM port; otherwise one probe.
  // ---------------------------------------------------------------------------------------
  wh_rr_arb #(
      .N(Walkers)
  ) i_l2_arb (
      .clk_i    (clk_i),
      .rst_i    (rst_i),
      .req_i    ((l2_fill || l2_busy) ? '0 : l2_req),
      .gnt_o    (l2_gnt),
      .advance_i(l2_lookup)
  );

  assign l2_lookup = |l2_gnt;

  always_comb begin
    l2_lookup_vpn   = '0;
    l2_lookup_asid  = '0;
    l2_lookup_level = '0;
    for (int unsigned w = 0; w < Walkers; w++) begin
      if (l2_gnt[w]) begin
        l2_lookup_vpn   = l2_lookup_vpn | walker_vpn[w];
        l2_lookup_asid  = l2_lookup_asid | walker_asid[w];
        l2_lookup_level = l2_lookup_level | l2_level[w];
      end
    end
  end

  wh_mmu_l2tlb #(
      .Entries(L2Entries),
      .Ways   (L2Ways)
  ) i_l2tlb (
      .clk_i            (clk_i),
      .rst_i            (rst_i),
      .lookup_i         (l2_lookup),
      .lookup_vpn_i     (l2_lookup_vpn),
      .lookup_asid_i    (l2_lookup_asid),
      .lookup_level_i   (l2_lookup_level),
      .hit_o            (l2_hit),
      .entry_o          (l2_entry),
      .hit_way_o        (l2_hit_way),
      .fill_i           (l2_fill),
      .fill_entry_i     (c_entry_o),
      .fill_way_i       (l2_fill_way),
      .busy_o           (l2_busy),
      .present_o        (l2_present),
      .sfence_i         (sfence_i),
      .sfence_use_vpn_i (sfence_use_vpn_i),
      .sfence_vpn_i     (sfence_vpn_i),
      .sfence_use_asid_i(sfence_use_asid_i),
      .sfence_asid_i    (sfence_asid_i)
  );

  // ---------------------------------------------------------------------------------------
  // Page-walk cache: a lookup port per walker, one fill a cycle.
  // ---------------------------------------------------------------------------------------
  wh_prio_enc #(
      .N(Walkers)
  ) i_pwc_sel (
      .req_i   (pwc_offer),
      .onehot_o(pwc_sel),
      .idx_o   (unused_pwc_idx),
      .valid_o (pwc_fill)
  );

  always_comb begin
    pwc_fill_vpn    = '0;
    pwc_fill_asid   = '0;
    pwc_fill_level  = '0;
    pwc_fill_global = 1'b0;
    pwc_fill_ppn    = '0;
    for (int unsigned w = 0; w < Walkers; w++) begin
      if (pwc_sel[w]) begin
        pwc_fill_vpn    = pwc_fill_vpn | walker_vpn[w];
        pwc_fill_asid   = pwc_fill_asid | walker_asid[w];
        pwc_fill_level  = pwc_fill_level | pwc_offer_level[w];
        pwc_fill_global = pwc_fill_global | pwc_offer_global[w];
        pwc_fill_ppn    = pwc_fill_ppn | pwc_offer_ppn[w];
      end
    end
  end

  wh_mmu_ptecache #(
      .Entries(PwcEntries),
      .Ports  (Walkers)
  ) i_pwc (
      .clk_i            (clk_i),
      .rst_i            (rst_i),
      .lookup_vpn_i     (walker_vpn),
      .lookup_asid_i    (walker_asid),
      .lookup_hit_o     (pwc_hit),
      .lookup_level_o   (pwc_level),
      .lookup_ppn_o     (pwc_ppn),
      .lookup_global_o  (pwc_global),
      .fill_i           (pwc_fill),
      .fill_vpn_i       (pwc_fill_vpn),
      .fill_asid_i      (pwc_fill_asid),
      .fill_level_i     (pwc_fill_level),
      .fill_global_i    (pwc_fill_global),
      .fill_ppn_i       (pwc_fill_ppn),
      .sfence_i         (sfence_i),
      .sfence_use_vpn_i (sfence_use_vpn_i),
      .sfence_use_asid_i(sfence_use_asid_i),
      .sfence_asid_i    (sfence_asid_i)
  );

  // ---------------------------------------------------------------------------------------
  // Page-walk port: one PTE read per cycle; the answer in T+2 goes to the walker that asked.
  // ---------------------------------------------------------------------------------------
  wh_rr_arb #(
      .N(Walkers)
  ) i_pte_arb (
      .clk_i    (clk_i),
      .rst_i    (rst_i),
      .req_i    (pte_req),
      .gnt_o    (pte_gnt),
      .advance_i(|pte_req)
  );

  wh_onehot_mux #(
      .T(paddr_t),
      .N(Walkers)
  ) i_pte_addr_mux (
      .sel_i (pte_gnt),
      .data_i(pte_addr),
      .data_o(ptw_o.req_paddr)
  );

  assign ptw_o.req_valid = |pte_gnt;
  assign ptw_o.kill      = 1'b0;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      pte_t1_q <= '0;
      pte_t2_q <= '0;
    end else begin
      pte_t1_q <= pte_gnt;
      pte_t2_q <= pte_t1_q;
    end
  end

  // ---------------------------------------------------------------------------------------
  // A/D update port: one update outstanding; the response goes to the walker that sent it.
  // ---------------------------------------------------------------------------------------
  wh_rr_arb #(
      .N(Walkers)
  ) i_upd_arb (
      .clk_i    (clk_i),
      .rst_i    (rst_i),
      .req_i    (upd_busy_q ? '0 : upd_req),
      .gnt_o    (upd_sel),
      .advance_i(upd_accept)
  );

  assign pte_upd_o.req_valid = |upd_sel;
  assign upd_accept          = pte_upd_o.req_valid && pte_upd_o.req_ready;
  assign upd_gnt             = upd_accept ? upd_sel : '0;

  wh_onehot_mux #(
      .T(paddr_t),
      .N(Walkers)
  ) i_upd_addr_mux (
      .sel_i (upd_sel),
      .data_i(pte_addr),
      .data_o(pte_upd_o.req_paddr)
  );

  wh_onehot_mux #(
      .T(logic [63:0]),
      .N(Walkers)
  ) i_upd_bits_mux (
      .sel_i (upd_sel),
      .data_i(upd_bits),
      .data_o(pte_upd_o.req_bits)
  );

  wh_onehot_mux #(
      .T(logic [63:0]),
      .N(Walkers)
  ) i_upd_expect_mux (
      .sel_i (upd_sel),
      .data_i(upd_expect),
      .data_o(pte_upd_o.req_expect)
  );

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      upd_busy_q <= 1'b0;
    end else if (upd_accept) begin
      upd_busy_q <= 1'b1;
    end else if (pte_upd_o.resp_valid) begin
      upd_busy_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (upd_accept) begin
      upd_owner_q <= upd_sel;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Completion: one walker per cycle
  // ---------------------------------------------------------------------------------------
  wh_rr_arb #(
      .N(Walkers)
  ) i_done_arb (
      .clk_i    (clk_i),
      .rst_i    (rst_i),
      .req_i    (done),
      .gnt_o    (done_gnt),
      .advance_i(complete_o)
  );

  assign complete_o = |done_gnt;

  always_comb begin
    c_stale_o        = 1'b0;
    c_from_l2        = 1'b0;
    c_page_fault_o   = 1'b0;
    c_access_fault_o = 1'b0;
    c_entry_o        = '0;
    c_vpn_o          = '0;
    c_asid_o         = '0;
    c_port_o         = '0;
    c_access_o       = '0;
    l2_fill_way      = '0;
    for (int unsigned w = 0; w < Walkers; w++) begin
      if (done_gnt[w]) begin
        c_stale_o        = c_stale_o | done_stale[w];
        c_from_l2        = c_from_l2 | done_from_l2[w];
        c_page_fault_o   = c_page_fault_o | done_page_fault[w];
        c_access_fault_o = c_access_fault_o | done_access_fault[w];
        c_entry_o        = c_entry_o | done_entry[w];
        c_vpn_o          = c_vpn_o | walker_vpn[w];
        c_asid_o         = c_asid_o | walker_asid[w];
        c_port_o         = c_port_o | walker_port_q[w];
        c_access_o       = c_access_o | walker_access_q[w];
        l2_fill_way      = l2_fill_way | done_l2_way[w];
      end
    end
  end

  // The L2 TLB is filled with every leaf a walk read from the page tables (any page size),
  // except while a fence scrubs it (a walk that skipped the probes can complete then). A walk
  // that started from an entry lacking A/D bits writes the way of that entry (l2_fill_way).
  assign l2_fill = complete_o && !c_stale_o && !c_page_fault_o && !c_access_fault_o &&
                   !c_from_l2 && !l2_busy;

endmodule
