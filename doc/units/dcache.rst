L1 data cache
=============

``wh_dcache`` (``rtl/dcache/``) is the L1 data cache: write-back, write-allocate, physically
indexed and tagged, with 64-byte lines. It serves two load pipes and the page walkers through
``wh_dc_load_if``, the in-order store port of the load-store unit through ``wh_dc_store_if``
(shared with the page walkers' A/D updates, ``wh_pte_update_if``), tells the ROB when a
FENCE.I clean is done (``wh_dc_clean_if``), and reaches the bus interface unit through
``wh_mem_if``. Its events go out on ``wh_perf_if``.

Modules
-------

``wh_dcache``
  Top: the walkers' hold after SFENCE.VMA, the store port's tag copy, the MSHR and prefetch
  views of the pipes, imprecise bus errors, events; it connects the modules below.
``wh_dcache_load``
  Load side: the load ports, the page walker and the prefetch mapped onto the two load pipes,
  bank-conflict refusal, each pipe's lookup outcome, the responses and refill notifications
  of the ports, the walkers' refill-error records.
``wh_dcache_banks``
  The eight data banks and their owner per cycle (install engine, store port, pipe 0,
  pipe 1).
``wh_dcache_ar``
  The AR channel stage: one registered request, a device read before a line refill.
``wh_dcache_fill``
  The line-install engine with the valid, dirty and replacement state of every line, and the
  FENCE.I clean walk.
``wh_dcache_load_pipe`` (two instances)
  One load pipe: request register, its own copy of the tag array, tag compare, response
  registers.
``wh_dcache_mshr``
  Miss status holding registers with their line buffers: lookup, merging, allocation, the
  bytes of missing stores, the read held back for a store-allocated line, AR requests, R-beat
  capture.
``wh_dcache_prefetch``
  Stream prefetcher: four streams (two at bringup-min), trained by load misses and moved by
  loads and stores (from registered copies of the lookups), prefetch requests offered from
  registered state to both load pipes, taken by an idle one.
``wh_dcache_wbb``
  Write-back buffer and the AW/W/B engine, shared with device writes.
``wh_dcache_store``
  Store port: acceptance (walker updates against the load-store unit's requests), the tag
  compare, the tag reads and MSHR lookups of the store pipeline and the serial engine, the
  merge of store bytes into an MSHR; it connects the two modules below.
``wh_dcache_store_serial``
  The store port's serial engine (AMO, LR/SC reservation, walker A/D updates, device loads and
  stores, FENCE.I clean, cache-block operations, a store parked for want of an MSHR) and the
  port's data-bank accesses (bank reservations, reads and writes of the pipeline and the
  engine, the dirty bit).
``wh_dcache_store_pipe``
  The store pipeline of the store port: committed stores one a cycle through L (lookup, old
  word read, miss into an MSHR) and W (merged word and dirty bit written), forwarding of the
  word W writes, the lines of answered stores not yet written.
``wh_dcache_amo``
  The AMO arithmetic on one 8-byte word.
``wh_dcache_pkg``
  Derived sizes, address fields and types.

Structures and sizes
--------------------

.. list-table::
   :header-rows: 1

   * - Structure
     - vision-host
     - bringup-min
   * - Capacity, ways, sets
     - 32 KiB, 8, 64
     - 4 KiB, 2, 32
   * - Tag bits per way (40-bit physical address)
     - 28
     - 29
   * - Tag array: three copies (pipe 0, pipe 1, store port), each one ``wh_ram_1p`` word per
       set holding every way's tag
     - 3 x 64 x 224 bits
     - 3 x 32 x 58 bits
   * - Data array: 8 ``wh_ram_1p`` banks, bank *b* holds 8-byte word *b* (address bits
       [5:3]) of every line, addressed by {set, way}
     - 8 x 512 x 64 bits
     - 8 x 64 x 64 bits
   * - Valid, dirty, replacement pointer (flops)
     - 512 + 512 + 192 bits
     - 64 + 64 + 32 bits
   * - Walker error records: one line address and a valid bit per MSHR, and a "walker waits"
       bit per MSHR (flops)
     - 8 x (34 + 2) bits
     - 2 x (34 + 2) bits
   * - MSHRs, each with a 64-byte line buffer, a 64-bit store-byte mask, a 5-bit hold count
       and the first store's 6-bit offset (flops)
     - 8
     - 2
   * - Parked-prefetch slot: a line address, its privilege and a valid bit (flops)
     - 34 + 2 bits
     - 34 + 2 bits
   * - Write-back buffer entries, 64 bytes each (flops)
     - 4
     - 2

One way is at most 4 KiB (checked at elaboration), so the set index lies in the page offset
and is the same in the virtual and the physical address.

Load pipes
----------

A request in cycle T (the port has no ready) is answered in T+2 (``wh_dc_load_if``):

* T: the pipe registers the address and reads its copy of the tag array.
* T+1: tag compare against the valid bits, hit way; on a hit the data bank of the access is
  read at {set, way}; on a miss the MSHRs are searched and, without a match, one is
  allocated.
* T+2: the response: ``resp_hit`` with the 8-byte word from the bank, ``resp_miss`` with the
  MSHR, ``resp_nack``, or (walker port only) ``resp_err`` with ``resp_hit`` when the refill
  the walker waited for failed (see Errors).

``kill`` in T+1, a register of the requester, cancels the request of T: the lookup has no
outcome (no bank read, no MSHR searched or allocated, no prefetcher training, no event) and
no response is sent. The request still held its pipe and bank in T, since the load-store
unit sends it without waiting for the branch kill of that cycle. The page-walker port has
no pipe of its own: its request takes pipe 1 when load port 1 is idle in T, else pipe 0
when load port 0 is idle, else it is answered with a nack.
After an SFENCE.VMA (``ctrl_i.sfence_vma``) it is also refused until the load-store unit
reports no committed store pending (``req_pending`` of ``wh_dc_store_if``) and the store port
holds no store: a walk after the page tables were written and SFENCE.VMA then reads the new
entries, not a line an older committed store is still to update. Draining stores hold no
other walk (the hold covers the stores committed after the SFENCE.VMA too, which ends once
commits stop behind an access waiting for its walk).

A load is answered with a nack when

* both pipes request words in the same bank and not the same 8-byte word (pipe 1 is refused;
  a request for the same word shares the read): ``EV_BANK_CONFLICT``. The two addresses
  arrive late in T (the load-store unit's adder and DTLB), so the compare is made in T+1
  from the pipes' address registers, beside the tag compare, and refuses pipe 1 before its
  bank read and MSHR search;
* the line-install engine writes the tag arrays in T or uses the banks in T+1;
* the store port holds the load's bank in T+1 (its read or its write of a read-modify-write);
* its line is the line of a store that the store port has answered but not yet written into
  the arrays or an MSHR (in the pipeline's L or W stage, or parked; ``hz_*``): that store has
  left the store queue, so the load could neither forward from it nor read its value;
* it misses and no MSHR is free or matches (``EV_MSHR_FULL`` counts the cycles in which no
  MSHR is free).

Hits proceed under misses. The per-bank address multiplexer is steered by registered state
only (install state, the store port's state and bank, the pipes' bank fields), so the tag
compare in T+1 drives the bank enables and not the multiplexer select.

Misses, MSHRs and refills
-------------------------

An MSHR holds a line address, a 2-bit beat count, an error flag, a 64-byte line buffer and a
64-bit mask of the bytes stores have written. Its states: free, holding (allocated by a store,
read not yet sent), waiting to send AR, receiving data, full (waiting for the install engine).
A miss whose line matches a live MSHR is merged into it (secondary miss) and the response
names that MSHR; two pipes (or a pipe and the store port) missing on the same line in one
cycle share one new MSHR. A store that misses writes its bytes into the line buffer and the
mask one cycle after its lookup (``merge_*``); R beats write only the bytes the mask leaves
free, so the install writes the stores over the refill and marks the line dirty.

An MSHR that the store pipeline allocates holds its read (write validate): when the stores
write the whole line (the mask full) it becomes full without any read; a load or walker
lookup merging into it, 32 cycles (eight stores with a copy loop's loads between them), or
no free MSHR left send the read. A store stream that writes every byte of its lines (memset,
memcpy) thus reads nothing.

An MSHR requests its line with ``ar_len`` 3, ``ar_size`` 4, ``ar_cacheable`` 1 and its own
index as ``ar_tag``, once no write-back buffer entry holds the same line (a refill waits for
the write-back of that line to finish, so memory is never read before the dirty copy reached
it). AR requests pass through a one-entry register, so the channel payload is stable while
``ar_valid`` is high. R beats are written into the line buffer of the MSHR named by
``r_tag``; beats of different tags may interleave.

The install engine takes one full MSHR at a time, in two cycles:

* X: choose the victim way (the first invalid way of the set, else the set's round-robin
  pointer), read the store port's tag copy and all 8 banks of the victim.
* X+1: a valid dirty victim goes to the write-back buffer (``EV_WRITEBACK``); the line buffer
  is written into the 8 banks, the new tag into all three tag copies, the way is marked valid,
  clean or (with store bytes) dirty, the LR reservation is cleared if it names the victim, and ``refill_valid`` /
  ``refill_mshr`` pulse on all three load ports. The MSHR is freed.

The engine starts only when the store port is not using the arrays (no store in L or W, no
merge pending, no serial lookup or write) and, for a dirty victim, a write-back buffer entry
is free; while an MSHR is full the store port accepts no new request, so installs are not
starved: a stream of stores gives the arrays to the install engine within two cycles. A request made in the cycle after ``refill_valid`` sees the
line.

Errors
------

A refill with ``r_err`` (SLVERR or DECERR) on any beat is not installed. The install engine
takes the MSHR through the same two cycles but writes no bank and no tag, marks nothing valid,
evicts and writes back nothing; its ``refill_valid`` pulse carries ``refill_err``, and the MSHR
is freed. Each requester waiting on that MSHR learns of the failure from the pulse:

* a load of the load-store unit (load ports): its load-queue entry replays to a precise load
  access fault with the load's virtual address in ``tval``, without asking the cache again;
* the store port: the request is answered with ``resp_err`` (an AMO, LR or SC, performed at
  the ROB head, takes a precise access fault; a walker's A/D update fails the walk with an
  access fault). Committed stores were answered at acceptance and cannot fault any more: a
  failed refill of an MSHR that holds store bytes is reported on ``bus_err_o``
  (``wh_bus_err_if``, kind ``BUS_ERR_STORE``, the physical address of the first store merged
  into it) to the bus-error
  record, and those bytes are dropped;
* a page walker: a walker lookup that missed sets a "walker waits" bit on its MSHR; when that
  MSHR's refill fails, its line is recorded, and the walker's retry of the line (it always
  retries the same address after the refill pulse, and walks are never abandoned) is
  answered with ``resp_err`` (with ``resp_hit``) and clears the record. The MMU turns a walk's
  bus error into the access fault of the original access (its existing ``resp_err`` handling:
  load, store or instruction access fault with the original virtual address). A second walker
  waiting on the same line misses again and refills it anew;
* a prefetch: nothing waits; a later demand access misses and refills the line again.

A write-back whose B response is SLVERR or DECERR is reported on ``bus_err_o`` (kind
``BUS_ERR_WRITEBACK``, the line address); the entry is freed as usual. ``bus_err_o`` carries
one error a cycle, the oldest first: an error waiting in a one-entry register (kind and
address), else a store error of the cycle, else a write-back error of the cycle; an error not
presented waits in the register (behind a waiting one the store error, else the write-back
error). When a waiting error meets a store error and a write-back error in one cycle (three
at once), the write-back error is not presented: it is counted in ``EV_BUS_ERROR`` by the
data cache, while the bus interface unit counts the errors presented. So every imprecise error
is counted once, and the bus-error record (``mbuserr``, which keeps the first error) gets the
oldest. The bus interface unit merges these with its own protocol errors and drives the
core's ``wh_bus_err_if`` to the CSR file.

Stream prefetcher
-----------------

``wh_dcache_prefetch`` requests lines ahead of a demand stream into free MSHRs, so the MSHRs
stay busy without a load-queue entry per line in flight (architecture document, "Cycle
targets: the arithmetic", streaming loads).

Training and stream state
  Four streams at vision-host, two at bringup-min, each a 4 KiB page, a direction, the
  furthest demand position in the page and the next position to request (positions count
  lines in the stream's direction, so a descending stream is handled as an ascending one on
  the inverted line index). A demand miss on a load pipe outside every stream's page (the
  walker's and the prefetcher's own lookups do not train) is kept in a table of the last four
  (two) such misses; a miss to the line after or before one of them in its page starts a
  stream at that line, in the slot of the stream started longest ago, so two interleaved
  streams both train. Every demand access (hit or miss, loads and the store pipeline's
  lookups) to a line of a stream's page ahead of its furthest demand position moves that
  position; one beyond the next position to request moves that one too. Store misses start
  no stream: their MSHRs hold the read for the stores to fill the line (see Misses). Addresses are
  physical, so a stream stops at its page end; a stream that has requested the last line of
  its page continues in the next page (in its direction) on a demand miss to that page's first
  line, since the line before that miss was the stream's own. A page outside the cacheable
  region never starts a stream; the load ports carry only cacheable requests, and the region
  is page aligned. The lookups that train (hit, miss, line, and the MSHR file's answer) are
  registered at the prefetcher's input and move the streams one cycle after the lookup, so
  the tag compare and MSHR search of T+1 reach no stream state in their own cycle.

Prefetch distance
  Each stream's next position is requested while it is at most ``Distance`` lines beyond its
  furthest demand line. Degree: one request a cycle, the streams with a line to request taken
  in turn. From the arithmetic: a line arrives about 100 + 16 + 4 cycles after its request
  (memory, the bus interface's crossings, beats); the 4-bytes-per-cycle target consumes a
  64-byte line every 16 cycles, so ceil(120 / 16) = 8 lines must be requested ahead of the
  demand stream. ``Distance`` = min(8, MSHRs): 8 at vision-host, 2 at bringup-min.

Page end
  A stream that has requested the last line of its page continues on a demand miss to the
  next page's first line (above). While loads and stores run untranslated (effective
  privilege M, ``cross_ok_i``), the next physical page is the program's next page, and such a
  stream starts a stream in the next page at once (in another slot, from its first line), so
  the demand stream finds its lines requested when it crosses the page. Such a stream has no
  demand position yet (a flag per stream): any demand access of its page is ahead of it, and
  its next line is moved past the demand only once a demand access has reached the page, so
  its first line is requested too; until then it asks for its first ``Distance`` lines (as
  if its demand line were the one before the page).

Issue and lookup
  A prefetch (of the stream whose turn it is) is offered only while the MSHR file has room
  for it (``room_o``: an MSHR free, two within 64 cycles of a store-port miss or of a demand
  miss refused for want of an MSHR or while a store waits for one; or the parked-prefetch
  slot empty, see below). The offer is decided
  from registered state only, so the load requests of the cycle (which arrive at the end of
  the address stage, after the adder, the TLB and PMP) reach no prefetcher
  state: in T the prefetcher offers the line to both load pipes. Each pipe takes it when
  neither its load port nor the walker wants that pipe (load port, then walker, then
  prefetch); a pipe's take is two gates after those requests and goes only into the pipe's
  request and a flop of the prefetcher (``pf_take``). The prefetcher advances its stream at
  the offer, sees from that flop in T+1 whether any pipe took the line, and rewinds the stream
  to it if none did. When both pipes take it, the second lookup merges into the MSHR the first
  allocates. A prefetch reads no data bank, owns no bank and takes part
  in no bank-conflict check (its address names word 0 of the line). The pipe treats it as a
  load otherwise: T+1 tag compare; a hit drops it, a miss merges into a live MSHR (dropped)
  or allocates one. Near such misses (``pf_keep``) the MSHR file lets a
  prefetch allocate only while two MSHRs are available at that point of its fixed-order
  allocation, so one MSHR stays for demand misses and stores; otherwise a prefetch may take
  the last one (at 120 cycles a round trip a stream needs all eight), and a demand miss to
  another line waits for the next install.

  A prefetch that misses and finds no MSHR it may take parks its line in the MSHR file's
  one-entry parked-prefetch slot (line and privilege) when the slot is empty and no demand or
  store lookup of the cycle has that line (when both pipes looked the offer up, the two
  lookups share the slot); the lookup counts as done. The slot allocates the lowest free MSHR
  as the first requester of a cycle, before the lookups, under the prefetch's rule (not while
  a store waits for an MSHR, one MSHR left free near ``pf_keep`` misses), from flops only: in
  the cycle an install has freed an MSHR, that MSHR starts its read, without waiting for an
  idle load pipe (the loads the install wakes take both pipes for several cycles) and for the
  lookup's two cycles. A lookup in that cycle of the same line shares the new MSHR. A demand
  or store lookup of the parked line empties the slot (the lookup allocates, or is refused and
  retries), so the parked line is never also in an MSHR or the arrays; a prefetch lookup of
  it is done. The slot refilled, the prefetcher offers its next line again.

  The lookup's outcome is registered and acted on in T+2: a refused prefetch (tag write in T,
  install engine busy, no MSHR and the slot full) rewinds its stream to its line, which is
  requested again; a request issued in the cycles after it then finds its line in an MSHR and
  is dropped. The T+2 response goes to no
  port (the walker's response routing skips it), and its lookup does not count in
  ``EV_DCACHE_MISS``.

Install
  A prefetched MSHR is installed like any refill: the install engine chooses a victim, a dirty
  victim goes through the write-back buffer, ``refill_valid`` pulses on the load ports (loads
  that merged into the prefetch retry, others ignore it), the refill waits for a write-back of
  the same line. A prefetch refill with a bus error is not installed (see Errors).

Counting
  ``EV_DC_PREFETCH`` counts prefetches that allocated an MSHR (issued: a prefetch lookup's
  allocation, or the parked slot's), ``EV_DC_PREFETCH_HIT``
  demand accesses that reached a line the stream had already requested (useful: counted once
  per line as the furthest demand position passes it; a requested line evicted before use
  would still count). ``wh_dcache_prefetch`` also keeps both counts in counters that the unit
  bench reads. ``EV_DCACHE_MISS`` counts demand misses only (a demand load merging into a
  prefetch MSHR still counts as a miss), ``EV_AXI_READ_BEAT`` / 4 counts every line read, and
  ``EV_MSHR_FULL`` shows the MSHRs kept busy.

Timing
  Every input that moves a stream is a flop of the prefetcher: the taken offer of the
  previous cycle, the registered lookups, the MSHR file's room (from its state)
  and the privilege. The load request of the cycle only selects the pipe's input and
  reaches ``pf_take``, which is registered. Yosys with ABC mapping the prefetcher alone onto
  the ASAP7 RVT slow-corner cells (``abc -D 2500``, no wire load; an estimate, not the flow's
  synthesis) gives a longest path of 15 cells, 1,665 ps, from the next-request position of a
  stream through the issue choice and the rewinds to its next value; the same mapping of the
  previous prefetcher gave 1,367 ps inside the module, to which the load request's arrival at
  the end of the address stage was added. The parked-prefetch slot allocates from flops (its
  valid bit, the MSHR states, the store's wait, ``pf_keep``) ahead of the lookups; parking adds
  a line compare and a multiplexer after the allocation of the lookup cycle to the pipes'
  ``lk_ok`` and ``lk_full`` (not timed on its own).

Write-back buffer
-----------------

Victims wait in the write-back buffer until they are written with one AW (``aw_len`` 3,
``aw_size`` 4, ``aw_tag`` = entry index) and four W beats; an entry is freed by its B
response. One AW/W burst is sent at a time (AW first, then its W beats), device writes
included. A B error on a write-back cannot be reported to an instruction: it goes to the
bus-error record (see Errors).
Hazards: a refill of a line still in the buffer waits until its B returns; a load to a line
being evicted is answered with a nack in the two install cycles and then misses.

Store port
----------

Committed cacheable stores (``OP_STORE``, not uncached) take the store pipeline, one a
cycle, and are answered in the cycle of their acceptance (``resp_valid`` with ``req_ready``,
never an error): from then on the store is performed in order, and the load-store unit frees
its store-queue entry and presents the next store in the next cycle.

* A: accept, read the store port's tag copy;
* L: compare; on a hit the bank of the word is read, unless the store writes all 8 bytes or
  its word is the one W writes in this cycle (the merged word W writes is forwarded); when W
  writes another word of the same bank, L reads its tag again and looks up one cycle later
  (W is empty then); a miss writes the store's bytes into the line's MSHR, or allocates one
  (write-allocate, the read held back as described under Misses);
* W: the merged word is written (the RAM macros have no write mask, so a store of fewer than
  8 bytes is a read-modify-write of its 8-byte word) and the dirty bit set.

A miss that finds no MSHR parks: it moves to the serial engine, which waits for an MSHR
(meanwhile the load pipes may merge into MSHRs but not allocate them, so loads cannot starve
the store port), reads the tag again and merges; a store accepted behind it waits in L and
reads its tag again once the parked store is through. Stores that have been answered but are
still in L, W or parked make the load pipes refuse loads of their line (see Load pipes). A
store to the line of an earlier store that missed merges into the same MSHR, so stores to one
line stay in order; stores to other lines go on past a miss up to the MSHR limit.

Every other request takes the serial engine, one at a time, once the pipeline is empty (W may
finish in the acceptance cycle):

* cycle A: accept, tag read;
* A+1: compare; on a hit the bank of the word is read;
* AMO, LR, SC and store-port loads capture the old word in A+2 and, in A+3, write the AMO
  result (or the SC data), set or clear the reservation, and respond with the old word (SC:
  0 on success, 1 on failure).

Their misses allocate or merge an MSHR and wait for its ``refill_valid``, then repeat the
lookup; when no MSHR is free they wait for one. A failed refill answers the request with
``resp_err`` (see Errors).

LR sets a reservation on its line; SC succeeds only while the reservation holds and clears it
in either case; any store or AMO to the line and the eviction of the line clear it. An SC
without a reservation fails in A+1 without touching the arrays.

``OP_FENCE_I`` on the store port, accepted once no MSHR holds store bytes (so every store
before it is in the arrays), writes back every dirty line: a walk over the sets (one set
a cycle when it holds no dirty line) hands each dirty way to the install engine, which reads
it (tag and 8 banks), pushes it to the write-back buffer and clears its dirty bit in two
cycles; refills go first. The lines stay valid. The port answers once the walk is over and
every write-back entry has its B response, so memory then holds everything the program
stored; in that cycle ``clean_o.done`` (``wh_dc_clean_if``) tells the ROB, which holds the
FENCE.I, and the instruction refetch after it, until then. The store port accepts nothing else meanwhile, so no line becomes dirty during the
walk.

The page walkers' hardware A/D updates (``wh_pte_update_if``, from ``wh_mmu``) share the
store port. An update takes the serial engine and is a compare-and-swap of the 8-byte PTE:
lookup in A, old word in A+2; in A+3, when the old word is the PTE the walker read
(``req_expect``), the word with A (and D for a store) set is written and returned; otherwise
nothing is written and the response says the PTE changed (``resp_changed``, with the current
PTE), and the walker reads it again. From the read to the write the serial engine holds the
arrays and the port, so no store, AMO or install comes between. A miss allocates the line
first, as for an AMO, and a failed refill answers with ``resp_err``. The update
clears an LR reservation on its line like any AMO. Arbitration in the acceptance cycle: a
waiting update goes before the load-store unit's request, except when that request is to the
same line. The load-store unit presents committed stores in order, so a store to the PTE's line
presented while the update waits is older than the update (it was committed before the walk
ended) and must reach the line first, or the update would be overwritten; after ``SqEntries``
such requests accepted in a row (the most the store queue can have committed before the update
arrived) the update goes first, so it is never starved. The response goes to the walkers
(``resp_valid`` of ``wh_pte_update_if``), never to the load-store unit.

Uncached requests go to the bus as single transfers in the request's size at its address:
device loads with ``ar_len`` 0 and ``ar_cacheable`` 0 (``ar_tag`` 8), device stores with one
AW and one W beat (``aw_tag`` 8, strobes from ``req_mask``). Bus errors come back on
``resp_err``. An uncached AMO, LR or SC is answered with ``resp_err`` (an access fault).

Bus attributes: ``ar_cacheable`` / ``aw_cacheable`` (AxCACHE write-back allocate or device
non-bufferable, in the bus interface unit) follow the memory type: line refills and
write-backs cacheable, device transfers not. ``ar_priv`` / ``aw_priv`` (AxPROT[0]) give the
privilege of the access: an MSHR records, when it is allocated, whether the allocating access
was privileged (loads from the effective privilege of loads and stores,
``ctrl_i.ld_st_priv``, M or S; a walker read always is; a store-port request from
``req_priv``); a device access takes ``req_priv`` of its request; a write-back belongs to no
access and is marked privileged. ``req_priv`` is the privilege the store queue recorded when
the store executed (``wh_dc_store_if``), so a committed store that drains after a return to U
mode keeps the privilege it executed with.

Cache-block operations
----------------------

``OP_CBO_CLEAN``, ``OP_CBO_FLUSH``, ``OP_CBO_INVAL`` and ``OP_CBO_ZERO`` come from the
load-store unit's drain, in order with the committed stores (``cbo.inval`` already turned into
a flush where the envcfg registers ask for it, see the load-store unit). Each takes the serial
engine once the store pipeline is empty, is answered with ``resp_valid`` (never ``resp_err``)
once performed, and holds the port until then; the block is the 64-byte line of
``req_paddr``.

* A: accept, read the store port's tag copy.
* A+1: compare. A miss asks the MSHRs: the management operations only search them (a probe
  that never allocates; a match with a store-allocated MSHR that holds its read sends the
  read, as a load's would); ``cbo.zero`` looks up like a store (match, or allocate with the
  read held back).
* Line present (hit):

  - ``cbo.clean``: a dirty line goes through the install engine as in the FENCE.I clean
    (read of its 8 banks, push to the write-back buffer, dirty bit cleared; two cycles,
    waiting for a free write-back entry); the line stays valid. A clean line: nothing.
  - ``cbo.flush``: the same, and the way is marked invalid in the write cycle (an eviction:
    an LR reservation on the line is cleared).
  - ``cbo.inval``: the way is marked invalid and clean in one cycle, without a write-back, even
    when it is dirty (the stores to it are lost, as the CMO specification allows for an
    invalidate; this is what ``cbo.inval`` does in M mode and with CBIE = 11).
  - ``cbo.zero``: the 8 words are written with zeros, one bank a cycle (8 cycles; the banks
    have one write port), and the line is marked dirty; the reservation on the line is
    cleared as by a store. With ``req_uncached`` (the operation came through a page of
    Svpbmt type NC or IO, whose loads read memory) the engine then looks the line up again
    and flushes it, so the zeros are in memory at the answer.

* Line absent, an MSHR holds it (a refill in flight, a prefetch, store bytes waiting):

  - management operations wait for that MSHR's install (``refill_valid`` naming it; a failed
    refill installs nothing and counts as absent) and look up again, so the line they act on
    holds every older store;
  - ``cbo.zero`` merges 64 zero bytes into that MSHR, one 8-byte word a cycle (8 cycles); the
    MSHR's store mask is then full, later beats keep the zeros, and the install writes the
    line dirty.

* Line absent and in no MSHR: the management operations do nothing to the arrays;
  ``cbo.zero`` allocates an MSHR with the read held back (as a store miss does) and merges
  the 64 zero bytes into it, so the MSHR becomes full without any read from memory; its
  install allocates the line (a dirty victim is written back as usual). Without a free MSHR
  it waits for one, as a parked store does.

* Answer: ``cbo.zero`` once its last word is written (in the banks or in the MSHR; through an
  NC or IO page after the flush that follows);
  ``cbo.clean``, ``cbo.flush`` and ``cbo.inval`` once, in addition, no write-back buffer entry
  waits for its B response (the engine waits for ``wbb_busy`` low), so that when the
  load-store unit frees the entry the cleaned data has reached memory and no older write-back
  of the line can arrive there later; a device access that software orders after the
  operation with a FENCE (a DMA start) therefore comes after the data.

Interactions: a load pipe lookup of the line while the operation is in progress is not
ordered by the cache (the load-store unit holds younger loads of the line until the answer);
a walker read of the line sees the line before or after the operation. A prefetch lookup may
allocate an MSHR for the line after a flush or an invalidate; it reads memory, which is what
the invalidate makes visible. The install engine runs between the steps of an operation
(refills go first); the operation holds the arrays (``arr_busy``) only in its lookup and
while it writes banks or merges. The store pipeline accepts nothing while an operation is in
service.

Prefetch hints (Zicbop ``prefetch.r``, ``prefetch.w``) arrive on the load ports as loads
whose answer nobody waits for (the load-store unit completes them at once): a hit does
nothing, a miss allocates an MSHR, fetches the line and trains the stream prefetcher like any
demand miss (``EV_DCACHE_MISS`` counts it).

Performance events
------------------

``EV_DCACHE_MISS`` (load-pipe and store-port lookups that miss, prefetch lookups excluded),
``EV_MSHR_FULL`` (cycles with no free MSHR), ``EV_BANK_CONFLICT`` (pipe-1 refusals for a bank
conflict, counted in T+1 unless the refused request was cancelled), ``EV_WRITEBACK`` (dirty
victims written back), ``EV_MSHR_FULL_LOAD`` (demand load misses refused because no MSHR
was free), ``EV_MSHR_FULL_STORE`` (store-port misses refused likewise), ``EV_DC_PREFETCH``
(prefetches that allocated an MSHR, the prefetcher's "issued" count),
``EV_DC_PREFETCH_HIT`` (demand accesses that reached a line the stream had requested, once
per line, the prefetcher's "useful" count described under Counting), ``EV_BUS_ERROR`` (walker
reads answered with a bus error, and imprecise errors that met two others in one cycle and
were not presented on ``bus_err_o``; the load-store unit counts the precise faults of loads and
stores, the bus interface unit the errors on ``wh_bus_err_if``).

Verification
------------

``dv/unit/dcache/`` (``make test-dcache``, both configurations, from random initial state,
assertions bound): random loads on both load ports (5% killed in T+1) and the walker port, and
a random stream of stores of every size, AMOs, LR/SC pairs, lone SCs and device loads and
stores on the store port, over a footprint of one and a half times the ways per set in four
sets plus random lines, against a byte-accurate reference memory; a bus model with random
latency (2 to 40 cycles), beats of different tags interleaved and completed out of order,
random back-pressure on AR, AW and W, and error windows (cacheable and device, and a
write-error window whose line writes are performed but answered with SLVERR). A failed refill
must never be installed (a hit on an error-window line fails the run), each waiting load must
end with the failure, the walker port must get the error on its retry, and every imprecise
error on ``bus_err_o`` must be a committed store to an error line (one per store-port store
answered with an error) or a write-back to the write-error window (one per SLVERR the bus
model gave). Every hit is checked byte by byte, every store-port answer (old value, SC result,
error) against the
model; the bus model fails the run on a second refill of a line in flight (merging), on a
refill of a line whose write-back has not completed, on unstable payloads or reused tags. A
reset half way through restarts the cache under traffic. After the run every word written is
loaded again and checked. The run requires write-backs, bank conflicts, merges, load and store
errors, SC successes and failures, AMOs, FENCE.I cleans and device accesses to have occurred.
After each FENCE.I clean every value written must be in the bus memory. Two streaming phases
follow at a fixed 100-cycle bus latency without back-pressure, each loading every 8-byte word
of 512 untouched lines (both load ports, every hit checked): the first with no bound on the
loads in flight, the second with at most ``LqEntries / 2`` loads in flight or waiting per port,
as the load queue bounds the core's demand stream. The bench is built with the prefetcher
(``test-dcache-<config>``) and without it (``test-dcache-<config>-nopf``, bench parameter
``Prefetch`` = 0 passed to the ``PrefetchEnable`` parameter of ``wh_dcache``); it fails if the
prefetcher issued or was useful for nothing in the second phase, or issued anything when off.
Then the store port: stores are presented back to back (a new request in the cycle one is
accepted, in the random phase too), a cacheable store must be answered in the cycle of its
acceptance and no other request then; 64 stores warm eight untouched lines and 512 stores over
them must take at most 514 cycles from the first acceptance to the last (one a cycle); a
store stream writes every 8-byte word of 512 untouched lines at the 100-cycle latency (its
rate is printed, not checked). Stores to the error window are answered without an error;
their lost bytes must appear as imprecise store errors, at least one and at most one per
such store; every write-back error response must be presented as a write-back error or
counted in ``EV_BUS_ERROR`` (less the walker's errors).

Error bursts (after the directed sequence, 26 trials at a fixed 10-cycle latency): with
every line clean (FENCE.I), as many lines of the write-error window as the write-back buffer
has entries are stored to and evicted with their B responses held back by the bus model, and
up to four stores (two at bringup-min) go to lines of the refill-error window with their R
beats held back; R is then released 2 cycles before B to 10 cycles after it. Each trial
must account for every error: the errors presented on ``bus_err_o`` (no more of a kind than
were given) plus the data cache's ``EV_BUS_ERROR`` equal the errors given; the first error
presented must come no later than the first B error response, and, when it is a write-back
error, be that response's line (the oldest error reaches the record). At vision-host (four
write-back entries) at least one trial must present fewer errors than were given, i.e.
bring three errors into one cycle; bringup-min's two entries cannot, and only the counts are
checked there.

Cache-block operations are 8% of the random store-port requests (any byte of a line outside
the refill-error window): after a clean or a flush every word of the line must be in the bus
memory; an invalidate or a zero is recorded when it is accepted, so a load from then to the
answer may return the old value or the new one (the line's bus-memory value, or zeros), and
only the new one after the answer. A quarter of them come with ``req_uncached`` (an NC or
IO page): after such a ``cbo.zero`` the bus memory must hold the zeros. The run requires each
of the four operations, one that found its line present, a management operation that found
it in an MSHR and a zero through an NC page. Store-port
requests carry a random privilege; a device read or write must carry it on AxPROT[0], a
write-back must be privileged. A directed sequence follows the store stream, checked against
the values it wrote: ``cbo.clean`` of a dirty line puts its data in memory and leaves the
line (a load then causes no refill), ``cbo.flush`` does the same and removes it (a load
refills it), ``cbo.inval`` of a dirty line drops the store (a load reads memory's older
value), and ``cbo.zero`` of a line never read yields zeros without any read of the line, and
zeros in memory after a flush.

The bound checker (``dv/assertions/dcache``, in the unit bench and at the top level) holds
the bus handshakes, the one-hot load responses and unique MSHR lines, and the refill hazard
both ways: no refill read (AR of an MSHR tag) while a write-back entry holds its line until
the B response, and no write-back burst (AW) for a line whose refill beats are in flight. It
also holds the prefetch offer: to every pipe or none, taken only by a pipe that no demand
load or walker read wants, and never reading a data bank.
Reads and writes of one line by different clients (an instruction fetch of a line the data
cache writes back) are ordered by the bus interface unit and checked at the AXI port there.
Measured by ``make test-dcache``, bytes per cycle:

.. list-table::
   :header-rows: 1

   * - Phase
     - vision-host on
     - vision-host off
     - bringup-min on
     - bringup-min off
   * - Unbounded stream
     - 4.50
     - 4.51
     - 1.40
     - 1.39
   * - Windowed stream
     - 4.41 (511 prefetches, 509 useful)
     - 2.52
     - 1.15 (513, 511)
     - 0.54
   * - Store stream
     - 5.19
     - 4.92
     - 4.66
     - 4.72
   * - 512 stores that hit, cycles
     - 513
     - 513
     - 513
     - 513

The windowed stream without the prefetcher matches the architecture's 2.5 bytes per cycle for
32 loads in flight. With it the prefetcher takes every MSHR and the next page's stream starts
before the demand reaches it (the bench runs in M mode). Before the parked-prefetch slot and
the spawned stream's first line, the windowed stream ran at 3.95 (500, 484) at vision-host
and 1.11 (506, 494) at bringup-min: a freed MSHR waited for a load pipe that the loads woken
by the install held, and each new page's first line was a demand miss. The 512 stores that
hit are timed from a cache with no refill in flight (the bench waits for the MSHRs to drain
after the warming stores), as a refill installed during the burst takes the arrays from the
store port for two cycles.

On the core (``make perf``, vision-host, 100-cycle memory), bytes per cycle, with the
parked-prefetch slot and the spawned stream's first line and, in brackets, the README's last
run: ``perf_stream`` (one load per line) 4.110 (4.097), met; ``perf_stream_dense`` (every
doubleword) 4.142 (3.911), met; ``perf_stream2`` (two interleaved streams) 4.086 (3.978),
met; ``perf_memset`` 4.925 (4.925), met; ``perf_memcpy`` 3.233 (3.127) each way, met.
``perf_stream_dense`` issued 4,093 prefetches of which 4,085 were used (80 load misses refused
for want of an MSHR, 862 before), ``perf_stream2`` 3,973 and 4,010 (1,509 refused, 1,784
before). These are the figures of the whole ``make perf`` run before a spawned stream was
limited to its first ``Distance`` lines (above); with that limit the programs run one by one
on the same bench measured ``perf_stream`` 4.114, ``perf_stream_dense`` 4.142,
``perf_stream2`` 4.078, ``perf_memset`` 4.925, ``perf_memcpy`` 3.233, and ``perf_ldchain``
3.029 cycles a load again (3.037 without the limit: the spawned stream's one more line was
installed during the chain); the whole ``make perf`` was not run again.

Not built yet
-------------

* No stride detection; a stream crosses a page before a demand miss there only while accesses
  are untranslated.
* No prefetch for ownership: a store's line is fetched only when the committed store misses
  (the store queue sends no request when the address is known before commit).
* A prefetch hint (Zicbop) reaches the cache as a demand lookup only while loads and stores
  are untranslated (see the load-store unit).
* Device accesses, AMO, LR/SC and walker updates are served one at a time.
* Cache-block operations are served one at a time by the serial engine; ``cbo.zero`` writes
  one word a cycle (8 cycles a line).
* Svpbmt NC pages go to the bus as device transfers (AxCACHE 0000, single beats), not as
  normal non-cacheable bufferable transfers (AxCACHE 0011): the translation reports only
  whether an access is cacheable.
* ``wh_dcache_store`` keeps 655 lines that are neither comments nor blank (the serial engine
  with the cache-block operations), past the house size of about 600; the cache-block engine
  is not yet a module of its own. ``wh_dcache`` has 573 such lines.
