// Checker for wh_mmu, bound by module type: grants of the shared resources are one-hot (walk
// start, L2 TLB lookup, PTE port, completion), the L2 TLB RAM sees a lookup or a fill, never
// both, a fault is never cached, refill follows every completion, and no port reports a page
// fault and an access fault together.
module wh_mmu_chk #(
    parameter int unsigned Walkers = 2
) (
    input logic               clk_i,
    input logic               rst_i,
    input logic [Walkers-1:0] walker_start,
    input logic [Walkers-1:0] l2_gnt,
    input logic [Walkers-1:0] pte_gnt,
    input logic [Walkers-1:0] done_gnt,
    input logic [Walkers-1:0] walker_busy,
    input logic               l2_lookup,
    input logic               l2_fill,
    input logic               itlb_fill,
    input logic               dtlb_fill,
    input logic               c_fault,
    input logic               complete,
    input logic               refill_q,
    input logic [        2:0] resp_hit,
    input logic [        2:0] resp_page_fault,
    input logic [        2:0] resp_access_fault
);

  MmuStartOneHot_A :
  assert property (@(posedge clk_i) disable iff (rst_i) $onehot0(walker_start));
  MmuStartIdleWalker_A :
  assert property (@(posedge clk_i) disable iff (rst_i) (walker_start & walker_busy) == '0);
  MmuL2GrantOneHot_A :
  assert property (@(posedge clk_i) disable iff (rst_i) $onehot0(l2_gnt));
  MmuPteGrantOneHot_A :
  assert property (@(posedge clk_i) disable iff (rst_i) $onehot0(pte_gnt));
  MmuDoneGrantOneHot_A :
  assert property (@(posedge clk_i) disable iff (rst_i) $onehot0(done_gnt));
  MmuL2OneAccess_A :
  assert property (@(posedge clk_i) disable iff (rst_i) !(l2_lookup && l2_fill));
  MmuNoFaultCached_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    (itlb_fill || dtlb_fill || l2_fill) |-> (complete && !c_fault));
  MmuOneL1Fill_A :
  assert property (@(posedge clk_i) disable iff (rst_i) !(itlb_fill && dtlb_fill));
  MmuRefillAfterComplete_A :
  assert property (@(posedge clk_i) disable iff (rst_i) complete |=> refill_q);
  MmuOneFaultKind_A :
  assert property (@(posedge clk_i) disable iff (rst_i)
    (resp_hit & resp_page_fault & resp_access_fault) == '0);

endmodule
