Macro-op scheduling
===================

Whistler-CPU groups a single-cycle producer and one dependent consumer into a macro-op (MOP)
that occupies one issue-queue entry and is issued as one unit, so that a dependence chain of
single-cycle operations proceeds at one operation per cycle through a two-stage (pipelined)
wakeup/select loop. The scheme follows "Macro-op Scheduling and Execution" (Kim), chapters 6
(macro-op scheduling) and 8 (macro-op execution). This section describes it in the design's own
terms; each unit's section gives the structures and the timing.

Why pairs
---------

With a two-stage scheduling loop, a consumer woken by a tag broadcast in cycle X is selected
no earlier than X+1, so dependent single-cycle operations issue every other cycle. A pair is
scheduled as one unit with a two-cycle latency: its head executes in the cycle after issue and
its tail in the next, the tail taking the head's result from the lane's local forwarding, and
the pair's consumers see one broadcast timed for the tail. A chain of pairs therefore runs at
one operation per cycle (section 6.1.1). Two-instruction chains capture most of the benefit
(section 6.2.3), so a MOP is exactly two instructions.

Candidates
----------

Following section 6.2.1, only single-cycle operations are grouped:

* Head: a single-cycle ALU operation (``FU_ALU``: register and immediate arithmetic, logic,
  shifts, compares, LUI, AUIPC, and their 32-bit forms) that writes a register.
* Tail: a single-cycle ALU operation, a conditional branch (tail only: it has no destination),
  or a store whose base register (rs1) is the head's destination (the pair generates the store
  address; the store data stays an ordinary source).
* Neither: loads, multiplies, divides, AMOs, jumps, CSR and system instructions, and any
  instruction with an exception. Loads as tails are a later extension (section 8.2.1).

A pair is a producer head and its consumer tail, the tail reading the head's destination.
Instructions between them stay in program order and are renamed, dispatched and committed on
their own.

Scope
-----

The tail lies within ``MopScope`` = 8 instructions of the head in program order (offset 1 to
7), the scope the reference finds sufficient for most single-cycle dependence edges on a
4-wide machine (section 6.2.2).

MOP pointers and the pointer table
----------------------------------

Pairs are recorded as forward pointers stored with the head (section 6.3.5): ``mop_ptr_t`` =
``{ctrl, offset}``. ``offset`` is the instruction count from head to tail, zero meaning no
pair. ``ctrl`` is set when exactly one taken direct branch or jump lies between head and tail;
the pointer then applies only while the predictor follows that path. A pair across an indirect
jump or across more than one taken transfer is not recorded. Rename forms no pair across a
branch that takes a checkpoint (conditional branches and JALR), so the detector does not record
those either, and ``ctrl`` in practice marks one JAL between head and tail.

Pointers live in the MOP pointer table in decode rather than in the instruction cache: one
entry per 16-byte fetch block, indexed and partially tagged by the block address, with one
pointer per 2-byte parcel (the pointer of the instruction that starts at that parcel). The
table is read when the block's instructions enter decode and written by the detector; it is
invalidated by FENCE.I, as the instruction cache is. A stale or aliased pointer is harmless:
formation re-checks every pair against the instructions it actually has.

Detection
---------

The detector sits after decode, off the critical path (section 6.3): it adds no pipeline
stage and its latency only delays training. It sees the decoded instructions in program order
and, for each candidate head, takes the first candidate consumer of the head's destination
within the scope (the destination must not be overwritten before it). The pairing is then
filtered:

* Control: a conditional branch, an indirect jump, or more than one jump, between head and
  tail.
* Cycle (section 6.3.1): grouping abstracts dependences, so a pair whose tail depends on an
  instruction that itself depends on the head would deadlock. The conservative heuristic of
  the reference is used: the pair is refused when some instruction between head and tail reads
  the head's result (an outgoing edge before the tail) and the tail's other source is produced
  between them (an incoming edge).
* Last-arriving operand (section 6.7.2): when the tail's other source arrives last, the pair
  delays the head and everything that depends on it. The pair is refused when that source is
  produced between head and tail (without the edge above) or by a load, multiply or divide
  within the scope. The reference removes such pointers when execution observes the late
  operand; here the filter is static.
* Sources: a pair has at most three external sources (the head's two, the tail's other one),
  which an issue-queue entry holds (``IqSources`` = 3), so this filter never refuses.

Memory dependences create no additional cycles (section 6.3.2): loads are not candidates, and
because the tail's sources are never produced between head and tail, a pair never waits on an
instruction younger than its head, so neither a store-to-load wait nor a commit wait can close
a cycle through it.

The detector does not reserve tails (a tail keeps its own pointer as a head); formation keeps
each uop in at most one pair within the group it decodes, so a chain pairs up along the group
boundaries of each pass. Refusals are counted
by reason (``EV_MOP_REF_CYCLE``, ``EV_MOP_REF_LASTARR``, and all of them in
``EV_MOP_REFUSED``).

Formation
---------

Formation (section 6.4.1) runs in the decode stage on the group that leaves for rename. For
each instruction with a pointer, the pair is formed when the tail is in the same group, the
predicted path between matches ``ctrl``, and the pair still meets the rules above as far as the
group shows them (head and tail candidates, the tail reads the head's destination, nothing
between writes that destination or the tail's other source, nothing between serialises or
faults). When a head's tail falls beyond the instructions of the group but the offset fits
in a group, decode ends the group before that head (a group cut) and the head leads the next
group, together with its tail; decode holds the instructions not yet sent. At most one cut is
made per head (a head at the front of a group is never cut), no cut separates a pair already
formed, and every cut sends at least one instruction, so decode always makes progress. A
pointer whose tail still falls outside the group is refused (``EV_MOP_REF_SPLIT``). The
reference inserts a late tail into a group already sent; the cut keeps both in one group
instead, so rename and the issue queue see every pair whole. Formation marks the head
(``mop_head``, ``mop_offset``) and the tail (``mop_tail``) in the uops. The custom CSR
``mwhctl`` bit 0 (``grouping_off``) disables formation and training, for A/B measurement.

Because the tail's sources come only from the head or from instructions older than the head,
every wait between schedulable units points to a unit whose oldest instruction is older, so
grouping cannot deadlock, whatever the table holds.

Decode's part, as built: fetch looks the pointer table up for every fetch block it requests
(one block a cycle, in the stage after the block's address) and delivers each instruction with
the pointer of its parcel, so decode reads no table in its own stage. A head whose tail lies
past the instructions its group sends, within the next group, leaves decode marked as a head
with its offset in instructions; decode checks the tail in the next group that leaves (the
slot, the predicted path over both groups, the rules above) and marks it there, or refuses
the head (split or path); a tail beyond the next group is refused as split. The decode unit's
section, "Pairs across decode groups", gives the rules.

Dependence conversion at rename
-------------------------------

Rename turns the pair into one issue-queue entry with one destination tag (section 6.4.2), so
the head never broadcasts: consumers of the head wait on the pair's tag. The frame contract
fixes that rename performs this conversion for a pair found by decode inside one group,
together with the map-table read, free-list allocation and checkpoints of the group, and
writes the ROB, the issue queue and the load/store queues in the same cycle, all-or-nothing for
the group; the instructions between head and tail are part of that group.

A pair whose tail lies in the next rename group is formed by attaching the tail to the head's
entry one cycle after the head's dispatch, the reference's late tail inserted into a group
already sent: the head is dispatched with ``tail_pending`` and its own register as the pair's
tag, and the tail, when rename takes it in the next cycle, writes its payload and its other
source into that entry, and its destination's readers wait on the head's register (the rename
unit's page, "Pairs across rename groups"). This needs decode to pass such pointers, marking
the tail in the next group.

The pair's issue-queue entry
----------------------------

A pair counts as one of the ``IqEntries`` entries and holds up to three external source tags
(``iq_dispatch_t`` with ``is_pair``). The frame contract fixes that it issues only to ALU0 or
ALU1, when all its sources are ready, and broadcasts its tag so that consumers issue back to
back after the tail (latency two from the scheduler's view).

Payload sequencing
------------------

The frame contract fixes that an issued pair reads the payload of both instructions (section
6.6.1): the head executes in S+2 and the tail in S+3 for a select in S, the tail's own
external operand being read in S+2, and the lane accepts no new operation in S+1.

Waiting stations
----------------

The frame contract fixes that each ALU lane has a waiting station holding the pair's tail for
the one cycle between the head's execution and its own, forwarding the head's result locally
(section 8.2.8); a tail may be an ALU operation, a conditional branch resolved in the lane, or
a store's address generation sent to the load-store unit.

Macro-op execution with stacked ALUs: the choice
-------------------------------------------------

Chapter 8 (macro-op execution) moves the sequencing point into the execution stage: each lane
gets a second, stacked ALU for the tail, the tail's external operand is read with the head's,
and the lane takes a new operation in the cycle after a pair's select (sections 8.1.2 and
8.2.8), so two lanes carry up to four instructions a cycle instead of two. Each ALU keeps one
add per cycle, so the 400 MHz clock is not the obstacle. What the scheme costs here: a pair's
tail and the next operation on the same lane then write back in the same cycle, which needs a
second register-file write port, completion port and bypass source per lane (register file 6
to 8 writes, every operand compare 6 to 8 sources, the ROB 4 to 6 completions a cycle), and a
third register-file read port per lane.

What is built instead: the third single-cycle port (BRU) has a waiting station as well, so
three ports sequence pairs (ALU0, ALU1, BRU), each holding its port for the tail's cycle. BRU
already has two read ports, a write port, a completion port and a bypass source, so the
change adds no port to the register file, the bypass network or the ROB: one more waiting
station, one more tail read of the payload and one more tail forward into the memory ports'
bypass. BRU keeps its priorities: branches first, then single ALU operations, then pairs, so
a pair takes BRU only in a cycle when neither a branch nor a single wants it (scheduler
document, select stage). With four interleaved chains of pairs, three pairs every two cycles
bound each chain at 0.75 instructions per cycle (the specification's target is 0.7);
macro-op execution with stacked ALUs would raise that bound to 1.0, at the port costs above.
Measured figures: the scheduler's unit bench (``make test-sched``, "pair chains") and ``make
perf`` (perf_chains4), in the README and the architecture's performance section.

ROB records
-----------

The frame contract fixes that the ROB records and commits the head and the tail separately, in
program order, with ``mop_head`` and ``mop_tail`` marking them, so that exceptions and
mispredictions stay precise (section 6.1.2).

Flush, exception and interrupt behaviour
----------------------------------------

The frame contract fixes that a branch kill removes every instruction younger than the branch,
so a pair grouped across a mispredicted branch loses its tail while its head remains (section
6.6.2), and that a flush removes everything. An exception or interrupt is taken at the ROB head
between any two retirements, including between a pair's head and its tail. In decode, any kill
drops the group held and clears the detector's window.
