// Directed test of tb_mmu: sfence.vma against a walk about to start. Software rewrites a
// non-leaf PTE (the pointer to the level-0 table of a page) and then fences every entry;
// the page-walk cache holds the old pointer until the fence. The request is presented 0 to 9
// cycles before the fence, so the fence comes before the request, in its first cycle (a
// miss: no walk may start in the fence cycle, which the bench checks in every cycle), at the
// walk allocation, and in the walk (which is then stale and walks again). Each answer is
// checked by its timing (d_fence_race): after the fence cycle it comes from the new table, in
// or before it from the old or the new one.
task automatic test_fence_walk();
  $display("tb_mmu: directed test: sfence.vma next to the start of a walk");
  for (int unsigned d = 0; d < 10; d++) begin
    xlen_t  vn;  // neighbour: its walk caches the pointer to the level-0 table
    xlen_t  vx;  // the page whose level-0 table is replaced
    paddr_t l1;
    paddr_t t2;
    paddr_t pa_old;
    paddr_t pa_new;
    bit     met_miss;
    vn     = dva(3, 110 + d, 0);
    vx     = dva(3, 110 + d, 1);
    pa_old = 40'h00_9D10_0000 + 40'(d) * 40'h2000;
    pa_new = pa_old + 40'h1000;
    map(root_a, vn, 0, leaf(40'h00_9D20_0000, FlV | FlR | FlW | FlA | FlD));
    map(root_a, vx, 0, leaf(pa_old, FlV | FlR | FlW | FlA | FlD));
    d_reset_state();
    d_expect("fence next to a walk: load of the neighbour", 1, vn, 0, 0, 0, 40'h00_9D20_0000);
    // The new level-0 table maps vx to pa_new.
    l1 = {pt_mem[root_a+paddr_t'(vx[30+:9]*8)][37:10], 12'h0} + paddr_t'(vx[21+:9] * 8);
    t2 = alloc_table();
    pt_mem[t2+paddr_t'(vx[12+:9]*8)] = leaf(pa_new, FlV | FlR | FlW | FlA | FlD);
    pt_mem[l1] = pointer(t2);
    d_fence_race($sformatf("load, full fence %0d cycles after it", d), 1, vx, d, 1'b0, pa_old,
                 pa_new, met_miss);
    if (d == 1 && !met_miss) fail("full fence: the fence cycle is not the load miss's first");
    repeat (4) @(negedge clk);
  end
endtask
