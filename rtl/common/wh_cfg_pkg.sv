// Whistler-CPU configuration package.
//
// Holds the two shipped configurations as constants of one structure type and selects one of
// them at compile time: the file list of bringup-min defines WH_CONFIG_BRINGUP_MIN, every other
// build is vision-host. All sizes of the design derive from the selected constant `Cfg`; the
// flattened localparams below are the names the RTL uses. wh_core checks the values at
// elaboration (power-of-two sizes, ordering constraints).
package wh_cfg_pkg;

  typedef struct packed {
    int unsigned FetchWidth;        // instructions delivered to decode per cycle
    int unsigned DecodeWidth;       // decode, rename, dispatch width
    int unsigned CommitWidth;       // retirements per cycle
    int unsigned PhysRegs;          // integer physical registers
    int unsigned RobEntries;        // reorder buffer entries
    int unsigned IqEntries;         // issue-queue entries (a pair counts as one)
    int unsigned LqEntries;         // load queue entries
    int unsigned SqEntries;         // store queue entries
    int unsigned BranchCkpts;       // rename checkpoints (branches in flight)
    int unsigned FtqEntries;        // fetch target queue entries
    int unsigned BtbEntries;        // branch target buffer entries
    int unsigned BtbWays;           // branch target buffer associativity
    int unsigned BhtEntries;        // global-history direction predictor counters
    int unsigned RasEntries;        // return address stack entries
    int unsigned MopTableEntries;   // MOP pointer table entries (one per fetch block)
    int unsigned IcacheBytes;       // L1 instruction cache capacity
    int unsigned IcacheWays;        // L1 instruction cache associativity
    int unsigned DcacheBytes;       // L1 data cache capacity
    int unsigned DcacheWays;        // L1 data cache associativity
    int unsigned DcacheMshrs;       // data cache miss status holding registers
    int unsigned DcacheWbEntries;   // data cache write-back buffer entries
    int unsigned ItlbEntries;       // L1 instruction TLB entries
    int unsigned DtlbEntries;       // L1 data TLB entries
    int unsigned L2TlbEntries;      // shared L2 TLB entries
    int unsigned PageWalkers;       // concurrent Sv39 page walks
  } wh_cfg_t;

  localparam wh_cfg_t VisionHostCfg = '{
    FetchWidth:      4,
    DecodeWidth:     4,
    CommitWidth:     4,
    PhysRegs:        128,
    RobEntries:      128,
    IqEntries:       48,
    LqEntries:       32,
    SqEntries:       24,
    BranchCkpts:     16,
    FtqEntries:      16,
    BtbEntries:      512,
    BtbWays:         4,
    BhtEntries:      4096,
    RasEntries:      16,
    MopTableEntries: 512,
    IcacheBytes:     32768,
    IcacheWays:      4,
    DcacheBytes:     32768,
    DcacheWays:      8,
    DcacheMshrs:     8,
    DcacheWbEntries: 4,
    ItlbEntries:     32,
    DtlbEntries:     32,
    L2TlbEntries:    1024,
    PageWalkers:     2
  };

  // Sizes the requirements do not list for bringup-min (checkpoints, predictor tables, MOP
  // table) are scaled down with the rest of the machine.
  localparam wh_cfg_t BringupMinCfg = '{
    FetchWidth:      2,
    DecodeWidth:     2,
    CommitWidth:     2,
    PhysRegs:        48,
    RobEntries:      24,
    IqEntries:       8,
    LqEntries:       4,
    SqEntries:       4,
    BranchCkpts:     4,
    FtqEntries:      8,
    BtbEntries:      64,
    BtbWays:         2,
    BhtEntries:      512,
    RasEntries:      8,
    MopTableEntries: 64,
    IcacheBytes:     4096,
    IcacheWays:      2,
    DcacheBytes:     4096,
    DcacheWays:      2,
    DcacheMshrs:     2,
    DcacheWbEntries: 2,
    ItlbEntries:     8,
    DtlbEntries:     8,
    L2TlbEntries:    32,
    PageWalkers:     1
  };

`ifdef WH_CONFIG_BRINGUP_MIN
  localparam wh_cfg_t Cfg = BringupMinCfg;
`else
  localparam wh_cfg_t Cfg = VisionHostCfg;
`endif

  localparam int unsigned FetchWidth      = Cfg.FetchWidth;
  localparam int unsigned DecodeWidth     = Cfg.DecodeWidth;
  localparam int unsigned CommitWidth     = Cfg.CommitWidth;
  localparam int unsigned PhysRegs        = Cfg.PhysRegs;
  localparam int unsigned RobEntries      = Cfg.RobEntries;
  localparam int unsigned IqEntries       = Cfg.IqEntries;
  localparam int unsigned LqEntries       = Cfg.LqEntries;
  localparam int unsigned SqEntries       = Cfg.SqEntries;
  localparam int unsigned BranchCkpts     = Cfg.BranchCkpts;
  localparam int unsigned FtqEntries      = Cfg.FtqEntries;
  localparam int unsigned BtbEntries      = Cfg.BtbEntries;
  localparam int unsigned BtbWays         = Cfg.BtbWays;
  localparam int unsigned BhtEntries      = Cfg.BhtEntries;
  localparam int unsigned RasEntries      = Cfg.RasEntries;
  localparam int unsigned MopTableEntries = Cfg.MopTableEntries;
  localparam int unsigned IcacheBytes     = Cfg.IcacheBytes;
  localparam int unsigned IcacheWays      = Cfg.IcacheWays;
  localparam int unsigned DcacheBytes     = Cfg.DcacheBytes;
  localparam int unsigned DcacheWays      = Cfg.DcacheWays;
  localparam int unsigned DcacheMshrs     = Cfg.DcacheMshrs;
  localparam int unsigned DcacheWbEntries = Cfg.DcacheWbEntries;
  localparam int unsigned ItlbEntries     = Cfg.ItlbEntries;
  localparam int unsigned DtlbEntries     = Cfg.DtlbEntries;
  localparam int unsigned L2TlbEntries    = Cfg.L2TlbEntries;
  localparam int unsigned PageWalkers     = Cfg.PageWalkers;

  // Fixed by the architecture in both configurations.
  localparam int unsigned IssuePorts      = 6;   // ALU0, ALU1, BRU, MDU, MEM0, MEM1
  localparam int unsigned FetchBlockBytes = 16;  // one fetch block, naturally aligned
  localparam int unsigned LineBytes       = 64;  // L1 line size, both caches
  localparam int unsigned MopScope        = 8;   // instructions searched for a pair tail
  localparam int unsigned HpmCounters     = 8;   // mhpmcounter3..10
  localparam int unsigned AxiIdWidth      = 3;   // 8 read and 8 write IDs
  localparam int unsigned AxiDataWidth    = 128;
  localparam int unsigned PAddrWidth      = 40;  // physical address bits carried on AXI

  // Physical memory attributes. Main memory is cacheable; the device region below it is
  // accessed uncached, non-speculatively, one transfer at a time; every other address raises
  // an access fault.
  localparam logic [PAddrWidth-1:0] MemBase    = 40'h00_8000_0000;
  localparam logic [PAddrWidth-1:0] MemSize    = 40'h00_8000_0000;
  localparam logic [PAddrWidth-1:0] DeviceBase = 40'h00_0000_0000;
  localparam logic [PAddrWidth-1:0] DeviceSize = 40'h00_8000_0000;

  // Derived widths. Not to be overridden.
  localparam int unsigned PregWidth   = $clog2(PhysRegs);
  localparam int unsigned RobIdxWidth = $clog2(RobEntries);
  localparam int unsigned LqIdxWidth  = $clog2(LqEntries);
  localparam int unsigned SqIdxWidth  = $clog2(SqEntries);
  localparam int unsigned CkptWidth   = $clog2(BranchCkpts);
  localparam int unsigned FtqIdxWidth = $clog2(FtqEntries);
  localparam int unsigned IqIdxWidth  = $clog2(IqEntries);

endpackage
