// Directed test of tb_mmu: sfence.vma against a walk about to start. Software rewrites a
// non-leaf PTE (the pointer to the level-0 table of a page) and then fences every entry;
// the page-walk cache still holds the old pointer until the fence. Every answer given after
// the fence cycle must come from the new table (privileged specification, "Supervisor
// Memory-Management Fence Instruction": the fence orders the page-table stores before it
// against every later implicit reference). A walk in flight at the fence is stale and walks
// again, and no walk starts in the fence cycle (unit page, "Hazards and flushes"), so none
// reads the old pointer. The request is presented 0 to 9 cycles before the fence, so the
// fence meets the request in the TLB, at the walk allocation, and in the walk.
task automatic test_fence_walk();
  $display("tb_mmu: directed test: sfence.vma next to the start of a walk");
  for (int unsigned d = 0; d < 10; d++) begin
    xlen_t       vn;  // neighbour: its walk caches the pointer to the level-0 table
    xlen_t       vx;  // the page whose level-0 table is replaced
    paddr_t      l1;
    paddr_t      t2;
    paddr_t      pa_old;
    paddr_t      pa_new;
    int unsigned n;
    longint      fence_cycle;
    longint      answer_cycle;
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
    n = d_answers(1);
    d_issue(1, vx, 0);
    fence_cycle  = -1;
    answer_cycle = -1;
    for (int unsigned c = 0; c < DirectedWait && answer_cycle < 0; c++) begin
      if (c == d) begin
        fence_cycle = cycles;
        sfence(0, '0, 0, '0);
      end else begin
        @(negedge clk);
      end
      if (d_answers(1) != n) answer_cycle = cycles;
    end
    if (answer_cycle < 0) begin
      fail($sformatf("fence %0d cycles after the request: no answer", d));
      continue;
    end
    d_wait(1, n);
    if (fence_cycle >= 0 && answer_cycle > fence_cycle + 1) begin
      d_check($sformatf("answer after a fence %0d cycles after the request", d), 0, 0, pa_new);
    end else if (d_pa != pa_old && d_pa != pa_new) begin
      fail($sformatf("answer before a fence %0d cycles after the request: pa %h", d, d_pa));
    end
    repeat (4) @(negedge clk);
  end
endtask
