// One Sv39 page walker: L2 TLB probes, then up to three PTE reads through the data cache
// (fewer with a pointer in the page-walk cache), ending in a leaf with its PMP result or a fault.
// Latency: start in T; one L2 TLB probe per page size it may hold (present_i), each answered
// one cycle after its grant; each PTE read follows a cycle of PMA/PMP check of its address and
// is answered two cycles after its grant (later on a data-cache miss: read again when the
// refill names the MSHR, at once after a nack); a cycle of PMP check of the leaf (two when a
// superpage is split).
// Checks (privileged specification: Sv39 translation process, PMP, Svadu, Svpbmt): PTE reads
// and the A/D update are S-mode accesses checked against PMP (read, write), failing as access
// faults. V clear, W without R, bits 60:54 or 63, PBMT in a pointer, PBMT 3, or PBMT while
// menvcfg.PBMTE is clear: page fault. A permitted leaf lacking A (or D for a store with
// dirty_ok; another store leaves D clear): updated with ADUE set (upd_req_o, a compare-and-swap
// against the PTE read, the result decoded again, a changed PTE read again; an L2 TLB entry
// that lacked the bits is replaced, done_l2_way_o), page fault with ADUE clear. A superpage
// that PMP does not treat alike is cached as the 4 KiB page accessed.
// Handshakes: l2_req_o/l2_gnt_i, pte_req_o/pte_gnt_i, upd_req_o/upd_gnt_i and
// done_o/done_gnt_i are request/grant pairs held until granted; pte_resp_i and upd_resp_i are
// this walker's responses (routed by the MMU); pwc_fill_o is an offer the MMU may drop. An
// sfence.vma or a change of translation context (ctx_change_i) while busy makes the walk
// stale: no A/D update, no cache fill, completion without a result (the requester retries).
module wh_mmu_walker
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_mmu_pkg::*;
#(
    parameter  mem_map_t    MemMap      = DefaultMemMap,                      // physical memory map
    parameter  int unsigned MshrIdWidth = 3,
    parameter  int unsigned PmpEntries  = 16,
    parameter  int unsigned L2Ways      = 4,
    localparam int unsigned PmpCount    = (PmpEntries == 0) ? 1 : PmpEntries
) (
    input  logic                                           clk_i,
    input  logic                                           rst_i,
    // Start of a walk
    input  logic                                           start_i,
    input  vpn_t                                           start_vpn_i,
    input  asid_t                                          start_asid_i,
    input  logic       [PtePpnWidth-1:0]                   start_root_i,
    output logic                                           busy_o,
    output vpn_t                                           vpn_o,
    output asid_t                                          asid_o,
    // Access of the walk and its context (held by the MMU while busy)
    input  access_t                                        access_i,
    input  priv_e                                          priv_i,
    input  logic                                           sum_i,
    input  logic                                           mxr_i,
    input  logic                                           adue_i,
    input  logic                                           pbmte_i,
    input  logic       [   PmpCount-1:0][             7:0] pmp_cfg_i,
    input  logic       [   PmpCount-1:0][PmpAddrWidth-1:0] pmp_addr_i,
    // Invalidation and context change while busy
    input  logic                                           sfence_i,
    input  logic                                           ctx_change_i,
    // L2 TLB probe of one page size: answered the cycle after the grant
    input  logic       [     Levels-1:0]                   l2_present_i,
    output logic                                           l2_req_o,
    output level_t                                         l2_level_o,
    input  logic                                           l2_gnt_i,
    input  logic                                           l2_hit_i,
    input  tlb_entry_t                                     l2_entry_i,
    input  logic       [     L2Ways-1:0]                   l2_hit_way_i,
    // Page-walk cache: lookup of vpn_o/asid_o, and the fill of a pointer just read
    input  logic                                           pwc_hit_i,
    input  level_t                                         pwc_level_i,
    input  ppn_t                                           pwc_ppn_i,
    input  logic                                           pwc_global_i,
    output logic                                           pwc_fill_o,
    output level_t                                         pwc_fill_level_o,
    output logic                                           pwc_fill_global_o,
    output ppn_t                                           pwc_fill_ppn_o,
    // PTE read through the data cache
    output logic                                           pte_req_o,
    output paddr_t                                         pte_addr_o,
    input  logic                                           pte_gnt_i,
    input  logic                                           pte_resp_i,
    input  logic                                           pte_hit_i,
    input  logic                                           pte_miss_i,
    input  logic                                           pte_err_i,
    input  logic       [           63:0]                   pte_data_i,
    input  logic       [MshrIdWidth-1:0]                   pte_mshr_i,
    input  logic                                           refill_valid_i,
    input  logic       [MshrIdWidth-1:0]                   refill_mshr_i,
    // A/D update of the leaf PTE (at pte_addr_o)
    output logic                                           upd_req_o,
    output logic       [           63:0]                   upd_bits_o,
    output logic       [           63:0]                   upd_expect_o,         // the PTE read
    input  logic                                           upd_gnt_i,
    input  logic                                           upd_resp_i,
    input  logic                                           upd_err_i,
    input  logic       [           63:0]                   upd_pte_i,
    input  logic                                           upd_changed_i,        // not updated
    // Result
    output logic                                           done_o,
    input  logic                                           done_gnt_i,
    output logic                                           done_stale_o,
    output logic                                           done_from_l2_o,
    output logic                                           done_page_fault_o,
    output logic                                           done_access_fault_o,
    output tlb_entry_t                                     done_entry_o,
    output logic       [     L2Ways-1:0]                   done_l2_way_o,        // to replace
    // A PTE walk (L2 TLB miss) starts this cycle
    output logic                                           walk_start_o
);

  typedef enum logic [3:0] {
    WALK_IDLE,
    WALK_L2_REQ,
    WALK_L2_RESP,
    WALK_PTE_CHK,  // PMA and PMP check of the next PTE's address, registered
    WALK_PTE_REQ,
    WALK_PTE_WAIT,
    WALK_PTE_REFILL,
    WALK_UPD_REQ,
    WALK_UPD_WAIT,
    WALK_PMP,
    WALK_DONE
  } walk_state_e;

  walk_state_e                    state_q;
  walk_state_e                    state_d;
  walk_state_e                    state_live;  // next state of a walk that is not stale
  logic                           stale_exit;
  vpn_t                           vpn_q;
  asid_t                          asid_q;
  level_t                         level_q;
  level_t                         level_d;
  level_t                         probe_q;
  level_t                         probe_d;
  level_t                         probe_level;
  logic                           probe_any;
  logic        [ PtePpnWidth-1:0] table_ppn_q;
  logic        [ PtePpnWidth-1:0] table_ppn_d;
  logic        [ MshrIdWidth-1:0] mshr_q;
  logic                           stale_q;
  logic                           stale_now;
  logic                           page_fault_q;
  logic                           page_fault_d;
  logic                           access_fault_q;
  logic                           access_fault_d;
  logic                           from_l2_q;
  logic                           from_l2_d;
  logic        [      L2Ways-1:0] l2_way_q;  // L2 TLB way of an entry that lacked A/D bits
  logic        [      L2Ways-1:0] l2_way_d;
  tlb_entry_t                     entry_q;
  tlb_entry_t                     entry_d;
  logic                           global_q;
  logic                           global_d;
  logic        [VpnPartWidth-1:0] vpn_part;
  paddr_t                         pte_addr;
  logic                           pte_addr_ok;
  logic                           pte_write_ok_q;  // PMP lets S-mode write the PTE
  logic                           pte_write_ok_d;
  logic        [ PtePpnWidth-1:0] pte_ppn;
  logic                           pte_valid;
  logic                           pte_leaf;
  logic                           pte_misaligned;
  logic                           pte_ppn_in_range;
  logic        [            63:0] pte;  // PTE being decoded: read, or returned by the update
  logic                           pte_arrived;
  logic                           pte_err;
  pte_perm_t                      pte_perm;
  pbmt_e                          pte_pbmt;
  logic                           pte_pbmt_ok;
  logic                           leaf_permits;
  logic                           need_upd;
  logic                           ad_fault;
  logic        [            63:0] upd_bits_q;
  logic        [            63:0] upd_expect_q;
  logic        [            63:0] upd_bits_d;
  logic                           l2_usable;
  ppn_t                           pmp_ppn;
  level_t                         pmp_level;
  pmp_perm_t                      pmp_perm;
  logic                           pmp_uniform;
  ppn_t                           split_ppn;

  // A change of context or an sfence.vma in this cycle makes the walk stale from now on.
  assign stale_now = stale_q || sfence_i || ctx_change_i;

  // PTE address: table base + VPN part of the current level * 8. It must lie in cacheable
  // main memory, as the data cache reads it, and PMP must permit an S-mode read of it.
  always_comb begin
    unique case (level_q)
      2'd2:    vpn_part = vpn_q[3*VpnPartWidth-1:2*VpnPartWidth];
      2'd1:    vpn_part = vpn_q[2*VpnPartWidth-1:VpnPartWidth];
      default: vpn_part = vpn_q[VpnPartWidth-1:0];
    endcase
  end

  assign pte_addr = {table_ppn_q[PpnWidth-1:0], vpn_part, 3'b000};
  assign pte_addr_ok = (table_ppn_q[PtePpnWidth-1:PpnWidth] == '0) && pma_lookup(
      MemMap, pte_addr, 1'b0
  ).cacheable && pmp_perm.r;

  // PMP: the PTE's page while reading or updating it; the leaf's page range in WALK_PMP.
  assign pmp_ppn = (state_q == WALK_PMP) ? entry_q.ppn : pte_addr[PAddrWidth-1:PageOffsetWidth];
  assign pmp_level = (state_q == WALK_PMP) ? entry_q.level : 2'd0;

  wh_mmu_pmp #(
      .Entries(PmpEntries)
  ) i_pmp (
      .pmp_cfg_i (pmp_cfg_i),
      .pmp_addr_i(pmp_addr_i),
      .ppn_i     (pmp_ppn),
      .level_i   (pmp_level),
      .m_mode_i  (1'b0),
      .perm_o    (pmp_perm),
      .uniform_o (pmp_uniform)
  );

  // The 4 KiB page of the access inside the leaf's superpage
  always_comb begin
    split_ppn = entry_q.ppn;
    unique case (entry_q.level)
      2'd0: ;
      2'd1: split_ppn[VpnPartWidth-1:0] = vpn_q[VpnPartWidth-1:0];
      default: split_ppn[2*VpnPartWidth-1:0] = vpn_q[2*VpnPartWidth-1:0];
    endcase
  end

  // The PTE to decode: a read's data, or the value after an A/D update (re-checked at the same
  // level, so the update and the TLB fill see the same PTE).
  assign pte_arrived = (state_q == WALK_UPD_WAIT) ? upd_resp_i : (pte_resp_i && pte_hit_i);
  assign pte_err = (state_q == WALK_UPD_WAIT) ? upd_err_i : pte_err_i;
  assign pte = (state_q == WALK_UPD_WAIT) ? upd_pte_i : pte_data_i;

  // PTE decode (privileged specification, Sv39 translation process and Svpbmt)
  assign pte_ppn = pte[PtePpnLsb+:PtePpnWidth];
  assign pte_leaf = pte[PteR] || pte[PteX];
  assign pte_pbmt = pbmt_e'(pte[PtePbmtLsb+:2]);
  assign pte_pbmt_ok = (pte_pbmt == PBMT_PMA) || (pte_leaf && pbmte_i && (pte_pbmt != PBMT_RSV));
  assign pte_valid = pte[PteV] && !(pte[PteW] && !pte[PteR]) &&
                     (pte[PteReservedMsb:PteReservedLsb] == '0) && !pte[PteN] && pte_pbmt_ok;
  assign pte_perm = '{
          d: pte[PteD],
          a: pte[PteA],
          g: pte[PteG] || global_q,
          u: pte[PteU],
          x: pte[PteX],
          w: pte[PteW],
          r: pte[PteR]
      };

  // A/D: only for a leaf read (not for the value an update returned) that permits the access
  // and lacks A, or D for a store that may set it. A leaf that does not permit the access is
  // cached unchanged and the TLB check raises the page fault. A stale walk updates nothing.
  // A store that may not commit yet never sets D (privileged specification: the D update is
  // exact); with D clear its leaf is cached unchanged and the TLB answers it dirty_wait.
  assign leaf_permits = perm_ok(pte_perm, access_i, priv_i, sum_i, mxr_i);
  assign need_upd = (state_q == WALK_PTE_WAIT) && leaf_permits && !ad_walk_ok(pte_perm, access_i);
  assign ad_fault = leaf_permits && !ad_ok(pte_perm, access_i) && !adue_i;
  always_comb begin
    upd_bits_d       = '0;
    upd_bits_d[PteA] = 1'b1;
    upd_bits_d[PteD] = access_i.store && access_i.dirty_ok;
  end

  // An L2 TLB entry is used only when it already has the A and D bits this access may set
  // (with ADUE clear, every bit it needs: else the walk ends in the Svade page fault) and a
  // memory type the current menvcfg.PBMTE allows.
  assign l2_usable = (!perm_ok(
      l2_entry_i.perm, access_i, priv_i, sum_i, mxr_i
  ) || (adue_i ? ad_walk_ok(
      l2_entry_i.perm, access_i
  ) : ad_ok(
      l2_entry_i.perm, access_i
  ))) && (pbmte_i || (l2_entry_i.pbmt == PBMT_PMA));
  assign pte_ppn_in_range = (pte_ppn[PtePpnWidth-1:PpnWidth] == '0);
  always_comb begin
    unique case (level_q)
      2'd2:    pte_misaligned = (pte_ppn[2*VpnPartWidth-1:0] != '0);
      2'd1:    pte_misaligned = (pte_ppn[VpnPartWidth-1:0] != '0);
      default: pte_misaligned = 1'b0;
    endcase
  end

  // The smallest page size at or above probe_q that the L2 TLB may hold
  always_comb begin
    probe_any   = 1'b0;
    probe_level = probe_q;
    for (int l = Levels - 1; l >= 0; l--) begin
      if (l >= int'(probe_q) && l2_present_i[l]) begin
        probe_any   = 1'b1;
        probe_level = level_t'(l);
      end
    end
  end

  // Next state
  always_comb begin
    state_live     = state_q;
    level_d        = level_q;
    probe_d        = probe_q;
    table_ppn_d    = table_ppn_q;
    page_fault_d   = page_fault_q;
    access_fault_d = access_fault_q;
    from_l2_d      = from_l2_q;
    l2_way_d       = l2_way_q;
    entry_d        = entry_q;
    global_d       = global_q;
    walk_start_o   = 1'b0;
    unique case (state_q)
      WALK_IDLE: begin
        if (start_i) begin
          state_live     = WALK_L2_REQ;
          level_d        = 2'd2;
          probe_d        = 2'd0;
          table_ppn_d    = start_root_i;
          page_fault_d   = 1'b0;
          access_fault_d = 1'b0;
          from_l2_d      = 1'b0;
          l2_way_d       = '0;
          global_d       = 1'b0;
        end
      end
      WALK_L2_REQ: begin
        if (!probe_any) begin
          state_live   = WALK_PTE_CHK;
          walk_start_o = 1'b1;
        end else if (l2_gnt_i) begin
          state_live = WALK_L2_RESP;
          probe_d = probe_level;
        end
      end
      WALK_L2_RESP: begin
        if (l2_hit_i && l2_usable) begin
          state_live = WALK_DONE;
          from_l2_d = 1'b1;
          entry_d = l2_entry_i;
        end else if (l2_hit_i || probe_q == 2'd2) begin
          // A miss at the last size, or an entry without the A/D bits the access needs: walk
          // (the walk's leaf then replaces that entry, in the same way).
          state_live   = WALK_PTE_CHK;
          l2_way_d     = l2_hit_i ? l2_hit_way_i : '0;
          walk_start_o = 1'b1;
        end else begin
          state_live = WALK_L2_REQ;
          probe_d = probe_q + 2'd1;
        end
      end
      WALK_PTE_CHK: begin
        if (!pte_addr_ok) begin
          state_live     = WALK_DONE;
          access_fault_d = 1'b1;
        end else begin
          state_live = WALK_PTE_REQ;
        end
      end
      WALK_PTE_REQ: begin
        if (pte_gnt_i) state_live = WALK_PTE_WAIT;
      end
      WALK_PTE_WAIT, WALK_UPD_WAIT: begin
        if ((state_q == WALK_PTE_WAIT && pte_resp_i) || (state_q == WALK_UPD_WAIT && upd_resp_i))
        begin
          if (pte_err) begin
            state_live     = WALK_DONE;
            access_fault_d = 1'b1;
          end else if ((state_q == WALK_UPD_WAIT) && upd_changed_i) begin
            // The PTE changed between the read and the update: read it again.
            state_live = WALK_PTE_REQ;
          end else if (pte_arrived) begin
            if (!pte_valid || (pte_leaf && pte_misaligned) || (!pte_leaf && level_q == 2'd0) ||
                (pte_leaf && ad_fault)) begin
              state_live   = WALK_DONE;
              page_fault_d = 1'b1;
            end else if (pte_leaf && need_upd) begin
              state_live = WALK_UPD_REQ;
            end else if (pte_leaf) begin
              state_live    = WALK_PMP;
              entry_d.vpn   = vpn_q;
              entry_d.asid  = asid_q;
              entry_d.level = level_q;
              // A PPN above the physical address width becomes the all-ones page, outside
              // every region: the access faults after the permission check, as ordered by
              // the privileged specification.
              entry_d.ppn   = pte_ppn_in_range ? pte_ppn[PpnWidth-1:0] : '1;
              entry_d.perm  = pte_perm;
              entry_d.pbmt  = pte_pbmt;
              entry_d.pmp   = '0;
            end else begin
              // A next-level table above the physical address width fails pte_addr_ok in
              // WALK_PTE_CHK: an access fault.
              state_live  = WALK_PTE_CHK;
              level_d     = level_q - 2'd1;
              table_ppn_d = pte_ppn;
              // A global pointer makes every mapping below it global.
              global_d    = global_q || pte[PteG];
            end
          end else if (pte_miss_i && !(refill_valid_i && refill_mshr_i == pte_mshr_i)) begin
            state_live = WALK_PTE_REFILL;
          end else begin
            // Nack, or a miss whose refill completes in this same cycle: read again.
            state_live = WALK_PTE_REQ;
          end
        end
      end
      WALK_UPD_REQ: begin
        if (!pte_write_ok_q) begin
          state_live     = WALK_DONE;
          access_fault_d = 1'b1;
        end else if (upd_gnt_i) begin
          state_live = WALK_UPD_WAIT;
        end
      end
      WALK_PTE_REFILL: begin
        if (refill_valid_i && refill_mshr_i == mshr_q) state_live = WALK_PTE_REQ;
      end
      WALK_PMP: begin
        if (pmp_uniform) begin
          state_live  = WALK_DONE;
          entry_d.pmp = pmp_perm;
        end else begin
          // PMP differs inside the superpage: cache the 4 KiB page of the access.
          entry_d.level = 2'd0;
          entry_d.ppn   = split_ppn;
        end
      end
      WALK_DONE: begin
        if (done_gnt_i) state_live = WALK_IDLE;
      end
      default: state_live = WALK_IDLE;
    endcase
    // The page-walk cache names the table to read first.
    if (walk_start_o && pwc_hit_i) begin
      level_d     = pwc_level_i;
      table_ppn_d = PtePpnWidth'(pwc_ppn_i);
      global_d    = pwc_global_i;
    end
  end

  // A stale walk gives up its A/D update (not granted yet) and does not read a changed PTE
  // again: it completes without a result. The kill inputs (sfence_i, ctx_change_i) reach the
  // state register only through this last select (an OR and a mux), after the transitions
  // that a stale walk leaves, found from the state and the next state alone.
  assign stale_exit = (state_q == WALK_UPD_REQ) ||
                      ((state_q == WALK_PTE_WAIT) && (state_live == WALK_UPD_REQ)) ||
                      ((state_q == WALK_UPD_WAIT) &&
                       ((state_live == WALK_UPD_REQ) || (state_live == WALK_PTE_REQ)));
  assign state_d = (stale_now && stale_exit) ? WALK_DONE : state_live;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      state_q <= WALK_IDLE;
      stale_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_q == WALK_IDLE) begin
        stale_q <= 1'b0;
      end else if (sfence_i || ctx_change_i) begin
        stale_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == WALK_IDLE && start_i) begin
      vpn_q  <= start_vpn_i;
      asid_q <= start_asid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q != WALK_IDLE || start_i) begin
      level_q        <= level_d;
      probe_q        <= probe_d;
      table_ppn_q    <= table_ppn_d;
      page_fault_q   <= page_fault_d;
      access_fault_q <= access_fault_d;
      from_l2_q      <= from_l2_d;
      l2_way_q       <= l2_way_d;
      entry_q        <= entry_d;
      global_q       <= global_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (need_upd) begin
      upd_bits_q   <= upd_bits_d;
      upd_expect_q <= pte_data_i;
    end
  end

  // The PTE address does not change between its check and the update of a leaf.
  assign pte_write_ok_d = pmp_perm.w;
  always_ff @(posedge clk_i) begin
    if (state_q == WALK_PTE_CHK) begin
      pte_write_ok_q <= pte_write_ok_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == WALK_PTE_WAIT && pte_resp_i && pte_miss_i) begin
      mshr_q <= pte_mshr_i;
    end
  end

  // Page-walk cache fill: a valid pointer read at level 2 or 1 whose table lies below the
  // physical address width, by a walk that is not stale.
  assign pwc_fill_o = (state_q == WALK_PTE_WAIT) && pte_resp_i && !pte_err && pte_arrived &&
                      pte_valid && !pte_leaf && (level_q != 2'd0) && pte_ppn_in_range &&
                      !stale_now;
  assign pwc_fill_level_o = level_q;
  assign pwc_fill_global_o = global_q || pte[PteG];
  assign pwc_fill_ppn_o = pte_ppn[PpnWidth-1:0];

  assign busy_o = (state_q != WALK_IDLE);
  assign vpn_o = vpn_q;
  assign asid_o = asid_q;
  assign l2_req_o = (state_q == WALK_L2_REQ) && probe_any;
  assign l2_level_o = probe_level;
  assign pte_req_o = (state_q == WALK_PTE_REQ);
  assign pte_addr_o = pte_addr;
  assign upd_req_o = (state_q == WALK_UPD_REQ) && pte_write_ok_q && !stale_now;
  assign upd_bits_o = upd_bits_q;
  assign upd_expect_o = upd_expect_q;
  assign done_o = (state_q == WALK_DONE);
  assign done_stale_o = stale_q || ((sfence_i || ctx_change_i) && state_q == WALK_DONE);
  assign done_from_l2_o = from_l2_q;
  assign done_page_fault_o = page_fault_q;
  assign done_access_fault_o = access_fault_q;
  assign done_entry_o = entry_q;
  assign done_l2_way_o = l2_way_q;

endmodule
