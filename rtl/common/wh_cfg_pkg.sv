// Whistler-CPU configuration package.
//
// Holds the two shipped configurations as constants of one structure type and selects one of
// them at compile time: the file list of bringup-min defines WH_CONFIG_BRINGUP_MIN, every other
// build is vision-host. All sizes of the design derive from the selected constant `Cfg`; the
// flattened localparams below are the names the RTL uses. wh_core checks the values at
// elaboration (power-of-two sizes, ordering constraints).
package wh_cfg_pkg;

  typedef struct packed {
    int unsigned fetch_width;        // instructions delivered to decode per cycle
    int unsigned decode_width;       // decode, rename, dispatch width
    int unsigned commit_width;       // retirements per cycle
    int unsigned phys_regs;          // integer physical registers
    int unsigned rob_entries;        // reorder buffer entries
    int unsigned iq_entries;         // issue-queue entries (a pair counts as one)
    int unsigned lq_entries;         // load queue entries
    int unsigned sq_entries;         // store queue entries
    int unsigned branch_ckpts;       // rename checkpoints (branches in flight)
    int unsigned ftq_entries;        // fetch target queue entries
    int unsigned btb_entries;        // branch target buffer entries
    int unsigned btb_ways;           // branch target buffer associativity
    int unsigned bht_entries;        // global-history direction predictor counters
    int unsigned ras_entries;        // return address stack entries
    int unsigned mop_table_entries;  // MOP pointer table entries (one per fetch block)
    int unsigned icache_bytes;       // L1 instruction cache capacity
    int unsigned icache_ways;        // L1 instruction cache associativity
    int unsigned dcache_bytes;       // L1 data cache capacity
    int unsigned dcache_ways;        // L1 data cache associativity
    int unsigned dcache_mshrs;       // data cache miss status holding registers
    int unsigned dcache_wb_entries;  // data cache write-back buffer entries
    int unsigned itlb_entries;       // L1 instruction TLB entries
    int unsigned dtlb_entries;       // L1 data TLB entries
    int unsigned l2tlb_entries;      // shared L2 TLB entries
    int unsigned page_walkers;       // concurrent Sv39 page walks
    int unsigned pmp_regions;        // physical memory protection entries (0, 4, 8 or 16)
    int unsigned ssit_entries;       // store-set identifier table entries (indexed by PC)
    int unsigned lfst_entries;       // last-fetched-store table entries (store sets)
  } wh_cfg_t;

  localparam wh_cfg_t VisionHostCfg = '{
      fetch_width: 4,
      decode_width: 4,
      commit_width: 4,
      phys_regs: 128,
      rob_entries: 128,
      iq_entries: 48,
      lq_entries: 32,
      sq_entries: 24,
      branch_ckpts: 16,
      ftq_entries: 64,
      btb_entries: 512,
      btb_ways: 4,
      bht_entries: 4096,
      ras_entries: 16,
      mop_table_entries: 512,
      icache_bytes: 32768,
      icache_ways: 4,
      dcache_bytes: 32768,
      dcache_ways: 8,
      dcache_mshrs: 8,
      dcache_wb_entries: 4,
      itlb_entries: 32,
      dtlb_entries: 32,
      l2tlb_entries: 1024,
      page_walkers: 2,
      pmp_regions: 16,
      ssit_entries: 1024,
      lfst_entries: 32
  };

  // Sizes the requirements do not list for bringup-min (checkpoints, predictor tables, MOP
  // table) are scaled down with the rest of the machine.
  localparam wh_cfg_t BringupMinCfg = '{
      fetch_width: 2,
      decode_width: 2,
      commit_width: 2,
      phys_regs: 48,
      rob_entries: 24,
      iq_entries: 8,
      lq_entries: 4,
      sq_entries: 4,
      branch_ckpts: 4,
      ftq_entries: 8,
      btb_entries: 64,
      btb_ways: 2,
      bht_entries: 512,
      ras_entries: 8,
      mop_table_entries: 64,
      icache_bytes: 4096,
      icache_ways: 2,
      dcache_bytes: 4096,
      dcache_ways: 2,
      dcache_mshrs: 2,
      dcache_wb_entries: 2,
      itlb_entries: 8,
      dtlb_entries: 8,
      l2tlb_entries: 32,
      page_walkers: 1,
      pmp_regions: 8,
      ssit_entries: 64,
      lfst_entries: 8
  };

`ifdef WH_CONFIG_BRINGUP_MIN
  localparam wh_cfg_t Cfg = BringupMinCfg;
`else
  localparam wh_cfg_t Cfg = VisionHostCfg;
`endif

  localparam int unsigned FetchWidth = Cfg.fetch_width;
  localparam int unsigned DecodeWidth = Cfg.decode_width;
  localparam int unsigned CommitWidth = Cfg.commit_width;
  localparam int unsigned PhysRegs = Cfg.phys_regs;
  localparam int unsigned RobEntries = Cfg.rob_entries;
  localparam int unsigned IqEntries = Cfg.iq_entries;
  localparam int unsigned LqEntries = Cfg.lq_entries;
  localparam int unsigned SqEntries = Cfg.sq_entries;
  localparam int unsigned BranchCkpts = Cfg.branch_ckpts;
  localparam int unsigned FtqEntries = Cfg.ftq_entries;
  localparam int unsigned BtbEntries = Cfg.btb_entries;
  localparam int unsigned BtbWays = Cfg.btb_ways;
  localparam int unsigned BhtEntries = Cfg.bht_entries;
  localparam int unsigned RasEntries = Cfg.ras_entries;
  localparam int unsigned MopTableEntries = Cfg.mop_table_entries;
  localparam int unsigned IcacheBytes = Cfg.icache_bytes;
  localparam int unsigned IcacheWays = Cfg.icache_ways;
  localparam int unsigned DcacheBytes = Cfg.dcache_bytes;
  localparam int unsigned DcacheWays = Cfg.dcache_ways;
  localparam int unsigned DcacheMshrs = Cfg.dcache_mshrs;
  localparam int unsigned DcacheWbEntries = Cfg.dcache_wb_entries;
  localparam int unsigned ItlbEntries = Cfg.itlb_entries;
  localparam int unsigned DtlbEntries = Cfg.dtlb_entries;
  localparam int unsigned L2TlbEntries = Cfg.l2tlb_entries;
  localparam int unsigned PageWalkers = Cfg.page_walkers;
  localparam int unsigned PmpRegions = Cfg.pmp_regions;
  localparam int unsigned SsitEntries = Cfg.ssit_entries;
  localparam int unsigned LfstEntries = Cfg.lfst_entries;

  // Fixed by the architecture in both configurations.
  localparam int unsigned IssuePorts = 6;  // ALU0, ALU1, BRU, MDU, MEM0, MEM1
  localparam int unsigned FetchBlockBytes = 16;  // one fetch block, naturally aligned
  localparam int unsigned LineBytes = 64;  // L1 line size, both caches
  localparam int unsigned MopScope = 8;  // instructions searched for a pair tail
  localparam int unsigned HpmCounters = 8;  // mhpmcounter3..10
  localparam int unsigned AxiIdWidth = 3;  // 8 read and 8 write IDs
  localparam int unsigned AxiDataWidth = 128;
  localparam int unsigned PAddrWidth = 40;  // physical address bits carried on AXI

  // Physical memory map. The map is a wh_core parameter (MemMap) of type mem_map_t; every
  // unit that decides an address's attributes (the MMU's fetch and load-store checks, the
  // page walker, the data-cache prefetcher, the load-store unit's cache-block operations)
  // takes it from there. A region is a naturally aligned power-of-two range (base a multiple
  // of size, size at least 4 KiB, so a page never straddles two regions and a prefetch that
  // stays in the page of its demand access stays in the region), with two attributes:
  // cacheable (main memory: cached, idempotent, speculative reads allowed) or device
  // (uncached, non-speculative, one transfer at a time), and executable. Instructions of an
  // executable device region are read by the instruction cache in whole lines, so such a
  // region must be read-only and free of read side effects (a boot ROM). Regions do not
  // overlap; an address outside every region raises an access fault. wh_core checks the map
  // at elaboration.
  localparam int unsigned MemRegions = 4;  // entries of the memory map table
  localparam logic [PAddrWidth-1:0] MinRegionBytes = 40'h00_0000_1000;
  localparam logic [PAddrWidth-1:0] DebugSize = 40'h00_0000_1000;  // debug region bytes

  typedef struct packed {
    logic                  valid;
    logic [PAddrWidth-1:0] base;
    logic [PAddrWidth-1:0] size;        // bytes, a power of two; 0 stands for 2^PAddrWidth
    logic                  cacheable;   // 1: main memory, 0: device
    logic                  executable;
  } mem_region_t;

  // The debug module's memory region (debug_base, DebugSize bytes) is not a table entry: it
  // is served inside the IP by the debug module (never on AXI): debug ROM, program buffer,
  // abstract-command program, data registers and the hart's flags. It is readable, writable
  // and executable in debug mode only (fetched through the instruction cache; the debug ROM
  // executes FENCE.I before it jumps to a new abstract command or program buffer; data
  // accesses are uncached); outside debug mode every access to it takes an access fault. It
  // takes precedence over a table region that contains it.
  typedef struct packed {
    mem_region_t [MemRegions-1:0] region;
    logic [PAddrWidth-1:0]        debug_base;
  } mem_map_t;

  localparam mem_region_t NoRegion = '{valid: 1'b0, base: '0, size: '0, default: 1'b0};

  // The debug region's base in the shipped map: 0, or WH_DEBUG_BASE where a build defines it
  // (the bench runs its debug tests at a second base so).
`ifdef WH_DEBUG_BASE
  localparam logic [PAddrWidth-1:0] DefaultDebugBase = PAddrWidth'(`WH_DEBUG_BASE);
`else
  localparam logic [PAddrWidth-1:0] DefaultDebugBase = 40'h00_0000_0000;
`endif

  // Both shipped configurations: main memory at 2 GiB (2 GiB, cacheable, executable), the
  // device region below it (2 GiB, not executable), the debug region at 0.
  localparam mem_map_t DefaultMemMap = '{
      region: '{
          NoRegion,
          NoRegion,
          '{
              valid: 1'b1,
              base: 40'h00_0000_0000,
              size: 40'h00_8000_0000,
              cacheable: 1'b0,
              executable: 1'b0
          },
          '{
              valid: 1'b1,
              base: 40'h00_8000_0000,
              size: 40'h00_8000_0000,
              cacheable: 1'b1,
              executable: 1'b1
          }
      },
      debug_base: DefaultDebugBase
  };

  // Byte mask of the address bits a region compares (the bits above its size).
  function automatic logic [PAddrWidth-1:0] region_mask(logic [PAddrWidth-1:0] size);
    return ~(size - 1'b1);
  endfunction

  // True when pa lies in region r (a mask compare: the regions are naturally aligned).
  function automatic logic in_region(mem_region_t r, logic [PAddrWidth-1:0] pa);
    logic unused_attr;  // the attributes play no part in the match
    unused_attr = ^{r.cacheable, r.executable};
    return r.valid && (((pa ^ r.base) & region_mask(r.size)) == '0);
  endfunction

  // True when pa lies in the debug region that starts at debug_base.
  function automatic logic map_debug_region(logic [PAddrWidth-1:0] debug_base,
                                            logic [PAddrWidth-1:0] pa);
    return ((pa ^ debug_base) & ~(DebugSize - 1'b1)) == '0;
  endfunction

  // True when pa lies in a cacheable region of map m (the debug region never is).
  function automatic logic map_cacheable(mem_map_t m, logic [PAddrWidth-1:0] pa);
    logic c;
    c = 1'b0;
    for (int unsigned r = 0; r < MemRegions; r++) begin
      c = c | (in_region(m.region[r], pa) && m.region[r].cacheable);
    end
    return c && !map_debug_region(m.debug_base, pa);
  endfunction

  // Elaboration checks of a map (wh_core): each rule of the comment above.
  function automatic logic map_sizes_ok(mem_region_t [MemRegions-1:0] region);
    logic ok;
    ok = 1'b1;
    for (int unsigned r = 0; r < MemRegions; r++) begin
      if (region[r].valid && (region[r].size != '0)) begin
        ok = ok && ((region[r].size & (region[r].size - 1'b1)) == '0) &&
             (region[r].size >= MinRegionBytes);
      end
    end
    return ok;
  endfunction

  function automatic logic map_aligned_ok(mem_map_t m);
    logic ok;
    ok = (m.debug_base & (DebugSize - 1'b1)) == '0;
    for (int unsigned r = 0; r < MemRegions; r++) begin
      if (m.region[r].valid) begin
        ok = ok && ((m.region[r].base & ~region_mask(m.region[r].size)) == '0);
      end
    end
    return ok;
  endfunction

  function automatic logic map_disjoint_ok(mem_region_t [MemRegions-1:0] region);
    logic ok;
    ok = 1'b1;
    for (int unsigned r = 0; r < MemRegions; r++) begin
      for (int unsigned q = r + 1; q < MemRegions; q++) begin
        if (region[r].valid && region[q].valid) begin
          ok = ok && !in_region(region[r], region[q].base) && !in_region(region[q], region[r].base);
        end
      end
    end
    return ok;
  endfunction

  // Debug-mode entry jumps to debug_base + DebugHaltOffset, an exception in debug mode to
  // debug_base + DebugExceptionOffset. DebugBase is the default map's debug_base, which the
  // debug module's ROM and the CSR file's debug entry addresses use.
  localparam logic [PAddrWidth-1:0] DebugBase = DefaultMemMap.debug_base;
  localparam logic [PAddrWidth-1:0] DebugHaltOffset = 40'h800;
  localparam logic [PAddrWidth-1:0] DebugExceptionOffset = 40'h808;

  // Debug module and trigger module (RISC-V External Debug Support 0.13.2).
  localparam int unsigned DmiAddrWidth = 7;  // DMI address bits (abits)
  localparam int unsigned DmDataWords = 2;  // data0..data1
  localparam int unsigned DmProgbufWords = 8;  // progbuf0..progbuf7
  localparam int unsigned TriggerCount = 4;  // mcontrol6 address/data match triggers

  // Derived widths. Not to be overridden.
  localparam int unsigned PregWidth = $clog2(PhysRegs);
  localparam int unsigned RobIdxWidth = $clog2(RobEntries);
  localparam int unsigned LqIdxWidth = $clog2(LqEntries);
  localparam int unsigned SqIdxWidth = $clog2(SqEntries);
  localparam int unsigned CkptWidth = $clog2(BranchCkpts);
  localparam int unsigned FtqIdxWidth = $clog2(FtqEntries);
  localparam int unsigned IqIdxWidth = $clog2(IqEntries);

endpackage
