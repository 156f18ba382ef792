// Directed test of tb_mmu: L1 TLB entries of different page sizes that cover one address.
// Software may leave a smaller translation cached while a superpage over it is filled, with
// no sfence.vma between: here a global 4 KiB page of address space A, then a 2 MiB page of
// address space B over it (a global entry matches every ASID). The privileged specification
// ("Virtual Address Translation Process" and "Supervisor Memory-Management Fence
// Instruction") lets a lookup of the covered address use either translation, never a mix of
// the two: the fill removes the entries it overlaps (MMU unit page, "L1 TLBs"), and every
// answer must be the address of one of the two PTEs (the requester models also check each
// answer against the page tables of the current address space). The physical addresses are chosen
// so that the OR of the two entries is neither. The reverse order (a superpage cached, then a
// global 4 KiB page inside it filled) is checked the same way, on the fetch and a data port.
task automatic sp_case(string what, int port, xlen_t v_first, paddr_t root_first,
                       logic [15:0] asid_first, xlen_t v_second, paddr_t root_second,
                       logic [15:0] asid_second, xlen_t v_probe, paddr_t pa_one, paddr_t pa_two);
  satp = {4'd8, asid_first, 44'(root_first >> 12)};
  @(negedge clk);
  d_access(port, v_first, 0);
  if (d_ans.page_fault || d_ans.access_fault) fail($sformatf("%s: first access faulted", what));
  // The context switch without sfence.vma, then the access that fills the other page size.
  satp = {4'd8, asid_second, 44'(root_second >> 12)};
  @(negedge clk);
  d_access(port, v_second, 0);
  if (d_ans.page_fault || d_ans.access_fault) fail($sformatf("%s: second access faulted", what));
  d_access(port, v_probe, 0);
  if (d_ans.page_fault || d_ans.access_fault ||
      (d_ans.paddr != pa_one && d_ans.paddr != pa_two)) begin
    fail($sformatf(
         "%s: pf %0b af %0b pa %h, expected the page of one PTE: %h or %h",
         what,
         d_ans.page_fault,
         d_ans.access_fault,
         d_ans.paddr,
         pa_one,
         pa_two
         ));
  end
endtask

task automatic test_superpage();
  $display("tb_mmu: directed test: L1 TLB fills over entries of another page size");
  for (int port = 0; port < 2; port++) begin
    xlen_t       small_va;
    xlen_t       mega_va;
    xlen_t       mega_other;
    paddr_t      small_pa;
    paddr_t      mega_pa;
    int unsigned vpn1;
    // Superpage filled over a cached global 4 KiB page (A: 4 KiB global, B: 2 MiB).
    vpn1       = 130 + 2 * port;
    small_va   = dva(3, vpn1, 7);
    mega_va    = dva(3, vpn1, 0);
    mega_other = dva(3, vpn1, 1);
    small_pa   = 40'h00_9D50_7000;
    mega_pa    = 40'h00_9E40_0000;
    map(root_a, small_va, 0, leaf(small_pa, FlV | FlR | FlW | FlX | FlG | FlA | FlD));
    map(root_b, mega_va, 1, leaf(mega_pa, FlV | FlR | FlW | FlX | FlA | FlD));
    d_reset_state();
    sp_case($sformatf("port %0d: 2 MiB fill over a cached 4 KiB page", port), port, small_va,
            root_a, AsidA, mega_other, root_b, AsidB, small_va, small_pa, mega_pa + 40'h7000);
    // 4 KiB global fill inside a cached superpage (B: 2 MiB, A: 4 KiB global).
    vpn1       = 131 + 2 * port;
    small_va   = dva(3, vpn1, 5);
    mega_va    = dva(3, vpn1, 0);
    mega_other = dva(3, vpn1, 2);
    small_pa   = 40'h00_9D60_5000;
    mega_pa    = 40'h00_9E80_0000;
    map(root_a, small_va, 0, leaf(small_pa, FlV | FlR | FlW | FlX | FlG | FlA | FlD));
    map(root_b, mega_va, 1, leaf(mega_pa, FlV | FlR | FlW | FlX | FlA | FlD));
    d_reset_state();
    sp_case($sformatf("port %0d: 4 KiB fill inside a cached 2 MiB page", port), port, mega_other,
            root_b, AsidB, small_va, root_a, AsidA, small_va, small_pa, mega_pa + 40'h5000);
  end
endtask
