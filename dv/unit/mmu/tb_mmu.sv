// Unit bench of wh_mmu. Random part: three requester models (fetch, two load-store pipes)
// against the reference translation, a page-table memory behind a data-cache port model that
// hits, misses and nacks at random, and a control sequence that changes privilege, SUM, MXR,
// satp (two ASIDs and Bare) and menvcfg (ADUE, PBMTE) at random cycles next to lookups and
// walks in flight, sets random PMP configurations (each followed by sfence.vma, as the
// privileged specification requires for translated accesses), modifies page tables followed
// by each kind of sfence.vma filter, and raises sfence.vma while walks are in flight.
// Directed part (one test per included file): context switches next to lookups, PMP, Svade
// and Svpbmt, the L2 TLB with superpages, the page-walk cache and sfence.vma filtering, with
// the performance events, sfence.vma next to the start of a walk and next to a walk that
// would hit the L2 TLB, L1 TLB fills over entries of another page size, and the debug region
// inside and outside debug mode. In every cycle: no walk starts in an sfence.vma cycle.
// Plusargs: +phases=<n> (default 150); +fence_only: the sfence.vma tests next to walks
// (tb_mmu_test_fence_walk.svh, tb_mmu_test_fence_l2.svh) alone.
module tb_mmu;

  import wh_pkg::EV_ITLB_MISS;
  import wh_pkg::EV_DTLB_WALK;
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
  int unsigned        ctx_changes;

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
      .debug_mode_i(debug_mode),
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
  assign ctrl.senvcfg      = '0;

  always_comb begin
    ctrl.menvcfg = '0;
    ctrl.menvcfg[61] = menvcfg_adue;
    ctrl.menvcfg[62] = menvcfg_pbmte;
    for (int i = 0; i < PmpN; i++) begin
      ctrl.pmp_cfg[i]  = pmp_cfg[i];
      ctrl.pmp_addr[i] = pmp_addr[i];
    end
  end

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

  // Walks started, per cycle, by the events; none may start in the cycle of an sfence.vma (unit
  // page, "Hazards and flushes").
  always @(posedge clk) begin
    if (!rst) begin
      if (ctrl.sfence_vma && (perf.inc[EV_ITLB_MISS] != 0 || perf.inc[EV_DTLB_WALK] != 0)) begin
        fail($sformatf(
             "%0d walks started in an sfence.vma cycle",
             perf.inc[EV_ITLB_MISS] + perf.inc[EV_DTLB_WALK]
             ));
      end
      itlb_misses += longint'(perf.inc[EV_ITLB_MISS]);
      dtlb_misses += longint'(perf.inc[EV_DTLB_WALK]);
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
    else if (k < 13) pte[63] = 1'b1;  // N: Svnapot is not implemented
    // Memory types: NC, IO, and the reserved 3.
    k = plain ? 100 : $urandom_range(99);
    if (k < 12) pte[62:61] = 2'($urandom_range(1, 3));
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
    // A pointer with a memory type (PBMT is reserved in non-leaf PTEs)
    a = alloc_table();
    pt_mem[root_a+8*9] = pointer(a) | (64'd1 << 61);
    pt_mem[a] = random_leaf(1, 0, 0, 1);
    add_pool({25'b0, 9'd9, 9'd0, 21'b0}, 21);
  end

  // ---------------------------------------------------------------------------------------
  // Control sequence
  // ---------------------------------------------------------------------------------------
  // Raises sfence.vma for one cycle from the current falling edge; the words rewritten with
  // pt_write_fenced before it are then ordered.
  task automatic sfence(bit use_vaddr, xlen_t vaddr, bit use_asid, logic [15:0] asid);
    ctrl.sfence_vma = 1'b1;
    ctrl.sfence_use_vaddr = use_vaddr;
    ctrl.sfence_vaddr = vaddr;
    ctrl.sfence_use_asid = use_asid;
    ctrl.sfence_asid = asid;
    @(negedge clk);
    ctrl.sfence_vma = 1'b0;
    pt_prev.delete();
  endtask

  task automatic quiesce();
    enable = 0;
    @(negedge clk);
    while (busy != 0) @(negedge clk);
    repeat (2) @(negedge clk);
  endtask

  // Rewrites the leaf of a random pool address in space root; returns the address used.
  function automatic bit modify(paddr_t root, bit allow_global, output xlen_t va);
    paddr_t             a;
    int                 level;
    logic        [63:0] pte;
    int unsigned        k;
    k  = $urandom_range(va_base.size() - 1);
    va = va_base[k] + ({$urandom(), $urandom()} & ((64'd1 << va_bits[k]) - 1));
    if (va[38:30] == 9'd5 && !allow_global) return 0;
    a = leaf_addr(root, va, level);
    if (a == 0) return 0;
    pte = random_leaf(level, va[38:30] == 9'd5, user_region(va) || va[38:30] == 9'd5,
                      $urandom_range(99) < 70);
    pt_write_fenced(a, pte);
    return 1;
  endfunction

  int unsigned num_phases;
  bit          fence_only;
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
      pt_write_fenced(a, random_leaf(level, 0, user_region(va), $urandom_range(99) < 50));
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

  // ---------------------------------------------------------------------------------------
  // PMP and context
  // ---------------------------------------------------------------------------------------
  function automatic void pmp_clear();
    for (int i = 0; i < PmpN; i++) begin
      pmp_cfg[i]  = '0;
      pmp_addr[i] = '0;
    end
  endfunction

  // pmpaddr of a NAPOT region (base aligned to size, size a power of two of 4 KiB or more).
  function automatic logic [53:0] napot(logic [55:0] base, logic [55:0] size);
    return 54'((base | ((size - 1) >> 1)) >> 2);
  endfunction

  // Entry i: NAPOT over the whole address space with R, W and X.
  function automatic void pmp_allow_all(int i);
    pmp_cfg[i]  = 8'h1F;
    pmp_addr[i] = '1;
  endfunction

  // A random legal configuration: a few TOR and NAPOT regions over the page tables, main
  // memory, the device region and megapage boundaries with random R/W/X and lock bits, usually
  // closed by an entry that permits everything; sometimes no entry at all.
  function automatic void random_pmp();
    int unsigned n;
    int unsigned i;
    logic [55:0] base;
    logic [55:0] size;
    logic [2:0] rwx;
    pmp_clear();
    if ($urandom_range(99) < 5) return;
    n = $urandom_range(0, 3);
    i = 0;
    while (i < n && i + 2 < PmpN) begin
      size = 56'h1000 << $urandom_range(0, 12);
      unique case ($urandom_range(
          3
      ))
        0: base = 56'h8100_0000;  // page tables
        1: base = 56'h9000_0000 + 56'($urandom_range(0, 255)) * 56'h20_0000;
        2: base = 56'h4000_0000 + 56'($urandom_range(0, 1023)) * 56'h1000;
        default: base = 56'h8000_0000 + 56'($urandom_range(0, 4095)) * 56'h10_0000;
      endcase
      base = base & ~(size - 1);
      // R/W/X without the reserved W-only encodings
      do rwx = 3'($urandom_range(7)); while (rwx[1] && !rwx[0]);
      // A global mapping must be the same in every address space (privileged specification,
      // the G bit), and a TLB may use one address space's global entry in another: the two
      // roots stay readable, so that PMP cannot make a global page's walk differ between them.
      if (base < 56'h8100_2000 && base + size > 56'h8100_0000) rwx[0] = 1'b1;
      if ($urandom_range(1) == 0) begin
        pmp_cfg[i]  = {$urandom_range(99) < 20, 2'b00, 2'd3, rwx};
        pmp_addr[i] = napot(base, size);
        i++;
      end else begin
        pmp_addr[i]   = 54'(base >> 2);
        pmp_cfg[i]    = '0;
        pmp_addr[i+1] = 54'((base + size) >> 2);
        pmp_cfg[i+1]  = {$urandom_range(99) < 20, 2'b00, 2'd1, rwx};
        i += 2;
      end
    end
    if ($urandom_range(99) < 85) pmp_allow_all(PmpN - 1);
  endfunction

  // One random change of the translation context, next to lookups and walks in flight.
  function automatic void random_ctx_change();
    ctx_changes++;
    unique case ($urandom_range(
        5
    ))
      0: begin
        unique case ($urandom_range(
            5
        ))
          0: satp = '0;
          1, 2: satp = {4'd8, AsidB, 44'(root_b >> 12)};
          default: satp = {4'd8, AsidA, 44'(root_a >> 12)};
        endcase
      end
      1, 2: begin
        int choice;
        choice = $urandom_range(9);
        priv = (choice < 5) ? PRIV_S : (choice < 9 ? PRIV_U : PRIV_M);
        // MPRV: loads and stores of M-mode may run at another privilege.
        ld_st_priv = (priv == PRIV_M && $urandom_range(99) < 50) ?
            ($urandom_range(1) ? PRIV_S : PRIV_U) : priv;
      end
      3: begin
        sum = $urandom_range(1);
        mxr = $urandom_range(1);
      end
      default: begin
        menvcfg_adue  = $urandom_range(99) < 75;
        menvcfg_pbmte = $urandom_range(1);
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------
  // Directed access helpers: one request on a port, its answer in d_ans.
  // ---------------------------------------------------------------------------------------
  localparam logic [7:0] FlV = 8'h01;
  localparam logic [7:0] FlR = 8'h02;
  localparam logic [7:0] FlW = 8'h04;
  localparam logic [7:0] FlX = 8'h08;
  localparam logic [7:0] FlU = 8'h10;
  localparam logic [7:0] FlG = 8'h20;
  localparam logic [7:0] FlA = 8'h40;
  localparam logic [7:0] FlD = 8'h80;
  localparam int unsigned DirectedWait = 500;

  answer_t d_ans;

  function automatic logic [63:0] leaf(paddr_t pa, logic [7:0] flags);
    return {10'b0, 16'b0, pa[39:12], 2'b00, flags};
  endfunction

  function automatic xlen_t dva(int unsigned vpn2, int unsigned vpn1, int unsigned vpn0);
    return {25'b0, 9'(vpn2), 9'(vpn1), 9'(vpn0), 12'b0};
  endfunction

  function automatic int unsigned d_answers(int port);
    unique case (port)
      0: return i_fetch.answers;
      1: return i_pipe0.answers;
      default: return i_pipe1.answers;
    endcase
  endfunction

  // sfence.vma cycles the port has seen.
  function automatic int unsigned d_fences_seen(int port);
    unique case (port)
      0: return i_fetch.fences;
      1: return i_pipe0.fences;
      default: return i_pipe1.fences;
    endcase
  endfunction

  task automatic d_issue(int port, xlen_t va, bit store);
    unique case (port)
      0: i_fetch.issue(va, 1'b0);
      1: i_pipe0.issue(va, store);
      default: i_pipe1.issue(va, store);
    endcase
  endtask

  // Waits (from a falling edge) until the port has answered more than n requests.
  task automatic d_wait(int port, int unsigned n);
    int unsigned t;
    t = 0;
    while (d_answers(
        port
    ) == n && t < DirectedWait) begin
      @(negedge clk);
      t++;
    end
    if (t == DirectedWait) fail($sformatf("directed request on port %0d not answered", port));
    unique case (port)
      0: d_ans = i_fetch.last;
      1: d_ans = i_pipe0.last;
      default: d_ans = i_pipe1.last;
    endcase
  endtask

  task automatic d_access(int port, xlen_t va, bit store);
    int unsigned n;
    n = d_answers(port);
    d_issue(port, va, store);
    d_wait(port, n);
  endtask

  // Checks the last answer: the fault bits, and the address when no fault is expected.
  function automatic void d_check(string what, bit pf, bit af, paddr_t pa);
    if (d_ans.page_fault != pf || d_ans.access_fault != af ||
        (!pf && !af && d_ans.paddr != pa)) begin
      fail($sformatf(
           "%s: pf %0b af %0b pa %h, expected pf %0b af %0b pa %h",
           what,
           d_ans.page_fault,
           d_ans.access_fault,
           d_ans.paddr,
           pf,
           af,
           pa
           ));
    end
  endfunction

  task automatic d_expect(string what, int port, xlen_t va, bit store, bit pf, bit af, paddr_t pa);
    d_access(port, va, store);
    d_check(what, pf, af, pa);
  endtask

  // Checks of the port's answers against the reference translation on (the default) or off.
  function automatic void d_ref_check(int port, bit on);
    unique case (port)
      0: i_fetch.ref_check = on;
      1: i_pipe0.ref_check = on;
      default: i_pipe1.ref_check = on;
    endcase
  endfunction

  // The port presents a request that the MMU has not answered in this cycle (read at a
  // falling edge: the request and the lookup of the cycle up to the next rising edge).
  function automatic bit d_unanswered(int port);
    unique case (port)
      0: return itlb.req_valid && !itlb.resp_hit && !itlb.resp_dirty_wait;
      1: return dtlb0.req_valid && !dtlb0.resp_hit && !dtlb0.resp_dirty_wait;
      default: return dtlb1.req_valid && !dtlb1.resp_hit && !dtlb1.resp_dirty_wait;
    endcase
  endfunction

  // A load or fetch of va on the port, the tables already changed, with sfence.vma (of every
  // entry, or of va's page) raised d cycles after the request was queued (from a falling edge:
  // with d = 1 the fence cycle is the request's first cycle). The answer is checked by its
  // timing (privileged specification, "Supervisor Memory-Management Fence Instruction": the
  // fence orders the page-table stores before it against every later implicit reference):
  // after the fence cycle it carries the new leaf pa_new; in the fence cycle or before it, the
  // old leaf pa_old or the new one (cacheable main memory, no fault, either way). met_miss: the
  // request was presented unanswered in the fence cycle.
  task automatic d_fence_race(string what, int port, xlen_t va, int unsigned d, bit use_vaddr,
                              paddr_t pa_old, paddr_t pa_new, output bit met_miss);
    int unsigned n;
    int unsigned f;
    n = d_answers(port);
    f = d_fences_seen(port);
    d_ref_check(port, 1'b0);
    d_issue(port, va, 1'b0);
    repeat (d) @(negedge clk);
    met_miss = d_unanswered(port);
    sfence(use_vaddr, va, 1'b0, '0);
    d_wait(port, n);
    d_ref_check(port, 1'b1);
    if (!d_ans.cacheable) fail($sformatf("%s: answer not cacheable", what));
    if (d_ans.fences > f) begin
      d_check($sformatf("%s: answer after the fence", what), 0, 0, pa_new);
    end else if (d_ans.page_fault || d_ans.access_fault ||
                 (d_ans.paddr != pa_old && d_ans.paddr != pa_new)) begin
      fail($sformatf(
           "%s: answer %s the fence cycle: pf %0b af %0b pa %h, expected pa %h or %h",
           what,
           d_ans.in_fence ? "in" : "before",
           d_ans.page_fault,
           d_ans.access_fault,
           d_ans.paddr,
           pa_old,
           pa_new
           ));
    end
  endtask

  // A clean start for a directed test: every TLB entry dropped, PMP permitting everything.
  task automatic d_reset_state();
    repeat (4) @(negedge clk);
    pmp_clear();
    pmp_allow_all(PmpN - 1);
    menvcfg_adue = 1;
    menvcfg_pbmte = 1;
    sum = 0;
    mxr = 0;
    priv = PRIV_S;
    ld_st_priv = PRIV_S;
    satp = {4'd8, AsidA, 44'(root_a >> 12)};
    @(negedge clk);
    sfence(0, '0, 0, '0);
    repeat (2) @(negedge clk);
  endtask

  `include "tb_mmu_test_ctx.svh"
  `include "tb_mmu_test_pmp.svh"
  `include "tb_mmu_test_svade_pbmt.svh"
  `include "tb_mmu_test_l2.svh"
  `include "tb_mmu_test_fence_walk.svh"
  `include "tb_mmu_test_superpage.svh"
  `include "tb_mmu_test_debug_region.svh"
  `include "tb_mmu_test_fence_l2.svh"

  initial begin
    if (!$value$plusargs("phases=%d", num_phases)) num_phases = 150;
    fence_only = $test$plusargs("fence_only");
    itlb_misses = 0;
    dtlb_misses = 0;
    walks = 0;
    cycles = 0;
    ctx_changes = 0;
    enable = 0;
    priv = PRIV_S;
    ld_st_priv = PRIV_S;
    sum = 0;
    mxr = 0;
    menvcfg_adue = 1;
    menvcfg_pbmte = 1;
    debug_mode = 0;
    pmp_clear();
    pmp_allow_all(PmpN - 1);
    satp = {4'd8, AsidA, 44'(root_a >> 12)};
    foreach (sfence_kinds[i]) sfence_kinds[i] = 0;
    racing = 0;
    rst = 1'b1;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;
    if (!fence_only) run_random();
    // Directed tests
    enable = 0;
    i_dcache.always_hit = 1;
    if (!fence_only) begin
      test_ctx();
      test_pmp();
      test_svade_pbmt();
      test_l2();
    end
    test_fence_walk();
    test_fence_l2();
    if (!fence_only) begin
      test_superpage();
      test_debug_region();
    end
    if (errors == 0) begin
      $display("PASS mmu answers %0d walks %0d", done[0] + done[1] + done[2], walks);
      $finish;
    end else begin
      $display("FAIL mmu %0d errors", errors);
      $fatal(1);
    end
  end

  // The random part: phases of random traffic and control changes, then its totals.
  task automatic run_random();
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
        else if ($urandom_range(999) < 3) random_ctx_change();
      end
      quiesce();
      unique case ($urandom_range(
          5
      ))
        0, 1: modify_and_sfence();
        2: begin
          // PMP changes reach translated accesses after an sfence.vma.
          random_pmp();
          sfence(0, '0, 0, '0);
        end
        default: random_ctx_change();
      endcase
      if (cycles > WatchdogCycles) break;
    end
    quiesce();
    $display("tb_mmu: %0d cycles, answers %0d %0d %0d (faults %0d %0d %0d)", cycles, done[0],
             done[1], done[2], faults[0], faults[1], faults[2]);
    $display("tb_mmu: ITLB misses %0d, DTLB walks %0d, walks %0d, sfence kinds %0d %0d %0d %0d",
             itlb_misses, dtlb_misses, walks, sfence_kinds[0], sfence_kinds[1], sfence_kinds[2],
             sfence_kinds[3]);
    $display(
        "tb_mmu: %0d page-table changes with requests waiting, %0d A/D updates, %0d ctx changes",
        racing, i_dcache.updates, ctx_changes);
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
  endtask

endmodule
