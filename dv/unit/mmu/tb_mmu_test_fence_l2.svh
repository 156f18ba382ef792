// Directed test of tb_mmu: sfence.vma against a walk that would hit the shared L2 TLB.
// A data-side load leaves the leaf of a page in the data TLB and the L2 TLB; software then
// rewrites that leaf and fences (every entry, or the page's address), and the fetch side,
// whose TLB never held the page, asks for the same page 0 to 5 cycles before the fence (its walk
// takes about that long). Run with +fence_l2 (check test-mmu-fence-l2).
// Every answer given after the fence cycle must carry the new leaf (privileged
// specification, "Supervisor Memory-Management Fence Instruction": the fence orders the
// page-table stores before it against every later implicit reference), whether the fence
// meets the request at the TLB lookup, at the walk allocation, or during the L2 TLB probe
// and the fence's own clearing of the L2 TLB.
task automatic test_fence_l2();
  $display("tb_mmu: directed test: sfence.vma next to a walk that hits the L2 TLB");
  for (int unsigned kind = 0; kind < 2; kind++) begin
    for (int unsigned d = 0; d < 6; d++) begin
      xlen_t       vx;
      paddr_t      pa_old;
      paddr_t      pa_new;
      int unsigned n;
      longint      fence_cycle;
      longint      answer_cycle;
      vx     = dva(3, 150 + 6 * kind + d, 5);
      pa_old = 40'h00_9E10_0000 + 40'(6 * kind + d) * 40'h2000;
      pa_new = pa_old + 40'h1000;
      map(root_a, vx, 0, leaf(pa_old, FlV | FlR | FlW | FlX | FlA | FlD));
      d_reset_state();
      d_expect("fence next to an L2 TLB hit: data-side load", 1, vx, 0, 0, 0, pa_old);
      map(root_a, vx, 0, leaf(pa_new, FlV | FlR | FlW | FlX | FlA | FlD));
      n = d_answers(0);
      d_issue(0, vx, 0);
      fence_cycle  = -1;
      answer_cycle = -1;
      for (int unsigned c = 0; c < DirectedWait && answer_cycle < 0; c++) begin
        if (c == d) begin
          fence_cycle = cycles;
          sfence(kind, vx, 0, '0);
        end else begin
          @(negedge clk);
        end
        if (d_answers(0) != n) answer_cycle = cycles;
      end
      if (answer_cycle < 0) begin
        fail($sformatf("L2 fence kind %0d, %0d cycles after the fetch: no answer", kind, d));
        continue;
      end
      d_wait(0, n);
      if (fence_cycle >= 0 && answer_cycle > fence_cycle + 1) begin
        d_check($sformatf("fetch answer after a fence (kind %0d) %0d cycles after it", kind, d), 0,
                0, pa_new);
      end else if (d_pa != pa_old && d_pa != pa_new) begin
        fail($sformatf("fetch answer before a fence %0d cycles after it: pa %h", d, d_pa));
      end
      repeat (4) @(negedge clk);
    end
  end
endtask
