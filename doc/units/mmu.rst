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
* ``pte_upd_o`` (``wh_pte_update_if.walker``): hardware A/D update of a leaf PTE. A request
  (valid/ready, held until accepted) asks the data cache to OR A, and D for a store, into the
  PTE at a physical address; the response (one cycle, at least three cycles after acceptance)
  carries the PTE after the update, or an error. One update is outstanding at a time; the
  walkers share the port by round robin.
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
  load; W for a store or AMO; X for a fetch), when U-mode accesses a page without U, or when
  S-mode accesses a U page without SUM or fetches from a U page;
* an L1 TLB hit that permits the access but has A clear, or D clear for a store: a miss; the
  walk sets the bits in memory and refills the entry (hardware A/D update, below);
* otherwise a miss.

The fetch port reports a fault only for a request that was also presented in the previous
cycle for the same page at the same privilege; the first cycle answers a miss (no walk
starts) and the fetch unit repeats the request. A trap or return redirects fetch in the cycle
it commits, and the fetch unit looks the new PC up in that cycle, before the CSR file has
written the new privilege; without the deferral an S-mode handler whose page is in the ITLB
would take an instruction page fault checked at the old privilege (U). A fault costs one cycle
more; hits are answered at once.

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
   on a hit the entry fills the L1 TLB, unless it permits the access but lacks A (or D for a
   store): then the walker reads the page tables as below, and the L2 TLB, which already holds
   the page, is not filled again;
2. otherwise reads the PTEs from the root (``satp.PPN``) down, one read per level. A PTE
   address outside cacheable main memory, or a bus error on the read, is an access fault. V
   clear, W without R, or any of bits 63:54 set is a page fault; so is a pointer at level 0 or
   a misaligned superpage. A leaf that permits the access (the requester's type, privilege,
   SUM and MXR) but has A clear, or D clear for a store, is updated: the walker sends an
   update of its PTE address with A (and D) through ``pte_upd_o`` and decodes the returned
   PTE again at the same level, so the translation it caches is the PTE after the update
   (the update and the TLB fill see the same PTE). A leaf that does not permit the access is
   not updated; it is cached and the L1 check raises the page fault. A bus error on the
   update is an access fault. Pointer PTEs are never updated. A leaf whose PPN exceeds the 40-bit physical address is cached as
   the all-ones page, which lies outside every region, so the access faults after the
   permission check (``wh_mmu`` checks at elaboration that this page is in no region). A
   pointer with G set makes every leaf below it global.
3. completes: one walker per cycle. A leaf fills the L1 TLB of the requesting side, and the
   L2 TLB when it is a 4 KiB page that the L2 TLB did not hold. An L1 fill invalidates every
   entry that translates the filled VPN, so the refill after an A/D update replaces the entry
   without the bits. A fault is held for the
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
  value once the store has written the cache; software orders this with sfence.vma. The A/D
  update goes through the data cache's store port, after any committed store to the PTE's
  line that the load-store unit presents while the update waits (see the data-cache
  section, store port).

Not built yet
-------------

* The A/D update is an atomic OR, not a compare-and-swap of the value the walk read: if
  software rewrites the PTE between the walker's read and the update, the bits are set in the
  new PTE (which the walker then decodes and caches). Software that changes a live PTE issues
  sfence.vma, which marks the walk stale.
* Translation happens when a load or store executes, before it is known to commit, so a
  wrong-path store can set D (and a wrong-path access A). The privileged specification
  requires the D update to be exact; making it so needs the walk of a store to wait until the
  store is the oldest instruction, which the translation interface cannot tell the MMU.
* A fetch redirect in the cycle of a privilege change is still translated at the old
  privilege; only faults are deferred (see above). A trap or return that also switches
  translation on or off (M to S or U with Sv39, or back) can therefore translate the first
  fetch of the new mode wrongly; the fix belongs where the redirect and the privilege are
  produced (redirect one cycle after the privilege write, or pass the next privilege).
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
spaces, leaves with A clear (half of them) and D clear (three quarters), invalid, reserved
and W-only PTEs, level-0 pointers, PPNs above 40 bits, pages in the
device region and outside every region, tables in the device region and in a page that
answers with a bus error. A data-cache model answers with random hits, misses (refill later)
and nacks. The control sequence changes privilege (U, S, M and different ``ld_st_priv``),
SUM, MXR and satp (two ASIDs, Bare), modifies page tables with each sfence.vma filter kind,
and modifies the leaf of an address a requester is waiting for in the cycle of an
sfence.vma. Every answer is compared with the reference; no request may wait 3,000 cycles. The data-cache
model also answers A/D updates (random acceptance delay and latency, the OR applied to the
page-table memory when it answers) and checks that each names an aligned PTE in main memory
with A (and at most D) set. An answer to an access that the reference permits while memory
still lacks A (or D for a store) is an error, and the run must perform at least 100 updates.
``dv/assertions/mmu/wh_mmu_chk.sv`` checks one-hot grants and that faults are never cached.
