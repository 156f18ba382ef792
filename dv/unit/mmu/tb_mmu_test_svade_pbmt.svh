// Directed test of tb_mmu: the A/D schemes selected by menvcfg.ADUE (privileged
// specification, "Svadu": ADUE set, the hardware sets A, and D for a store; ADUE clear
// (Svade), a leaf lacking A, or D for a store, raises a page fault and memory is unchanged)
// and the memory types of Svpbmt ("Svpbmt": with menvcfg.PBMTE, PTE bits 62:61 select PMA,
// NC or IO, NC and IO not cacheable, 3 reserved; without PBMTE any nonzero value is reserved;
// in a non-leaf PTE the bits are reserved), and reserved bits 60:54 and 63.
task automatic test_svade_pbmt();
  xlen_t  va;
  paddr_t pa;
  paddr_t la;
  int     level;
  $display("tb_mmu: directed test: Svade, Svadu, Svpbmt");
  va = dva(3, 103, 0);
  pa = 40'h00_9C00_0000;
  map(root_a, va, 0, leaf(pa, FlV | FlR | FlW));  // A and D clear
  map(root_a, va + 64'h1000, 0, leaf(pa + 40'h1000, FlV | FlR | FlW | FlA));  // D clear
  d_reset_state();

  // Svade
  menvcfg_adue = 0;
  @(negedge clk);
  d_expect("Svade: load, A clear", 1, va, 0, 1, 0, '0);
  d_expect("Svade: store, A clear", 2, va + 64'h8, 1, 1, 0, '0);
  d_expect("Svade: load, A set, D clear", 1, va + 64'h1000, 0, 0, 0, pa + 40'h1000);
  d_expect("Svade: store, D clear", 2, va + 64'h1008, 1, 1, 0, '0);
  la = leaf_addr(root_a, va, level);
  if (pt_mem[la][7:6] != 2'b00 || pt_mem[la+8][7:6] != 2'b01) begin
    fail("Svade: the walk changed A or D in memory");
  end

  // Svadu: the same accesses set the bits and succeed. A store that may not commit (no
  // req_dirty_ok) is told to wait and leaves D clear; asked again with req_dirty_ok, it
  // sets D ("Svadu": the D update is exact).
  menvcfg_adue = 1;
  @(negedge clk);
  i_pipe1.stop_on_dirty_wait = 1;
  d_access(2, va + 64'h1008, 1);
  i_pipe1.stop_on_dirty_wait = 0;
  if (!i_pipe1.last.dirty_wait) fail("Svadu: store without dirty_ok, D clear: no dirty wait");
  if (pt_mem[la+8][7:6] != 2'b01) begin
    fail($sformatf("Svadu: a store without dirty_ok changed A/D to %b", pt_mem[la+8][7:6]));
  end
  d_expect("Svadu: load, A clear", 1, va, 0, 0, 0, pa);
  d_expect("Svadu: store, D clear", 2, va + 64'h1008, 1, 0, 0, pa + 40'h1008);
  if (pt_mem[la][7:6] != 2'b01 || pt_mem[la+8][7:6] != 2'b11) begin
    fail($sformatf("Svadu: A/D in memory %b %b, expected 01 11", pt_mem[la][7:6], pt_mem[la+8][7:6]
         ));
  end

  // Svpbmt: memory types with PBMTE
  for (int t = 0; t < 4; t++) begin
    xlen_t v;
    v = va + 64'h1_0000 + 64'(t) * 64'h1000;
    map(root_a, v, 0, leaf(pa + 40'h1_0000, FlV | FlR | FlW | FlX | FlA | FlD) | (64'(t) << 61));
  end
  d_reset_state();
  menvcfg_pbmte = 1;
  @(negedge clk);
  d_expect("PBMT PMA", 1, va + 64'h1_0000, 0, 0, 0, pa + 40'h1_0000);
  if (!d_ans.cacheable) fail("PBMT PMA in main memory: not cacheable");
  d_expect("PBMT NC", 1, va + 64'h1_1000, 0, 0, 0, pa + 40'h1_0000);
  if (d_ans.cacheable) fail("PBMT NC: cacheable");
  d_expect("PBMT IO", 2, va + 64'h1_2000, 1, 0, 0, pa + 40'h1_0000);
  if (d_ans.cacheable) fail("PBMT IO: cacheable");
  d_expect("PBMT 3 (reserved)", 1, va + 64'h1_3000, 0, 1, 0, '0);
  // Without PBMTE: any memory type is reserved (the DTLB holds NC and IO entries).
  menvcfg_pbmte = 0;
  @(negedge clk);
  d_expect("PBMT NC without PBMTE", 1, va + 64'h1_1000, 0, 1, 0, '0);
  d_expect("PBMT IO without PBMTE", 2, va + 64'h1_2000, 0, 1, 0, '0);
  d_expect("PBMT PMA without PBMTE", 1, va + 64'h1_0000, 0, 0, 0, pa + 40'h1_0000);
  if (!d_ans.cacheable) fail("PBMT PMA without PBMTE: not cacheable");
  menvcfg_pbmte = 1;
  @(negedge clk);
  d_expect("PBMT NC with PBMTE again", 1, va + 64'h1_1000, 0, 0, 0, pa + 40'h1_0000);

  // Reserved bits in a leaf and a memory type in a pointer
  map(root_a, va + 64'h2_0000, 0, leaf(pa, FlV | FlR | FlA) | (64'd1 << 54));
  map(root_a, va + 64'h2_1000, 0, leaf(pa, FlV | FlR | FlA) | (64'd1 << 60));
  map(root_a, va + 64'h2_2000, 0, leaf(pa, FlV | FlR | FlA) | (64'd1 << 63));
  d_reset_state();
  d_expect("leaf bit 54 set", 1, va + 64'h2_0000, 0, 1, 0, '0);
  d_expect("leaf bit 60 set", 1, va + 64'h2_1000, 0, 1, 0, '0);
  d_expect("leaf bit 63 set", 0, va + 64'h2_2000, 0, 1, 0, '0);
  begin
    paddr_t tbl;
    paddr_t ptr;
    xlen_t  vp;
    vp = dva(3, 104, 0);
    tbl = alloc_table();
    pt_mem[tbl] = leaf(pa, FlV | FlR | FlA);
    // The level-1 pointer of vp (in the level-1 table of VPN[2] = 3), with PBMT NC
    ptr = {pt_mem[root_a+8*3][37:10], 12'h0} + 40'(104 * 8);
    pt_mem[ptr] = pointer(tbl) | (64'd1 << 61);
    d_reset_state();
    d_expect("pointer with PBMT set", 1, vp, 0, 1, 0, '0);
  end
endtask
