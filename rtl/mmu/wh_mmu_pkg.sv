// MMU definitions: Sv39 fields and PTE bits (with the Svpbmt memory types), the TLB entry,
// the physical memory attribute check of a wh_cfg_pkg memory map, and the PMP and menvcfg fields
// the MMU decodes.
package wh_mmu_pkg;

  import wh_pkg::*;
  import wh_cfg_pkg::*;

  // Sv39: 3 levels of 9 VPN bits, 4 KiB pages, 44-bit PPN in the PTE (PAddrWidth - 12 used).
  localparam int unsigned PageOffsetWidth = 12;
  localparam int unsigned VpnPartWidth = 9;
  localparam int unsigned Levels = 3;
  localparam int unsigned VpnWidth = VpnPartWidth * Levels;  // 27
  localparam int unsigned VaddrWidth = VpnWidth + PageOffsetWidth;  // 39
  localparam int unsigned PpnWidth = PAddrWidth - PageOffsetWidth;  // 28
  localparam int unsigned PtePpnWidth = 44;
  localparam int unsigned AsidWidth = 16;

  typedef logic [VpnWidth-1:0] vpn_t;
  typedef logic [PpnWidth-1:0] ppn_t;
  typedef logic [AsidWidth-1:0] asid_t;
  typedef logic [1:0] level_t;  // 0: 4 KiB page, 1: 2 MiB, 2: 1 GiB

  // satp fields. Modes other than Sv39 (Bare, and the unsupported ones the CSR file does not
  // accept) leave translation off.
  localparam logic [3:0] SatpModeSv39 = 4'd8;

  typedef struct packed {
    logic [3:0]             mode;
    asid_t                  asid;
    logic [PtePpnWidth-1:0] ppn;
  } satp_t;

  // PTE permission and status bits, as stored in a TLB entry.
  typedef struct packed {
    logic d;
    logic a;
    logic g;
    logic u;
    logic x;
    logic w;
    logic r;
  } pte_perm_t;

  // PTE bit positions
  localparam int unsigned PteV = 0;
  localparam int unsigned PteR = 1;
  localparam int unsigned PteW = 2;
  localparam int unsigned PteX = 3;
  localparam int unsigned PteU = 4;
  localparam int unsigned PteG = 5;
  localparam int unsigned PteA = 6;
  localparam int unsigned PteD = 7;
  localparam int unsigned PtePpnLsb = 10;
  localparam int unsigned PteReservedLsb = 54;  // bits 60:54 must be zero
  localparam int unsigned PteReservedMsb = 60;
  localparam int unsigned PtePbmtLsb = 61;  // bits 62:61: Svpbmt memory type
  localparam int unsigned PteN = 63;  // Svnapot, not implemented: must be zero

  // Svpbmt memory types (privileged specification, "Svpbmt" chapter). 3 is reserved.
  typedef enum logic [1:0] {
    PBMT_PMA = 2'd0,  // the physical memory attributes of the region
    PBMT_NC  = 2'd1,  // non-cacheable, idempotent main memory
    PBMT_IO  = 2'd2,  // non-cacheable, non-idempotent I/O
    PBMT_RSV = 2'd3
  } pbmt_e;

  // menvcfg bits the MMU uses.
  localparam int unsigned MenvcfgAdue = 61;  // 1: hardware A/D update (Svadu); 0: page fault
  localparam int unsigned MenvcfgPbmte = 62;  // 1: PTE bits 62:61 select the memory type

  // Physical memory protection result for a page: the access types it permits.
  typedef struct packed {
    logic x;
    logic w;
    logic r;
  } pmp_perm_t;

  // pmpNcfg fields
  localparam int unsigned PmpCfgR = 0;
  localparam int unsigned PmpCfgW = 1;
  localparam int unsigned PmpCfgX = 2;
  localparam int unsigned PmpCfgALsb = 3;
  localparam int unsigned PmpCfgL = 7;

  typedef enum logic [1:0] {
    PMP_OFF   = 2'd0,
    PMP_TOR   = 2'd1,
    PMP_NA4   = 2'd2,  // not selectable with a 4 KiB granularity
    PMP_NAPOT = 2'd3
  } pmp_mode_e;

  // PMP regions are compared on page numbers: the granularity is 4 KiB (G = 10), so a region
  // never ends inside a page. Page numbers of the PMP address space (pmpaddr bits 53:10, byte
  // address bits 55:12).
  localparam int unsigned PmpAddrWidth = 54;
  localparam int unsigned PmpPnWidth = PmpAddrWidth - (PageOffsetWidth - 2);  // 44
  typedef logic [PmpPnWidth-1:0] pmp_pn_t;

  // A cached leaf translation.
  // pbmt is PBMT_PMA unless menvcfg.PBMTE was set when the PTE was read; pmp is the PMP result
  // of the whole page for S and U accesses (the walk splits a superpage that PMP does not
  // treat uniformly into 4 KiB entries).
  typedef struct packed {
    vpn_t      vpn;
    asid_t     asid;
    level_t    level;
    ppn_t      ppn;
    pte_perm_t perm;
    pbmt_e     pbmt;
    pmp_perm_t pmp;
  } tlb_entry_t;

  // The VPN bits a leaf of this level translates: the upper 27 - 9 * level bits.
  function automatic vpn_t level_mask(level_t level);
    unique case (level)
      2'd0:    return '1;
      2'd1:    return {{(VpnWidth - VpnPartWidth) {1'b1}}, {VpnPartWidth{1'b0}}};
      default: return {{VpnPartWidth{1'b1}}, {(VpnWidth - VpnPartWidth) {1'b0}}};
    endcase
  endfunction

  // True when an entry (VPN, ASID, level, G) translates vpn in address space asid.
  function automatic logic tlb_match(vpn_t e_vpn, asid_t e_asid, level_t e_level, logic e_global,
                                     vpn_t vpn, asid_t asid);
    return (((e_vpn ^ vpn) & level_mask(e_level)) == '0) && (e_global || (e_asid == asid));
  endfunction

  // Bits of the virtual address a 1 GiB page keeps.
  localparam int unsigned GigaOffsetWidth = PageOffsetWidth + 2 * VpnPartWidth;
  localparam int unsigned MegaOffsetWidth = PageOffsetWidth + VpnPartWidth;

  // Physical address of a translation: the page number bits above the page's size from the
  // entry, the rest from the virtual address.
  function automatic paddr_t tlb_paddr(ppn_t ppn, level_t level,
                                       logic [GigaOffsetWidth-1:0] voffset);
    paddr_t pa;
    pa = {ppn, voffset[PageOffsetWidth-1:0]};
    unique case (level)
      2'd0: ;
      2'd1: pa[MegaOffsetWidth-1:0] = voffset[MegaOffsetWidth-1:0];
      default: pa[GigaOffsetWidth-1:0] = voffset;
    endcase
    return pa;
  endfunction

  // Physical memory attributes of an address under memory map m (wh_cfg_pkg, "Physical
  // memory map"): the region that holds it gives cacheable and executable; an address outside
  // every region is an access fault. The debug region takes precedence: inside debug mode it
  // is accessible (uncached, executable), outside it every access faults.
  typedef struct packed {
    logic ok;          // inside a region
    logic cacheable;
    logic executable;
  } pma_t;

  function automatic pma_t pma_lookup(mem_map_t m, paddr_t pa, logic debug_mode);
    pma_t p;
    p = '0;
    for (int unsigned r = 0; r < MemRegions; r++) begin
      if (in_region(m.region[r], pa)) begin
        p.ok = 1'b1;
        p.cacheable = p.cacheable | m.region[r].cacheable;
        p.executable = p.executable | m.region[r].executable;
      end
    end
    if (map_debug_region(m.debug_base, pa)) begin
      p.ok = debug_mode;
      p.cacheable = 1'b0;
      p.executable = debug_mode;
    end
    return p;
  endfunction

  // Access of a request
  typedef struct packed {
    logic exec;
    logic store;
    logic dirty_ok;  // a store that will commit: may set D
  } access_t;

  // Leaf permission check (privileged specification, Sv39 section): false raises a page fault.
  // A and D play no part (see ad_ok); neither does G.
  function automatic logic perm_ok(pte_perm_t p, access_t acc, priv_e priv, logic sum, logic mxr);
    logic type_ok;
    logic priv_ok;
    logic unused_bits;
    if (acc.exec) type_ok = p.x;
    else if (acc.store) type_ok = p.w;
    else type_ok = p.r || (mxr && p.x);
    if (priv == PRIV_U) priv_ok = p.u;
    else priv_ok = !p.u || (sum && !acc.exec);
    unused_bits = ^{p.g, p.a, p.d, acc.dirty_ok};
    return type_ok && priv_ok;
  endfunction

  // True when the leaf already has the A bit, and D for a store. Otherwise a permitted access
  // makes the walker set them in the PTE (hardware A/D update) before the translation is used.
  function automatic logic ad_ok(pte_perm_t p, access_t acc);
    logic unused_bits;
    unused_bits = ^{p.g, p.u, p.x, p.w, p.r, acc.exec, acc.dirty_ok};
    return p.a && (!acc.store || p.d);
  endfunction

  // A store that may not set D (it may not commit) and whose leaf has D clear waits until it
  // may (resp_dirty_wait); its walk leaves the PTE as it is.
  function automatic logic dirty_wait(pte_perm_t p, access_t acc);
    logic unused_bits;
    unused_bits = ^{p.g, p.u, p.x, p.w, p.r, p.a, acc.exec};
    return acc.store && !acc.dirty_ok && !p.d;
  endfunction

  // True when a walk for this access has nothing to update in the leaf: the bits of ad_ok,
  // except that a store waiting for the ROB head (dirty_wait) is given the leaf unchanged.
  function automatic logic ad_walk_ok(pte_perm_t p, access_t acc);
    return ad_ok(p, acc) || dirty_wait(p, acc);
  endfunction

  // True when the PMP result permits the access type.
  function automatic logic pmp_ok(pmp_perm_t p, access_t acc);
    logic unused_dirty_ok;
    unused_dirty_ok = acc.dirty_ok;
    if (acc.exec) return p.x;
    else if (acc.store) return p.w;
    else return p.r;
  endfunction

  // Sv39 addresses are valid when bits 63:39 all equal bit 38 (the argument is bits 63:38).
  function automatic logic sv39_canonical(logic [XLEN-VaddrWidth:0] upper);
    return (upper == '0) || (upper == '1);
  endfunction

endpackage
