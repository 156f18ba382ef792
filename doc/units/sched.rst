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

=================  =================  ========================================================
Port               Interface          Use
=================  =================  ========================================================
``dispatch_i``     wh_dispatch_if     up to DecodeWidth entries a cycle from rename, and
                                      the attach of tails to heads of the last cycle
``issue_o``        wh_issue_if        per port, the operation in its register-read stage
``wakeup_o``       wh_wakeup_if       N=4: tags of ALU0, ALU1, BRU and multiplier operations
``exec_wakeup_i``  wh_wakeup_if       N=1: divider and CSR results
``lsu_wakeup_i``   wh_wakeup_if       N=2: load pipes
``spec_wakeup_i``  wh_spec_wakeup_if  N=2: speculative load tags (S+2) and cancels (S+4)
``commit_i``       wh_commit_if       ROB head (head_id, head_valid): CSR ops select there
``flush_i``        wh_flush_if        kill_mask, resolve_mask, flush_all; br_kill (attach
                                      gate) and br_rob_id (recovery count only)
``perf_o``         wh_perf_if         EV_ISSUED, EV_IQ_FULL, EV_SCHED_REPLAY,
                                      EV_MISP_RECOVERY
=================  =================  ========================================================

Structures and sizes
--------------------

=============================  ===================  ==================
Structure                      vision-host          bringup-min
=============================  ===================  ==================
Issue-queue entries            48                   8
Sources per entry              3                    3
Wakeup buses compared          7 + 2 speculative    7 + 2 speculative
Age matrix (pair flops)        48 x 47 / 2 = 1128   8 x 7 / 2 = 28
Payload (head and tail)        48 x 2 exec_uop_t    8 x 2 exec_uop_t
Dispatch write ports           4                    2
=============================  ===================  ==================

Each entry holds: a valid bit; three sources, each a wake tag and a ready bit (an unused
source is ready at dispatch); the destination tag and its broadcast class (none, latency 1,
latency 3); the port class and the steering (see the select stage); the head's branch mask
(the entry's: it dies by it) and the tail's; the head's ROB identifier (CSR ops at the ROB
head, the recovery count); flags for a pair, a pair whose tail is a store, a divide and a head
waiting for its tail; for a plain store (FU_ST, OP_STORE, not a pair) the two flags of its
split issue: address part issued, data part issued. The payload of the entry (the head's and
the tail's ``exec_uop_t``) sits in the payload storage at the same index.

The payload storage has DecodeWidth dispatch write ports, DecodeWidth attach write ports (tails
only) and nine read ports (six heads, three tails: ALU0, ALU1, BRU). The 1R1W RAM wrapper does not provide this:
DecodeWidth banks times eight read copies of ``wh_ram_2p`` would hold about four times the
bits, and the attach writes would need a second write port per bank. So each entry's head and
tail are two enabled registers of their own (no reset), declared in a generate block per entry
rather than as elements of one array, which synthesis keeps as flops and never infers as a
memory; the reads are one-hot AND-OR multiplexers. The payload holds ``IqEntries`` x 2 x
``$bits(exec_uop_t)`` flops: 48 x 2 x 253 = 24,288 at vision-host. Every array the unit
leaves to inference stays under the flow's 4,096-bit limit (see What was run).

Port classes come from the head's functional unit: FU_ALU and every pair go to ALU0/ALU1,
or to BRU by the steering (see the select stage; a pair with a store tail only to ALU0), FU_BRU
to BRU, FU_MUL,
FU_DIV and FU_CSR to MDU, FU_LD to MEM0 or MEM1, FU_ST to MEM0. FU_SYS operations do not
enter the issue queue (the ROB completes them); the checker asserts it.
Broadcast class: a pair, FU_ALU and FU_BRU with a destination broadcast at select + 1, FU_MUL
at select + 3; FU_DIV, FU_CSR, FU_LD and FU_ST do not broadcast here.

Pipeline and timing
-------------------

For an operation selected in cycle S:

* Wakeup stage (cycle X): the tags on the seven buses (``wakeup_o`` itself, ``exec_wakeup_i``,
  ``lsu_wakeup_i``) and the two speculative load buses (``spec_wakeup_i``) are compared with
  every entry's three source tags; the ready bits are registered at the end of X. Entries being
  dispatched in X are compared too, so a tag broadcast in the dispatch cycle readies them even if
  rename's busy table did not include it (the speculative buses are not compared at dispatch).
* Select stage (cycle S): an entry requests when it is valid, all three ready bits are set,
  it is not held, not a head waiting for its tail and not killed this cycle (a mask AND). Each
  port then takes the oldest entry of its own request vector with the age matrix, in one pass;
  the vectors are formed from registered entry state and the port blocks, so no port's grant
  depends on another port's grant in the same cycle:

  - ALU0: ALU-class requests steered to ALU0, and those steered to ALU1 when ALU1 is blocked.
    ALU1 likewise.
  - BRU: the branches when one requests; otherwise the single ALU operations steered to BRU;
    when neither requests, the pairs steered to BRU (never a pair with a store tail: only
    ALU0 and ALU1 reach agu slot 0). So three single-cycle operations, or three pairs, can be
    selected in a cycle; the BRU port has a waiting station like the lanes (see the execute
    unit).
  - MDU: multiplies, divides and CSR ops (holds below).
  - MEM0: stores (AMO, LR/SC included) and the loads steered to MEM0, and those steered to
    MEM1 when MEM1 is blocked. MEM1: the loads steered to MEM1, and MEM0's when MEM0 is
    blocked. See Store address and data issue for what a store requests.

  Steering (``steer_q``, two bits per entry, ``wh_sched_pkg``): an ALU-class entry or a load
  names the port it requests. It is set at dispatch from the slot (single ALU operations
  slot mod 3: ALU0, ALU1, BRU; pairs and loads slot mod 2; a pair with a store tail ALU0), at
  a tail's attach (slot mod 2, store tail ALU0), and, for ALU-class entries, by the broadcast
  on bus ALU0, ALU1 or BRU that readies a source that was not ready (the lowest bus when
  several hit): a single operation takes the producer's port, or BRU when the producer on a
  lane is a pair (``rr_pair_q``, registered: the lanes are left to pairs); a pair takes the
  producer's port when the producer is a pair (BRU included), and ALU0 when the producer is
  a single on BRU (BRU is left to singles), or the other lane (ALU0 for BRU) when a pair is
  granted on that port in the same cycle (that port is then occupied in the next one); a
  store-tail pair takes ALU0. A single steered to BRU as a pair's consumer is marked
  (``bru_stay_q``): when it loses BRU to another single it stays on BRU, so that such
  consumers queue on BRU and leave the lanes to pairs; it moves on by the loss rule when BRU
  takes a branch or is blocked. An entry that requested and was granted on no port moves to
  the next port of its class at the end of the cycle: ALU0, ALU1, BRU, ALU0 for single ALU
  operations and pairs, MEM0, MEM1 for loads; a store-tail pair stays on ALU0 (and a marked
  single on BRU, above). So a pair reaches BRU only after losing on both lanes, or by
  following a pair producer there, and leaves it after losing to a single or a branch.
  Precedence: a
  dispatch or attach write, then a wakeup, then a loss. So a dependent chain follows its
  producer's port, whose slot is free again when the consumer is ready, and contending chains
  spread over the ports within a few cycles. Age order holds within each port's vector: an
  older entry steered to a port that a still older one takes can wait a cycle while a younger
  one is selected on another port; it then moves on by the loss rule. Store-tail pairs only on ALU0
  keep the rule that only one pair with a store tail is selected a cycle (both would need agu
  slot 0), without comparing the lanes' grants.
  The grant (one-hot per port), its destination tag, broadcast class, ROB identifier and
  branch masks are registered at the end of S and the entry is freed (valid cleared) at the
  end of S, unless a source is in a load shadow (see Speculative load wakeup and replay).
* Register-read stage (S+1): ``issue_o`` presents the payload read with the registered grant:
  ``uop`` (the head), and on ALU0, ALU1 and BRU ``is_pair`` and ``tail``, each with its branch mask
  replaced by the current one (the payload's was written at dispatch; the registered mask
  without the bits of this cycle's ``resolve_mask``). ``issue_o.valid`` is masked in S+1 when
  the head's mask meets ``kill_mask`` or flush_all is high.
* Broadcast: latency-1 classes drive ``wakeup_o[port]`` in S+1 from the select register; a
  multiply drives ``wakeup_o[3]`` in S+3 from a two-stage delay line. So a dependent single
  op is selected in S+2, and a consumer of a pair is also selected in S+2 (the pair covers two
  instructions, one per cycle along a chain).

Port blocking (no select for the port in that cycle):

* ``issue_o.port_block[p]`` high in cycle C.
* ALU0, ALU1 or BRU in S+1 after a pair was selected on that port in S (its lane sequences
  the tail).
* MEM0 in S+2 after a pair with a store tail was selected in S (the lane sends the store on
  agu slot 0 in S+3, the slot a MEM0 operation selected in S+2 would use).

A blocked ALU lane or memory port hands its steered requests to its partner for that cycle
(see the select stage); BRU hands nothing on (its ALU-class requests move on by the loss
rule).

Divides alone are held back (multiplies and CSR ops still select on MDU) in S+1 after a
divide was selected in S, and in every cycle with ``issue_o.div_busy`` high, which execute
raises from its registered state from S+2 until the divider has broadcast its result. The
hold is an AND of the MDU requests with the divide flags, from registers.

A CSR op requests only while its ROB identifier equals ``commit_i.head_id`` (the ROB head,
``head_valid`` set; the head arrives from the ROB's flops one cycle after its commit decision,
which only delays the CSR op by that cycle): it executes after every older instruction has retired, reading the state
they left (rename takes CSR accesses without side effects into a non-empty ROB). It does not
request in S+2 after a multiply was selected in S: the multiply's result enters the MDU's
write-back register in S+4, the cycle a CSR op selected in S+2 would. Both terms come from
registers (the entry's identifier, the ROB's head pointer, a two-stage delay of the
multiply's select).

Store address and data issue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A plain store that is not a pair's tail issues in two parts, each filling its half of the
store-queue entry: the address part (source 0, the base register rs1) and the data part
(source 1, rs2). The entry requests MEM0 when a part that has not issued yet has its source
ready, instead of when both sources are ready; the grant issues every part whose source is
ready in that cycle, so a store whose operands are both ready issues once, whole, as before.
``issue_o.st_addr`` and ``issue_o.st_data`` (valid with MEM0) say which parts the operation in
register read carries; execute passes them to the LSU (``wh_agu_if.st_addr``, ``st_data``). The
entry is freed at the end of the select cycle of its last part. Both flags come from registers
(the ready bits of the two sources and the issued flags), so the request gains one AND-OR
level and the select trees are unchanged. Store-class entries take no speculative wakeup, so
a part is never held or squashed by a load shadow. AMO, LR and SC issue whole, when every
source is ready (the operation needs its address and operand together at the ROB head). A pair
whose tail is a store issues as before, on an ALU lane, with every external source ready (its
tail is the store's address generation, and the lane sends the store's address and data
together on agu slot 0 in S+3). The load-store unit orders the two parts: a load that finds
an older overlapping store with its address but without its data waits for the data; it is
not an ordering violation (see the LSU section). Target (the specification's): a histogram
kernel, ``bins[x[i]]++`` over L1-resident data, at no more than 5 cycles an element, measured
by ``make perf`` (perf_histogram).

Timing argument at 400 MHz
~~~~~~~~~~~~~~~~~~~~~~~~~~

Wakeup stage: each of the 7 bus tags fans out to 48 x 3 = 144 equality comparators of
PregWidth (7) bits: a buffer tree of about three levels, an XNOR and a 7-input AND (two
levels), a 7-input OR over the buses and the OR with the held ready bit: about ten gate levels
from the bus registers to the ready flops, well under half the 2.5 ns cycle. The buses of this
unit come straight from its select and delay-line registers.

Select stage: the request is an AND of the three ready flops, the valid, held and pending
flops, the class and the kill (the AND of the entry's 16-bit branch mask with ``kill_mask``
and a 16-input OR, three levels, beside the ready AND; ``kill_mask`` arrives from a register
in execute). The port's request vector adds the steering AND and, for the lanes and the
memory ports, the partner's steered requests under the registered or unit block (two levels);
BRU's choice between branches, singles and pairs is a 3:1 priority select on two 48-input
ORs (of the branch requests and of the single ALU requests steered to BRU), formed beside the
AND: one level more than the lanes' vectors, and the ORs have the depth of the kill term. The oldest of a vector is ``req[i] & ~|(req & older_i)``, a
48-input OR tree per entry (three levels of 4-input gates, five levels with the AND terms).
Each port has exactly one such pass, and no port's pass reads another port's grant. The
one-hot AND-OR of the destination tag, ROB identifier and masks into the select registers
adds four levels. About 15 gate levels on every port (16 on BRU) (the earlier design had up to 27 on
BRU, behind two serial lane passes and a ROB-identifier compare). The steering update reads
the grants at the end of S into its own flops (a 6-input OR, the pair grants of ALU0, ALU1
and BRU and a 2-bit mux), off the loop.
Allocation of free entries uses the same trees from the low and the high end of the free
vector and reads only registered state.

Register-read stage: a 48-input one-hot AND-OR multiplexer per payload bit and port (four
levels plus the fan-out tree of each grant bit), then the register-file read in execute.

What was run: Yosys with ``read_slang`` on the vision-host scheduler alone (instantiated with
its interfaces unconnected), ``proc``, ``flatten`` and ``memory_collect``: the inferred arrays
are the source tags (48 x 21 bits), the ROB identifiers (48 x 8) and the destination tags
(48 x 7), all under 4,096 bits; the payload infers none (in its earlier form, one array per
field, it inferred two arrays of 48 x 253 bits). Earlier, on the design before the one-pass
select: Yosys (``synth -flatten`` and ``abc`` to two-input gates, then ``ltp``) found a longest
register-to-register path of 56 two-input gate levels, from the valid bits through the
allocator's second pass, ``dispatch_i.ready`` and the write enable into an entry field; that
allocation path is unchanged, and the measurement was not repeated on this design. Static
timing with the ASAP7 libraries has not been run for this unit.

Allocation and dispatch
-----------------------

``dispatch_i.ready`` is high when at least DecodeWidth entries are free (from the registered
valid bits only). Dispatch slot w writes the w-th free entry: slots 0, 2 take the first and
second free entries from the low end of the index range, slots 1, 3 the first and second from
the high end, which are distinct whenever DecodeWidth entries are free. A dispatched entry is
younger than every entry already in the queue; within a group the lower slot is older. An
entry is written only when its slot is valid, ready is high and the entry is not killed in
that cycle (flush_all, or its head's ``br_mask`` meeting ``kill_mask``). Its masks are written
without the bits of that cycle's ``resolve_mask``.

Pairs across rename groups (the attach path of ``wh_dispatch_if``): an entry dispatched in C
with ``tail_pending`` (a single FU_ALU head; the checker asserts it) is written as a single
operation and flagged pending, and it requests nothing in C+1. The scheduler keeps, per
dispatch slot, the entry that slot wrote in C and whether it was pending. In C+1
``attach_valid[w]`` writes the tail into the entry slot w wrote: the tail payload, the tail's
branch mask, source 2 (tag, and ready from ``attach_src_ready``, an unused source, or a tag on
a wakeup bus in C+1; the speculative buses are not compared), the pair and store-tail flags,
the ALU port class and the steering of a pair; the destination tag and broadcast class stay
(the head's register, latency 1). An attach is taken whenever presented except in a cycle with
br_kill or flush_all (the tail is then younger than the branch and dropped by rename). Without
an attach the entry issues as a single operation from C+2. Attach writes need no free entry and
go beside that cycle's dispatch.

Flush and kill behaviour
------------------------

* Branch masks (the architecture's "Branch masks" rules): every entry, every register-read
  operation and the multiply delay stage hold the branch mask of their operation. In every
  cycle each stores its mask without the bits of ``resolve_mask``, and the operation dies when
  its mask shares a bit with ``kill_mask`` (an AND and an OR; no ROB-identifier compare): the
  entry is invalidated in the kill cycle and cannot be selected in it, the register-read
  operation is masked from ``issue_o.valid``, the multiply is dropped from the delay line.
  flush_all does all of this for every operation.
* A latency-1 broadcast in the kill cycle itself, and a multiply broadcast in the kill cycle
  itself, are not suppressed: the consumers of the killed op are younger and killed in the same
  cycle, and the busy table gives allocation priority over a wakeup for the same register.
* The lane-occupancy and MEM0 block flags are not cleared by kills (a harmless bubble).
* A pair dies by its head's mask. A mispredicted branch between a pair's head and its tail
  would have to keep the head and drop the tail ("Macro-op Scheduling and Execution", section
  6.6.2); this needs source ownership per half and a rename rule for the pair's tag, which are
  not built. The checker asserts that no kill meets a held pair's tail mask and not its head's.

Verification
------------

The unit bench (``make test-sched``, both configurations, fixed seed, random initial state,
assertions on) plays rename, the execution units and the kill sources, and compares every
cycle's ``issue_o``, ``wakeup_o``, ``dispatch_i.ready`` and performance increments with a model
written from this document. Phases: a chain of 200 dependent single ALU ops (measured: one
select every 2.00 cycles), a chain of 200 pairs (one pair every 2.00 cycles, one instruction
per cycle), six interleaved chains of single ALU ops (measured: each op two cycles after its
predecessor, three selects a cycle at vision-host, the third on BRU; the bench fails unless
BRU selected ALU ops and, at vision-host, unless the six chains reach 2.9 selects a cycle),
as many interleaved chains as dispatch slots that alternate a pair formed across rename groups
(the heads dispatched pending in one group, the tails attached in the next) and a single op
using the pair's result (a chain advances at most three instructions every four cycles: the
pair on a lane, the single on BRU; at vision-host the bench fails below 0.7 instructions per
cycle per chain, the specification's figure for four interleaved chains; measured 0.746 at
vision-host with four chains), as many interleaved chains of pairs as dispatch slots (ALU0,
ALU1 and BRU each take a pair every two cycles: at most 0.75 per chain with four chains; at
vision-host the bench fails below 0.7; measured 0.727),
random dependence graphs with pairs (with and without an instruction between head and tail),
port blocks, divides, CSR ops, load misses, br_kill and flush_all, and a reset under traffic.
The model selects with the steering rules of this document (per-port vectors, the hand-over
of a blocked partner's requests, the wakeup and loss updates), not with a global oldest-first
order. The bench plays rename's checkpoints: every branch (and every pair whose tail is a
branch) takes a free checkpoint, every op carries the mask of the older unresolved ones,
branches resolve as predicted at random after their select (``resolve_mask``, also in the
cycle of a kill, and on masks of ops dispatched in that cycle), and a mispredict names one or
two owners in ``kill_mask`` with the older one's ``br_rob_id``. The model kills by mask and
expects every issued ``uop`` and ``tail`` with its current mask; the bench checks that its
masks name exactly the ops younger than the branch, and fails unless checkpoints were resolved
and some kill held several bits. In the random phases a fifth of the single ALU ops with a
destination are dispatched with ``tail_pending``; in the next cycle the bench attaches a tail
(an ALU op or a store, with at most one source older than the head) three times in four,
presents attaches in kill and flush cycles too (not taken), and the bench fails unless tails
were attached, pending heads stayed single and attaches were dropped by kills. Two thirds of the store-class entries are plain stores: the model
derives from this document which parts each MEM0 select issues (``issue_o.st_addr``,
``st_data``), checks that each part issues exactly once and that the entry is freed with its
last part, and the bench fails unless stores issued in two parts and stores issued whole
both occurred. The bench plays the load pipes' speculative wakeup: every load with a
destination broadcasts speculatively in S+2 unless killed by then, and cancels in S+4 when it
misses (20 %) or was killed; the model derives from this document which selects fall in a
shadow, which are squashed (no issue, no broadcast, EV_SCHED_REPLAY), when held entries are
freed (dispatch ready), and checks that every operation is issued exactly once as seen by
execution and never executes before its load's data; it fails unless consumers issued in a
hit's shadow, squashed selects and squashed pairs all occurred. The model also derives
``EV_MISP_RECOVERY`` of every cycle from this document (the bench's random br_kills stand for
mispredicts) and the bench fails unless some recovery interval ended in a correct-path issue.
The bound checker runs in the same bench.

Top-level checks run with this scheduler (pairs on ALU0, ALU1 and BRU), the execute unit's
BRU waiting station and rename's attach of a group of tails while the queue is full, on one
tree: ``make test-sched`` at vision-host (pass, figures above), ``make test-rename`` (pass, both
configurations), ``make lint`` (clean); at vision-host with grouping on, through the bench's
``run`` target as ``make perf`` runs each program, Spike-matched: perf_chains4 0.588
instructions per cycle per chain (3,541 cycles for 8,326 instructions, 2,213 pairs formed,
243 refused; the specification's 0.7 is missed), sort 1.239, CRC 1.100, list 1.271, matrix
multiply 2.747 (geometric mean 1.477; the requirements' 1.5 is missed; 1.485 before this
change, CRC 1.125), perf_chain1 1.032, perf_ldchain_delta 3.000 cycles load to use,
perf_recovery's EV_MISP_RECOVERY mean 8.002 cycles (all three met). Also passed on the same
tree: ``make test-sched`` at bringup-min (mixed chains 0.750, two pair chains 0.865),
``prog.bringup-min.crc``, ``random.bringup-min.5`` and ``progalt.vision-host.sort``.
Not run: ``make perf`` as a whole (the grouping-off runs, the second kernel versions and the
memory-system programs) and the rest of ``make test``.

Why the four-chain figure stays under 0.7: with every chain paired, three pair ports bound it
at 0.75, and the unit bench reaches 0.727; at the top level only about half the adds pair
(2,213 pairs of 4,096 possible: a pending head pairs only when its tail's group reaches rename
in the next cycle), and the singles of a chain advance at 0.5.

Performance events
------------------

* EV_ISSUED: entries selected, counted in their register-read cycle (0..6).
* EV_IQ_FULL: cycles with ``dispatch_i.ready`` low.
* EV_SCHED_REPLAY: operations squashed by a load cancel, counted in their register-read
  cycle (0..6), where ``issue_o.valid`` is held low for them.
* EV_MISP_RECOVERY: one a cycle from each mispredicting branch's resolution to the select of
  its first correct-path operation, so that the count over ``EV_BR_MISPREDICT`` (execute) is
  the exact mean. The interval opens in the br_kill cycle (the cycle after the resolution in
  EX) and is counted up to and including the select cycle of the first operation younger than
  the branch; that operation is recognised in its register-read cycle (``issue_o.valid`` and
  its ROB identifier younger than the branch's, registered at br_kill), which is not counted,
  so an interval counts select cycle minus resolution cycle. A br_kill inside an open interval
  (an older branch: nothing younger than the first has issued yet) closes it and opens its
  own, so every cycle is counted once and each br_kill has one interval; flush_all closes the
  interval without a correct-path issue (its cycles so far stay counted). The logic reads
  registers and the issued flags only, off the select loop; its only ROB-identifier compares
  are those of the six register-read operations against the registered branch identifier,
  none per entry.

Speculative load wakeup and replay
----------------------------------

The scheme follows "Macro-op Scheduling and Execution", sections 3.1.3.2 and 6.6.2, and the
contract of ``wh_spec_wakeup_if`` (``spec_wakeup_i``, one bus and one cancel per load pipe).
For a load selected in S on pipe n: ``spec_wakeup_i.bus[n]`` carries its tag in S+2 (call it
B); ``spec_wakeup_i.cancel[n]`` in B+2 = S+4 withdraws it, otherwise the load's data is on the
load write-back in S+5, where the execute block bypasses it into a consumer's EX. The
non-speculative ``lsu_wakeup_i`` still follows (S+4 on a hit, later after a replay); rename's
busy table listens only to that bus, so dispatch-time ready bits are never speculative.

* Wakeup: a speculative tag in B sets the ready bit of a not-ready source of an entry already
  in the queue and marks the source: speculative, its pipe, and a late bit (B+1: early, B+2:
  late, the cancel cycle). Entries dispatched in B do not take the speculative tag (they wait
  for the non-speculative one). Store-class entries (stores, AMO, LR/SC) take no speculative
  wakeup: they read their operands in register read (S+4 for a consumer selected in S+3, a
  cycle before the data) and nothing bypasses them later. A load consumer is woken: the load
  pipe bypasses the load write-back of S+5 into its base in the address stage (see the LSU
  section). A non-speculative broadcast of the tag clears the mark; the mark also clears at the
  end of B+2. So a consumer can be selected in B+1 (S+3, the three-cycle load-to-use) or B+2.
* Hold: a grant frees its entry only when no source is marked; otherwise the entry is held
  (valid, requesting nothing) and is freed at the end of the first cycle with no marked source
  (B+3 for one load). br_kill and flush_all remove held entries like any other.
* Cancel in cycle C on pipe n: every source marked late on pipe n has its ready bit cleared
  (held or waiting entries alike), and those entries (``squash``) leave the held state and wait
  again from C+1. The operation in register read whose entry is squashed now (selected in C-1,
  i.e. S+3) or was squashed in its select cycle (selected in C, i.e. S+4; registered
  ``squash_q``) has ``issue_o.valid`` low, so execute does nothing with it; its latency-1
  broadcast (in C for an S+3 select, in C+1 for an S+4 select) is suppressed and a multiply is
  dropped from the delay line, so its dependents never wake and rename's busy table never sees
  it. A divide, CSR op or load squashed this way never reaches its unit, which then broadcasts
  nothing. A pair is one entry: when its head (or its tail's external operand) was woken by the
  failed load, the whole pair returns, squashed in its register-read cycle before the lane
  loads the tail into its waiting station.
* Consumers of a consumer: an operation selected in S+3 broadcasts in S+4, the cancel cycle,
  and that broadcast is suppressed when the cancel hits it; its dependents can therefore only
  wake on a confirmed result, and no second level of marks is needed.
* The lane-occupancy, store-tail MEM0 and divide holds registered at select stay (a bubble).

Timing of the added logic: the speculative buses add two buses (LsuWakeups) to the wakeup
compare, nine in all: the OR over buses grows by two inputs, and the speculative hits set three
small per-source flops. The cancel arrives in S+4 from the load pipe's response stage, a few
gates after the data cache's registered response kind. In the scheduler it goes through an AND
with the late mark, a 3-input OR per entry and into the ready and held flops (about four
levels), and for ``issue_o.valid`` through two gates after ``|(rr_sel_q & shadow_dep[n])``,
which is a 48-input AND-OR of registers computed in parallel. The same late signal gates the
latency-1 bus valid (one AND) before the wakeup compare's final AND, so the wakeup stage grows
by about two levels at its end. The select stage only gains the held bit in the request AND.
None of this lengthens the select loop, which stays two stages.

Not built yet
-------------

* Speculative wakeup of store-class consumers (needs a bypass into the store data and AMO
  operands after register read); an entry dispatched in the broadcast cycle is not woken
  speculatively.
* Splitting a pair killed between its head and its tail.
* The squash count (``EV_SCHED_REPLAY``) is not split by reason here: ``wh_spec_wakeup_if``
  carries only the cancel. The load pipes count the withdrawn wakeups by reason instead
  (events 42 to 44: data-cache miss, no cache answer, DTLB miss; see the load-store unit).
* The payload is in flops, not in RAM wrappers (see Structures).
* A tail attached across rename groups is an ALU operation or a store as rename presents it;
  the scheduler has no rule of its own for which tails may attach.
