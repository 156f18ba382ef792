Scheduler (wh_sched)
====================

Function
--------

The scheduler holds renamed operations until their sources are ready and issues them to the
six issue ports: 0 ALU0, 1 ALU1, 2 BRU, 3 MDU, 4 MEM0, 5 MEM1. It is one unified issue queue
of ``IqEntries`` entries in which a macro-op pair (a head and its dependent tail, "Macro-op
Scheduling and Execution", chapter 6) occupies a single entry with one destination tag. The
wakeup/select loop is two pipeline stages: a tag broadcast in cycle X readies its consumers at
the end of X, and they may be selected in X+1. The scheduler broadcasts the tags of its own
fixed-latency operations; the divider, the CSR port and the load pipes broadcast theirs.

Interfaces
----------

=================  ==============  ===========================================================
Port               Interface       Use
=================  ==============  ===========================================================
``dispatch_i``     wh_dispatch_if  up to DecodeWidth entries a cycle from rename
``issue_o``        wh_issue_if     per port, the operation in its register-read stage
``wakeup_o``       wh_wakeup_if    N=4: tags of ALU0, ALU1, BRU and multiplier operations
``exec_wakeup_i``  wh_wakeup_if    N=1: divider and CSR results
``lsu_wakeup_i``   wh_wakeup_if    N=2: load pipes
``flush_i``        wh_flush_if     br_kill with br_rob_id, flush_all
``perf_o``         wh_perf_if      EV_ISSUED, EV_IQ_FULL, EV_SCHED_REPLAY
=================  ==============  ===========================================================

Structures and sizes
--------------------

=============================  ===================  ==================
Structure                      vision-host          bringup-min
=============================  ===================  ==================
Issue-queue entries            48                   8
Sources per entry              3                    3
Wakeup buses compared          7                    7
Age matrix (pair flops)        48 x 47 / 2 = 1128   8 x 7 / 2 = 28
Payload (head and tail)        48 x 2 exec_uop_t    8 x 2 exec_uop_t
Dispatch write ports           4                    2
=============================  ===================  ==================

Each entry holds: a valid bit; three sources, each a wake tag and a ready bit (an unused
source is ready at dispatch); the destination tag and its broadcast class (none, latency 1,
latency 3); the port class; the head's ROB identifier (for kills); flags for a pair, a pair
whose tail is a store, and a divide. The payload of the entry (the head's and the tail's
``exec_uop_t``) sits in the payload storage at the same index.

The payload storage has DecodeWidth write ports and eight read ports (six heads, two tails).
The 1R1W RAM wrapper does not provide this: DecodeWidth banks times eight read copies of
``wh_ram_2p`` would hold about four times the bits of the flop array, so the payload is an
array of enabled flops (no reset) with one-hot AND-OR read multiplexers. This is the one
table of the unit over 4,096 bits outside the RAM wrappers (22,464 bits at vision-host).

Port classes come from the head's functional unit: FU_ALU and every pair go to ALU0/ALU1,
FU_BRU to BRU, FU_MUL, FU_DIV and FU_CSR to MDU, FU_LD to MEM0 or MEM1, FU_ST to MEM0. FU_SYS
operations do not enter the issue queue (the ROB completes them); the checker asserts it.
Broadcast class: a pair, FU_ALU and FU_BRU with a destination broadcast at select + 1, FU_MUL
at select + 3; FU_DIV, FU_CSR, FU_LD and FU_ST do not broadcast here.

Pipeline and timing
-------------------

For an operation selected in cycle S:

* Wakeup stage (cycle X): the tags on the seven buses (``wakeup_o`` itself, ``exec_wakeup_i``,
  ``lsu_wakeup_i``) are compared with every entry's three source tags; the ready bits are
  registered at the end of X. Entries being dispatched in X are compared too, so a tag
  broadcast in the dispatch cycle readies them even if rename's busy table did not include it.
* Select stage (cycle S): an entry requests when it is valid, all three ready bits are set and
  it is not killed this cycle. Per port the oldest requesting entry is chosen with the age
  matrix. ALU0 and ALU1 take the two oldest ALU-class entries (the oldest on ALU0 when both
  lanes are free; on the free lane when one is). MEM0 takes the oldest memory operation, load
  or store; MEM1 takes the oldest load that MEM0 did not take. The grant (one-hot per port),
  its destination tag, broadcast class and ROB identifier are registered at the end of S and
  the entry is freed (valid cleared) at the end of S.
* Register-read stage (S+1): ``issue_o`` presents the payload read with the registered grant:
  ``uop`` (the head), and on ALU ports ``is_pair`` and ``tail``. ``issue_o.valid`` is masked in
  S+1 when br_kill kills the head or flush_all is high.
* Broadcast: latency-1 classes drive ``wakeup_o[port]`` in S+1 from the select register; a
  multiply drives ``wakeup_o[3]`` in S+3 from a two-stage delay line. So a dependent single
  op is selected in S+2, and a consumer of a pair is also selected in S+2 (the pair covers two
  instructions, one per cycle along a chain).

Port blocking (no select for the port in that cycle):

* ``issue_o.port_block[p]`` high in cycle C.
* ALU lane k in S+1 after a pair was selected on lane k in S (the lane sequences the tail).
* MEM0 in S+2 after a pair with a store tail was selected in S (the lane sends the store on
  agu slot 0 in S+3, the slot a MEM0 operation selected in S+2 would use). Of two pairs with
  store tails that are the two oldest ALU candidates in one cycle, only the older is selected.
* MDU in S+1 after a divide was selected in S, so that execute can raise ``port_block[3]``
  from its registered busy state in S+2 onward.

Timing argument at 400 MHz
~~~~~~~~~~~~~~~~~~~~~~~~~~

Wakeup stage: each of the 7 bus tags fans out to 48 x 3 = 144 equality comparators of
PregWidth (7) bits: a buffer tree of about three levels, an XNOR and a 7-input AND (two
levels), a 7-input OR over the buses and the OR with the held ready bit: about ten gate levels
from the bus registers to the ready flops, well under half the 2.5 ns cycle. The buses of this
unit come straight from its select and delay-line registers.

Select stage: the request is an AND of the three ready flops, the valid flop, the class and
the kill compare (an 8-bit ROB-identifier magnitude compare against br_rob_id, which arrives
from a register in execute). The oldest of a class is ``req[i] & ~|(req & older_than_i)``, a
48-input OR tree per entry (three levels of 4-input gates, five levels with the AND terms).
The second oldest (ALU1, MEM1) is the oldest of the requests without the first, a second pass
of the same trees: five more levels. Lane and memory-port steering add two levels, and the
one-hot AND-OR of the destination tag and ROB identifier into the select registers adds four.
About 20 gate levels in total, inside 2.5 ns. Allocation of free entries uses the same trees from the low and
the high end of the free vector and reads only registered state.

Register-read stage: a 48-input one-hot AND-OR multiplexer per payload bit and port (four
levels plus the fan-out tree of each grant bit), then the register-file read in execute.

What was run: Yosys (``synth -flatten`` and ``abc`` to two-input gates, then ``ltp``) on the
vision-host scheduler alone. The longest register-to-register path is 56 two-input gate levels,
from the valid bits through the allocator's second pass, ``dispatch_i.ready`` and the write
enable into an entry field; with the multi-input cells of the library that is roughly half as
many levels. The design is about 438,000 two-input gates and 25,900 flops, most of them the
payload's read multiplexers. Static timing with the ASAP7 libraries has not been run for this
unit.

Allocation and dispatch
-----------------------

``dispatch_i.ready`` is high when at least DecodeWidth entries are free (from the registered
valid bits only). Dispatch slot w writes the w-th free entry: slots 0, 2 take the first and
second free entries from the low end of the index range, slots 1, 3 the first and second from
the high end, which are distinct whenever DecodeWidth entries are free. A dispatched entry is
younger than every entry already in the queue; within a group the lower slot is older. An
entry is written only when its slot is valid, ready is high and the entry is not killed in
that cycle (flush_all, or br_kill with its head younger than br_rob_id).

Flush and kill behaviour
------------------------

* br_kill: every entry whose head ROB identifier is younger than br_rob_id is invalidated in the
  kill cycle and cannot be selected in it; an operation in the register-read stage whose head
  is younger is masked from ``issue_o.valid``; a multiply in the broadcast delay line that is
  younger is dropped. flush_all does all of this for every operation.
* A latency-1 broadcast in the kill cycle itself, and a multiply broadcast in the kill cycle
  itself, are not suppressed: the consumers of the killed op are younger and killed in the same
  cycle, and the busy table gives allocation priority over a wakeup for the same register.
* The lane-occupancy and MEM0 block flags are not cleared by kills (a harmless bubble).
* A pair is killed by its head's ROB identifier. A mispredicted branch between a pair's head
  and its tail would have to keep the head and drop the tail ("Macro-op Scheduling and
  Execution", section 6.6.2); this needs source ownership per half and a rename rule for the
  pair's tag, which are not built. The checker asserts that no kill splits a pair held here.

Verification
------------

The unit bench (``make test-sched``, both configurations, fixed seed, random initial state,
assertions on) plays rename, the execution units and the kill sources, and compares every
cycle's ``issue_o``, ``wakeup_o``, ``dispatch_i.ready`` and performance increments with a model
written from this document. Phases: a chain of 200 dependent single ALU ops (measured: one
select every 2.00 cycles), a chain of 200 pairs (one pair every 2.00 cycles, one instruction
per cycle), random dependence graphs with pairs (with and without an instruction between head
and tail), port blocks, divides, CSR ops, load misses, br_kill and flush_all, and a reset
under traffic. The bound checker runs in the same bench.

Performance events
------------------

* EV_ISSUED: entries selected, counted in their register-read cycle (0..6).
* EV_IQ_FULL: cycles with ``dispatch_i.ready`` low.
* EV_SCHED_REPLAY: driven zero; no replay exists yet.

Speculative load wakeup and replay (not built yet)
--------------------------------------------------

In this landing loads broadcast non-speculatively when their data is certain, so every
selected entry is correct and is freed at select. The planned scheme follows "Macro-op
Scheduling and Execution", sections 3.1.3.2 and 6.6.2:

* The scheduler broadcasts a load's tag speculatively in S+2 (hit latency), and its
  consumers issue assuming a hit.
* An entry selected by a speculative wakeup is not freed: it is marked issued and kept until
  the loads it depends on are confirmed. Each entry carries a small load-dependence vector
  (one bit per load pipe and cycle in flight), inherited from its sources at wakeup.
* On a miss, bank conflict or TLB miss the LSU reports the pipe; every issued entry with that
  bit set returns to waiting with its source ready bits cleared for the load's tag and its
  dependents' tags, ops of those entries in flight are squashed (issue valid cleared, their
  own broadcasts cancelled), and EV_SCHED_REPLAY counts the squashed entries. A pair replays as
  one unit, since dependences are tracked per entry.
* The valid bit is therefore already separate from "selectable", the select logic reads only
  the request vector, and the entry keeps its full state until freed, so adding the issued bit
  and the dependence vector does not change the wakeup or select structure.

Not built yet
-------------

* Speculative load wakeup and replay (above).
* Splitting a pair killed between its head and its tail.
* The payload is in flops, not in RAM wrappers (see Structures).
