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
       counts of this cycle
   * - ``agu_i`` (``wh_agu_if.lsu``)
     - slot 0: loads, stores, AMO, LR, SC of MEM0; slot 1: loads of MEM1; operands from
       register read (S+1). ``port_block[p]`` stops select on the port while a replay or a
       head result waits for the pipe
   * - ``ldwb_o`` (N=2), ``wakeup_o`` (N=2)
     - load values to the register file in S+5; their tags one cycle before, in S+4
   * - ``spec_wakeup_o`` (``wh_spec_wakeup_if``, N=2)
     - to the scheduler only: per pipe, the tag of a load from the scheduler in S+2 (before
       the hit is known) and, in S+4, the cancel of that broadcast when the load does not
       produce its value then
   * - ``complete_o`` (N=3)
     - [0], [1]: loads and head results of pipe 0 / 1 with the register write; [2]: cacheable
       stores (and device stores, AMO, SC that fault in the pipe) in S+3
   * - ``commit_i``, ``flush_i``
     - retirement (loads free their entry, stores become committed), ``head_id``; kills
   * - ``dtlb0_o``, ``dtlb1_o``
     - translation in S+2, one per pipe
   * - ``dc_ld0_o``, ``dc_ld1_o``
     - data-cache load ports, request in S+2 (T), response in S+4 (T+2)
   * - ``dc_st_o``
     - the cache's in-order port: committed stores, head operations
   * - ``store_info_o``
     - the oldest uncommitted store (address, data in the low bytes, size) for the trace
   * - ``ctrl_i``
     - not used yet (translation controls are the MMU's)
   * - ``perf_o``
     - ``EV_LOAD`` (loads completed), ``EV_STORE`` (stores executed), ``EV_STLF`` (loads
       forwarded from the store queue), ``EV_DTLB_MISS``; ``EV_LSQ_FULL`` is counted by
       rename; ``EV_ORDER_VIOLATION`` is not driven (no speculation past unknown stores)

Modules
-------

``wh_lsu`` (top, injection multiplexers, events), ``wh_lsu_pipe`` (one memory pipe, two
instances), ``wh_lsu_lq`` (load queue), ``wh_lsu_sq`` (store queue with the two search ports),
``wh_lsu_head`` (store-port sequencing), ``wh_lsu_ring`` (ring pointers of both queues:
allocation, release, occupancy, for any queue size), ``wh_lsu_pkg`` (records, states,
byte-lane helpers). The head port reuses the data cache's ``wh_dcache_amo`` to show an AMO's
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

Both queues are flops: every entry is compared every cycle (kill ages, store-queue search,
wait conditions), as in the issue queue. A load-queue entry holds the ROB identifier, the
operation (size, sign, destination), the virtual and physical address, the uncached bit, the
MSHR it waits for and the store it waits for. A store-queue entry holds the ROB identifier, the
operation, the virtual and physical address, the store data aligned to its 8-byte word and the
byte mask, and the flags: address known, exception, committed, performed (an AMO/SC done at
the head), DTLB wait.

Pipeline
--------

For an operation selected in S (register read in S+1):

* S+2 (X): virtual address = rs1 + sign-extended immediate (one 64-bit add), DTLB lookup,
  alignment check, then page-fault and access-fault checks in that order; a cacheable load
  (not LR) sends its data-cache request (T = S+2); the load-queue entry (loads) or the
  store-queue entry (stores: address, data, mask) is written. A DTLB miss leaves the pipe here
  and its entry waits for the walker's ``refill``. A load that came from the scheduler (kind
  LK_LOAD: not a replay, not LR) with a destination broadcasts its tag on
  ``spec_wakeup_o.bus[p]``, and its base is taken from this cycle's ``ldwb_o`` of either
  pipe when the write-back's register is its rs1 (see below).
* S+3 (W): a cacheable store completes on ``complete_o[2]`` (address and data known, or its
  exception); a device store completes when it is performed at the head.
  A load searches the store queue (see below); the result is registered.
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
(S+5) the producer is in WB, so X compares its rs1 physical register (registered with the
operation) with the two ``ldwb_o`` registers and takes the write-back value as the base on a
match. Both sides of the compare are registers, so the 2:1 multiplexer select is settled
early and the only addition in front of the 64-bit adder is one multiplexer level (a few tens
of picoseconds against the 1.1 ns add); the DTLB and cache request paths start from the adder
as before. The bypass is correct at any timing, since a write-back of the base register holds
its newest value. Stores take no speculative wakeup (their data and base come from register
read and are not bypassed here).

Store-queue search
------------------

A store is older than a load when it is committed or its ROB identifier is older. Among the
older stores that have no address yet or whose bytes overlap the load (same 8-byte word,
intersecting masks), the youngest is chosen (index order below the load's ``sq_idx`` first,
then from the top of the array, which is circular order):

* no such store: the cache data stands;
* the store has no address: the load waits until that entry receives its address, is freed,
  or holds another store, then replays;
* the store is a plain store that covers every byte of the load: the load takes the store's
  data (``EV_STLF``);
* otherwise (partial overlap, or an AMO/SC): the load waits until that store has left the
  queue (written to the cache), then replays.

An older store whose address becomes known in the load's search cycle is seen as unknown, so
the order is always safe.

Replays
-------

A load waits in its entry for: a DTLB walk (``refill``), its MSHR (``refill_valid`` naming it;
a refill in the response cycle itself is taken as already done), an older store, or a nack
(immediate retry). A ready entry is offered to the address stage of the pipe it first ran on,
with its virtual address (so it is translated again). The pipe takes it in a cycle when
``agu_i`` brings nothing; the unit raises ``port_block[p]`` while an offer is pending, so the
scheduler leaves the slot free within a cycle. Pipe 0 gives priority to a head result, then
to a store replay (DTLB miss), then to a load replay. Among ready loads the oldest (in ring
order from the load-queue head) goes first, so a load that keeps being refused cannot hold
back an older one.

Head operations and the store port
----------------------------------

``wh_lsu_head`` owns ``dc_st_o``:

* Drain: the oldest committed cacheable store is sent (address, aligned data, mask); its
  response frees the store-queue head. One store is in service at a
  time, so the drain rate follows the cache's store port (one per two cycles). A bus error on
  a committed store cannot be reported precisely and is dropped.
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

Kills
-----

A kill takes effect in the cycle it arrives: each pipe stage drops an operation younger than
``br_rob_id`` (every operation on ``flush_all``), including the operation arriving on
``agu_i`` in that cycle. ``br_kill`` frees the younger load- and store-queue entries and the
tails move back (the new tail is the head plus the surviving count); ``flush_all`` frees every
load-queue entry and every uncommitted store-queue entry; committed stores still drain. A head
request not yet accepted by the cache is withdrawn by ``flush_all``; a response after it is
dropped. Allocation in a kill cycle is ignored.

Hazards and limits
------------------

* A head operation that the cache has accepted is performed even if ``flush_all`` follows
  (an interrupt must not be taken on an instruction whose store-port access has started).
* FENCE.I: the clean starts with the ``fence_i`` pulse and takes a walk of the sets plus
  the write-backs. The ROB holds the FENCE.I at the head until the data cache reports the end
  of the clean on ``wh_dc_clean_if`` and only then retires it and restarts fetch (see the ROB
  and data-cache sections); the second ``fence_i`` pulse at retirement starts a second,
  redundant clean.
* The ordering machinery (speculative loads past unknown store addresses, violation
  detection, the store-set predictor) is not built: loads wait instead, and
  ``EV_ORDER_VIOLATION`` stays zero.
* Store-class consumers (stores, AMO, LR, SC) are not woken speculatively (see Pipeline).
* The store port drains one committed store per two cycles (the cache's read-modify-write
  rate); a store burst longer than the store queue stalls rename.
* Page walks read page tables through the data cache and never see the store queue; the
  cache holds walker reads while the store port has work, which covers committed stores
  (see the data-cache section), but a walk that starts before a page-table store commits
  reads the old entry, as the privileged specification allows before SFENCE.VMA.


Verification
------------

``dv/unit/lsu/`` (``make test-lsu``, both configurations): the bench plays rename, the
scheduler and the ROB around the unit with a model of the DTLB and the data cache
(random misses, nacks, refills, store-port back-pressure, bus errors, page faults). It issues
random memory instructions in random order and checks at commit every load, AMO, LR and SC
value against the architectural memory, the timing of wakeup, register write and
completion, the store information, the order and content of every store sent to the cache,
faults (misaligned, page, access), and after draining that the cache model's memory equals
the architectural memory. It exercises forwarding, partial-overlap and unknown-address waits,
device accesses at the head, branch kills and traps, SC after a trap, FENCE.I cleans after
the older stores, and a reset half way through the traffic; it starts from random initial
state with the bound checker on. Seeds are fixed (``-GSeed`` selects another).
