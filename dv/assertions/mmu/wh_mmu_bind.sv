// Binds the MMU checkers to every instance of wh_mmu, wh_mmu_walks and wh_mmu_tlb, by module
// type.
module wh_mmu_bind;

  bind wh_mmu wh_mmu_chk #(
      .Walkers(Walkers)
  ) i_wh_mmu_chk (
      .clk_i            (clk_i),
      .rst_i            (rst_i),
      .alloc            (alloc),
      .walker_start     (walker_start),
      .walker_busy      (walker_busy),
      .itlb_fill        (itlb_fill),
      .dtlb_fill        (dtlb_fill),
      .complete         (complete),
      .c_fault          (c_fault),
      .refill_q         (refill_q),
      .ctx_change       (ctx_change),
      .fault_valid_q    (fault_valid_q),
      .resp_hit         (resp_hit),
      .resp_page_fault  (resp_page_fault),
      .resp_access_fault(resp_access_fault)
  );

  bind wh_mmu_walks wh_mmu_walks_chk #(
      .Walkers(Walkers)
  ) i_wh_mmu_walks_chk (
      .clk_i    (clk_i),
      .rst_i    (rst_i),
      .start    (start_i),
      .busy     (walker_busy),
      .l2_gnt   (l2_gnt),
      .l2_lookup(l2_lookup),
      .l2_fill  (l2_fill),
      .l2_busy  (l2_busy),
      .pte_gnt  (pte_gnt),
      .upd_sel  (upd_sel),
      .done_gnt (done_gnt),
      .pwc_sel  (pwc_sel),
      .complete (complete_o),
      .c_fault  (c_page_fault_o || c_access_fault_o)
  );

  bind wh_mmu_tlb wh_mmu_tlb_chk #(
      .Entries(Entries)
  ) i_wh_mmu_tlb_chk (
      .clk_i  (clk_i),
      .rst_i  (rst_i),
      .valid_q(valid_q),
      .entry_q(entry_q)
  );

endmodule
