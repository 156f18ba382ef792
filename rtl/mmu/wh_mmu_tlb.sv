// Fully associative L1 TLB with ASIDs, for leaf translations of any page size.
// Latency: lookups are combinational (every entry compared with each port's VPN); a fill
// written in cycle T is visible from T+1. An sfence.vma invalidates in the cycle it arrives.
// Handshakes: fill_i writes the entry into the first invalid slot, or else the slot of a
// round-robin victim pointer, and invalidates every entry whose page overlaps the filled page
// in an address space both can match (a refill after an A/D update replaces the entry without
// the bits; a superpage fill removes the smaller pages inside it, and a page fill the
// superpage around it), so no two valid entries translate one address. A lookup that still
// matches several entries takes the lowest-numbered one (priority select). sfence filters: by
// address (entries translating sfence_vpn_i), by ASID (non-global entries of sfence_asid_i),
// both, or neither (every entry).
module wh_mmu_tlb
  import wh_mmu_pkg::*;
#(
    parameter int unsigned  Entries  = 32,
    parameter int unsigned  Ports    = 1,
    localparam int unsigned IdxWidth = $clog2(Entries)
) (
    input  logic                   clk_i,
    input  logic                   rst_i,
    // Lookup ports
    input  vpn_t                   lookup_vpn_i     [Ports],
    input  asid_t                  lookup_asid_i,
    output logic       [Ports-1:0] lookup_hit_o,
    output tlb_entry_t             lookup_entry_o   [Ports],
    // Fill
    input  logic                   fill_i,
    input  tlb_entry_t             fill_entry_i,
    // Invalidation
    input  logic                   sfence_i,
    input  logic                   sfence_use_vpn_i,
    input  vpn_t                   sfence_vpn_i,
    input  logic                   sfence_use_asid_i,
    input  asid_t                  sfence_asid_i
);

  logic       [Entries-1:0] valid_q;
  tlb_entry_t               entry_q    [Entries];
  logic       [Entries-1:0] sfence_hit;
  logic       [Entries-1:0] fill_hit;
  vpn_t                     fill_mask  [Entries];

  if (Entries < 2 || (1 << IdxWidth) != Entries) begin : gen_entries_check
    $error("wh_mmu_tlb: Entries must be a power of two, at least 2");
  end
  if (Ports < 1) begin : gen_ports_check
    $error("wh_mmu_tlb: Ports must be at least 1");
  end

  // Lookup. A fill invalidates every overlapping entry, so at most one entry matches; the
  // priority select keeps the output one entry's bits if that ever fails (an OR of two
  // entries would be a translation no PTE holds).
  for (genvar p = 0; p < Ports; p++) begin : gen_port
    logic [Entries-1:0] match;
    logic [Entries-1:0] match_first;
    for (genvar e = 0; e < Entries; e++) begin : gen_cmp
      assign match[e] = valid_q[e] && tlb_match(
          entry_q[e].vpn,
          entry_q[e].asid,
          entry_q[e].level,
          entry_q[e].perm.g,
          lookup_vpn_i[p],
          lookup_asid_i
      );
    end
    // Lowest-numbered match: each entry masked by the OR of the entries below it (an OR tree
    // per entry, log depth, rather than the carry chain of a two's-complement isolate).
    assign match_first[0] = match[0];
    for (genvar e = 1; e < Entries; e++) begin : gen_first
      assign match_first[e] = match[e] && !(|match[e-1:0]);
    end
    assign lookup_hit_o[p] = |match;
    wh_onehot_mux #(
        .T(tlb_entry_t),
        .N(Entries)
    ) i_hit_mux (
        .sel_i (match_first),
        .data_i(entry_q),
        .data_o(lookup_entry_o[p])
    );
  end

  // sfence.vma filters
  for (genvar e = 0; e < Entries; e++) begin : gen_sfence
    logic addr_hit;
    logic asid_hit;
    assign addr_hit = !sfence_use_vpn_i || (((entry_q[e].vpn ^ sfence_vpn_i) & level_mask(
        entry_q[e].level
    )) == '0);
    assign asid_hit = !sfence_use_asid_i ||
                      (!entry_q[e].perm.g && (entry_q[e].asid == sfence_asid_i));
    assign sfence_hit[e] = addr_hit && asid_hit;
    // Overlap with the fill: the pages share the VPN bits of the larger one, and some ASID
    // matches both (either is global, or the ASIDs are equal).
    assign fill_mask[e] = level_mask(
        (entry_q[e].level > fill_entry_i.level) ? entry_q[e].level : fill_entry_i.level
    );
    assign fill_hit[e] = valid_q[e] &&
                         (((entry_q[e].vpn ^ fill_entry_i.vpn) & fill_mask[e]) == '0) &&
                         (entry_q[e].perm.g || fill_entry_i.perm.g ||
                          (entry_q[e].asid == fill_entry_i.asid));
  end

  wh_mmu_fa_array #(
      .T      (tlb_entry_t),
      .Entries(Entries)
  ) i_array (
      .clk_i       (clk_i),
      .rst_i       (rst_i),
      .fill_i      (fill_i),
      .fill_entry_i(fill_entry_i),
      .fill_hit_i  (fill_hit),
      .sfence_i    (sfence_i),
      .sfence_hit_i(sfence_hit),
      .valid_o     (valid_q),
      .entry_o     (entry_q)
  );

endmodule
