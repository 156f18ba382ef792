// Directed test of tb_mmu: the debug module's region (0x0-0xFFF) outside and inside debug
// mode (integration guide, "Memory map"; RISC-V External Debug Support, "Debug Memory"
// region reached by the hart in debug mode). Outside debug mode every access to it is an
// access fault: M-mode fetch, load and store (untranslated), an S-mode load through a leaf
// that maps it, and a page walk whose table lies in it (a PTE read outside main memory).
// In debug mode the hart's own fetches, loads and stores reach it, uncached.
task automatic test_debug_region();
  xlen_t  v_leaf;
  xlen_t  v_walk;
  paddr_t l1;
  $display("tb_mmu: directed test: the debug region outside and inside debug mode");
  v_leaf = dva(3, 140, 0);
  v_walk = dva(3, 141, 0);
  map(root_a, v_leaf, 0, leaf(40'h00_0000_0000, FlV | FlR | FlW | FlX | FlA | FlD));
  map(root_a, v_walk, 0, leaf(40'h00_9D70_0000, FlV | FlR | FlW | FlX | FlA | FlD));
  // The level-1 PTE of v_walk points to a table at 0x0 (the debug ROM's page).
  l1 = {pt_mem[root_a+paddr_t'(v_walk[30+:9]*8)][37:10], 12'h0} + paddr_t'(v_walk[21+:9] * 8);
  pt_mem[l1] = pointer(40'h00_0000_0000);
  d_reset_state();
  priv = PRIV_M;
  ld_st_priv = PRIV_M;
  @(negedge clk);
  d_expect("M fetch of 0x100", 0, 64'h100, 0, 0, 1, '0);
  d_expect("M load of 0x100", 1, 64'h100, 0, 0, 1, '0);
  d_expect("M store to 0x388", 2, 64'h388, 1, 0, 1, '0);
  d_expect("M load of 0x388", 2, 64'h388, 0, 0, 1, '0);
  d_expect("M fetch of 0x800", 0, 64'h800, 0, 0, 1, '0);
  d_expect("M load of 0x1000 (device region)", 1, 64'h1000, 0, 0, 0, 40'h1000);
  if (d_ans.cacheable) fail("M load of 0x1000: cacheable");
  priv = PRIV_S;
  ld_st_priv = PRIV_S;
  @(negedge clk);
  d_expect("S load through a leaf at 0x0", 1, v_leaf + 64'h100, 0, 0, 1, '0);
  d_expect("S fetch through a leaf at 0x0", 0, v_leaf + 64'h800, 0, 0, 1, '0);
  d_expect("S load through a table at 0x0", 1, v_walk, 0, 0, 1, '0);
  // Debug mode: the hart's debug ROM, program buffer and data registers are reachable.
  priv = PRIV_M;
  ld_st_priv = PRIV_M;
  debug_mode = 1;
  @(negedge clk);
  d_expect("debug-mode fetch of 0x800", 0, 64'h800, 0, 0, 0, 40'h800);
  d_expect("debug-mode load of 0x380", 1, 64'h380, 0, 0, 0, 40'h380);
  if (d_ans.cacheable) fail("debug-mode load of 0x380: cacheable");
  d_expect("debug-mode store to 0x100", 2, 64'h100, 1, 0, 0, 40'h100);
  debug_mode = 0;
  @(negedge clk);
  d_expect("M load of 0x380 after debug mode", 1, 64'h380, 0, 0, 1, '0);
endtask
