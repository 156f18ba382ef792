// Checker for wh_mmu_tlb, bound by module type: no two valid entries overlap (share a page in
// an address space both match), so every lookup matches at most one entry. A fill
// invalidates the entries it overlaps in the cycle it writes, so the rule holds in every
// cycle after reset.
module wh_mmu_tlb_chk
  import wh_mmu_pkg::*;
#(
    parameter int unsigned Entries = 32
) (
    input logic                     clk_i,
    input logic                     rst_i,
    input logic       [Entries-1:0] valid_q,
    input tlb_entry_t               entry_q[Entries]
);

  logic overlap;

  function automatic logic entries_overlap(tlb_entry_t a, tlb_entry_t b);
    vpn_t mask;
    mask = level_mask((a.level > b.level) ? a.level : b.level);
    return (((a.vpn ^ b.vpn) & mask) == '0) && (a.perm.g || b.perm.g || (a.asid == b.asid));
  endfunction

  always_comb begin
    overlap = 1'b0;
    for (int unsigned i = 0; i < Entries; i++) begin
      for (int unsigned j = i + 1; j < Entries; j++) begin
        if (valid_q[i] && valid_q[j] && entries_overlap(entry_q[i], entry_q[j])) begin
          overlap = 1'b1;
        end
      end
    end
  end

  MmuTlbNoOverlap_A :
  assert property (@(posedge clk_i) disable iff (rst_i) !overlap);

endmodule
