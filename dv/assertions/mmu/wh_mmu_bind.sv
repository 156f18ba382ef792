// Binds the MMU checker to every instance of wh_mmu, by module type.
module wh_mmu_bind;

  bind wh_mmu wh_mmu_chk #(
      .Walkers(Walkers)
  ) i_wh_mmu_chk (
      .clk_i            (clk_i),
      .rst_i            (rst_i),
      .walker_start     (walker_start),
      .l2_gnt           (l2_gnt),
      .pte_gnt          (pte_gnt),
      .done_gnt         (done_gnt),
      .walker_busy      (walker_busy),
      .l2_lookup        (l2_lookup),
      .l2_fill          (l2_fill),
      .itlb_fill        (itlb_fill),
      .dtlb_fill        (dtlb_fill),
      .c_fault          (c_fault),
      .complete         (complete),
      .refill_q         (refill_q),
      .resp_hit         (resp_hit),
      .resp_page_fault  (resp_page_fault),
      .resp_access_fault(resp_access_fault)
  );

endmodule
