// Unit bench of wh_mmu: three requester models (fetch, two load-store pipes) against the
// reference translation, a page-tbl memory behind a data-cache port model that hits,
// misses and nacks at random, and a control sequence that changes privilege, SUM, MXR and
// satp (two ASIDs and Bare), modifies page tables followed by each kind of sfence.vma
// filter, and raises sfence.vma while walks are in flight.
// Plusargs: +phases=<n> (default 60).
module tb_mmu;

  import wh_pkg::EV_ITLB_MISS;
  import wh_pkg::EV_DTLB_MISS;
  import wh_pkg::EV_PAGE_WALK;
  import tb_mmu_pkg::*;

  localparam logic [15:0] AsidA = 16'd1;
  localparam logic [15:0] AsidB = 16'd2;
  localparam longint WatchdogCycles = 3_000_000;

  logic               clk;
  logic               rst;
  bit                 enable;
  int                 priv;
  int                 ld_st_priv;
  logic        [63:0] satp;
  bit                 sum;
  bit                 mxr;
  bit          [ 2:0] busy;
  int unsigned        done        [3];
  int unsigned        faults      [3];
  paddr_t             root_a;
  paddr_t             root_b;
  paddr_t             next_table;
  longint             itlb_misses;
  longint             dtlb_misses;
  longint             walks;
  longint             cycles;

  wh_tlb_if itlb ();
  wh_tlb_if dtlb0 ();
  wh_tlb_if dtlb1 ();
  wh_dc_load_if ptw ();
  wh_pte_update_if pte_upd ();
  wh_ctrl_if ctrl ();
  wh_perf_if perf ();

  wh_mmu dut (
      .clk_i(clk),
      .rst_i(rst),
      .itlb_i(itlb),
      .dtlb0_i(dtlb0),
      .dtlb1_i(dtlb1),
      .ptw_o(ptw),
      .pte_upd_o(pte_upd),
      .ctrl_i(ctrl),
      .perf_o(perf)
  );

  tb_mmu_dcache i_dcache (
      .clk_i(clk),
      .rst_i(rst),
      .port (ptw),
      .upd  (pte_upd)
  );

  tb_mmu_requester #(
      .PortId(0),
      .Exec  (1'b1)
  ) i_fetch (
      .clk_i   (clk),
      .rst_i   (rst),
      .enable_i(enable),
      .priv_i  (priv),
      .satp_i  (satp),
      .sum_i   (sum),
      .mxr_i   (mxr),
      .sfence_i(ctrl.sfence_vma),
      .busy_o  (busy[0]),
      .done_o  (done[0]),
      .faults_o(faults[0]),
      .tlb     (itlb)
  );

  tb_mmu_requester #(
      .PortId(1),
      .Exec  (1'b0)
  ) i_pipe0 (
      .clk_i   (clk),
      .rst_i   (rst),
      .enable_i(enable),
      .priv_i  (ld_st_priv),
      .satp_i  (satp),
      .sum_i   (sum),
      .mxr_i   (mxr),
      .sfence_i(ctrl.sfence_vma),
      .busy_o  (busy[1]),
      .done_o  (done[1]),
      .faults_o(faults[1]),
      .tlb     (dtlb0)
  );

  tb_mmu_requester #(
      .PortId(2),
      .Exec  (1'b0)
  ) i_pipe1 (
      .clk_i   (clk),
      .rst_i   (rst),
      .enable_i(enable),
      .priv_i  (ld_st_priv),
      .satp_i  (satp),
      .sum_i   (sum),
      .mxr_i   (mxr),
      .sfence_i(ctrl.sfence_vma),
      .busy_o  (busy[2]),
      .done_o  (done[2]),
      .faults_o(faults[2]),
      .tlb     (dtlb1)
  );

  // Control state to the MMU
  assign ctrl.priv         = wh_pkg::priv_e'(priv[1:0]);
  assign ctrl.ld_st_priv   = wh_pkg::priv_e'(ld_st_priv[1:0]);
  assign ctrl.satp         = satp;
  assign ctrl.sum          = sum;
  assign ctrl.mxr          = mxr;
  assign ctrl.grouping_off = 1'b0;
  assign ctrl.fence_i      = 1'b0;

  initial begin
    ctrl.sfence_vma = 1'b0;
    ctrl.sfence_use_vaddr = 1'b0;
    ctrl.sfence_vaddr = '0;
    ctrl.sfence_use_asid = 1'b0;
    ctrl.sfence_asid = '0;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    if (!rst) begin
      itlb_misses += longint'(perf.inc[EV_ITLB_MISS]);
      dtlb_misses += longint'(perf.inc[EV_DTLB_MISS]);
      walks += longint'(perf.inc[EV_PAGE_WALK]);
      cycles++;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Page tables
  // ---------------------------------------------------------------------------------------
  function automatic paddr_t alloc_table();
    paddr_t t;
    t = next_table;
    next_table += 40'h1000;
    return t;
  endfunction

  function automatic logic [63:0] pointer(paddr_t tbl);
    return {10'b0, 16'b0, tbl[39:12], 10'b00_0000_0001};
  endfunction

  // A random leaf PTE of the given level, with the special cases the MMU must handle, or with
  // plain set a valid readable, writable and executable page of main memory.
  function automatic logic [63:0] random_leaf(int level, bit is_global, bit user, bit plain = 0);
    logic [63:0] pte;
    logic [43:0] ppn;
    logic [2:0] rwx;
    int unsigned k;
    k   = plain ? 100 : $urandom_range(99);
    ppn = {16'b0, 28'h90000 + 28'($urandom_range(20'hFFFFF))};  // main memory
    if (k < 7) ppn = {16'b0, 28'($urandom_range(20'h7FFFF))};  // device region
    else if (k < 10) ppn = {16'b0, 28'h120000 + 28'($urandom_range(16'hFFFF))};  // no region
    else if (k < 12) ppn = {16'h0001, 28'($urandom())};  // above 40 bits
    // Superpages are aligned, but for some that are not.
    if (level > 0 && (plain || $urandom_range(99) < 85)) ppn &= ~((44'd1 << (9 * level)) - 1);
    case (plain ? 4 : $urandom_range(
        5
    ))
      0: rwx = 3'b001;
      1: rwx = 3'b011;
      2: rwx = 3'b100;
      3: rwx = 3'b101;
      default: rwx = 3'b111;
    endcase
    pte = '0;
    pte[53:10] = ppn;
    pte[0] = 1'b1;
    {pte[3], pte[2], pte[1]} = rwx;
    pte[4] = user;
    pte[5] = is_global;
    // A and D clear in many leaves: the MMU sets them in hardware.
    pte[6] = $urandom_range(99) < 50;
    pte[7] = pte[6] && ($urandom_range(99) < 50);
    k = plain ? 100 : $urandom_range(99);
    if (k < 3) {pte[3], pte[2], pte[1]} = 3'b010;  // W without R: reserved
    else if (k < 7) pte[0] = 1'b0;
    else if (k < 9) pte[60] = 1'b1;  // reserved bits
    else if (k < 12 && level == 0) {pte[3], pte[2], pte[1]} = 3'b000;  // pointer at level 0
    return pte;
  endfunction

  // Writes a leaf for va at the given level below root, creating tables on the way.
  function automatic void map(paddr_t root, xlen_t va, int level, logic [63:0] pte);
    paddr_t tbl;
    paddr_t a;
    tbl = root;
    for (int lv = 2; lv > level; lv--) begin
      a = tbl + paddr_t'(va[12+9*lv+:9] * 8);
      if (!pt_mem.exists(a) || !pt_mem[a][0]) pt_mem[a] = pointer(alloc_table());
      tbl = {pt_mem[a][37:10], 12'h0};
    end
    pt_mem[tbl+paddr_t'(va[12+9*level+:9]*8)] = pte;
  endfunction

  // Address of the leaf PTE of va below root (0 if the walk does not reach a leaf in memory).
  function automatic paddr_t leaf_addr(paddr_t root, xlen_t va, output int level);
    paddr_t        tbl;
    paddr_t        a;
    logic   [63:0] pte;
    tbl = root;
    for (int lv = 2; lv >= 0; lv--) begin
      a = tbl + paddr_t'(va[12+9*lv+:9] * 8);
      if (a < MemBase || a >= MemTop) return '0;
      pte   = pt_read(a);
      level = lv;
      if (!pte[0] || pte[1] || pte[2] || pte[3] || lv == 0) return a;
      tbl = {pte[37:10], 12'h0};
    end
    return '0;
  endfunction

  function automatic void add_pool(xlen_t va, int unsigned bits);
    va_base.push_back(va);
    va_bits.push_back(bits);
  endfunction

  // Regions by VPN[2]: 1 gigapage; 2 megapages; 3 and 4 pages of 4 KiB; 5 global 4 KiB pages
  // in a tbl both spaces share; 6 a tbl in the device region; 7 a tbl in the bus-error
  // page; 8 next-level tables above the physical address width.
  // Pages of region 3 are user pages, of region 4 supervisor pages; superpages either.
  function automatic bit user_region(xlen_t va);
    return (va[38:30] == 9'd3) || ((va[38:30] <= 9'd2) && va[21]);
  endfunction

  // Both spaces map the same virtual pages, each with its own random leaves.
  function automatic void build_spaces();
    xlen_t va;
    va = {25'b0, 9'd1, 30'b0};
    map(root_a, va, 2, random_leaf(2, 0, 0));
    map(root_b, va, 2, random_leaf(2, 0, 1));
    add_pool(va, 30);
    for (int i = 0; i < 16; i++) begin
      va = {25'b0, 9'd2, 9'(i * 7), 21'b0};
      map(root_a, va, 1, random_leaf(1, 0, user_region(va)));
      map(root_b, va, 1, random_leaf(1, 0, user_region(va)));
      add_pool(va, 21);
    end
    for (int i = 0; i < 120; i++) begin
      va = {25'b0, 9'(3 + i % 2), 9'($urandom_range(5)), 9'($urandom_range(511)), 12'b0};
      map(root_a, va, 0, random_leaf(0, 0, user_region(va)));
      map(root_b, va, 0, random_leaf(0, 0, user_region(va)));
      add_pool(va, 12);
    end
  endfunction

  initial begin
    paddr_t shared;
    paddr_t a;
    xlen_t  va;
    next_table = 40'h00_8100_0000;
    root_a = alloc_table();
    root_b = alloc_table();
    build_spaces();
    // Global pages through one level-1 tbl that both roots point to.
    shared = alloc_table();
    pt_mem[root_a+8*5] = pointer(shared);
    pt_mem[root_b+8*5] = pointer(shared);
    for (int i = 0; i < 24; i++) begin
      va = {25'b0, 9'd5, 9'($urandom_range(3)), 9'($urandom_range(511)), 12'b0};
      map(root_a, va, 0, random_leaf(0, 1, va[12]));
      add_pool(va, 12);
    end
    // Faulting tbl pointers
    pt_mem[root_a+8*6] = pointer(40'h00_4000_0000);
    add_pool({25'b0, 9'd6, 30'b0}, 30);
    pt_mem[root_a+8*7] = pointer(BusErrorPage);
    add_pool({25'b0, 9'd7, 30'b0}, 30);
    a = alloc_table();
    pt_mem[root_a+8*8] = pointer(a);
    pt_mem[a] = {10'b0, 16'h0001, 28'h0, 10'b1};  // next tbl above 40 bits
    add_pool({25'b0, 9'd8, 9'd0, 21'b0}, 21);
  end

  // ---------------------------------------------------------------------------------------
  // Control sequence
  // ---------------------------------------------------------------------------------------
  // Raises sfence.vma for one cycle from the current falling edge.
  task automatic sfence(bit use_vaddr, xlen_t vaddr, bit use_asid, logic [15:0] asid);
    ctrl.sfence_vma = 1'b1;
    ctrl.sfence_use_vaddr = use_vaddr;
    ctrl.sfence_vaddr = vaddr;
    ctrl.sfence_use_asid = use_asid;
    ctrl.sfence_asid = asid;
    @(negedge clk);
    ctrl.sfence_vma = 1'b0;
  endtask

  task automatic quiesce();
    enable = 0;
    @(negedge clk);
    while (busy != 0) @(negedge clk);
    repeat (2) @(negedge clk);
  endtask

  // Rewrites the leaf of a random pool address in space root; returns the address used.
  function automatic bit modify(paddr_t root, bit allow_global, output xlen_t va);
    paddr_t      a;
    int          level;
    int unsigned k;
    k  = $urandom_range(va_base.size() - 1);
    va = va_base[k] + ({$urandom(), $urandom()} & ((64'd1 << va_bits[k]) - 1));
    if (va[38:30] == 9'd5 && !allow_global) return 0;
    a = leaf_addr(root, va, level);
    if (a == 0) return 0;
    pt_mem[a] = random_leaf(level, va[38:30] == 9'd5, user_region(va) || va[38:30] == 9'd5,
                            $urandom_range(99) < 70);
    return 1;
  endfunction

  int unsigned num_phases;
  int unsigned racing;
  int unsigned sfence_kinds[4];

  // Rewrites the leaf of the address one requester is waiting for and raises sfence.vma for
  // that address in the same cycle.
  task automatic modify_pending();
    xlen_t  va;
    paddr_t a;
    int     level;
    unique case ($urandom_range(
        2
    ))
      0: va = itlb.req_vaddr;
      1: va = dtlb0.req_vaddr;
      default: va = dtlb1.req_vaddr;
    endcase
    a = leaf_addr(satp[59:44] == AsidB ? root_b : root_a, va, level);
    if (a != 0 && va[38:30] != 9'd5) begin
      pt_mem[a] = random_leaf(level, 0, user_region(va), $urandom_range(99) < 50);
      racing++;
      sfence(1, va, 0, '0);
    end
  endtask

  // Changes page tables and raises the matching sfence.vma in the same cycle (from a falling
  // edge): every filter kind, for either address space.
  task automatic modify_and_sfence();
    int unsigned        kind;
    logic        [15:0] asid;
    paddr_t             root;
    xlen_t              va;
    kind = ($urandom_range(9) == 0) ? 0 : $urandom_range(1, 3);
    asid = ($urandom_range(1) == 0) ? AsidA : AsidB;
    root = (asid == AsidA) ? root_a : root_b;
    sfence_kinds[kind]++;
    unique case (kind)
      0: begin
        for (int i = 0; i < 4; i++) void'(modify(root, 1, va));
        sfence(0, '0, 0, '0);
      end
      1: if (modify(root, 1, va)) sfence(1, va, 0, '0);
      2: begin
        for (int i = 0; i < 3; i++) void'(modify(root, 0, va));
        sfence(0, '0, 1, asid);
      end
      default: if (modify(root, 0, va)) sfence(1, va, 1, asid);
    endcase
  endtask

  initial begin
    xlen_t         va;
    paddr_t        root;
    logic   [15:0] asid;
    if (!$value$plusargs("phases=%d", num_phases)) num_phases = 150;
    itlb_misses = 0;
    dtlb_misses = 0;
    walks = 0;
    cycles = 0;
    enable = 0;
    priv = PRIV_S;
    ld_st_priv = PRIV_S;
    sum = 0;
    mxr = 0;
    satp = {4'd8, AsidA, 44'(root_a >> 12)};
    foreach (sfence_kinds[i]) sfence_kinds[i] = 0;
    racing = 0;
    rst = 1'b1;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;
    for (int unsigned ph = 0; ph < num_phases; ph++) begin
      int unsigned run;
      enable = 1;
      run = $urandom_range(800, 2500);
      for (int unsigned c = 0; c < run; c++) begin
        @(negedge clk);
        // sfence.vma racing the walks in flight: without a page-table change, or with a new
        // leaf for the address a requester is waiting for (its walk may have read the old one).
        if ($urandom_range(9999) < 5) sfence(0, '0, 0, '0);
        else if ($urandom_range(999) < 4) modify_pending();
      end
      quiesce();
      unique case ($urandom_range(
          5
      ))
        0, 1: modify_and_sfence();
        3: begin
          unique case ($urandom_range(
              5
          ))
            0: satp = '0;
            1, 2: satp = {4'd8, AsidB, 44'(root_b >> 12)};
            default: satp = {4'd8, AsidA, 44'(root_a >> 12)};
          endcase
        end
        4: begin
          int choice;
          choice = $urandom_range(9);
          priv = (choice < 5) ? PRIV_S : (choice < 9 ? PRIV_U : PRIV_M);
          ld_st_priv = ($urandom_range(99) < 80) ? priv : PRIV_S;
        end
        default: begin
          sum = $urandom_range(1);
          mxr = $urandom_range(1);
        end
      endcase
      if (cycles > WatchdogCycles) break;
    end
    quiesce();
    $display("tb_mmu: %0d cycles, answers %0d %0d %0d (faults %0d %0d %0d)", cycles, done[0],
             done[1], done[2], faults[0], faults[1], faults[2]);
    $display("tb_mmu: ITLB misses %0d, DTLB misses %0d, walks %0d, sfence kinds %0d %0d %0d %0d",
             itlb_misses, dtlb_misses, walks, sfence_kinds[0], sfence_kinds[1], sfence_kinds[2],
             sfence_kinds[3]);
    $display("tb_mmu: %0d page-table changes while requests were waiting, %0d A/D updates", racing,
             i_dcache.updates);
    if (i_dcache.updates < 100) fail("too few A/D updates");
    if (cycles > WatchdogCycles) fail("watchdog");
    for (int p = 0; p < 3; p++) begin
      if (done[p] < 1000 || faults[p] == 0 || faults[p] == done[p]) begin
        fail($sformatf("port %0d: %0d answers, %0d faults", p, done[p], faults[p]));
      end
    end
    if (walks == 0 || itlb_misses + dtlb_misses <= walks) begin
      fail("no L2 TLB hit or no page walk counted");
    end
    if (errors == 0) begin
      $display("PASS mmu answers %0d walks %0d", done[0] + done[1] + done[2], walks);
      $finish;
    end else begin
      $display("FAIL mmu %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
