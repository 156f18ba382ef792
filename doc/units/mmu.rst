Memory management unit
======================

``wh_mmu`` translates the virtual addresses of instruction fetch and of the two load-store
pipes with Sv39, checks permissions and physical memory attributes, and walks the page tables
through the data cache.

Interfaces
----------

* ``itlb_i``, ``dtlb0_i``, ``dtlb1_i`` (``wh_tlb_if.mmu``): translation requests. A request in
  cycle T is answered combinationally in T: ``resp_hit`` with ``resp_paddr``,
  ``resp_page_fault``, ``resp_access_fault`` and ``resp_cacheable``, or ``resp_hit`` low on a
  miss. ``refill`` is raised on all three ports in the cycle after any walk completes; the
  requester retries (holding the request every cycle also works).
* ``ptw_o`` (``wh_dc_load_if.req``): page-table reads through the data cache, one request per
  cycle, answered in T+2 (hit with the 8 bytes, miss with an MSHR to wait for, nack, error).
  ``kill`` is never used.
* ``ctrl_i`` (``wh_ctrl_if.sink``): ``priv`` (fetch), ``ld_st_priv`` (loads and stores, MPRV
  applied), ``satp``, ``sum``, ``mxr``, and the ``sfence_vma`` pulse with its filters.
* ``perf_o`` (``wh_perf_if.source``): ``EV_ITLB_MISS``, ``EV_DTLB_MISS`` (a walk started for a
  fetch or a data miss, whether the L2 TLB then hits or not) and ``EV_PAGE_WALK`` (an L2 TLB
  miss that reads page tables).

Translation and checks (``wh_mmu_check``, one per port)
-------------------------------------------------------

Translation is off when the effective privilege is M (``priv`` for a fetch, ``ld_st_priv``
otherwise) or ``satp.MODE`` is not Sv39 (the CSR file accepts only Bare and Sv39). Then the
physical address is the virtual one; bits 63:40 set are an access fault.

With translation on, the checks follow the privileged specification's Sv39 translation
process ("Virtual Address Translation Process"):

* bits 63:39 not all equal to bit 38: page fault;
* an L1 TLB hit: page fault when the leaf does not permit the access (R, or X with MXR, for a
  load; W for a store or AMO; X for a fetch), when U-mode accesses a page without U, when
  S-mode accesses a U page without SUM or fetches from a U page, when A is clear, or when a
  store finds D clear (no hardware A/D update, see below);
* otherwise a miss.

The physical memory attributes (``wh_cfg_pkg``) apply to the final address: main memory is
cacheable and executable, the device region uncached and not executable, anything else an
access fault. An access fault is reported only without a page fault.

Structures
----------

=====================  ===================================  ===================================
Structure              vision-host                          bringup-min
=====================  ===================================  ===================================
ITLB (``wh_mmu_tlb``)  32 entries, fully associative, flops  8 entries
DTLB                   32 entries, 2 lookup ports           8 entries
L2 TLB                 1024 entries, 4-way, 256 sets,       32 entries, 4-way, 8 sets
(``wh_mmu_l2tlb``)     one ``wh_ram_1p`` per way
Walkers                2 (``wh_mmu_walker``)                1
Held faults            one per port                         same
=====================  ===================================  ===================================

An L1 entry holds the VPN, ASID, level (4 KiB, 2 MiB or 1 GiB leaf), PPN and the PTE bits D,
A, G, U, X, W, R. A lookup compares the VPN bits above the entry's page size and requires G or
an equal ASID. A fill goes to the first invalid entry, else a round-robin victim.

The L2 TLB holds 4 KiB leaves only (superpages live in the L1 TLBs; each covers much memory).
Its valid and G bits are flops (they are cleared by sfence.vma without reading the RAM); tag,
ASID, PPN and permissions are in the RAM. Replacement: the first invalid way, else a rotating
way counter.

Walks
-----

On a miss the MMU starts at most one walk per cycle (round robin over the three ports) when a
walker is free and no walker already handles the same VPN, ASID and TLB side. A walker:

1. looks the VPN up in the L2 TLB (one access per cycle, shared with fills; a fill wins);
   on a hit the entry fills the L1 TLB;
2. otherwise reads the PTEs from the root (``satp.PPN``) down, one read per level. A PTE
   address outside cacheable main memory, or a bus error on the read, is an access fault. V
   clear, W without R, or any of bits 63:54 set is a page fault; so is a pointer at level 0 or
   a misaligned superpage. A leaf whose PPN exceeds the 40-bit physical address is cached as
   the all-ones page, which lies outside every region, so the access faults after the
   permission check (``wh_mmu`` checks at elaboration that this page is in no region). A
   pointer with G set makes every leaf below it global.
3. completes: one walker per cycle. A leaf fills the L1 TLB of the requesting side, and the
   L2 TLB when it is a 4 KiB page that did not come from the L2 TLB. A fault is held for the
   requesting port (VPN, ASID, access type) and answers that port's next matching request
   once.

A data-cache miss on a PTE read parks the walker until ``refill_valid`` names its MSHR; a nack
retries at once. Walks of different VPNs proceed concurrently, sharing the L2 TLB and PTE
ports by round robin.

Hazards and flushes
-------------------

* ``sfence.vma``: the L1 TLBs invalidate exactly by the filters (address: entries translating
  it at their page size; ASID: non-global entries of that ASID; both; neither: all). The L2
  TLB is cleared conservatively: with an address, every way of the address's set; with an ASID
  only, every non-global entry; with neither, everything. Held faults are dropped. A walk in
  flight is marked stale: it completes and raises ``refill``, but fills nothing and holds no
  fault, so the requester walks again with the new tables. No walk starts in the sfence cycle.
* A ``satp`` write needs no flush: entries carry the ASID captured when their walk started.
* Page-table stores and walks both go through the data cache, so a walk reads the stored
  value once the store has written the cache; software orders this with sfence.vma.

Not built yet
-------------

* Hardware A/D update. An access that would set A, or D on a store, raises a page fault;
  software sets the bits (the specification permits this). The update needs a write path from
  the walker to memory that the interfaces do not have. Proposed change: add a store port for
  the walkers (an AMO-OR of the PTE through the data cache, e.g. a third ``wh_dc_store_if``
  instance or an AMO request on ``wh_dc_load_if``), then set A (and D for stores) atomically
  and re-check that the PTE did not change.
* A held fault is per port and replaced by a newer one from the same port; two faulting
  accesses interleaved on one pipe may each walk again before they see their fault.
* No page-walk cache for non-leaf PTEs; the L2 TLB holds no superpages.

Timing
------

The lookup is combinational as the interface requires: a 32-entry compare of 27 VPN bits with
masks, a one-hot mux of the entry, the permission check and the region compare of the
physical address. The walker's L2 and PTE paths are registered.

Tests
-----

``dv/unit/mmu/`` (target ``test-mmu``, both configurations): three requester models and a
reference translation written from the specification, page tables with 4 KiB pages,
megapages (some misaligned), a gigapage, global pages in a table shared by two address
spaces, invalid, reserved and W-only PTEs, level-0 pointers, PPNs above 40 bits, pages in the
device region and outside every region, tables in the device region and in a page that
answers with a bus error. A data-cache model answers with random hits, misses (refill later)
and nacks. The control sequence changes privilege (U, S, M and different ``ld_st_priv``),
SUM, MXR and satp (two ASIDs, Bare), modifies page tables with each sfence.vma filter kind,
and modifies the leaf of an address a requester is waiting for in the cycle of an
sfence.vma. Every answer is compared with the reference; no request may wait 3,000 cycles.
``dv/assertions/mmu/wh_mmu_chk.sv`` checks one-hot grants and that faults are never cached.
