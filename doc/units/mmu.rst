Memory management unit
======================

``wh_mmu`` translates the virtual addresses of instruction fetch and of the two load-store
pipes with Sv39, checks permissions, physical memory protection (PMP) and physical memory
attributes, and walks the page tables through the data cache. ``wh_mmu_walks`` holds the
walkers, the shared L2 TLB and the page-walk cache.

Interfaces
----------

* ``debug_mode_i``: the hart is in debug mode (``halted`` of the system interface, from the
  ROB): the debug region is accessible only while it is high. Parameter ``MemMap``: the
  physical memory map (``wh_cfg_pkg::mem_map_t``, from ``wh_core``).
* ``itlb_i``, ``dtlb0_i``, ``dtlb1_i`` (``wh_tlb_if.mmu``): translation requests. A request in
  cycle T is answered combinationally in T: ``resp_hit`` with ``resp_paddr``,
  ``resp_page_fault``, ``resp_access_fault`` and ``resp_cacheable``, or ``resp_hit`` low on a
  miss. ``req_dirty_ok`` says that the access is a store that will commit (the load-store
  unit raises it only for a store that is the oldest unretired instruction, see below);
  ``resp_dirty_wait`` (with ``resp_hit`` low) answers a store without it whose page has D
  clear: the store must ask again with ``req_dirty_ok``. ``refill`` is raised on all three ports in the cycle after any walk completes; the
  requester retries (holding the request every cycle also works). Faults are answered in the
  cycle they are found, on every port.
* ``ptw_o`` (``wh_dc_load_if.req``): page-table reads through the data cache, one request per
  cycle, answered in T+2 (hit with the 8 bytes, miss with an MSHR to wait for, nack, error).
  ``kill`` is never used.
* ``pte_upd_o`` (``wh_pte_update_if.walker``): hardware A/D update of a leaf PTE. A request
  (valid/ready, held until accepted) asks the data cache to set A, and D for a store, in the
  PTE at a physical address if the PTE still holds the value the walker read (a
  compare-and-swap, atomic on the cached line); the response (one cycle, at least three cycles
  after acceptance) carries the PTE after the update, or says it changed (nothing written), or
  an error. One update is outstanding at a time; the
  walkers share the port by round robin.
* ``ctrl_i`` (``wh_ctrl_if.sink``): ``priv`` (fetch), ``ld_st_priv`` (loads and stores, MPRV
  applied), ``satp``, ``sum``, ``mxr``, ``menvcfg`` (ADUE, PBMTE), ``pmp_cfg`` and ``pmp_addr``
  (``PmpRegions`` entries, as the CSR file legalised them), and the ``sfence_vma`` pulse with
  its filters.
* ``perf_o`` (``wh_perf_if.source``): ``EV_ITLB_MISS`` (a walk started for a fetch miss),
  ``EV_DTLB_WALK`` (a walk started for a data miss; both whether the L2 TLB then hits or not)
  and ``EV_PAGE_WALK`` (a walk that reads the page tables, summed over the walkers in a cycle).
  ``EV_DTLB_MISS`` (lookups) is counted by the load-store unit.

Translation context
-------------------

Every lookup uses the privilege, ``satp`` (MODE and ASID), SUM, MXR, the menvcfg bits and the
PMP registers of its own cycle: a fetch at ``priv`` (MPRV does not apply to fetch), a load or
store at ``ld_st_priv``. There is no hit when translation is off for that privilege, and the
L1 TLBs match the current ASID (or G). The MMU keeps the previous cycle's context (privilege
of both kinds, satp, SUM, MXR, ADUE, PBMTE); when it differs:

* the held faults (below) are dropped at once and answer nothing in that cycle;
* every walk in flight becomes stale: it makes no A/D update, fills no TLB and no page-walk
  cache entry, holds no fault, and completes with ``refill`` only, so the requester walks
  again in the new context. Walks carry the privilege, SUM, MXR, ASID and root they started
  with, so nothing a walk decides mixes two contexts.

In the walker (``wh_mmu_walker``) the two invalidating inputs, the ``sfence_vma`` pulse and
the context change, take one OR into the stale flag and one final select of the next state:
the next state of a walk that is not stale is computed without them, and a stale walk that
would now ask for its A/D update (or read a PTE again after a changed compare-and-swap) goes
to completion instead, without a result. The same OR gates the A/D update request, the
page-walk cache fill and the completion's stale mark. Walks are not killed by branch masks:
a walk belongs to a translation request, not to one operation (the requester that asked may
have been killed and another asks for the same page), and it completes with ``refill`` so
that every waiting requester retries.

Hence a trap, xRET or satp write may change the context in any cycle relative to the fetch
unit's requests: a request is always answered for the context of the cycle it is answered
in. The fetch unit presents the first request after a commit redirect one cycle after the
redirect, when the CSR file holds the new state.

Translation and checks (``wh_mmu_check``, one per port)
-------------------------------------------------------

Translation is off when the effective privilege is M or ``satp.MODE`` is not Sv39 (the CSR
file accepts only Bare and Sv39). Then the physical address is the virtual one (bits 63:40
set are an access fault), checked against the physical memory attributes and PMP at that
privilege (``wh_mmu_pmp``, one per port, in the request cycle).

With translation on, the checks follow the privileged specification's Sv39 translation
process ("Virtual Address Translation Process"):

* bits 63:39 not all equal to bit 38: page fault;
* a fault held for this port (same VPN, ASID, access type): that fault, once;
* an L1 TLB hit: page fault when the leaf does not permit the access (R, or X with MXR, for a
  load; W for a store or AMO; X for a fetch), when U-mode accesses a page without U, or when
  S-mode accesses a U page without SUM or fetches from a U page;
* an L1 TLB hit that permits the access but has A clear, or D clear for a store, or a memory
  type other than PMA while menvcfg.PBMTE is clear: a miss; the walk updates the PTE or ends
  in a page fault (below);
* an L1 TLB hit otherwise: the physical address, with an access fault when the physical
  memory attributes or the PMP result cached with the entry refuse the access;
* otherwise a miss.

The physical memory attributes apply to the final address. They come from the memory map,
``wh_mmu``'s parameter ``MemMap`` (``wh_core``'s; integration guide, "Memory map"): the region
that holds the address gives cacheable and executable, an address outside every region is an
access fault, and a fetch from a region that is not executable is an access fault. The
compare is a mask per region (regions are naturally aligned powers of two), an OR over the
four table entries. The debug region takes precedence: it is accessible (uncached,
executable) only while ``debug_mode_i`` (the hart's debug mode, ``halted`` of the system
interface) is high, and every access to it outside debug mode is an access fault, also
through a leaf that maps it; a page walk whose table lies there faults too (PTEs are read
only from cacheable regions). A page of memory type NC or IO (Svpbmt) is not cacheable
(``resp_cacheable`` low), and a fetch through it is an instruction access fault (the
instruction cache reads only executable regions in whole lines; the fetch unit takes the
fault from the MMU). An access fault is reported only without a page fault.

Physical memory protection (``wh_mmu_pmp``)
-------------------------------------------

After the privileged specification's "Physical Memory Protection" section, with
``PmpRegions`` entries (16 in vision-host, 8 in bringup-min) and a granularity of 4 KiB
(G = 10): OFF, TOR and NAPOT (NA4 cannot be selected with this granularity and matches
nothing), the lock bit. The lowest-numbered matching entry decides. M-mode accesses obey only
a locked matching entry (an unlocked match or no match permits them); S and U accesses obey
the matching entry, locked or not, and fail without a match. A failed check is the access
fault of the access type (instruction, load, store/AMO).

The granularity makes every region a whole number of 4 KiB pages, so the checker compares
page numbers (28 bits of address against the 44 page bits of ``pmpaddr``): two comparisons
per TOR entry, a masked equality per NAPOT entry (the mask from the trailing ones of
``pmpaddr``), then a priority encoder.

Where it is checked:

* untranslated accesses (M-mode, Bare): every time, in the request cycle;
* translated accesses: once per page, by the walker, and cached in the TLB entry (R, W, X for
  S and U). The privileged specification requires an SFENCE.VMA before translated accesses see
  a PMP change ("Physical Memory Protection" and paging), and that fence drops the entries;
* page-table reads and the A/D update: as S-mode accesses, read and write; a failure is the
  access fault of the original access.

A superpage is cached whole only when the entry that decides covers all of it (or no entry
overlaps it); the checker reports this for the 2 MiB or 1 GiB range. Otherwise the walker
caches the 4 KiB page of the access, with that page's result, so each page of the superpage
answers by its own region.

Hardware A/D update and Svade (menvcfg.ADUE)
--------------------------------------------

With ADUE set (Svadu), a leaf that permits the access but has A clear, or D clear for a store
that may set it, is updated by the walker through ``pte_upd_o`` and the returned PTE is
decoded again at the same level, so the translation cached is the PTE after the update. The
update is a compare-and-swap against the PTE the walker read: the data cache reads the word,
compares and writes it while its store port holds the line against every other writer; when
the PTE has changed since the read (a store of software between the walker's read and the
update), nothing is written and the walker reads the PTE again and decodes it anew. With
ADUE clear (Svade, the reset value), such a leaf is a page fault of the access and memory is
not changed (a fault is taken only at commit, so a wrong-path access changes nothing). A
leaf that does not permit the access is cached unchanged and the L1 check raises the page
fault.

The privileged specification ("Virtual Address Translation Process", and the Svadu
extension) lets A be set by a speculative access but requires the D update to be exact: it
is made only for a store that will commit, and the hart's own later accesses to the PTE
observe it in program order. Hence:

* A is set by the walk of any access that permits it, on any path.
* D is set only by the walk of a store with ``req_dirty_ok``. A store without it whose L1 TLB
  entry permits the store but has D clear gets ``resp_dirty_wait`` (whatever A is); a walk
  for such a store updates nothing when the leaf's D is clear (A is left to the later walk,
  which sets both), sets A alone when D is set and A clear, and caches the leaf; the retry
  then gets ``resp_dirty_wait``. An L2 TLB entry without D is used for such a store.
* A store with ``req_dirty_ok`` treats an L1 entry with D clear as a miss; its walk sets A
  and D in one compare-and-swap.
* The load-store unit raises ``req_dirty_ok`` only for a store that waited for D and is the
  ROB head, and completes that store with a request to flush every younger instruction
  after the store retires (the ROB's ``flush_after``), so no younger load keeps a value of
  the PTE read before the update (see the load-store unit's section "Stores to a page with D
  clear").

After an update the completing walk fills the L1 TLB (which replaces every entry of that
VPN) and, when the walk started from an L2 TLB entry that lacked the bits, writes the new
entry into the L2 TLB way that held the old one, so later L1 misses on that page find the
bits in the L2 TLB.

Memory types (Svpbmt, menvcfg.PBMTE)
------------------------------------

With PBMTE set, PTE bits 62:61 of a leaf select PMA (0), NC (1) or IO (2); 3 is reserved (page
fault). With PBMTE clear any nonzero value is a page fault. In a pointer PTE the bits are
reserved (page fault). Bits 60:54, and bit 63 (Svnapot is not implemented), set in any PTE are
a page fault. A fetch through an NC or IO page takes an instruction access fault
(``wh_mmu_check``).

Structures
----------

=========================  ====================================  ===========================
Structure                  vision-host                           bringup-min
=========================  ====================================  ===========================
ITLB (``wh_mmu_tlb``)      32 entries, fully associative, flops  8 entries
DTLB                       32 entries, 2 lookup ports            8 entries
L2 TLB (``wh_mmu_l2tlb``)  1024 entries, 4-way, 256 sets, one    32 entries, 4-way, 8 sets
                           ``wh_ram_1p`` per way
Page-walk cache            8 entries, fully associative, flops   8 entries
(``wh_mmu_ptecache``)
Walkers                    2 (``wh_mmu_walker``)                 1
PMP checkers               one per port and one per walker       same
Held faults                one per port                          same
=========================  ====================================  ===========================

An L1 entry holds the VPN, ASID, level (4 KiB, 2 MiB or 1 GiB leaf), PPN, the PTE bits D, A,
G, U, X, W, R, the memory type and the PMP result. A lookup compares the VPN bits above the
entry's page size and requires G or an equal ASID. A fill goes to the first invalid entry,
else a round-robin victim, and invalidates in the same cycle every entry it overlaps: one
whose page shares the VPN bits above the larger of the two pages, in an address space both
can match (either global, or equal ASIDs). So a superpage filled over a cached 4 KiB page
inside it (software may change the tables without sfence.vma, or switch address spaces over
a global page) removes the smaller entry, a 4 KiB fill removes the superpage around it, and
no two valid entries translate one address (``wh_mmu_tlb_chk`` asserts it every cycle). A
lookup that matches more than one entry anyway takes the lowest-numbered one (a priority
select before the one-hot mux), never the OR of two entries.

The L2 TLB holds leaves of every size. A leaf of level L lives in the set named by the VPN
bits just above its page (VPN[9L +: 8] in vision-host), with the full VPN, level, ASID and
translation in the RAM. A probe names a level; a walker probes 4 KiB, then 2 MiB, then 1 GiB,
skipping each size the array holds no entry of (a per-size flag set by fills, cleared by a
fence of everything). Its valid and G bits are flops. Replacement: the first invalid way,
else a rotating way counter.

The page-walk cache holds pointer PTEs read at level 2 (tag VPN[2]) and level 1 (tag
VPN[2:1]) with the ASID and a global flag; a walk that misses the L2 TLB starts at the
deepest cached pointer, skipping one or two PTE reads. A pointer is cached when a walk that
is not stale reads it valid and its table lies below the physical address width.

Walks
-----

On a miss the MMU starts at most one walk per cycle (round robin over the three ports) when a
walker is free and no walker already handles the same VPN, ASID and TLB side. A walker:

1. probes the L2 TLB (one access per cycle, shared with fills; a fill wins; none while a fence
   scrubs it); on a hit the entry fills the L1 TLB, unless it permits the access but lacks A
   (or D for a store that may set it), or has a memory type PBMTE no longer allows: then the
   walker reads the page tables as below and its result replaces that L2 TLB entry (same
   way);
2. otherwise reads the PTEs from the root (``satp.PPN``) or the cached pointer down, one read
   per level, each after a cycle that checks its address (registered, so the PMP compare is
   not in the path to the data cache's request). A PTE address outside cacheable main memory, one PMP does not let S-mode read,
   or a bus error on the read is an access fault. V clear, W without R, reserved bits or a
   reserved memory type is a page fault; so is a pointer at level 0 or a misaligned
   superpage. The A/D update or Svade fault follows (above); a bus error on the update, or a
   PTE PMP does not let S-mode write, is an access fault. Pointer PTEs are never updated. A
   leaf whose PPN exceeds the 40-bit physical address is cached as the all-ones page, which
   lies outside every region, so the access faults after the permission check (``wh_mmu``
   checks at elaboration that this page is in no region). A pointer with G set makes every
   leaf below it global;
3. checks the leaf's page (or superpage range) against PMP for one cycle (two when a
   superpage is split into its 4 KiB page);
4. completes: one walker per cycle. A leaf fills the L1 TLB of the requesting side, and the
   L2 TLB when the L2 TLB did not provide it. An L1 fill invalidates every entry that
   translates the filled VPN, so the refill after an A/D update replaces the entry without the
   bits. A fault is held for the requesting port (VPN, ASID, access type) and answers that
   port's next matching request once.

A data-cache miss on a PTE read parks the walker until ``refill_valid`` names its MSHR; a nack
retries at once. Walks of different VPNs proceed concurrently, sharing the L2 TLB and PTE
ports by round robin.

Hazards and flushes
-------------------

* ``sfence.vma`` (privileged specification, "Supervisor Memory-Management Fence
  Instruction") clears exactly the entries it names. L1 TLBs, in the fence cycle: with an
  address, the entries translating it at their page size; with an ASID, only non-global
  entries of that ASID; both; neither: all. L2 TLB: neither, every valid bit in the fence
  cycle; an address (with or without an ASID), the three sets that can hold a leaf of it are
  read and the named entries cleared (4 cycles); an ASID only, every set is read in turn and
  that ASID's non-global entries cleared (``Sets`` + 1 cycles: 257 in vision-host). While it
  scrubs, the L2 TLB takes no probe or fill. A fence that arrives during a scrub is held and
  scrubbed after it (the L2 TLB stays busy); a third one while one is held clears every entry.
  Page-walk cache: a fence with an address orders only leaf PTEs, so it keeps the cached
  pointers; an ASID fence clears that ASID's non-global pointers; a fence with neither clears
  all. Held faults are dropped; walks in flight are marked stale; no walk starts in the fence
  cycle. A lookup in the fence cycle still sees the L1 entries the fence clears (its answer
  may be the old translation); they are invalid from the next cycle.
* A ``satp`` write needs no flush: entries carry the ASID captured when their walk started,
  and walks in flight across the write are stale.
* Page-table stores and walks both go through the data cache, so a walk reads the stored
  value once the store has written the cache; software orders this with sfence.vma. The A/D
  update goes through the data cache's store port, after any committed store to the PTE's
  line that the load-store unit presents while the update waits (see the data-cache
  section, store port).

Not built yet
-------------

* A held fault is per port and replaced by a newer one from the same port; two faulting
  accesses interleaved on one pipe may each walk again before they see their fault.
* The L2 TLB and the page-walk cache keep overlapping entries of different sizes (the L2 TLB
  is probed one size at a time, smallest first, so one entry answers; a fill into the L1 TLB
  then removes the overlapping L1 entries).

Timing
------

The lookup is combinational as the interface requires: a 32-entry compare of 27 VPN bits with
masks, a priority select and a one-hot mux of the entry, the permission check and the
region compare of the physical address (four masked equalities and the debug region's). The PMP check of an untranslated access is in the same cycle, on the
address bits 39:12 (16 entries of two 28-bit comparisons or a masked equality, a priority
encoder); its ``pmpaddr`` decode (NAPOT masks) depends on CSR flops only. Translated accesses
use the PMP bits cached in the entry. The walker's L2, page-walk cache and PTE paths and its
PMP check of the leaf are registered. None of this has been timed by synthesis yet.

Tests
-----

``dv/unit/mmu/`` (target ``test-mmu``, both configurations). The reference translation
(``tb_mmu_pkg``) is written from the privileged specification: Sv39, PMP (its own per-entry
byte-range matching), Svadu/Svade and Svpbmt.

Random part: three requester models (a store asks without ``req_dirty_ok`` first; a dirty
wait is checked against the reference and the store asks again with it), page tables with 4 KiB pages, megapages (some
misaligned), a gigapage, global pages in a table shared by two address spaces, leaves with A
clear (half of them) and D clear (three quarters), invalid, reserved and W-only PTEs, NC, IO
and reserved memory types, N set, a pointer with a memory type, level-0 pointers, PPNs above
40 bits, pages in the device region and outside every region, tables in the device region and
in a page that answers with a bus error. A data-cache model answers with random hits, misses
(refill later) and nacks. The control sequence changes privilege (U, S, M and ``ld_st_priv``
of MPRV), SUM, MXR, satp (two ASIDs, Bare) and menvcfg ADUE/PBMTE at random cycles while
requests and walks are in flight; sets random PMP configurations (TOR and NAPOT over the page
tables, main memory and megapage boundaries, random R/W/X and lock bits, sometimes no
catch-all entry, sometimes no entry) each followed by sfence.vma; modifies page tables with
each sfence.vma filter kind, and modifies the leaf of an address a requester is waiting for in
the cycle of an sfence.vma. Every answer is compared with the reference in the context of its
cycle; one in the cycle of an sfence.vma, where the L1 TLBs still hold the entries the fence
clears, may instead match the reference over the tables before the words rewritten next to
that fence. No request may wait 3,000 cycles, and no walk may start (``EV_ITLB_MISS``,
``EV_DTLB_WALK``) in the cycle of an sfence.vma. The data-cache model also answers A/D updates and
checks that each names an aligned PTE in main memory with A (and at most D) set; an answer to
an access that the reference permits while memory still lacks A (or D for a store) is an
error, and the run must perform at least 100 updates.

Directed part (one file each, ``tb_mmu_test_*.svh``):

* context: a request whose first cycle has a new context (trap U to M: untranslated though
  the ITLB holds the page; mret M to S: translated, a U page faults; sret S to U; SUM clearing;
  satp switching ASID; Bare to Sv39), MPRV not applying to fetch, and walks in flight across a
  satp switch, a U-to-S switch and an ADUE change (each at delays of 1 to 7 cycles);
* PMP: TOR, NAPOT, priority, M-mode with and without lock, S/U without a match, every entry
  off, the PMP result cached with a translation, PTE reads and the A/D update refused (access
  faults), a megapage with one read-only 4 KiB page, and a uniform megapage cached whole;
* Svade/Svadu (memory unchanged, resp. A and D set; a store without ``req_dirty_ok`` to a
  page with D clear gets ``resp_dirty_wait`` and leaves memory unchanged) and Svpbmt (PMA, NC, IO, reserved, without
  PBMTE), reserved bits 54, 60 and 63, a pointer with a memory type;
* L2 TLB and events: 4 KiB, 2 MiB and 1 GiB leaves found in the L2 TLB by the other side; PTE
  reads per walk (3 from the root, 1 with a cached pointer or at a superpage); address fences
  of a 4 KiB page and inside a megapage; an ASID fence keeping global entries and the other
  ASID's; an address-and-ASID fence; a full fence emptying the page-walk cache; an L2 TLB
  entry without D replaced by the walk that sets D (a later store finds D there, no PTE
  read); an address fence right after an ASID fence, held until the scan ends, clearing only
  what it names. Each step
  checks ``EV_ITLB_MISS``, ``EV_DTLB_WALK``, ``EV_PAGE_WALK`` and the PTE reads;
* sfence.vma next to walks (also alone, ``+fence_only``: ``test-mmu-fence-l2``, one check per
  configuration): a pointer PTE rewritten and a fence of every entry 0 to 9 cycles after a
  load of the page; a leaf cached in the L2 TLB by the data side rewritten and a fence (of
  every entry, or of the page) 0 to 7 cycles after a fetch of the page. The fence comes
  before the request, in its first cycle (a miss), in its walk, and in the second form also
  in the cycle of its answer and after it; an answer after the fence cycle must carry the
  new leaf, one in or before it the old or the new leaf. Each form must meet a miss in the
  fence cycle, and the second an answer in the fence cycle;
* superpage: on the fetch port and a data port, a global 4 KiB page of one address space
  cached, then a 2 MiB page of another address space over it filled without sfence.vma, then
  a lookup of the 4 KiB page's address; and the reverse order (a 2 MiB page cached, a global
  4 KiB page inside it filled). The answer must be one PTE's translation (the requesters
  check it against the current tables), never the OR of both entries; ``wh_mmu_tlb_chk``
  fails the run if two entries overlap;
* debug region: outside debug mode, M-mode fetches of 0x100 and 0x800, loads of 0x100 and
  0x388 and a store to 0x388 fault, a load of 0x1000 (device region) does not; S-mode loads
  and fetches through a leaf that maps 0x0 fault, and a walk through a table at 0x0 faults;
  in debug mode a fetch of 0x800, a load of 0x380 (uncached) and a store to 0x100 are
  answered, and after debug mode a load of 0x380 faults again.

``dv/assertions/mmu/``: ``wh_mmu_chk`` (walk starts, faults never cached, refill after every
completion, one fault kind per answer, no held fault after a context change) and
``wh_mmu_walks_chk`` (one-hot grants of the L2 TLB, PTE, update, completion and page-walk
cache ports; the L2 TLB idle while a fence scrubs it; no fault written into it) and
``wh_mmu_tlb_chk`` (no two valid L1 TLB entries overlap).
