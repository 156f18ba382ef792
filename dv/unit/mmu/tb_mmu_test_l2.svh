// Directed test of tb_mmu: the L2 TLB holds 4 KiB, 2 MiB and 1 GiB leaves, the page-walk
// cache of non-leaf PTEs shortens walks, sfence.vma clears only what it names (privileged
// specification, "Supervisor Memory-Management Fence Instruction": an address names the leaf
// entries of that address; an ASID names that address space's non-global entries; global
// entries are kept for a fence with an ASID), and the performance events count each walk:
// EV_ITLB_MISS and EV_DTLB_WALK a walk started for the fetch or data side, EV_PAGE_WALK a walk
// that reads the page tables. The data-cache model hits every read here, so the PTE reads of
// a walk are exact: 3 from the root, fewer when a pointer is cached or the leaf is a superpage.
longint l2_snap[4];

function automatic void l2_snapshot();
  l2_snap[0] = itlb_misses;
  l2_snap[1] = dtlb_misses;
  l2_snap[2] = walks;
  l2_snap[3] = longint'(i_dcache.requests);
endfunction

// Checks the event and PTE-read counts since the last snapshot, then takes a new one.
function automatic void l2_expect(string what, int itlb, int dtlb, int pwalks, int reads);
  longint d[4];
  d[0] = itlb_misses - l2_snap[0];
  d[1] = dtlb_misses - l2_snap[1];
  d[2] = walks - l2_snap[2];
  d[3] = longint'(i_dcache.requests) - l2_snap[3];
  if (d[0] != itlb || d[1] != dtlb || d[2] != pwalks || d[3] != reads) begin
    fail($sformatf(
         "%s: ITLB misses %0d, DTLB walks %0d, page walks %0d, PTE reads %0d; %s %0d %0d %0d %0d",
         what,
         d[0],
         d[1],
         d[2],
         d[3],
         "expected",
         itlb,
         dtlb,
         pwalks,
         reads
         ));
  end
  l2_snapshot();
endfunction

task automatic test_l2();
  xlen_t  p0;
  xlen_t  p1;
  xlen_t  vmeg;
  xlen_t  vgig;
  xlen_t  vg;
  xlen_t  vna;
  paddr_t g_tbl;
  $display("tb_mmu: directed test: L2 TLB superpages, page-walk cache, sfence.vma filters");
  p0   = dva(3, 106, 0);
  p1   = dva(3, 106, 1);
  vna  = dva(3, 106, 2);
  vmeg = dva(3, 107, 0);
  vgig = dva(11, 0, 0);
  vg   = dva(12, 0, 0);
  map(root_a, p0, 0, leaf(40'h00_9D00_0000, FlV | FlR | FlW | FlX | FlA | FlD));
  map(root_a, p1, 0, leaf(40'h00_9D00_1000, FlV | FlR | FlW | FlX | FlA | FlD));
  map(root_a, vna, 0, leaf(40'h00_9D00_2000, FlV | FlR | FlW | FlX | FlA | FlD));
  map(root_b, vna, 0, leaf(40'h00_9D00_3000, FlV | FlR | FlW | FlX | FlA | FlD));
  map(root_a, vmeg, 1, leaf(40'h00_9E00_0000, FlV | FlR | FlW | FlX | FlA | FlD));
  map(root_a, vgig, 2, leaf(40'h00_C000_0000, FlV | FlR | FlW | FlX | FlA | FlD));
  // A global page through a table both address spaces share
  g_tbl = alloc_table();
  pt_mem[root_a+8*12] = pointer(g_tbl);
  pt_mem[root_b+8*12] = pointer(g_tbl);
  map(root_a, vg, 0, leaf(40'h00_9D00_4000, FlV | FlR | FlW | FlX | FlG | FlA | FlD));
  d_reset_state();
  l2_snapshot();

  d_expect("fetch p0", 0, p0, 0, 0, 0, 40'h00_9D00_0000);
  l2_expect("fetch p0: a walk from the root", 1, 0, 1, 3);
  d_expect("fetch p1", 0, p1, 0, 0, 0, 40'h00_9D00_1000);
  l2_expect("fetch p1: the walk starts at level 0 (cached pointer)", 1, 0, 1, 1);
  d_expect("load p0", 1, p0 + 64'h10, 0, 0, 0, 40'h00_9D00_0010);
  l2_expect("load p0: L2 TLB hit, 4 KiB", 0, 1, 0, 0);
  d_expect("fetch in the megapage", 0, vmeg + 64'h3000, 0, 0, 0, 40'h00_9E00_3000);
  l2_expect("fetch in the megapage: the walk starts at level 1", 1, 0, 1, 1);
  d_expect("load in the megapage", 1, vmeg + 64'h10_0000, 0, 0, 0, 40'h00_9E10_0000);
  l2_expect("load in the megapage: L2 TLB hit, 2 MiB", 0, 1, 0, 0);
  d_expect("fetch in the gigapage", 0, vgig + 64'h1234_5000, 0, 0, 0, 40'h00_D234_5000);
  l2_expect("fetch in the gigapage: one PTE read", 1, 0, 1, 1);
  d_expect("load in the gigapage", 2, vgig + 64'h2000_0008, 0, 0, 0, 40'h00_E000_0008);
  l2_expect("load in the gigapage: L2 TLB hit, 1 GiB", 0, 1, 0, 0);

  // An address fence clears the leaf of that address only, and keeps the cached pointers.
  sfence(1, p0, 0, '0);
  repeat (8) @(negedge clk);
  l2_snapshot();
  d_expect("load p0 after its fence", 1, p0, 0, 0, 0, 40'h00_9D00_0000);
  l2_expect("load p0 after its fence: walked, from level 0", 0, 1, 1, 1);
  d_expect("load p1 after the fence of p0", 1, p1, 0, 0, 0, 40'h00_9D00_1000);
  l2_expect("load p1 after the fence of p0: L2 TLB hit", 0, 1, 0, 0);
  sfence(1, vmeg + 64'h1F_F000, 0, '0);
  repeat (8) @(negedge clk);
  l2_snapshot();
  d_expect("load in the megapage after its fence", 1, vmeg + 64'h5000, 0, 0, 0, 40'h00_9E00_5000);
  l2_expect("load in the megapage after its fence: walked", 0, 1, 1, 1);
  d_expect("load in the gigapage after the megapage fence", 1, vgig, 0, 0, 0, 40'h00_C000_0000);
  l2_expect("load in the gigapage: DTLB hit", 0, 0, 0, 0);

  // An ASID fence: the address space's non-global entries go, global entries and the other
  // address space's entries stay.
  d_expect("fetch vna in A", 0, vna, 0, 0, 0, 40'h00_9D00_2000);
  d_expect("fetch vg in A", 0, vg, 0, 0, 0, 40'h00_9D00_4000);
  satp = {4'd8, AsidB, 44'(root_b >> 12)};
  @(negedge clk);
  d_expect("fetch vna in B", 0, vna, 0, 0, 0, 40'h00_9D00_3000);
  satp = {4'd8, AsidA, 44'(root_a >> 12)};
  @(negedge clk);
  sfence(0, '0, 1, AsidA);
  repeat (wh_cfg_pkg::L2TlbEntries / 4 + 8) @(negedge clk);
  l2_snapshot();
  d_expect("fetch vg in A after the ASID fence", 0, vg, 0, 0, 0, 40'h00_9D00_4000);
  l2_expect("fetch vg after the ASID fence: ITLB hit (global)", 0, 0, 0, 0);
  d_expect("load vg in A after the ASID fence", 1, vg, 0, 0, 0, 40'h00_9D00_4000);
  l2_expect("load vg after the ASID fence: L2 TLB hit (global)", 0, 1, 0, 0);
  d_expect("load vna in A after the ASID fence", 1, vna, 0, 0, 0, 40'h00_9D00_2000);
  l2_expect("load vna in A after the ASID fence: walked from the root", 0, 1, 1, 3);
  satp = {4'd8, AsidB, 44'(root_b >> 12)};
  @(negedge clk);
  d_expect("load vna in B after the fence of A", 1, vna, 0, 0, 0, 40'h00_9D00_3000);
  l2_expect("load vna in B after the fence of A: L2 TLB hit", 0, 1, 0, 0);

  // An address and ASID fence: that address space's leaf of the address only.
  sfence(1, vna, 1, AsidB);
  repeat (8) @(negedge clk);
  l2_snapshot();
  d_expect("fetch vna in B after its fence", 0, vna, 0, 0, 0, 40'h00_9D00_3000);
  l2_expect("fetch vna in B after its fence: walked", 1, 0, 1, 1);
  satp = {4'd8, AsidA, 44'(root_a >> 12)};
  @(negedge clk);
  d_expect("fetch vna in A after the fence of B", 0, vna, 0, 0, 0, 40'h00_9D00_2000);
  l2_expect("fetch vna in A after the fence of B: L2 TLB hit", 1, 0, 0, 0);
  sfence(1, vg, 1, AsidA);
  repeat (8) @(negedge clk);
  l2_snapshot();
  d_expect("fetch vg after an address and ASID fence", 0, vg, 0, 0, 0, 40'h00_9D00_4000);
  l2_expect("fetch vg after an address and ASID fence: ITLB hit (global)", 0, 0, 0, 0);

  // A fence of every entry empties the page-walk cache too.
  sfence(0, '0, 0, '0);
  repeat (2) @(negedge clk);
  l2_snapshot();
  d_expect("load p1 after a full fence", 1, p1, 0, 0, 0, 40'h00_9D00_1000);
  l2_expect("load p1 after a full fence: walked from the root", 0, 1, 1, 3);

  // An L2 TLB entry without D is replaced by the walk that sets D ("Svadu": the
  // translation cached after the update holds the new bits): once the DTLB has evicted the
  // page, a store finds it in the L2 TLB with D set and reads no PTE.
  begin
    xlen_t  vd;
    paddr_t la;
    int     level;
    int     fillers;
    vd = dva(3, 108, 0);
    fillers = 2 * wh_cfg_pkg::DtlbEntries;
    map(root_a, vd, 0, leaf(40'h00_9D01_0000, FlV | FlR | FlW | FlA));  // D clear
    for (int k = 1; k <= fillers; k++) begin
      map(root_a, vd + 64'(k) * 64'h1000, 0, leaf(40'h00_9D02_0000 + 40'(k) * 40'h1000,
                                                   FlV | FlR | FlA));
    end
    d_reset_state();
    d_expect("load vd (D clear)", 1, vd, 0, 0, 0, 40'h00_9D01_0000);
    d_expect("store vd (sets D at the ROB head)", 2, vd + 64'h8, 1, 0, 0, 40'h00_9D01_0008);
    la = leaf_addr(root_a, vd, level);
    if (pt_mem[la][7:6] != 2'b11) fail("store vd: D not set in memory");
    for (int k = 1; k <= fillers; k++) begin
      d_expect("load of a page that evicts vd from the DTLB", 1, vd + 64'(k) * 64'h1000, 0, 0,
               0, 40'h00_9D02_0000 + 40'(k) * 40'h1000);
    end
    l2_snapshot();
    d_expect("store vd after its DTLB eviction", 2, vd + 64'h10, 1, 0, 0, 40'h00_9D01_0010);
    l2_expect("store vd after its DTLB eviction: L2 TLB hit with D", 0, 1, 0, 0);
  end

  // A fence that arrives while an ASID fence scans the L2 TLB waits for the scan and clears
  // only what it names: here an address fence in B right after an ASID fence of A.
  begin
    xlen_t qa;
    xlen_t qb1;
    xlen_t qb2;
    qa  = dva(3, 109, 0);
    qb1 = dva(3, 109, 1);
    qb2 = dva(3, 109, 2);
    map(root_a, qa, 0, leaf(40'h00_9D03_0000, FlV | FlR | FlX | FlA));
    map(root_b, qb1, 0, leaf(40'h00_9D03_1000, FlV | FlR | FlX | FlA));
    map(root_b, qb2, 0, leaf(40'h00_9D03_2000, FlV | FlR | FlX | FlA));
    d_reset_state();
    d_expect("load qa in A", 1, qa, 0, 0, 0, 40'h00_9D03_0000);
    satp = {4'd8, AsidB, 44'(root_b >> 12)};
    @(negedge clk);
    d_expect("load qb1 in B", 1, qb1, 0, 0, 0, 40'h00_9D03_1000);
    d_expect("load qb2 in B", 1, qb2, 0, 0, 0, 40'h00_9D03_2000);
    sfence(0, '0, 1, AsidA);
    sfence(1, qb2, 1, AsidB);
    repeat (2 * wh_cfg_pkg::L2TlbEntries / 4 + 16) @(negedge clk);
    l2_snapshot();
    d_expect("fetch qb1 after both fences", 0, qb1, 0, 0, 0, 40'h00_9D03_1000);
    l2_expect("fetch qb1 after both fences: L2 TLB hit", 1, 0, 0, 0);
    d_expect("fetch qb2 after its address fence", 0, qb2, 0, 0, 0, 40'h00_9D03_2000);
    l2_expect("fetch qb2 after its address fence: walked (pointers kept)", 1, 0, 1, 1);
    satp = {4'd8, AsidA, 44'(root_a >> 12)};
    @(negedge clk);
    d_expect("fetch qa after the ASID fence of A", 0, qa, 0, 0, 0, 40'h00_9D03_0000);
    l2_expect("fetch qa after the ASID fence of A: walked from the root", 1, 0, 1, 3);
  end
endtask
