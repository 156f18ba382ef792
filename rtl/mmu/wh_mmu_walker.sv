// One Sv39 page walker: L2 TLB lookup, then up to three PTE reads through the data cache's
// page-walk port, ending in a leaf translation or a fault.
// Latency: start in T; L2 lookup granted in T+1 or later, answered one cycle after the grant;
// each PTE read is answered two cycles after its grant (longer on a data-cache miss: the read
// is retried when the refill names the walker's MSHR, or at once after a nack).
// A leaf that permits the access but has A clear, or D clear for a store, is updated before
// the walk completes: upd_req_o asks for an atomic OR of A (and D) into the PTE; the PTE
// value after the update (upd_resp_i, at least three cycles after the grant) is decoded again
// at the same level and is what the TLBs cache. An L2 TLB hit that lacks A or D for the
// access walks the page tables instead (and the L2 TLB is not filled again).
// Handshakes: l2_req_o/l2_gnt_i, pte_req_o/pte_gnt_i, upd_req_o/upd_gnt_i and
// done_o/done_gnt_i are request/grant pairs held until granted; pte_resp_i and upd_resp_i
// are this walker's responses (routed by the MMU). A sfence.vma while busy marks the walk
// stale: it still completes, but its result is neither cached nor reported (the requester
// retries and walks again).
module wh_mmu_walker
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_mmu_pkg::*;
#(
    parameter int unsigned MshrIdWidth = 3
) (
    input  logic                         clk_i,
    input  logic                         rst_i,
    // Start of a walk
    input  logic                         start_i,
    input  vpn_t                         start_vpn_i,
    input  asid_t                        start_asid_i,
    input  logic       [PtePpnWidth-1:0] start_root_i,
    output logic                         busy_o,
    output vpn_t                         vpn_o,
    output asid_t                        asid_o,
    // Access of the walk, for the A/D update decision (held by the MMU while busy)
    input  access_t                      access_i,
    input  priv_e                        priv_i,
    input  logic                         sum_i,
    input  logic                         mxr_i,
    // Invalidation while busy
    input  logic                         sfence_i,
    // L2 TLB lookup: answered the cycle after the grant
    output logic                         l2_req_o,
    input  logic                         l2_gnt_i,
    input  logic                         l2_hit_i,
    input  tlb_entry_t                   l2_entry_i,
    // PTE read through the data cache
    output logic                         pte_req_o,
    output paddr_t                       pte_addr_o,
    input  logic                         pte_gnt_i,
    input  logic                         pte_resp_i,
    input  logic                         pte_hit_i,
    input  logic                         pte_miss_i,
    input  logic                         pte_err_i,
    input  logic       [           63:0] pte_data_i,
    input  logic       [MshrIdWidth-1:0] pte_mshr_i,
    input  logic                         refill_valid_i,
    input  logic       [MshrIdWidth-1:0] refill_mshr_i,
    // A/D update of the leaf PTE (at pte_addr_o)
    output logic                         upd_req_o,
    output logic       [           63:0] upd_bits_o,
    input  logic                         upd_gnt_i,
    input  logic                         upd_resp_i,
    input  logic                         upd_err_i,
    input  logic       [           63:0] upd_pte_i,
    // Result
    output logic                         done_o,
    input  logic                         done_gnt_i,
    output logic                         done_stale_o,
    output logic                         done_from_l2_o,
    output logic                         done_page_fault_o,
    output logic                         done_access_fault_o,
    output tlb_entry_t                   done_entry_o,
    // A PTE walk (L2 TLB miss) starts this cycle
    output logic                         walk_start_o
);

  typedef enum logic [3:0] {
    WALK_IDLE,
    WALK_L2_REQ,
    WALK_L2_RESP,
    WALK_PTE_REQ,
    WALK_PTE_WAIT,
    WALK_PTE_REFILL,
    WALK_UPD_REQ,
    WALK_UPD_WAIT,
    WALK_DONE
  } walk_state_e;

  walk_state_e                    state_q;
  walk_state_e                    state_d;
  vpn_t                           vpn_q;
  asid_t                          asid_q;
  level_t                         level_q;
  level_t                         level_d;
  logic        [ PtePpnWidth-1:0] table_ppn_q;
  logic        [ PtePpnWidth-1:0] table_ppn_d;
  logic        [ MshrIdWidth-1:0] mshr_q;
  logic                           stale_q;
  logic                           page_fault_q;
  logic                           page_fault_d;
  logic                           access_fault_q;
  logic                           access_fault_d;
  logic                           from_l2_q;
  logic                           from_l2_d;
  tlb_entry_t                     entry_q;
  tlb_entry_t                     entry_d;
  logic                           global_q;
  logic                           global_d;
  logic        [VpnPartWidth-1:0] vpn_part;
  paddr_t                         pte_addr;
  logic                           pte_addr_ok;
  logic        [ PtePpnWidth-1:0] pte_ppn;
  logic                           pte_valid;
  logic                           pte_leaf;
  logic                           pte_misaligned;
  logic                           pte_ppn_in_range;
  logic        [            63:0] pte;  // PTE being decoded: read, or returned by the update
  logic                           pte_arrived;
  logic                           pte_err;
  pte_perm_t                      pte_perm;
  logic                           need_upd;
  logic        [            63:0] upd_bits_q;
  logic        [            63:0] upd_bits_d;
  logic                           l2_ad_ok;

  // PTE address: table base + VPN part of the current level * 8. It must lie in cacheable
  // main memory, as the data cache reads it.
  always_comb begin
    unique case (level_q)
      2'd2:    vpn_part = vpn_q[3*VpnPartWidth-1:2*VpnPartWidth];
      2'd1:    vpn_part = vpn_q[2*VpnPartWidth-1:VpnPartWidth];
      default: vpn_part = vpn_q[VpnPartWidth-1:0];
    endcase
  end

  assign pte_addr = {table_ppn_q[PpnWidth-1:0], vpn_part, 3'b000};
  assign pte_addr_ok = (table_ppn_q[PtePpnWidth-1:PpnWidth] == '0) && pma_of(pte_addr).cacheable;

  // The PTE to decode: a read's data, or the value after an A/D update (re-checked at the same
  // level, so the update and the TLB fill see the same PTE).
  assign pte_arrived = (state_q == WALK_UPD_WAIT) ? upd_resp_i : (pte_resp_i && pte_hit_i);
  assign pte_err = (state_q == WALK_UPD_WAIT) ? upd_err_i : pte_err_i;
  assign pte = (state_q == WALK_UPD_WAIT) ? upd_pte_i : pte_data_i;

  // PTE decode (privileged specification, Sv39 translation process)
  assign pte_ppn = pte[PtePpnLsb+:PtePpnWidth];
  assign pte_valid = pte[PteV] && !(pte[PteW] && !pte[PteR]) && (pte[63:PteReservedLsb] == '0);
  assign pte_leaf = pte[PteR] || pte[PteX];
  assign pte_perm = '{
          d: pte[PteD],
          a: pte[PteA],
          g: pte[PteG] || global_q,
          u: pte[PteU],
          x: pte[PteX],
          w: pte[PteW],
          r: pte[PteR]
      };

  // A/D update: only for a leaf read (not for the value an update returned) that permits the
  // access and lacks A, or D for a store. A leaf that does not permit the access is cached
  // unchanged and the TLB check raises the page fault.
  assign need_upd = (state_q == WALK_PTE_WAIT) && perm_ok(
      pte_perm, access_i, priv_i, sum_i, mxr_i
  ) && !ad_ok(
      pte_perm, access_i
  );
  always_comb begin
    upd_bits_d       = '0;
    upd_bits_d[PteA] = 1'b1;
    upd_bits_d[PteD] = access_i.store;
  end

  // An L2 TLB entry is used only when it already has the A and D bits this access needs.
  assign l2_ad_ok = !perm_ok(
      l2_entry_i.perm, access_i, priv_i, sum_i, mxr_i
  ) || ad_ok(
      l2_entry_i.perm, access_i
  );
  assign pte_ppn_in_range = (pte_ppn[PtePpnWidth-1:PpnWidth] == '0);
  always_comb begin
    unique case (level_q)
      2'd2:    pte_misaligned = (pte_ppn[2*VpnPartWidth-1:0] != '0);
      2'd1:    pte_misaligned = (pte_ppn[VpnPartWidth-1:0] != '0);
      default: pte_misaligned = 1'b0;
    endcase
  end

  // Next state
  always_comb begin
    state_d        = state_q;
    level_d        = level_q;
    table_ppn_d    = table_ppn_q;
    page_fault_d   = page_fault_q;
    access_fault_d = access_fault_q;
    from_l2_d      = from_l2_q;
    entry_d        = entry_q;
    global_d       = global_q;
    walk_start_o   = 1'b0;
    unique case (state_q)
      WALK_IDLE: begin
        if (start_i) begin
          state_d        = WALK_L2_REQ;
          level_d        = 2'd2;
          table_ppn_d    = start_root_i;
          page_fault_d   = 1'b0;
          access_fault_d = 1'b0;
          from_l2_d      = 1'b0;
          global_d       = 1'b0;
        end
      end
      WALK_L2_REQ: begin
        if (l2_gnt_i) state_d = WALK_L2_RESP;
      end
      WALK_L2_RESP: begin
        if (l2_hit_i && l2_ad_ok) begin
          state_d   = WALK_DONE;
          from_l2_d = 1'b1;
          entry_d   = l2_entry_i;
        end else if (l2_hit_i) begin
          // The L2 TLB holds the page without the A/D bits the access needs: walk and update;
          // the L2 TLB keeps its entry (no second fill of the same page).
          state_d      = WALK_PTE_REQ;
          from_l2_d    = 1'b1;
          walk_start_o = 1'b1;
        end else begin
          state_d      = WALK_PTE_REQ;
          walk_start_o = 1'b1;
        end
      end
      WALK_PTE_REQ: begin
        if (!pte_addr_ok) begin
          state_d        = WALK_DONE;
          access_fault_d = 1'b1;
        end else if (pte_gnt_i) begin
          state_d = WALK_PTE_WAIT;
        end
      end
      WALK_PTE_WAIT, WALK_UPD_WAIT: begin
        if ((state_q == WALK_PTE_WAIT && pte_resp_i) || (state_q == WALK_UPD_WAIT && upd_resp_i))
        begin
          if (pte_err) begin
            state_d        = WALK_DONE;
            access_fault_d = 1'b1;
          end else if (pte_arrived) begin
            if (!pte_valid || (pte_leaf && pte_misaligned) || (!pte_leaf && level_q == 2'd0)) begin
              state_d      = WALK_DONE;
              page_fault_d = 1'b1;
            end else if (pte_leaf && need_upd) begin
              state_d = WALK_UPD_REQ;
            end else if (pte_leaf) begin
              state_d       = WALK_DONE;
              entry_d.vpn   = vpn_q;
              entry_d.asid  = asid_q;
              entry_d.level = level_q;
              // A PPN above the physical address width becomes the all-ones page, outside
              // every region: the access faults after the permission check, as ordered by
              // the privileged specification.
              entry_d.ppn   = pte_ppn_in_range ? pte_ppn[PpnWidth-1:0] : '1;
              entry_d.perm  = pte_perm;
            end else begin
              // A next-level table above the physical address width fails pte_addr_ok in
              // WALK_PTE_REQ: an access fault.
              state_d     = WALK_PTE_REQ;
              level_d     = level_q - 2'd1;
              table_ppn_d = pte_ppn;
              // A global pointer makes every mapping below it global.
              global_d    = global_q || pte[PteG];
            end
          end else if (pte_miss_i && !(refill_valid_i && refill_mshr_i == pte_mshr_i)) begin
            state_d = WALK_PTE_REFILL;
          end else begin
            // Nack, or a miss whose refill completes in this same cycle: read again.
            state_d = WALK_PTE_REQ;
          end
        end
      end
      WALK_UPD_REQ: begin
        if (upd_gnt_i) state_d = WALK_UPD_WAIT;
      end
      WALK_PTE_REFILL: begin
        if (refill_valid_i && refill_mshr_i == mshr_q) state_d = WALK_PTE_REQ;
      end
      WALK_DONE: begin
        if (done_gnt_i) state_d = WALK_IDLE;
      end
      default: state_d = WALK_IDLE;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      state_q <= WALK_IDLE;
      stale_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_q == WALK_IDLE) begin
        stale_q <= 1'b0;
      end else if (sfence_i) begin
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
      table_ppn_q    <= table_ppn_d;
      page_fault_q   <= page_fault_d;
      access_fault_q <= access_fault_d;
      from_l2_q      <= from_l2_d;
      entry_q        <= entry_d;
      global_q       <= global_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (need_upd) begin
      upd_bits_q <= upd_bits_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == WALK_PTE_WAIT && pte_resp_i && pte_miss_i) begin
      mshr_q <= pte_mshr_i;
    end
  end

  assign busy_o              = (state_q != WALK_IDLE);
  assign vpn_o               = vpn_q;
  assign asid_o              = asid_q;
  assign l2_req_o            = (state_q == WALK_L2_REQ);
  assign pte_req_o           = (state_q == WALK_PTE_REQ) && pte_addr_ok;
  assign pte_addr_o          = pte_addr;
  assign upd_req_o           = (state_q == WALK_UPD_REQ);
  assign upd_bits_o          = upd_bits_q;
  assign done_o              = (state_q == WALK_DONE);
  assign done_stale_o        = stale_q || (sfence_i && state_q == WALK_DONE);
  assign done_from_l2_o      = from_l2_q;
  assign done_page_fault_o   = page_fault_q;
  assign done_access_fault_o = access_fault_q;
  assign done_entry_o        = entry_q;

endmodule
