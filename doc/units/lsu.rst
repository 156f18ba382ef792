Load-store unit
===============

``wh_lsu`` (``rtl/lsu/``) holds the load queue and the store queue, runs the two memory pipes
of ports MEM0 and MEM1, forwards store data to loads, drains committed stores into the data
cache, and performs the operations that may run only at the ROB head (device loads, LR, AMO,
SC).

Interfaces
----------

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Port
     - Use
   * - ``alloc_i`` (``wh_lsq_alloc_if.lsu``)
     - rename allocates LQ/SQ entries in program order; the unit gives the tails and the free
       counts of this cycle; ``pc`` indexes the store-set predictor
   * - ``agu_i`` (``wh_agu_if.lsu``)
     - slot 0: loads, stores, AMO, LR, SC of MEM0; slot 1: loads of MEM1; operands from
       register read (S+1); for a store on slot 0, ``st_addr`` and ``st_data`` name the parts
       it carries (address from rs1, data from rs2; both for AMO, SC and a pair's store tail).
       ``port_block[p]`` stops select on the port while a replay or a head result waits for
       the pipe
   * - ``ldwb_o`` (N=2), ``wakeup_o`` (N=2)
     - load values to the register file in S+5; their tags one cycle before, in S+4
   * - ``spec_wakeup_o`` (``wh_spec_wakeup_if``, N=2)
     - to the scheduler only: per pipe, the tag of a load from the scheduler in S+2 (before
       the hit is known) and, in S+4, the cancel of that broadcast when the load does not
       produce its value then
   * - ``complete_o`` (N=3)
     - [0], [1]: loads and head results of pipe 0 / 1 with the register write; [2]: cacheable
       stores (and device stores, AMO, SC that fault in the pipe) in S+6, after their ordering
       check, and the ordering-violation reports (``refetch`` = 1, naming the load)
   * - ``commit_i``, ``flush_i``
     - retirement (loads free their entry, stores become committed), ``head_id``; kills
   * - ``dtlb0_o``, ``dtlb1_o``
     - translation in S+2, one per pipe
   * - ``dc_ld0_o``, ``dc_ld1_o``
     - data-cache load ports, request in S+2 (T), response in S+4 (T+2)
   * - ``dc_st_o``
     - the cache's in-order port: committed stores and cache-block operations, head
       operations; ``req_priv`` the privilege of the access
   * - ``store_info_o``
     - the oldest uncommitted store (address, data in the low bytes, size) for the trace
   * - ``ctrl_i``
     - ``priv``, ``menvcfg``, ``senvcfg`` for the cache-block operations' illegal-instruction
       check; ``ld_st_priv``, recorded with each store for AxPROT[0] (translation controls
       are the MMU's)
   * - ``perf_o``
     - ``EV_LOAD`` (loads completed), ``EV_STORE`` (stores executed), ``EV_STLF`` (loads
       forwarded from the store queue), ``EV_DTLB_MISS``, ``EV_REPLAY_MISS`` /
       ``EV_REPLAY_CONFLICT`` / ``EV_REPLAY_TLB`` (speculative wakeups withdrawn in R because
       the cache missed, the cache did not answer, or the DTLB missed in X), ``EV_ORDER_VIOLATION`` (violation
       reports sent), ``EV_STORESET_WAIT`` (loads held for their predicted store's address,
       each time one waits), ``EV_LQ_FULL`` / ``EV_SQ_FULL`` (cycles with no free entry),
       ``EV_STORE_DRAIN_STALL`` (cycles a committed store is presented to the cache's store
       port and not taken), ``EV_BUS_ERROR`` (accesses that complete with an access fault from
       the bus: failed refills, device and head accesses); ``EV_LSQ_FULL`` is counted by
       rename

Modules
-------

``wh_lsu`` (top, injection multiplexers, events), ``wh_lsu_pipe`` (one memory pipe, both
instances from one generate loop), ``wh_lsu_tlb_link`` and ``wh_lsu_dc_link`` (wires that
join each pipe's element of an interface array to the unit's DTLB and data-cache port of that
pipe), ``wh_lsu_trig`` (address and store-data triggers of an address stage),
``wh_lsu_ldtrig`` (load data triggers after write-back), ``wh_lsu_lq`` (load queue),
``wh_lsu_sq`` (store queue with the two search ports), ``wh_lsu_head`` (store-port
sequencing), ``wh_lsu_ssp`` (store-set predictor), ``wh_lsu_viol`` (ordering-violation search
and completion port 2), ``wh_lsu_ring`` (ring pointers of both queues: allocation, release,
occupancy, for any queue size), ``wh_lsu_pkg`` (records, states, byte-lane helpers, and the
one mapping of a firing trigger chain to its exception cause used by the three trigger
places). The head port reuses the data cache's ``wh_dcache_amo`` to show an AMO's
written value in the commit trace.

Sizes
-----

.. list-table::
   :header-rows: 1

   * - Structure
     - vision-host
     - bringup-min
   * - Load queue entries
     - 32
     - 4
   * - Store queue entries
     - 24
     - 4
   * - Memory pipes
     - 2
     - 2

   * - Store-set ID table (SSIT) entries
     - 1024
     - 64
   * - Last-fetched-store table (LFST) entries (store sets)
     - 32
     - 8
   * - Store-set clear period (cycles)
     - 1,048,576
     - 1,048,576

Both queues are flops: every entry is compared every cycle (kill masks, store-queue search,
wait conditions), as in the issue queue. Every entry of both queues also holds its branch mask
(see Kills). A load-queue entry holds the ROB identifier, the
operation (size, sign, destination), the virtual and physical address, the uncached bit, the
MSHR it waits for and the store it waits for. A store-queue entry holds the ROB identifier, the
operation, the virtual and physical address, the store data as the instruction's rs2 holds it
(shifted to its byte lanes in the 8-byte word where it is read: forwarding, drain, head
port) and the byte mask, and the flags: address known, data known, exception, committed,
performed (an AMO/SC done at the head), DTLB wait. The address and the data are written
separately (see Store address and data).

Pipeline
--------

For an operation selected in S (register read in S+1):

* S+2 (X): virtual address = rs1 + sign-extended immediate (one 64-bit add), DTLB lookup,
  alignment check, then page-fault and access-fault checks in that order; a cacheable load
  (not LR) sends its data-cache request (T = S+2), without waiting for this cycle's kill
  (see Kills); the load-queue entry (loads) or the
  store-queue entry (stores: address and mask for the address part, data for the data part)
  is written. A store's data part alone does nothing else: no DTLB lookup, no cache request,
  and it leaves the pipe here. A DTLB miss leaves the pipe here
  and its entry waits for the walker's ``refill``. A load that came from the scheduler (kind
  LK_LOAD: not a replay, not LR) with a destination broadcasts its tag on
  ``spec_wakeup_o.bus[p]``, and its base is taken from this cycle's ``ldwb_o`` of either
  pipe when the write-back's register is its rs1 (see below).
* S+3 (W): a store's address, mask and completion go to the ordering check (see
  Memory-ordering speculation); a cacheable store completes on ``complete_o[2]`` in S+6
  (address and data known, or its exception); a device store completes when it is performed
  at the head. A load searches the store queue (see below); the result is registered.
* S+4 (R): the load's outcome. A value (a hit, or a forwarded store) broadcasts
  ``wakeup_o[p]``; otherwise the load-queue entry moves to a wait state. When the load
  broadcast speculatively in S+2, ``spec_wakeup_o.cancel[p]`` is high unless it produces its
  value now.
* S+5 (WB): ``ldwb_o[p]`` with the aligned and sign- or zero-extended value, and
  ``complete_o[p]`` (with the exception of a faulting load).

Speculative wakeup. The non-speculative broadcast in S+4 gives a consumer selected in S+5
(load-to-use of 5 cycles). The speculative broadcast in S+2 lets the scheduler select a
consumer in S+3; it executes in S+5 with the value from the write-back bypass (3 cycles). The
broadcast uses the X-stage registers only (valid, kind, operation, destination), not the
DTLB, the cache or the kill compare: the consumers of a killed load are younger and are
killed with it. Two flops (one and two cycles after a broadcast) tell the R stage that its
load broadcast: the pipe is in order and X holds a scheduler operation only in the cycle after
its register read, so in S+4 R holds that load, or nothing when a DTLB miss (which leaves the
pipe in X) or a kill took it out. The cancel is then "broadcast two cycles ago and no value
now": a miss, a nack (bank conflict, MSHR full, line being evicted), a DTLB miss, a wait on an
older store (unknown address or partial overlap), a device load, a fault or a kill. The
cancelled load replays from its load-queue entry as before, and its non-speculative broadcast
on ``wakeup_o`` follows when it produces its value; a confirmed load also broadcasts on
``wakeup_o`` in S+4, which is what rename's busy table sees. The cancel is a few gates after
the data cache's registered response kind and the registered store-queue verdict.

Base bypass. A load woken speculatively (pointer chasing) is selected in S+3 and reads its
base in register read in S+4, a cycle before the producer's value exists. In its X stage
(S+5) the producer is in WB and takes the write-back value of ``ldwb_o`` as its base. The
register compare is made a cycle earlier, as the load enters X: its rs1 physical register
against the destination of each pipe's R stage, which is that pipe's write-back in the next
cycle. X registers one match bit per pipe, so the 2:1 multiplexer select is that bit and the
write-back's valid, and the only addition in front of the 64-bit adder is one multiplexer
level; the DTLB and cache request paths start from the adder. The bypass is correct at any
timing, since a write-back of the base register holds its newest value. Stores take no
speculative wakeup (their data and base come from register read and are not bypassed here).

Cache request. The data-cache request valid of X is one AND of the terms from the stage
registers and the address's low bits (a load, not LR, no refill error, aligned; a prefetch
hint only with translation off) with the DTLB answer (hit, no page fault, no access fault,
cacheable), which arrives last.

Store address and data
----------------------

A plain store issues its address part when its base is ready and its data part when its data
is ready (see the scheduler's section), each on MEM0 and pipe 0, or both together when both
are ready; AMO, SC and the store tail of a pair (sent by its ALU lane) bring both. The address
part writes the address, mask, exception and DTLB state of the entry and starts the ordering
check; the data part writes the data and its known flag; a DTLB replay of the store rewrites
the address only. The store completes on ``complete_o[2]`` when both are done: at the end of
its ordering check when its data is known then, or else in the first free cycle of the port
after its data arrives (the completion is owed, as after a violation report); a store whose
address faults completes with its exception likewise once its data is known (a store data
trigger comes before the fault; the fault is kept with the owed bit). A store with its address and without its data
holds overlapping younger loads (below), is never drained (it cannot commit before it
completes) and is not performed at the head (device stores, which also need their data).
Target (the specification's): a histogram kernel, ``bins[x[i]]++`` over L1-resident data, at
no more than 5 cycles an element, measured by ``make perf`` (perf_histogram): 2.725.

Triggers (the rules on the debug unit's page, "Trigger module: data match and the compare
rules"). ``wh_lsu_trig`` in the address stage compares the address with the address triggers
(a firing chain is the access's exception) and, for a store's data part, rs2 cut to the
store's size with the data triggers; the per-trigger match bits go into the store-queue
entry (address half and data half ORed, cleared at allocation). ``wh_lsu_sq`` evaluates the
chains of every entry (``trig_o``) and does not perform a firing AMO, SC or device store at
the head; ``wh_lsu_viol`` turns the store's completion into a breakpoint when its entry's
chains fire (``tval`` the store's address) and, for a store performed at the head, sends a
completion only then (owed until its data is known). Loads carry their address matches to
write-back, where ``wh_lsu_ldtrig`` compares the loaded value; while a load data trigger is
enabled the pipe's completion leaves one cycle after write-back with the compare's outcome.

Stores to a page with D clear
-----------------------------

The privileged specification requires the D update of a PTE to be exact (never made by a
store that does not commit) and observed by the hart's later accesses in program order
("Virtual Address Translation Process"; Svadu). The store's DTLB request says whether the
store will commit (``req_dirty_ok``); the MMU answers a store without it whose page has D
clear with ``resp_dirty_wait`` (see the MMU section). Then:

1. In X the store leaves the pipe as after a DTLB miss (its address half stays unknown, so
   no load forwards from it or waits on its address, and an AMO or SC is not performed at
   the head), its entry is marked as waiting for the head, and the operation record written
   into the entry carries ``dirty_ok``.
2. The entry is offered for replay when it is the oldest uncommitted store and its ROB
   identifier was the ROB head in the previous cycle (a registered compare). A memory access
   that has been the head for a cycle is not flushed any more except by its own exception
   (interrupts and halt requests wait for its retirement), so the store will commit. The
   replay's DTLB request carries ``req_dirty_ok``; the MMU walks and sets A and D. A DTLB
   miss then waits for ``refill`` as usual, the record keeping ``dirty_ok``.
3. The store's completion (from its ordering check on ``complete_o[2]``, owed or not; for an
   AMO, SC or device store from the head result in pipe 0) carries ``flush_after`` when the
   record has ``dirty_ok`` and the store did not fault. The ROB retires the store alone and
   flushes every younger instruction in the same cycle, restarting fetch after it; a
   store queue entry that commits in the cycle of a flush is kept. Every younger load that
   read the PTE before the update executes again and sees D set.

A store whose page already has D set, and every load, is unaffected. The cost is paid once
per clean page: the wait for the head, one walk and the refetch of the younger instructions.

Store-queue search
------------------

A store is older than a load when it is committed or its ROB identifier is older. Among the
older stores that overlap the load (same 8-byte word, intersecting masks) and the one older
store the store-set predictor names for the load while that store has no address yet, the
youngest is chosen (index order below the load's ``sq_idx`` first, then from the top of the
array, which is circular order):

* no such store: the cache data stands; older stores whose address is not known yet are
  passed (the load is speculative until they get their addresses, see below);
* the store is the predicted one and has no address: the load waits until that entry
  receives its address, is freed, or holds another store, then replays
  (``EV_STORESET_WAIT`` counts each such wait);
* the store is a plain store that covers every byte of the load and its data is known: the
  load takes the store's data (``EV_STLF``);
* the store is a plain store that covers every byte of the load and its data is not known
  yet (its address part issued before its data part): the load waits until that entry has
  its data, is freed, or holds another store, then replays and forwards (a forwarding stall,
  not an ordering violation: the load never took a value);
* otherwise (partial overlap, or an AMO/SC): the load waits until that store has left the
  queue (written to the cache), then replays.

Memory-ordering speculation
---------------------------

Loads run ahead of older stores whose address is not known, except where the store-set
predictor (Chrysos and Emer, "Memory Dependence Prediction using Store Sets", 1998) says
they depend on one. A load that read its data too early is found when the store's address
arrives and is re-executed from the ROB.

Predictor (``wh_lsu_ssp``). The store-set ID table (SSIT, ``SsitEntries`` entries, a valid
bit and a store-set ID of log2(``LfstEntries``) bits) is indexed by the instruction address
bits [log2(``SsitEntries``):1] of each load and store that rename allocates
(``alloc_i.pc``). It is one synchronous 1R1W RAM per rename slot (the copies are written
together), read in the allocation cycle A. In A+1, in slot order, a load with a valid ID
takes the last-fetched-store table (LFST) entry of its set, or the store of its set in an
earlier slot of the same group, as its predicted producer (store-queue index and ROB
identifier, kept per load-queue entry); a store with a valid ID becomes its set's
last-fetched store. The LFST entry is cleared when that store's address is written into the
store queue, and by kills that remove the store. A load names one store at most (the last
fetched of its set); stores are not ordered among themselves, as the store queue keeps
program order. The load's first search is in S+3 of its issue, at least four cycles after A,
so its prediction is in place (checked by an assertion).

Training: a violation between load L and store S gives both PCs one set: a new ID (a
rotating counter) when neither has one, the other's ID when one has one, and the smaller ID
when both have different ones. The two SSIT writes take two cycles; a violation found while
they are in progress does not train. Clearing: after reset and every 2^20 cycles the SSIT is walked and
every entry invalidated (one entry a cycle, ``SsitEntries`` cycles, training dropped
meanwhile) and the LFST is cleared, so stale dependences die out.

Violation search (``wh_lsu_viol``), for a store whose address is written into the
store queue in its X stage (cycle t = S+2; a store that missed the DTLB enters when its replay
passes X):

* t+1 (W): the store's physical address, mask, ROB identifier and exception are registered.
* t+2 (V1): every load-queue entry is compared: younger than the store, its data already
  obtained from the cache or from a store (a flag set by the pipe's R stage), the same 8-byte
  word and intersecting byte masks, and not forwarded from a store younger than this one
  (a load that forwarded from an older store than the real producer is a violation). That
  age compare of two ROB identifiers is exact only while both lie within one ROB size of
  each other; a committed store can wait in the store queue (behind a drain that misses)
  while more than a ROB's worth of instructions retire, so its identifier says nothing about
  its age. The pipe therefore records the forwarding flag only when the forwarding store had
  not committed at the search (the search returns the entry's committed bit): such a store
  was in the ROB with the load, as is every store this search compares it with. A value
  forwarded from a committed store is treated like a value from the cache, which is right,
  since a committed store is older than every store in flight. The LSU checker asserts that
  every load showing a forwarding store lies less than one ROB size after it. The
  match vector is registered. A load that searched the store queue in t or earlier did not
  see this store's address and has its flag set by t+2; a load that searched in t+1 or later
  saw it and has its flag set only from t+3, so it is not compared.
* t+3 (V2): the oldest matching entry, in ring order from the load-queue head, and its ROB
  identifier; entries killed meanwhile are dropped.
* t+4 (V3): completion port 2 carries either the store's own completion or, when a violation
  was found, the report for the load (``refetch = 1``); the ROB flushes from that load and
  re-executes it when it reaches the head (it accepts the report for an entry that already
  completed). The store's completion then waits (a per-entry "completion owed" bit) for the
  next cycle in which port 2 is free, so the store cannot complete before the report and the
  load cannot retire first. The violation trains the predictor and counts
  ``EV_ORDER_VIOLATION``. A store whose data is not known in V3 owes its completion the same
  way; an owed completion is sent only once the entry's data is known.

Store completion therefore moves from S+3 to S+6. Every exact, partial, containing or
different-size overlap within an 8-byte word is an intersection of byte masks (misaligned
accesses fault, so every access lies in one word). Device stores, AMO and SC are searched
the same way; they are performed at the ROB head, at least six cycles after their search.

Replays
-------

A load waits in its entry for: a DTLB walk (``refill``), its MSHR (``refill_valid`` naming it;
a refill in the response cycle itself is taken as already done), an older store, or a nack
(immediate retry). When the refill it waited for failed (``refill_err`` with the pulse, the
line not installed), the entry is marked and its replay does not ask the cache again: it
completes in R with a load access fault and the load's virtual address in ``tval``. A ready
entry is offered to the address stage of the pipe it first ran on, with its virtual address (so
it is translated again). The pipe takes it in a cycle when ``agu_i`` brings nothing; the unit
raises ``port_block[p]`` while an offer is pending, so the scheduler leaves the slot free
within a cycle. Pipe 0 gives priority to a head result, then to a store replay (DTLB miss),
then to a load replay. Among ready loads the oldest (in ring order from the load-queue head)
goes first, so a load that keeps being refused cannot hold back an older one.

Head operations and the store port
----------------------------------

``wh_lsu_head`` owns ``dc_st_o``:

* Drain: the oldest committed cacheable store or cache-block operation is sent (address,
  aligned data, mask, operation, the privilege the store executed with); its response frees
  the store-queue head. One store is in service at a
  time, so the drain rate follows the cache's store port (one per two cycles). A bus error on
  a committed store cannot be reported precisely: the data cache reports it to the
  bus-error record (``wh_bus_err_if``) and the store's answer frees the entry as usual.
* Device loads and LR (load queue) and device stores, AMO and SC (store queue) are performed
  when they are the ROB head and no committed store waits to drain (and none commits in that
  cycle), so that a bus error on them is a precise access fault. The
  response value goes back as a result operation through pipe 0 (address stage, then the
  pipe's wakeup, write and completion), LR/AMO/SC sign-extended from their size, the SC
  result placed in its lane. A store-queue entry performed this way is marked performed and
  freed at commit without a second write. A bus error gives an access fault on completion.
  For the commit trace, an AMO's entry then holds the value it wrote, and a failed SC shows
  no store (``store_info_o.valid`` low).
* Reservation: the port keeps a copy of the LR reservation's existence, set when an LR is
  performed and cleared by an SC and by every ``flush_all`` (a trap between LR and SC fails
  the SC, as in Spike). An SC without it fails in the unit, without reaching the cache.

* FENCE.I: on ``ctrl_i.fence_i`` the port asks the cache to write back every dirty line
  (``OP_FENCE_I``) once the stores committed before the FENCE.I have drained, so that
  instruction fetch reads what the program stored. Nothing withdraws that request.

Faults: misaligned accesses raise ``EXC_LOAD_MISALIGNED`` or ``EXC_STORE_MISALIGNED`` (AMO,
SC) with the address in ``tval``, as Spike does; nothing misaligned reaches the cache.

Cache-block operations
----------------------

The cache-block operations of Zicbom (``cbo.clean``, ``cbo.flush``, ``cbo.inval``) and Zicboz
(``cbo.zero``) work on the 64-byte block of the data cache that holds the address in rs1 (the
cache-block size the platform reports is 64; the bench runs Spike with its default CMO block
size, 64). They are store-class operations: rename gives them a store-queue entry, MEM0 and
pipe 0 execute their address part, the store queue carries them in program order with the
stores, and the drain performs them after they commit, in order with the committed stores
before and after them (the RISC-V CMO specification orders them like stores for FENCE).

Decode (``wh_instr_decode``): MISC-MEM with funct3 010 and rd = 0; imm[11:0] 0 is
``cbo.inval`` (``OP_CBO_INVAL``), 1 ``cbo.clean`` (``OP_CBO_CLEAN``), 2 ``cbo.flush``
(``OP_CBO_FLUSH``), 4 ``cbo.zero`` (``OP_CBO_ZERO``); any other immediate or rd is an illegal
instruction. Unit FU_ST, rs1 the only operand, immediate 0, size MEM_D.

Prefetch hints (Zicbop): ORI with rd = 0 and imm[4:0] = 1 (``prefetch.r``) or 3
(``prefetch.w``) decode as ``OP_PREFETCH``, a load-class operation (a load-queue entry, MEM0
or MEM1) without a destination, at rs1 + {imm[11:5], 00000}. In its X stage it asks the DTLB
only while loads and stores are untranslated (effective privilege M, or satp.MODE Bare): the
CMO specification forbids a prefetch to check or set A and D, and a DTLB miss would start a
walk that may set A. Where the access is permitted (no page or access fault) and cacheable,
the data-cache request is a load's: a hit does nothing, a miss allocates an MSHR (the line is
fetched) and trains the stream prefetcher like a demand miss. Whatever the outcome (hit,
miss, nack, fault, store-queue verdict, no request at all) the hint completes in its R stage
without an exception and without waiting; the load-queue entry is marked as having obtained
no value, so no ordering check reports it. No trigger matches it. ``prefetch.i`` (imm[4:0] =
0) stays the ORI to x0 it encodes: the instruction cache has its own next-line prefetch.
Translated code (S and U mode with paging) gets no prefetch from the hints.

Illegal instruction (X stage, from ``ctrl_i.priv`` and the envcfg registers on ``ctrl_i``; a
write of menvcfg or senvcfg holds the instructions after it at rename until it retires, and
the privilege changes only at a trap or xRET, so both are those of the instruction): below M,
``cbo.clean`` and ``cbo.flush`` need ``menvcfg.CBCFE``, ``cbo.zero`` ``menvcfg.CBZE``, and
``cbo.inval`` a ``menvcfg.CBIE`` other than 00; in U mode the same bits of ``senvcfg`` are
needed too. The operation then completes with ``EXC_ILLEGAL_INSTR`` (the ROB puts the encoding
in tval) and does nothing else: no translation, no fault of higher number. Without H there is
no virtual-instruction case.

Effective ``cbo.inval``: in M mode an invalidate; below M, with CBIE = 01 (flush) in menvcfg,
or in U mode in either menvcfg or senvcfg, it is performed as ``cbo.flush``; otherwise (11)
as an invalidate. The X stage rewrites the operation to ``OP_CBO_FLUSH`` in that case, so the
store queue and the cache see the operation to perform.

Address stage (X): the address is rs1 (no offset), never misaligned. Translation is requested
as a store for ``cbo.zero`` (write permission; D is set or its absence faults, as for a store)
and as a load for the other three (read permission, A only; a page that permits any access
permits them, since W without R is reserved). Every fault is reported as a store fault: a
page fault as ``EXC_STORE_PAGE_FAULT``, a PMP or physical-region fault as
``EXC_STORE_ACCESS``, with tval the value of rs1 (not rounded to the block; Spike reports the
block's base). A physical address outside main memory (the device region of the physical
memory attributes: no block there can be cached) takes ``EXC_STORE_ACCESS`` too, as Spike
does for the management operations. Through a page of Svpbmt type NC or IO in main memory
the operation works on the physical block (a line of it may be cached through a PMA
mapping); its store-queue entry is marked uncached, which tells the cache to make
``cbo.zero``'s zeros reach memory (it flushes the zeroed line). No load or store address
trigger matches a cache-block operation (the debug specification leaves it open). The
store-queue entry is written with the physical address, mask 8'hFF, its data known (there is
no data part) and the completion follows the ordering check like a store's; it is never a
head operation, whatever its memory type, and the commit trace shows no store for it
(``store_info_o``).

Ordering within the unit: a CBO entry matches every access to its 64-byte line, not only its
8-byte word:

* store-queue search: a load younger than a CBO entry to its line treats it as a partial
  overlap (``SQV_DRAIN``): the load waits until the CBO has been performed and left the
  queue, then replays and reads the cache (after ``cbo.zero`` zeros, after ``cbo.inval`` the
  memory value, as the CMO specification's preserved program order requires for
  invalidate, clean and flush followed by an overlapping load);
* ordering check: when a CBO's address is written, every younger load of its line that
  already obtained its data is a violation (reported from the load, as for a store);
* younger stores to the line are drained after it (the queue is in order), so a store after
  ``cbo.zero`` or ``cbo.inval`` writes over the result.

Drain: a committed CBO at the store-queue head is presented to the store port with its
operation (``req_op`` = ``OP_CBO_*``, ``req_uncached`` set through an NC or IO page, the
line's physical address). The
cache answers it once performed (``resp_valid``, several cycles later, see the data-cache
section): the entry is freed then, and the next committed store is presented only after the
answer. A bus error on the write-back of a clean or flush cannot be precise and goes to the
bus-error record, like any write-back error.

Kills
-----

Branch kills use branch masks (architecture document, "Timing rules that cross units",
"Branch masks"); no ROB-identifier compare decides one. Every load- and store-queue entry takes
its branch mask from ``alloc_i.br_mask`` at allocation. Every register that holds an
operation keeps its mask: the four stages of each pipe (the mask travels in ``lsu_op_t``, the
write-back stage in a register of its own), the delayed completion of the load data-trigger
stage, the two stages and the completion register of the ordering check (the store's mask,
or for a violation report the reported load's), the A+1 stage of the store-set predictor and
every LFST entry. In every cycle each of them stores its mask with ``resolve_mask`` cleared,
whether the value comes from its own register or from another stage, queue or unit (an
allocation, an issue on ``agu_i`` and a replay taken in that cycle included), and drops the
operation when the mask shares a bit with ``kill_mask``: one AND and an OR of ``BranchCkpts``
bits after the registered broadcast. ``kill_mask`` is zero without ``br_kill``, so the
unit does not look at ``br_kill`` or ``br_rob_id`` for the kill itself; ``br_kill`` and
``flush_all`` only block allocation in their cycle. A replay from a queue carries the entry's
mask into the pipe. A committed store holds no bit (every older branch has resolved), so a
branch kill never reaches it. An operation performed at the ROB head has no older branch in
flight: the head interfaces give it an empty mask, and the result it injects into pipe 0 is
dropped by ``flush_all`` only.

An operation arriving from register read on ``agu_i`` takes its mask from its own queue
entry (a store-class operation from its store-queue entry, a load from its load-queue entry:
a 32:1 or 24:1 select by the micro-op's queue index), not from the micro-op, so the unit does
not depend on how the scheduler keeps the micro-op's copy. The entry is the operation's own
in that cycle: an operation on ``agu_i`` has not been killed before it, and its entry is
freed no earlier than the end of the cycle that kills it. The mask that ``alloc_i`` brings
must be current up to the previous cycle's broadcast, as the rule requires of rename: a bit
cleared by an earlier resolution that arrives uncleared is taken as the bit of whichever
branch owns that checkpoint now. The unit bench gives the micro-op a random mask in a quarter
of the issues.

A kill takes effect in the cycle it arrives: each pipe stage drops the operations it names
(every operation on ``flush_all``), including the operation arriving on ``agu_i`` in that
cycle. The killed load- and store-queue entries are freed and the tails move back (the new
tail is the head plus the surviving count); ``flush_all`` frees every load-queue entry and
every uncommitted store-queue entry (an entry whose commit arrives in that cycle stays);
committed stores still drain. A head request not yet accepted by the cache is withdrawn by
``flush_all``; a response after it is dropped. Allocation in a kill cycle is ignored.

What does not wait for the kill. The kill compare is one AND-OR after the registered
broadcast, but in the address stage it would stand in front of the 64-bit adder (through the
base bypass), the DTLB and PMP check and the data cache's bank choice and tag-array pins, a
path that did not fit the clock. So three things in X ignore this cycle's kill:

* the base bypass takes the write-back registers without their kill (a killed load's value
  reaches only operations younger than it, which the same kill drops);
* the data-cache request (valid, address, and so the pipe and bank choice and the
  bank-conflict refusal of the other pipe) is sent for a load killed in X;
* its cancel follows in W: ``kill`` of ``dc_ld0_o`` / ``dc_ld1_o`` is a register set when the
  request's load was killed in its cycle, and the cache then makes no lookup outcome for it
  (no bank read, no MSHR, no prefetcher training, no ``EV_BANK_CONFLICT``) and sends no
  answer. The load's queue entry is freed in X as before, and it writes no result and wakes
  no one.

A load killed in W or R has an empty stage when the cache's answer arrives, so the pipe
drops the answer itself (the cache may have allocated an MSHR for it; the line is then
filled like a prefetch). The DTLB request valid still carries the kill (it starts walks
only; the DTLB answer and PMP check depend on the address alone). The speculative wakeup and
its cancel in R are unchanged (load-to-use 3 cycles).

Commit
------

``commit_i`` arrives from flops of the ROB (architecture document, "Commit broadcast"): the
retirements decided in the previous cycle, and ``head_id``, the oldest instruction at the end
of that cycle. The unit applies it as counts: the load queue frees as many entries from its
head as loads retire, and the store queue's commit pointer advances by the number of stores
retired (up to ``CommitWidth`` in a cycle), marking those entries committed. Nothing compares
the head identifier across the entries. The operations performed only when oldest (device
loads and LR from the load-queue head; AMO, SC and device stores at the store-queue commit
pointer; the store replay after a D-bit wait) compare one registered identifier with
``head_id``: each queue keeps the ROB identifier of the entry at that pointer in a register
(``hd_rob_q``, ``cmt_rob_q``), loaded from the entry the next pointer names (from its
allocation when it is allocated in that cycle), so the head match is an 8-bit equality of two
flops. The store port counts no committed store as drained in a cycle whose broadcast
commits one, so a head operation or a FENCE.I clean behind a store that commits in that cycle
waits for it.

Hazards and limits
------------------

* A head operation that the cache has accepted is performed even if ``flush_all`` follows
  (an interrupt must not be taken on an instruction whose store-port access has started).
* FENCE.I: the clean starts with the ``fence_i`` pulse and takes a walk of the sets plus
  the write-backs. The ROB holds the FENCE.I at the head until the data cache reports the end
  of the clean on ``wh_dc_clean_if`` and only then retires it and restarts fetch (see the ROB
  and data-cache sections); the second ``fence_i`` pulse at retirement starts a second,
  redundant clean.
* Store-class consumers (stores, AMO, LR, SC) are not woken speculatively (see Pipeline).
* The store port drains one committed store per two cycles (the cache's read-modify-write
  rate); a store burst longer than the store queue stalls rename.
* Page walks read page tables through the data cache and never see the store queue; the
  cache holds walker reads while the store port has work, which covers committed stores
  (see the data-cache section), but a walk that starts before a page-table store commits
  reads the old entry, as the privileged specification allows before SFENCE.VMA.
* Zicbop: ``prefetch.r`` and ``prefetch.w`` prefetch only while translation is off; with
  paging they are dropped (a DTLB lookup that cannot start a walk is not built).
  ``prefetch.i`` is a no-op.
* Privilege of committed stores on AXI: the store-queue entry records the effective
  privilege of the store when it executes (``ctrl_i.ld_st_priv`` M or S) and the drain sends
  it as ``req_priv`` on ``dc_st_o``, so a store that drains after a return to U mode keeps
  AxPROT[0] of the mode it executed in.


Verification
------------

``dv/unit/lsu/`` (``make test-lsu``, both configurations): the bench plays rename, the
scheduler and the ROB around the unit with a model of the DTLB and the data cache
(random misses, nacks, refills, failed refills, store-port back-pressure, bus errors, page
faults). It issues
random memory instructions in random order and checks at commit every load, AMO, LR and SC
value against the architectural memory, the timing of wakeup, register write and
completion, the store information, the order and content of every store sent to the cache,
faults (misaligned, page, access), and after draining that the cache model's memory equals
the architectural memory. It exercises forwarding, partial-overlap and unknown-address waits,
device accesses at the head, branch kills and traps, SC after a trap, FENCE.I cleans after
the older stores, and a reset half way through the traffic; it starts from random initial
state with the bound checker on. A plain store issues its address and data parts together,
or apart in either order (the run fails unless parts issued alone); a load value forwarded
from a store whose data part came late is checked at commit like any other. Loads pass
older stores of unknown address, so ordering
violations occur; the bench takes each refetch report as the ROB does (a flush from the load
at the head, the load not retired), and a missed violation shows as a wrong value at commit.
Instruction addresses come from small pools, so store sets form and hold loads; the run
requires violations (reported as often as ``EV_ORDER_VIOLATION`` counts), store-set waits and
failed refills to occur. Cache-block operations are about 4% of the memory instructions (any
byte of the bench's lines, a few in a page that faults and in device regions), and at each
trap the bench may change the privilege (M, S, U) and the CBIE, CBCFE and CBZE fields of
menvcfg and senvcfg: it expects, from the CMO specification's rules, the illegal-instruction
exception, the store page fault, the store access fault of a non-cacheable address, or no
exception; for each one that commits, the operation the cache receives in order with the
stores (``cbo.inval`` as ``OP_CBO_FLUSH`` where CBIE = 01 applies), and the privilege of every
drained store and operation. A ``cbo.zero`` zeroes the architectural memory at commit, so a
younger load of its line that read the old value is a failure at commit. The run requires
each operation, an illegal one and an invalidate performed as a flush. Seeds are fixed
(``-GSeed`` selects another).

Branch masks and commit in the same bench: every branch takes a checkpoint at allocation (a
group waits while none is free), and every instruction carries the bits of the older
unresolved branches. Branches resolve at random; the resolutions of a cycle are broadcast in
that cycle as ``resolve_mask`` (the correct ones older than the oldest mispredict) and
``kill_mask`` with ``br_kill`` (every mispredict), and a freed checkpoint is allocated again
from the next cycle. Allocation and issue in the cycle of a broadcast still present the bits
it resolves, as rename and the scheduler do. The bench compares every load- and store-queue
entry's mask with its own every cycle, issues killed instructions on ``agu_i`` in the cycle of
their kill, and requires loads killed at entry and in each of the X, W, R and WB stages, an
allocation and a queue entry holding a bit being resolved, and cycles that retire several
stores (the trace port is then not compared, as the ROB retires one store a cycle). The
commit broadcast carries the head after the retirements it announces. The bound checker
asserts that ``kill_mask`` is empty without ``br_kill`` and disjoint from ``resolve_mask``,
that an operation at the ROB head and a committed store hold no branch bit, and that each
queue's registered head identifier is that of its entry, and that a data-cache request whose
load is killed in its cycle is cancelled (``kill``) in the next one, and only such a request. A planted fault (the address stage
keeping a resolved bit of an operation from ``agu_i``) fails the bench (a load killed by a
reused checkpoint never completes).

``make test-lsu-order`` (both configurations) is a directed bench of the ordering machinery
with the cache model in hit-only mode and a clear period of 2^13 cycles: for an exact, a
partial, a containing and a contained overlap and two pairs of different sizes, a load that
issued before its older store's address was known is reported (refetch before the store's
completion, one ``EV_ORDER_VIOLATION``); disjoint bytes of one word and another word are not;
a load that forwarded from an older store than its real producer is reported; a static pair
that violated once is then predicted (``EV_STORESET_WAIT``, no report, the load forwards the
store's data), also for a store to another address; after the clear period the pair speculates
and violates again, and is learned again. Store address and data apart: with the address part
issued, a younger load of the same doubleword waits (no report, no ``EV_ORDER_VIOLATION``),
the store does not complete, and once the data part issues the store completes and the load
forwards its data (one ``EV_STLF``); the same with the data part first. The checker asserts
that no store completes without an exception before its data is in the queue.

``make test-lsu-ssp`` (both configurations) runs the store-set predictor against an
independent model. A checkpointed branch stands before every allocation group, the last three
(one fewer than the checkpoints at bringup-min) unresolved: each allocated instruction carries
their bits, the oldest is resolved in the cycle the next group is allocated (so that group's
masks still hold the bit), and a branch kill is the misprediction of one of them, which the
model applies as a kill of everything younger than the branch. The run requires branch kills
and resolutions.
