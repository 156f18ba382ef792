=========================
Whistler-CPU architecture
=========================

Whistler-CPU is an out-of-order RV64IMAC (Zicsr, Zifencei) application core with M, S and U
modes, Sv39 translation, a 128-entry reorder buffer, 32 KiB non-blocking L1 caches, a 128-bit
AXI4 master port and a macro-op scheduler after "Macro-op Scheduling and Execution" (Kim,
2004), chapters 6 and 8. This document is the specification of the frame: the pipeline, the
unit boundaries and the interfaces between them, the configurations, and the arithmetic behind
the cycle targets. Each unit's microarchitecture is in ``doc/units/``; the macro-op scheme is
in ``doc/macro-op.rst``; registers are in ``doc/registers.rst``.

Block diagram
=============

::

              +---------------------------- wh_core -----------------------------+
  boot_addr_i | wh_fetch (BTB, gshare, RAS, FTQ, IFU, aligner) <-- redirects     |
          --> |    |  ^ itlb                          (branch, decode, commit)   |
              |    v  |          +--------+                                      |
              | wh_icache <----- | wh_mmu | <------ dtlb0, dtlb1 (from wh_lsu)   |
              |    |             +--------+ ------- ptw ------+                  |
              |    v                                          |                  |
              | wh_decode (RVC, decode, MOP detect and table) |                  |
              |    v                                          |                  |
              | wh_rename (maps, free list, checkpoints,      |                  |
              |            pair dependence conversion)        |                  |
              |    |             |              |             v                  |
              |    v             v              v        wh_dcache               |
              | wh_sched       wh_rob <------ wh_lsu ---> (MSHRs, WBB,           |
              | (IQ, two-stage (commit, CSRs, (LQ, SQ)     stream                |
              |  wakeup and     traps, trace    ^          prefetch)             |
              |  select,        register)       |             |                  |
              |  payload RAM)                   |             v                  |
              |    v                            |   wh_dbg routers: the debug    |
              | wh_exec (PRF, ALU lanes with    |   region, I-cache, D-cache     |
              |  waiting stations, BRU, MUL,    |   and SBA clients              |
              |  DIV) --------------------------+             v                  |
              |                                    wh_biu (AXI4, async FIFOs) ---+--> AXI4
              |                                                                  |   (sys_clk_i)
              | wh_etrace: instruction trace ingress port (E-Trace) -------------+--> etrace_*
              | commit trace register (in wh_rob) -------------------------------+--> trace_*
              | wh_csr_time: platform time crossing (async FIFO) <---------------+--- time_i
              | wh_sync on each interrupt line (in the CSR file) <---------------+--- irq_*_i
              | wh_dbg: JTAG DTM or flat DMI; debug module (halt, resume,        |<-> jtag_*,
              |         abstract commands, program buffer, SBA) -----------------+--> dmi_*,
              |                                                                  |   ndmreset_o
              | wh_topdown: dispatch-slot accounting ---> events                 |
              | wh_hpm: mcycle, minstret, 8 hpmcounters <--- events of each unit |
              +------------------------------------------------------------------+

Every arrow is a SystemVerilog interface in ``rtl/interfaces/`` connected by name in
``rtl/top/wh_core.sv``; the top level itself has flat ports.

Pipeline (vision-host)
======================

The core clock is 400 MHz (2.5 ns). At the slow corner of ASAP7 a 32-bit add takes about
1.1 ns, so a stage holds one add-class operation plus its muxing, or one synchronous RAM access
plus a compare. The AXI port runs at 250 MHz. This stage map is the specification every unit's
pipeline is cut to; a unit's document gives its own stages within it.

.. list-table::
   :header-rows: 1
   :widths: 8 32 60

   * - Stage
     - Work
     - Timing budget and rule
   * - F0
     - fetch request: the block address (a redirect PC, or the FTQ entry at the fetch
       pointer), ITLB lookup, I-cache request with the physical address
     - every redirect target arrives from a flop of its source (execute, decode, commit) and
       the other candidates are registers, so no pointer arithmetic precedes the ITLB; a 4:1
       PC mux, the 32-entry fully associative ITLB compare, the physical-address mux; RAM
       address set-up
   * - F1
     - I-cache tag and data array read (synchronous RAMs), MOP pointer table read
       (``wh_mop_lookup_if`` request from the F1 block-address flop)
     - one RAM access
   * - F2
     - tag compare, way select, response to fetch; MOP pointers of the block captured
     - 40-bit compare and a 4:1 way mux
   * - F3
     - parcel alignment and RVC boundaries into the fetch buffer; each slot takes the pointer
       of its parcel
     - an 8-parcel shifter
   * - D1
     - RVC expansion, decode, MOP pointer check of the group (pointers registered with the
       block), decode redirect
     - expansion then decode of 4 slots in parallel
   * - RN1
     - map-table read, intra-group dependences, comparison of the group's sources with the
       destinations of the group in RN2
     - a 32:1 map read and a 4-deep priority on 5-bit register numbers
   * - RN2
     - pair formation (a tail attached to a pending head of the previous group included),
       free-list allocation, checkpoints and branch masks, dependence conversion; ROB, IQ
       and LSQ writes at the end of the cycle
     - a 4:1 mux of physical tags per source; counts of the group's resources
   * - W
     - wakeup: tags on the buses are compared with every entry's sources, ready bits set
     - 48 entries x 3 sources x 7 buses of 7-bit compares, an OR tree
   * - S
     - select: oldest ready entry per port in one pass over precomputed request vectors and
       age-matrix rows; grant registered
     - one 48-wide age-ordered priority per port; the branch kill is a mask AND, not a ROB
       compare
   * - RR
     - payload RAM read, register-file read, bypass from the write-back registers
     - a 48:1 payload mux then a 128:1 register mux
   * - EX
     - ALU, branch compare and target, AGU; EX bypass from the write-back registers
     - one 64-bit add (carry-select) and a result mux
   * - WB
     - result register, register-file write, completion to the ROB
     -
   * - CM
     - commit decision for up to 4 instructions, trap decision
     - in-order scan of 4 entries
   * - CM+1
     - commit broadcast, flush and commit redirect, all from flops
     - each consumer applies counts or masks in one or two levels

Branch prediction is decoupled from these stages and runs ahead of them into the fetch target
queue (FTQ: 64 entries at vision-host, 8 at bringup-min), one fetch block a cycle, in two
stages of its own: P0 selects the next prediction PC (a redirect, the previous block's
predicted target or its fall-through) and reads the BTB and the direction counters with it
(synchronous RAMs); P1 finds the first predicted-taken slot of the block and its target (the
return stack for a return), writes the block's prediction into the FTQ and feeds the next P0
PC in the same cycle. Fetch (F0) reads the FTQ entry at its fetch pointer; when it has caught
up with prediction it requests the P1 block's fall-through as a guess, which it keeps only if
P1 predicts no taken branch. A full FTQ holds the P0 PC.

A dependent single-cycle consumer issues two cycles after its producer (the wakeup/select loop
is two stages); a macro-op pair issues as one entry and executes its two instructions on
consecutive cycles, so a chain of pairs advances one instruction per cycle. Multiplies take 3
EX cycles; divides are iterative; loads take AGU + two data-cache cycles.

Timing rules that cross units
-----------------------------

Branch masks
  Every checkpointed branch (conditional branches, JALR, and a JAL that takes a checkpoint)
  owns a checkpoint number from its allocation in RN2 until it resolves. An operation's
  ``br_mask`` (``wh_pkg::br_mask_t``, ``BranchCkpts`` bits) holds the bit of every checkpoint
  owned by an older branch when the operation is renamed, the checkpoints of older slots of
  its own group included. The scheme is that of the Berkeley Out-of-Order Machine:

  1. Resolution. A checkpointed branch resolves once, in EX. In cycle C the execute unit
     collects the resolutions of its ports that are not killed in C. In C+1 it drives, from
     flops: ``br_kill`` with ``kill_mask``, the OR of the bits of the branches that
     mispredicted in C, and ``br_rob_id``/``br_ckpt`` of the oldest of them (the one whose
     mask holds the bit of no other mispredict of C); and ``resolve_mask``, the bits of the
     branches resolved as predicted in C that no mispredict of C kills.
  2. Application. Every flop that holds a ``br_mask`` (a queue entry, a pipeline register, a
     request of an MSHR or a walker that belongs to an operation) stores in every cycle C
     ``br_mask_resolve(mask, resolve_mask)`` and drops the operation when
     ``br_mask_killed(mask, kill_mask)``, with the broadcast of C, whether the value comes
     from its own entry or from another unit's output. Nothing written at the end of C holds
     a bit resolved or killed in C.
  3. Reuse. Rename frees a checkpoint at the end of the cycle whose ``resolve_mask`` or
     ``kill_mask`` holds its bit (the mispredicted branch's own checkpoint included, its map
     having been restored), together with the checkpoints of branches younger than
     ``br_rob_id``, and allocates it again no earlier than the next cycle.
  4. Without masks: the ROB (its tail returns to ``br_rob_id`` + 1), rename's map restore
     (``br_ckpt``), and ``flush_all`` (everything in flight).
  5. A unit spends at most one or two levels of logic on a kill: the AND of a mask with
     ``kill_mask`` and an OR of ``BranchCkpts`` bits. No unit compares ROB identifiers to
     decide a branch kill.

  Every operation younger than a mispredicted branch B was renamed after B's checkpoint was
  allocated and before B resolved, so it holds B's bit; no older operation does. The
  mispredict path is unchanged by the masks: resolution in C, kill and redirect in C+1.

Commit broadcast
  The commit decision of cycle C is broadcast in C+1 from flops: ``wh_commit_if``
  (retirements, frees, stores committed, FTQ release, the head), ``flush_all`` and the commit
  redirect with its target. A consumer applies commit information as counts or masks in one
  or two levels, not as ROB-identifier compares across its entries. The head that other
  units see is one cycle old, which only delays an operation that waits to be oldest.

Performance events
  The performance monitor takes every event from flops: a unit registers its event outputs,
  or the monitor registers them at its input before summing. Events that count killed or
  retired operations, and the prefetcher's training on loads, are taken one cycle after the
  kill or retirement. The data-cache prefetcher chooses its issue slot from registered state,
  not from the same cycle's load requests.

Arrays
  The cache data and tag arrays, the BTB, the direction counters and the MOP pointer table of
  both configurations are organized in shapes that the ASAP7 RAM wrappers
  (``rtl/common/asap7/``) map onto the platform's macros (one-port fakeram for one-port
  arrays, the 1R1W fakeregfile for two-port ones; ``doc/synthesis.rst`` lists each array,
  its shape and its macro). The scheduler payload is banked so that each bank stays under
  the flow's flop-array limit. The register file stays a flop array (no macro has its 11
  read and 6 write ports).

Mispredict to correct-path issue, with this stage map: resolution in EX (S+2); kill and
redirect in S+3, when F0 selects the correct PC; F1 S+4, F2 S+5, F3 S+6, D1 S+7, RN1 S+8, RN2
S+9; the first correct-path op with ready operands is selected in S+10: 8 cycles from
resolution to issue (target at most 14).

Unit boundaries and interfaces
==============================

.. list-table::
   :header-rows: 1
   :widths: 22 20 58

   * - Interface
     - Between
     - Signals, handshake, latency, flush
   * - ``wh_fetch_if``
     - fetch -> decode
     - up to FetchWidth ``fetch_slot_t`` (pc, raw bits, RVC, fetch fault, prediction, FTQ
       index); group valid/ready; dropped on any redirect
   * - ``wh_mop_lookup_if``
     - fetch -> decode
     - MOP pointer table read of a fetch block: request in F1 from a flop, pointers and hit
       in F2; invalidation by FENCE.I makes a response in flight miss
   * - ``wh_decode_if``
     - decode -> rename
     - up to DecodeWidth ``uop_t`` with pair marks; group valid/ready; dropped on a kill
   * - ``wh_redirect_if`` (x3)
     - execute, decode, ROB -> fetch
     - one-cycle pulse with the new PC and the FTQ entry to repair from; fetch requests the
       new PC in the same cycle; priority commit > branch > decode; the ROB also reads the
       branch unit's, for the direction of the killed branch in the commit trace
   * - ``wh_bp_update_if``
     - execute -> fetch
     - one resolved control transfer per cycle for predictor training
   * - ``wh_rob_alloc_if``
     - rename -> ROB
     - ``rob_alloc_t`` per instruction; ROB gives ``tail_id`` and ``ready`` (room for a group)
   * - ``wh_dispatch_if``
     - rename -> scheduler
     - ``iq_dispatch_t`` per entry (a pair is one); ``ready`` when a group's worth is free;
       attach of a pair's tail to an entry dispatched the cycle before with
       ``tail_pending``
   * - ``wh_lsq_alloc_if``
     - rename -> LSU
     - load/store allocation in program order; next indices and free counts
   * - ``wh_issue_if``
     - scheduler -> execute
     - per port the op in RR; pairs on the ALU ports with their tail; ``port_block``
   * - ``wh_wakeup_if`` (x3)
     - scheduler, execute, LSU -> scheduler, rename
     - tag buses: broadcast in X, consumer selectable in X+1, value readable in RR at X+2 or EX
       at X+3
   * - ``wh_agu_if``
     - execute -> LSU
     - memory ops of MEM0/MEM1 with base and data operands; ``port_block`` back
   * - ``wh_regwrite_if``
     - LSU -> execute
     - load results written to the register file and bypassed in that cycle
   * - ``wh_complete_if`` (x2)
     - execute, LSU -> ROB
     - ``complete_t`` per write-back port: done, exception, refetch
   * - ``wh_flush_if``
     - execute, ROB -> all
     - from flops: ``br_kill`` with ``kill_mask`` (operations whose ``br_mask`` shares a bit
       die; the ROB uses ``br_rob_id``, rename restores ``br_ckpt``), ``resolve_mask``
       (bits cleared from every mask) and ``flush_all``
   * - ``wh_commit_if``
     - ROB -> rename, LSU, fetch
     - from flops, one cycle after the commit decision: retiring instructions (frees, LSQ,
       FTQ) and the ROB head
   * - ``wh_csr_if``
     - execute -> CSR file
     - read in EX, write held until commit; ``illegal``
   * - ``wh_ctrl_if``
     - CSR file -> all
     - privilege, satp, SUM/MXR, grouping switch, FENCE.I and SFENCE.VMA pulses
   * - ``wh_hpm_if``
     - CSR file -> monitor
     - counter and selector reads and writes
   * - ``wh_perf_if`` (per unit)
     - unit -> monitor
     - per-cycle increments of the events the unit owns
   * - ``wh_trace_if``
     - ROB -> wh_core trace ports
     - per retirement group: PCs, instructions, itype, destination writes, store, trap
   * - ``wh_prf_read_if``
     - ROB -> execute
     - SFENCE.VMA's rs1 and rs2, read at the ROB head on the MDU's two read ports
   * - ``wh_store_info_if``
     - LSU -> ROB
     - the oldest uncommitted store, for the trace
   * - ``wh_icache_if``
     - fetch -> I-cache
     - request T, response T+2 on a hit; ``kill``
   * - ``wh_tlb_if`` (x3)
     - fetch, LSU -> MMU
     - combinational hit/translation/PMA/PMP at the privilege of that cycle; ``refill`` after
       a walk
   * - ``wh_dc_load_if`` (x3)
     - LSU pipes, page walkers -> D-cache
     - request T, response T+2: hit, miss with MSHR, or nack; refill notification
   * - ``wh_dc_store_if``
     - LSU -> D-cache
     - in-order port: committed stores (one a cycle, answered at acceptance), AMO, LR/SC,
       device accesses; committed stores pending
   * - ``wh_mem_if`` (x2)
     - caches -> BIU
     - AXI-like channels in the core clock domain with client tags
   * - ``wh_sys_if``
     - top ports -> ROB
     - interrupts, time, hart id, debug request; halted and WFI status
   * - ``wh_spec_wakeup_if``
     - LSU -> scheduler
     - per load pipe a speculative tag broadcast in S+2 and its cancel in S+4
   * - ``wh_pte_update_if``
     - MMU -> D-cache
     - atomic update of A/D bits in a PTE, answered with the PTE after it
   * - ``wh_dc_clean_if``
     - D-cache -> ROB
     - end of the FENCE.I write-back of dirty lines

Ages are compared through ``rob_id_t`` (ROB index with a wrap bit). An operation is killed by
``br_kill`` when it is strictly younger than the mispredicted branch, which every unit that
holds operations finds from their branch masks (see "Branch masks" above), and by
``flush_all`` always. A kill takes effect in the cycle it is raised in every unit.

Configurations
==============

The file list chooses the configuration: ``rtl/vision_host.f`` or ``rtl/bringup_min.f``
(which defines ``WH_CONFIG_BRINGUP_MIN``). Both are built from the same RTL, linted,
elaborated and tested.

.. list-table::
   :header-rows: 1

   * - Parameter
     - vision-host
     - bringup-min
   * - Fetch, decode, rename, commit width
     - 4
     - 2
   * - Physical registers
     - 128
     - 48
   * - ROB entries
     - 128
     - 24
   * - Issue-queue entries (a pair is one)
     - 48
     - 8
   * - Issue ports
     - 6
     - 6
   * - Load / store queue
     - 32 / 24
     - 4 / 4
   * - Branch checkpoints
     - 16
     - 4
   * - FTQ / BTB (ways) / direction counters / RAS
     - 64 / 512 (4) / 4096 / 16
     - 8 / 64 (2) / 512 / 8
   * - MOP pointer table (fetch blocks)
     - 512
     - 64
   * - L1 I-cache
     - 32 KiB, 4-way
     - 4 KiB, 2-way
   * - L1 D-cache
     - 32 KiB, 8-way, 8 MSHRs, 4 write-back entries
     - 4 KiB, 2-way, 2 MSHRs, 2 write-back entries
   * - L1 I/D TLB, L2 TLB (all page sizes), page-walk cache, page walkers, PMP entries
     - 32 / 32, 1024, 8, 2, 16
     - 8 / 8, 32, 8, 1, 8
   * - Line, fetch block
     - 64 B, 16 B
     - 64 B, 16 B
   * - Register-file ports
     - 11 reads (two each for ALU0, ALU1, BRU, MDU, MEM0; one for MEM1), 6 writes (ALU0,
       ALU1, BRU, MDU, two loads)
     - same
   * - Latencies
     - ALU 1, branch 1, MUL 3, DIV up to 66, load 3 (AGU + 2)
     - same

bringup-min's checkpoint, predictor and MOP-table sizes are not in the requirements; they are
scaled with the rest of the machine.

Reset and boot
==============

``rst_i`` is synchronous and active high in the core clock domain, ``sys_rst_i`` in the AXI
clock domain. After reset the hart is in M-mode with ``mstatus.MIE`` clear, translation off,
and fetches from ``boot_addr_i``. Every control register is reset; arrays are not, and their
valid bits are. The caches start empty; the MOP pointer table starts invalid.

Physical memory attributes
==========================

Set by ``wh_core``'s parameter ``MemMap``, a table of naturally aligned regions, each
cacheable (main memory) or device, executable or not, and the debug region's base (integration
guide, "Memory map"). The default of both shipped configurations:

* main memory 0x8000_0000, 2 GiB: cacheable, executable;
* device region 0x0, 2 GiB: uncached, non-speculative, one AXI transfer per access, not
  executable;
* the debug region 0x0, 4 KiB: served inside the IP, accessible in debug mode only;
* every other physical address raises an access fault.

AXI ID allocation
=================

The BIU owns 8 read and 8 write IDs and gives a free one to each request it sends, recording
which client and client tag it belongs to; responses on different IDs return in any order and
are routed back by that record. The I-cache uses client tags for its demand refill and its
next-line prefetch; the D-cache uses one tag per MSHR for refills, one per write-back entry for
write-backs, and one for the device access in progress.

Cycle targets: the arithmetic
=============================

Targets are the requirements' figures at vision-host with a 100-cycle testbench memory (100
core-clock cycles from the AR handshake to the first R beat, and B 20 core cycles after the
last W beat).

Dependent single-cycle adds
  Without grouping each add waits for its producer's broadcast: selected in S, broadcast in
  S+1, consumer selected in S+2: 0.5 instruction per cycle per chain. With grouping a pair
  issues as one entry, executes head then tail in S+2 and S+3, and its consumer is selected in
  S+2: two instructions every two cycles, 1.0 per chain less loop overhead. Target: 0.9 on,
  against 0.5 off.

Four interleaved dependent add chains (target: at least 0.7 per chain with grouping on)
  Four chains of single-cycle adds, interleaved one instruction from each in turn (``make
  perf``, perf_chains4); the one-chain figures above must hold beside it. As single operations
  each chain advances one add every two cycles (the wakeup/select loop): 0.5 per chain, two
  adds a cycle in all, which the two ALU lanes already carry. Beyond 0.5 a chain needs pairs,
  and a pair holds its ALU lane for two cycles (the tail reads its other operand on the lane's
  register-file ports), so two lanes carry at most two instructions a cycle as pairs. Port BRU
  executes single ALU operations and pairs when no branch requests (its request vector is
  chosen before its age pass, from registered steering), which lifts the ALU-class bandwidth
  to three ports, each a pair every two cycles: at most 0.75 per chain with every chain
  paired. A pair of one chain is two adds four instructions apart, so its tail falls in the
  next 4-wide group: decode marks such heads and their tails across decode groups, and rename
  dispatches the head with ``tail_pending`` and attaches the tail in the next cycle (rename
  page, "Pairs across rename groups"); a pending head pairs only when its tail's group reaches
  rename in that next cycle, so about half the candidate pairs form and the singles advance at
  0.5. Missed: 0.585 per chain after one warm-up pass of the loop (``make perf``,
  perf_chains4). Macro-op execution with two cascaded ALUs a lane (the macro-op document),
  which frees the lane's issue slot in the tail's cycle, is not built.

Histogram over L1-resident data (target: at most 5 cycles an element)
  ``bins[x[i]]++``: per element a byte load, the load of the bin, an increment and a store to
  the data-dependent bin address, with the loop's index update and branch (``make perf``,
  perf_histogram). Four memory operations an element on the two memory ports bound it at two
  cycles. If a store issued only with both operands ready, its address would wait for the
  bin's load and increment, every younger load of a bin would pass it with its address
  unknown, and equal neighbouring elements would be ordering violations (a refetch each) or,
  once the store sets learn the pair, serialize each element behind the previous store. With
  the address part issued as soon as the bin's address is known (see the scheduler's Store
  address and data issue), a younger load of the same bin finds the address and waits for
  the data (a forwarding stall of the load, add and store latency), and a load of another bin
  goes on. Target (the specification's): at most 5 cycles an element. Measured by ``make
  perf``: 2.725 cycles an element (no ordering violation, 1,568 loads held by store sets, 64
  forwarded); the same program measured 10.01 with ``make run`` on the tree before the split,
  where every bin load waited for the previous store's address (4,093 store-set waits).

L1-hit load to use (target 3 cycles)
  Load selected in S, RR S+1, AGU and D-cache request S+2, array read S+3, response S+4,
  data on the load write-back in S+5; a consumer executing in S+5 takes it from the bypass:
  three cycles from the load's address generation to the consumer's execution. That needs the
  consumer selected in S+3, i.e. a wakeup broadcast in S+2 before the hit is known:
  speculative wakeup assuming a hit, with squash and replay of the dependents on a miss, a bank
  conflict or a TLB miss (``wh_spec_wakeup_if``: the LSU broadcasts in S+2 and cancels in
  S+4 when the load does not produce its value). Without speculation the broadcast would wait
  for the response in S+4 and the figure would be 5 cycles.
  Measured by ``make perf`` with perf_ldchain_delta: the same pointer chase with 8 and with 16
  dependent loads per iteration, each run after an identical warm run, so that the loop
  overhead, the calls and the counter reads cancel in the difference: 3.00 cycles per load,
  with no scheduler replay and no bank conflict in the chain. perf_ldchain's 3.28 includes
  142 cycles of overhead over its 64 iterations, not broken down further (its warm pass runs
  another loop, so its measured loop's branch starts untrained).

Streaming loads that miss (target 4 bytes per cycle)
  A line costs about 100 + 4 cycles from request to last beat. Sustaining 4 B/cycle needs
  4 x 104 = 416 bytes, 6.5 lines, in flight. Eight MSHRs hold 512 bytes: 4.9 B/cycle at most.
  But demand loads cannot keep 7 lines in flight: each 8-byte load that misses holds a load
  queue entry (32) and a ROB entry (128) until its line returns, so 32 loads cover 256 bytes,
  4 lines, 2.5 B/cycle. The data cache therefore needs a prefetcher that allocates MSHRs ahead
  of the demand stream without holding load-queue entries: a next-line stream prefetcher on
  the D-cache that, after two misses to consecutive lines, requests the following lines up to
  the free MSHRs. The AXI side carries 16 B per 4 ns (10 B per core cycle), and the bridge
  FIFOs are sized for 8 outstanding lines.

Streaming loads of every shape (target 4 B/cycle: one load a line, every doubleword, two streams)
  A loop that loads every doubleword of a buffer not in the L1 keeps only 32 loads, 4 lines,
  in the load queue, and two interleaved streams split that window: demand misses alone give
  about 2.5 B/cycle in every shape. The stream prefetcher therefore tracks four streams at
  vision-host (two at bringup-min), each trained by two load misses to neighbouring lines of
  one 4 KiB page (a short table of recent misses finds the neighbour of an interleaved
  stream), and keeps each stream Distance lines ahead of its furthest demand access. A line
  returns about 100 + 16 + 4 cycles after its request (the memory, the bus interface's two
  clock crossings, four beats), and 4 B/cycle consumes a line every 16 cycles:
  Distance = ceil(120 / 16) = 8 lines, capped at the MSHRs (8 at vision-host, 2 at
  bringup-min). Degree: one prefetch request a cycle, the streams in turn, on a load pipe the
  load ports leave idle, while an MSHR is free (two within 64 cycles of a store miss or of a
  demand miss refused for want of an MSHR, so those keep one). At 120 cycles a round trip,
  8 lines in flight carry 4.3 B/cycle and 7 only 3.7, so the prefetcher may take every MSHR.
  A stream stops at its 4 KiB page (addresses are physical); when accesses are untranslated
  (M mode) the next physical page is the program's next page, and a stream that has requested
  its last line starts the next page's stream at once, so no page begins with a demand miss
  at full latency. Two streams together stay within the same 8 MSHRs, so the bound holds for
  every shape.

Stores that hit (target one a cycle)
  The store queue presents its oldest committed store; the data cache accepts one a cycle and
  answers in the acceptance cycle, so the queue frees an entry a cycle. Pipeline: A tag read,
  L compare and bank read (skipped for a full 8-byte store and for the word the previous store
  writes, whose merged value is forwarded), W bank write; two different words of one bank in
  L and W cost one cycle. Loads of a line an answered store has not written yet are refused.

Store stream that misses (target 4 bytes per cycle: every doubleword of 256 KiB not in the L1)
  A store miss merges its bytes into an MSHR and is answered at once, so later stores go on
  past it up to the MSHR limit. With write-allocate each line would be read (104 cycles) and
  later written back: 8 MSHRs give 4.9 B/cycle at most, like loads. A store-allocated MSHR
  holds its read back while the stores fill the line (write validate): eight 8-byte stores at
  one a cycle write the line whole in 8 cycles and no read is sent; the line is installed
  dirty (2 cycles) and the victim written back, one 64-byte burst per 16 cycles at 4 B/cycle
  against the write channel's 10 B per core cycle. The drain then bounds the stream:
  64 bytes per 8 + 2 + 2 cycles (stores, install, pipeline refill), about 5.3 B/cycle. A
  line the stores do not complete within 32 cycles, or that a load needs, is read.

Copy (target 3 bytes per cycle each way: memcpy of 64 KiB not in the L1)
  The loads are one stream as above (3 B/cycle needs about 5 lines in flight), the stores
  one store stream as above (no reads), sharing the two memory pipes and the MSHRs: per
  64 bytes 8 loads and 8 stores, 16 memory operations, within the two load pipes and the
  store port; the read side carries 3 B/cycle, the write side 3 B/cycle.

Page walks and refills are never held by draining stores: the install engine takes the arrays
between two stores, and a walker read waits only after SFENCE.VMA, until the stores committed
before it have drained.

Mispredict to correct-path issue (target: restart the cycle after resolution, 14 cycles to issue)
  Resolution in EX (S+2); br_kill and the redirect in S+3, when F0 selects the correct PC;
  F1 S+4, F2 S+5, F3 S+6, D1 S+7, RN1 S+8, RN2 S+9 (written into the queue at its end), W/S:
  the first correct-path op with ready operands is selected in S+10: 8 cycles from resolution
  to issue. The scheduler counts these cycles exactly (``EV_MISP_RECOVERY``, from the br_kill
  cycle up to the select of the first operation younger than the branch; see the scheduler's
  document), so the count over ``EV_BR_MISPREDICT`` is the mean. An interval that a later
  mispredict of an older branch closes counts less than the path, which is why the mean is
  below it; the longest single interval is not measured. Measured by ``make perf`` with
  perf_recovery (a loop branching on an LFSR bit, in the instruction cache): see the README;
  perf_mispred's estimate is the cycles each mispredict costs the loop, which includes
  refilling the window after the first issue.

Integer kernels (target geometric-mean IPC 1.5)
  Sort, CRC, linked-list walk and integer matrix multiply with L1-resident data, from the core's
  counters; depends on the load-to-use latency above and on prediction accuracy.

Measured figures are in the README with the make target that measured them; a target not met
is in its known-issues list.
