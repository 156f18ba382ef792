// Directed test of tb_mmu: sfence.vma against a walk that would hit the shared L2 TLB.
// A data-side load leaves the leaf of a page in the data TLB and the L2 TLB; software then
// rewrites that leaf and fences (every entry, or the page's address), and the fetch side,
// whose TLB never held the page, asks for the same page 0 to 7 cycles before the fence: the
// fence comes before the request, in its first cycle (a miss: no walk may start in the fence
// cycle, which the bench checks in every cycle), at the walk allocation, during the L2 TLB
// probe and the fence's own clearing of the L2 TLB, in the cycle of the answer, and after
// it. Each answer is checked by its timing (d_fence_race): after the fence cycle the new
// leaf, in or before it the old or the new one. Each fence kind must meet a fetch miss in
// its first cycle and an answer in its own cycle.
task automatic test_fence_l2();
  $display("tb_mmu: directed test: sfence.vma next to a walk that hits the L2 TLB");
  for (int unsigned kind = 0; kind < 2; kind++) begin
    bit in_fence;
    in_fence = 0;
    for (int unsigned d = 0; d < 8; d++) begin
      xlen_t  vx;
      paddr_t pa_old;
      paddr_t pa_new;
      bit     met_miss;
      vx     = dva(3, 150 + 8 * kind + d, 5);
      pa_old = 40'h00_9E10_0000 + 40'(8 * kind + d) * 40'h2000;
      pa_new = pa_old + 40'h1000;
      map(root_a, vx, 0, leaf(pa_old, FlV | FlR | FlW | FlX | FlA | FlD));
      d_reset_state();
      d_expect("fence next to an L2 TLB hit: data-side load", 1, vx, 0, 0, 0, pa_old);
      map(root_a, vx, 0, leaf(pa_new, FlV | FlR | FlW | FlX | FlA | FlD));
      d_fence_race($sformatf("fetch, L2 fence kind %0d %0d cycles after it", kind, d), 0, vx, d,
                   kind[0], pa_old, pa_new, met_miss);
      if (d == 1 && !met_miss) begin
        fail($sformatf("L2 fence kind %0d: the fence cycle is not the fetch miss's first", kind));
      end
      in_fence = in_fence || d_ans.in_fence;
      repeat (4) @(negedge clk);
    end
    if (!in_fence) fail($sformatf("L2 fence kind %0d: no answer in the fence cycle", kind));
  end
endtask
