// Sv39 page-table builder of the random privileged program (RISC-V privileged specification,
// "Sv39: Page-Based 39-bit Virtual-Memory System"): writes a root table and the tables below
// it straight into a memory, from a pool of 4 KiB pages. map() installs one leaf at level 0
// (4 KiB page), 1 (2 MiB megapage) or 2 (1 GiB gigapage) with the given permission and A/D
// bits, creating the pointer PTEs on the way; a superpage's physical address must be aligned
// to its size. Each mapping is kept (va, pa, level, flags) for the program's cover points.
class wh_rand_page_table;

  localparam bit [7:0] PteV = 8'h01;
  localparam bit [7:0] PteR = 8'h02;
  localparam bit [7:0] PteW = 8'h04;
  localparam bit [7:0] PteX = 8'h08;
  localparam bit [7:0] PteU = 8'h10;
  localparam bit [7:0] PteA = 8'h40;
  localparam bit [7:0] PteD = 8'h80;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned Levels = 3;
  localparam bit [3:0] SatpModeSv39 = 4'd8;

  typedef struct {
    bit [63:0] va;
    bit [63:0] pa;
    int unsigned level;
    bit [7:0] flags;
  } mapping_t;

  wh_sparse_mem mem;
  bit [63:0] root;
  protected bit [63:0] next_free;
  protected bit [63:0] pool_end;
  mapping_t maps[$];

  // The root table at pool_base; the tables below it are taken from the pages after it.
  function new(wh_sparse_mem mem, bit [63:0] pool_base, int unsigned pool_pages);
    this.mem = mem;
    root = pool_base;
    next_free = pool_base + PageBytes;
    pool_end = pool_base + 64'(pool_pages) * PageBytes;
    clear_page(root);
  endfunction

  protected function void clear_page(bit [63:0] pa);
    for (int unsigned i = 0; i < PageBytes; i += 8) mem.write(pa + i, 8, '0);
  endfunction

  static function bit [63:0] page_size(int unsigned level);
    return 64'(PageBytes) << (9 * level);
  endfunction

  static function bit [63:0] pte(bit [63:0] pa, bit [7:0] flags);
    return {10'h0, pa[55:12], 2'b00, flags};
  endfunction

  // Installs a leaf for va -> pa at `level`; returns 0 (and maps nothing) when a leaf or a
  // misaligned address is in the way.
  function bit map(bit [63:0] va, bit [63:0] pa, int unsigned level, bit [7:0] flags);
    bit [63:0] table_pa = root;
    mapping_t m;
    if ((va & (page_size(level) - 1)) != 0 || (pa & (page_size(level) - 1)) != 0) return 1'b0;
    for (int lvl = Levels - 1; lvl > int'(level); lvl--) begin
      bit [63:0] slot = table_pa + 64'({va[12+9*lvl+:9], 3'b000});
      bit [63:0] e = mem.read(slot, 8);
      if (e[0] && (e[3:1] != 0)) return 1'b0;  // a leaf above
      if (!e[0]) begin
        if (next_free >= pool_end) return 1'b0;
        clear_page(next_free);
        e = pte(next_free, PteV);
        mem.write(slot, 8, e);
        next_free += PageBytes;
      end
      table_pa = {8'h0, e[53:10], 12'h0};
    end
    mem.write(table_pa + 64'({va[12+9*level+:9], 3'b000}), 8, pte(pa, flags | PteV));
    m.va = va;
    m.pa = pa;
    m.level = level;
    m.flags = flags | PteV;
    maps.push_back(m);
    return 1'b1;
  endfunction

  // Physical address of the leaf entry that maps va at `level` (0 when none does).
  function bit [63:0] leaf_slot(bit [63:0] va, int unsigned level);
    bit [63:0] table_pa = root;
    for (int lvl = Levels - 1; lvl > int'(level); lvl--) begin
      bit [63:0] e = mem.read(table_pa + 64'({va[12+9*lvl+:9], 3'b000}), 8);
      if (!e[0] || (e[3:1] != 0)) return '0;
      table_pa = {8'h0, e[53:10], 12'h0};
    end
    return table_pa + 64'({va[12+9*level+:9], 3'b000});
  endfunction

  function bit [63:0] satp(bit [15:0] asid);
    return {SatpModeSv39, asid, root[55:12]};
  endfunction

  // The mapping whose range holds va, at `level`: 1 when one exists.
  function bit mapped_at(bit [63:0] va, int unsigned level);
    foreach (maps[i]) begin
      if (maps[i].level == level && va - maps[i].va < page_size(level)) return 1'b1;
    end
    return 1'b0;
  endfunction

endclass
