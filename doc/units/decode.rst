Decode and macro-op detection
=============================

Function
--------

The decode unit takes up to ``FetchWidth`` instructions a cycle from fetch, expands compressed
(RVC) instructions to their 32-bit equivalents, decodes RV64IMAC with Zicsr and Zifencei into
``wh_pkg::uop_t``, flags every reserved or unsupported encoding as an illegal instruction,
corrects two kinds of fetch prediction that decode can see, and marks macro-op pairs from the
MOP pointers fetch delivers with each slot: pairs inside the group, and pairs whose tail is in
the next group. It holds the MOP pointer table, which fetch looks up one fetch block a cycle.
Off the critical path, the MOP detector examines the decoded stream and trains the table. The macro-op scheme as a whole is described in the
macro-op section of this documentation; this section covers what the decode unit builds.

Modules
-------

=====================  =======================================================================
``wh_decode``          Unit top: D1 stage, output register, redirect, events.
``wh_decode_hold``     Held slots: the D1 group from held and fetch slots, the slots that stay.
``wh_decode_pkg``      Local types: detector record, tracked block-address bits, table sizes.
``wh_rvc_expand``      Combinational RVC to 32-bit expansion with reserved-encoding detection.
``wh_instr_decode``    Combinational 32-bit decoder producing the ``uop_t`` decode fields.
``wh_mop_table``       MOP pointer table: one ``wh_ram_2p``, valid bits in flops; fetch's lookup.
``wh_mop_form``        Formation check of one group (pairs inside the group), the group cut.
``wh_mop_pend``        Heads pending across groups: their tails checked in the next group.
``wh_mop_detect``      Detector: dependence stage, evaluation window, block assembly.
=====================  =======================================================================

Interfaces
----------

* ``wh_fetch_if.decode`` (``fetch_i``): the group from fetch; valid/ready on the group.
* ``wh_decode_if.decode`` (``decode_o``): the registered D1 output; valid/ready on the group.
* ``wh_redirect_if.source`` (``redirect_o``): decode correction of a fetch prediction.
* ``wh_flush_if.sink`` (``flush_i``): ``br_kill`` or ``flush_all`` drop everything decode holds.
* ``wh_mop_lookup_if.mop_table`` (``mop_lookup_i``): fetch's lookups of the MOP table, request
  in cycle t, ``hit`` and ``ptrs`` in t+1.
* ``wh_ctrl_if.sink`` (``ctrl_i``): ``grouping_off`` and the ``fence_i`` invalidation pulse.
* ``wh_perf_if.source`` (``perf_o``): ``EV_DECODE_REDIRECT``, ``EV_MOP_REFUSED``,
  ``EV_MOP_REF_CYCLE``, ``EV_MOP_REF_LASTARR``, ``EV_MOP_REF_SPLIT``; all other events are zero.

Pipeline and timing
-------------------

D1 is one stage. Its group is the first ``DecodeWidth`` instructions of the visible stream:
the slots decode holds (in program order, each with the MOP pointer fetch gave it) followed by the
group on ``fetch_i`` when it is taken. The group is expanded, decoded, checked for redirects
and for pairs, and the slots that leave are written into the output register at the clock
edge; the visible slots that do not leave (beyond the group, or from a cut head on) are held.
The group leaves whenever the output register is empty or being taken by rename
(``decode_o.ready``), no decode redirect is being sent, reset is low and some slot is visible.
``fetch_i.ready`` is high under the same conditions and when fewer than ``DecodeWidth`` slots
are held; so at most ``2 * DecodeWidth - 2`` slots are ever held (``DecodeWidth - 1`` plus a
fetch group, less at least one that leaves), and ``fetch_i.ready`` depends on registers only.

* Held slots: the group is a select of held and fetch slots by the registered held count,
  ahead of expansion; the next held slots are the visible stream shifted by the number of
  slots that leave, a select driven by the cut at the end of D1. A held slot is decoded again
  when it enters a group (the raw fetch slot and its pointer are held, not the uop).

* Output: ``decode_o`` is a register; the group stays until ``decode_o.ready``.
* Redirect: decided in D1 for the oldest slot that needs one and sent only when that slot
  leaves (a cut before it holds it for the next group); registered with the group and
  sent as a one-cycle pulse in the next cycle, whether or not rename takes the group then. In
  that cycle ``fetch_i.ready`` is low and the group on ``fetch_i`` is dropped (fetch drops it
  as well because it is redirected). The slots younger than the redirecting slot are dropped in
  D1, and so are every held slot and the fetch group taken in that cycle. A ``br_kill`` or
  ``flush_all`` in the pulse cycle suppresses the pulse.
* Kill: ``br_kill`` and ``flush_all`` clear the output register, the held slots and the
  pending redirect, and
  the group on ``fetch_i`` in that cycle is not taken. Everything in decode is younger than any
  instruction in execute, so ``br_rob_id`` is not needed.
* Events: ``EV_DECODE_REDIRECT`` is counted with the pulse; the refusal events are registered
  and appear one cycle after the cycle that decided them.

Decode rules
------------

* ``instr`` keeps the original bits; a compressed instruction is in ``[15:0]`` with
  ``[31:16]`` zero. ``is_rvc`` is set for 2-byte instructions.
* x0 as a source clears ``rs*_valid``; x0 as a destination clears ``rd_valid``.
* ``imm`` is the sign-extended 32-bit immediate of the format (I, S, B, U, J). Shifts by an
  immediate carry the shift amount alone in ``imm[5:0]``. AMO, LR and SC carry zero.
* ``src2_imm`` is set when operand B is the immediate: I-type ALU, LUI, AUIPC, JAL, JALR,
  loads and stores (address generation adds ``imm`` to rs1; the store data is rs2).
  ``src1_pc`` is set for AUIPC and JAL (operand A is the PC).
* CSR instructions: ``fu = FU_CSR``, ``op`` is ``OP_CSRRW``, ``OP_CSRRS`` or ``OP_CSRRC`` for
  both the register and the immediate forms, ``imm = {20'b0, csr_addr[11:0]}``, ``rd`` as
  encoded. Register form: ``src2_imm = 0``, ``rs1`` the source register, ``rs1_valid`` when
  rs1 is not x0. Immediate form: ``src2_imm = 1``, the 5-bit zero-extended uimm is in the
  ``rs1`` field, ``rs1_valid = 0``. The CSR file decides "no write" from the ``rs1`` field
  being zero (CSRRS/CSRRC and their immediate forms) and "no read" from ``rd`` being x0
  (CSRRW/CSRRWI), as the privileged specification requires.
* ``serialize`` is set for CSR instructions, FENCE.I, SFENCE.VMA, MRET, SRET, DRET and WFI.
  FENCE, ECALL and EBREAK are ``FU_SYS`` without ``serialize``; ECALL and EBREAK carry no
  exception from decode: the ROB raises their cause at commit (it knows the privilege and the
  debug state).
* SFENCE.VMA reads rs1 (address) and rs2 (ASID).
* ``br_kind``: conditional branches ``BR_COND``; JAL ``BR_CALL`` when rd is x1 or x5, else
  ``BR_JUMP``; JALR ``BR_CORET`` (pop, then push) when rd and rs1 are both x1 or x5 and
  different, else ``BR_CALL`` when rd is x1 or x5, else ``BR_RET`` when rs1 is x1 or x5, else
  ``BR_INDIR`` (the return-address stack prediction hints of the unprivileged specification,
  JALR section; C.JALR and C.JR are classified from their expansion).
* A fetch fault (``fetch_slot_t.exc_valid``) leaves as an exception with the fetch cause and
  ``exc_upper`` copied from the slot: the fault is on the second half of a 32-bit instruction,
  whose trap value is pc + 2.
* Illegal: every encoding that is not an instruction of RV64IMAC, Zicsr or Zifencei:
  unsupported opcodes (F, D, V, 48-bit and longer), unused funct3/funct7 values, shifts whose
  shamt is out of range (RV64 ``*W`` shifts with ``shamt[5]`` set), JALR with a nonzero funct3,
  LR with a nonzero rs2, SYSTEM encodings other than the listed ones, and reserved RVC
  encodings: the all-zero parcel, C.ADDI4SPN with a zero immediate, C.ADDIW/C.LWSP/C.LDSP with
  rd x0, C.ADDI16SP/C.LUI with a zero immediate, C.JR with rs1 x0, the reserved C.SUBW/C.ADDW
  neighbours, and the compressed floating-point loads and stores. RVC HINT encodings are
  legal and decode as their expansion. An illegal instruction gets ``exc_valid`` with
  ``EXC_ILLEGAL_INSTR``, ``fu = FU_SYS``, ``op = OP_FENCE`` and no register operands.
* A fetch exception (``exc_valid`` in the fetch slot) passes through and takes precedence over
  decoding; the instruction bits are not decoded.

Decode redirect
---------------

For the oldest valid slot of the group that matches one of the cases below, ``redirect_o`` is
sent, and every younger slot of the group is dropped:

(a) Fetch predicted taken on an instruction whose opcode is not a branch or jump (BRANCH, JAL,
    JALR; a reserved compressed encoding counts as none): redirect to its fall-through address,
    ``taken = 0``, ``kind = BR_NONE``. The uop leaves with ``pred_taken`` cleared. An illegal
    instruction is redirected like any other (it traps at commit either way).
(b) A JAL (or C.J) that fetch did not predict taken to its target: redirect to the JAL target
    (``pc + imm``), ``taken = 1``, ``kind`` the JAL's ``br_kind``. The uop leaves with
    ``pred_taken`` set and ``pred_target`` the JAL target, so the branch unit finds it correctly
    predicted. For timing, the check compares bits 20..1 of the target, from a 20-bit add, and
    requires bits 63..21 of the prediction to equal those of the pc: a JAL whose target lies in
    another 2 MiB-aligned region is always redirected (harmless), and a prediction wrong only in
    bits 63..21 that match the pc is left to the branch unit, which checks every JAL target.

Slots with a fetch exception never redirect. ``ftq_idx`` is the slot's. The opcode checks use
the expanded instruction word, ahead of the full decode, so that the redirect and the slots it
keeps are known early in D1.

MOP pointer table
-----------------

* ``MopTableEntries`` entries (512 vision-host, 64 bringup-min), one per indexed fetch block,
  in one ``wh_ram_2p`` of ``MopTableEntries`` words of ``MopTagWidth + FetchParcels * 4`` bits
  (10-bit partial tag and eight 4-bit ``mop_ptr_t``: 42 bits); one read (fetch's lookup) and
  one training write a cycle. Valid bits (one per entry) are flops.
* Index: the block-address bits above the 16-byte block offset (``pc[12:4]`` at vision-host);
  tag: the next ``MopTagWidth`` bits. A false tag match is harmless: formation re-verifies
  every pair.
* Lookup (``wh_mop_lookup_if``, served to fetch): fetch sends ``req`` with an address of the
  block (``blk_pc``) in cycle t, from the block-address flop of its I-cache read (stage F1);
  the RAM is read in t, and in t+1 ``hit`` is the registered valid bit of the entry read and
  the compare of its stored tag with the registered request tag, and ``ptrs`` the entry's
  eight pointers (zero without a hit). Fetch captures them in F2, keeps them with the block
  and gives each fetch slot the pointer of the parcel it starts at (``fetch_slot_t.mop_ptr``),
  so decode receives pointers from a register and does no lookup of its own. Every block fetch
  requests, the first after a flush included, is looked up.
* Write: the detector writes whole entries (tag and all eight pointers), one per cycle,
  through the write port. A request in the cycle of a write to the same entry reads the old
  entry (the RAM returns the old word, and the valid bit read is the one before the write); a
  request in the next cycle reads the new one.
* ``ctrl_i.fence_i`` clears every valid bit, and a FENCE.I pulse in the request cycle or the
  response cycle makes that response a miss, so no pointer read before the invalidation
  reaches fetch after it.
* Macro: at vision-host the array is 512 x 42 bits (21,504), over the flow's 4,096-bit flop
  limit; the ASAP7 wrapper tiles it from four ``fakeregfile_128x64`` (1R1W), one per 128
  words, 42 of the 64 bits used, with the wrapper's read-hold register after the row select.
  At bringup-min it is 64 x 42 (2,688 bits), which the wrapper keeps in flops (the shape fits
  one ``fakeregfile_64x64`` if the wrapper maps it to a macro). The ASAP7 synthesis of the
  unit with the macros has not been run.

MOP formation (D1)
------------------

For each valid slot i in order whose pointer has a nonzero offset k, the checks below apply in
this order; the pair (i, i+k) is formed when all hold:

1. Slot i is a head candidate and not already the tail of an older pair (of this group, or of
   a head of the previous group, see "Pairs across decode groups"); else the pointer is
   ignored (not counted).
2. Slot i+k is a valid slot of this group (after the redirect drop); else, when slot i+k lies
   beyond the valid slots, the head is cut (below) or left pending for the next group (see
   "Pairs across decode groups"), and otherwise the pair is refused as ``MOP_REFUSE_SPLIT``
   (counted in ``EV_MOP_REF_SPLIT`` and ``EV_MOP_REFUSED`` when slot i leaves).
3. The slots between hold no conditional branch and no JALR, and exactly ``ctrl`` JALs; else
   refused as ``MOP_REFUSE_PATH`` (counted in ``EV_MOP_REFUSED``).
4. Re-verification (the table may be stale): slot i+k is a tail candidate reading slot i's rd
   in an allowed operand, no slot between writes that rd or the tail's other source, and no
   slot between serialises or has an exception. A failure here is a stale pointer: not formed
   and not counted.

A tail cannot be named by two heads that both pass rule 4: the second head would lie between
the first head and the tail and write the first head's rd or the tail's other source.

Timing: the checks run on the group as fetch delivered it, in parallel with the redirect
decision; the slots kept after a redirect only gate the results at the end (a pair whose tail
is dropped by the redirect counts as split).

Group cut: the oldest head i other than slot 0 refused under rule 2 because slot i+k is not a
valid slot of the group (not because a redirect dropped it), with k < ``DecodeWidth``, and with
no pair formed from an older head (of this group, or of the previous group's pending heads)
whose tail is at slot i or later, is a cut: only the slots
before i leave, and slot i leads the next group, where its tail fits (the held slots and the
next fetch group fill that group). A head at slot 0 is never cut, so each head is cut at most
once and every group sends at least one slot; if the tail is still not there in the next group
(fetch bubble, taken branch between), it is left pending or refused then. The cut decision uses
only what the formation check computes (its split result, the offset, the pairs formed), after
it in D1. Refusals are counted for the slots that leave only; the slots from the cut on are
checked again in the next group. A decode redirect of the group is not sent when a cut is made
(the redirecting slot is at or after the cut, since the cut slot is kept).

The head gets ``mop_head = 1`` and ``mop_offset = k``, the tail ``mop_tail = 1``. Instructions
between the head and the tail stay in the group; pairs may interleave (a slot between may head
or end another pair) but a uop is in at most one pair. With ``grouping_off`` no pair is formed
and nothing is counted.

Rule 4 guarantees deadlock freedom even for stale pointers: the tail's sources are produced by
the head or by instructions older than the head, so every wait edge between schedulable units
points to a unit whose oldest instruction is older.

Pairs across decode groups
--------------------------

A head that leaves with its group, whose tail lies beyond the valid slots of the group (rule
2) and which is not cut, is pending when no decode redirect leaves with the group and the
tail falls within the next group's slots: with n the number of slots that leave,
i + k - n < ``DecodeWidth``. A pending head leaves marked ``mop_head`` with ``mop_offset`` = k,
the instructions from head to tail (more than the slots left in its group). Otherwise the head
is refused as split (a tail beyond the next group, or a group sent with a decode redirect),
counted when it leaves, and not marked.

``wh_mop_pend`` registers the pending heads when their group leaves (slot, i + k, rd and the
pointer's control bit) together with the fields of the group's slots that left (rd, taken,
checkpointed branch, serialising or excepting), and checks them against the next group that
leaves decode, whatever the cycles between. The tail is the slot t = i + k - n of that group.
In this order:

1. Slot t is a valid slot of the group after the redirect drop; else refused as split.
2. The path between (the slots after the head in its group, then the slots before t in this
   group) holds no conditional branch or JALR and exactly ``ctrl`` taken transfers; else
   refused as path (``EV_MOP_REFUSED``).
3. The pairing rules hold on the same instructions (rule 4 above: t is a tail candidate
   reading the head's rd, nothing between writes that rd or the tail's other source, nothing
   between serialises or has an exception); else the pointer was stale: not formed, not
   counted.

When all hold, slot t leaves marked ``mop_tail``; it is then no head of its own, and no cut of
the group falls at or before it. A head that is marked but whose tail is refused reaches rename
as a pair head without a tail; rename then dispatches it as a single operation. A ``br_kill``,
a ``flush_all`` and ``grouping_off`` drop the pending heads without a count; the next group that
leaves replaces them with its own. A tail cannot be claimed by two pending heads, nor by a
pending head and a head of its own group, by the argument of rule 4. Rename finds the tail at
the same place, slot i + k - n of the next group it receives (n being the number of valid uops
of the head's group); the rename unit's section says when it forms the pair.

Timing: the checks of the pending heads run from flops (the registered fields of the previous
group) and the decoded uops of the group, in parallel with the pair checks inside the group;
only their claims feed the in-group selection (a claimed slot is not a head) and the cut (no
cut at or before a claimed tail). Whether a head of this group is pending depends on the
number of slots that leave (after the cut) and feeds only the output register and the pending
registers.

MOP detector
------------

Input: the uops leaving ``decode_o`` (valid and ready, no kill). Candidate heads: ``FU_ALU``
with ``rd_valid`` and no exception. Candidate tails: ``FU_ALU``; conditional branches; stores
(``OP_STORE``) whose base rs1 is the head's rd. Long-latency producers: loads, LR, AMO, SC,
multiply, divide.

Stage 1 (dependence): for each entering uop and each valid source, the distance (1 to
``MopScope - 1``) to the nearest older uop in the stream that writes that register, and whether
that producer is long-latency; zero when no producer lies within the scope.

Stage 2 (evaluation window of ``MopScope - 1 + DecodeWidth`` records): a uop is evaluated as a
head once ``MopScope - 1`` younger uops are present, oldest first, up to ``DecodeWidth`` a
cycle, each independently. For head h the tail is the nearest t = h+k (k = 1..7) that is a
tail candidate reading h's rd at distance k (so h's rd is not overwritten between), with no
serialising or excepting uop between. A head whose rd is overwritten before any consumer has no
candidate pair and is not counted. Then, in this order:

* Path: a conditional branch or a JALR between, or more than one JAL between: refused
  (``EV_MOP_REFUSED``). Rename takes a checkpoint for every conditional branch and JALR and
  forms no pair across one (a kill at the branch would have to split the pair's entry), so
  such pairs are not recorded; the reference's control bit then covers one JAL.
* Cycle: the tail's other source is produced between h and t, and some uop between reads h's
  rd (the head has an outgoing edge before the tail and the tail an incoming one, the heuristic
  of "Macro-op Scheduling and Execution" (Kim), section 6.3.1): ``MOP_REFUSE_CYCLE``.
* Last-arriving: the tail's other source is produced between h and t without such an edge, or
  by a long-latency uop within the scope before h: ``MOP_REFUSE_LAST_ARR``.
* Otherwise the pair is accepted: pointer ``{ctrl, k}`` with ``ctrl`` set when a JAL lies
  between.

The detector does not reserve tails: a tail of one accepted pair keeps its own pointer as a
head. Formation keeps each uop in at most one pair, oldest head first, within the group it
decodes, so overlapping pointers of a chain (a1 to a2, a2 to a3, ...) pair up along whatever
group boundaries fetch produces on each pass. In the unit bench's chain of dependent adds
under random group boundaries this pairs 0.68 of the instructions at vision-host, against 0.54
when the detector reserved tails as in the reference's detection matrices.

A pair never has more than three external sources (head rs1, head rs2, the tail's other
source), so the ``IqSources`` filter holds by construction; this is checked at elaboration.

Stage 3 (block assembly): evaluated uops, in order, fill the entry of their fetch block
(pointer or zero at their parcel). When a uop of another block arrives, or one of the same
block at or before the last parcel filled (a new pass, as in a loop within one block), the
finished entry is written to the table. The table takes one write a cycle: when a second
entry is finished in the same cycle it waits in a one-entry write buffer and is written in the
next cycle that finishes none; a third entry finished in one cycle, or a second one while the
buffer is full and not draining, is not written. A flush or FENCE.I empties the buffer.
Parcels not seen on a pass through a block are written as zero.

Latency: a group leaving ``decode_o`` in cycle t is in the detector's input register in t+1,
in the window and evaluated in t+2; the entry it finishes is written in t+3 and seen by lookups
issued from t+4.

Performance events
------------------

====================== =======================================================================
``EV_DECODE_REDIRECT`` Decode redirects sent (with the pulse).
``EV_MOP_REFUSED``     Every refusal: formation split and path, detector cycle, last-arriving
                       and path. Up to eight can occur in a cycle; the excess is carried to
                       later cycles, so the total is exact.
``EV_MOP_REF_CYCLE``   Detector refusals for a possible dependence cycle.
``EV_MOP_REF_LASTARR`` Detector refusals for a last-arriving operand.
``EV_MOP_REF_SPLIT``   Formation refusals: tail neither in the group nor pending in the next one,
                       for heads that leave, and pending heads whose tail is not a slot of the
                       next group. Up to ``2 * DecodeWidth`` a cycle, the excess carried.
====================== =======================================================================

Detector refusals are counted each time a head passes the detector; formation refusals each
time a group with such a pointer leaves decode (a head cut and sent with its tail in the next
group is not counted), and for a pending head when the next group leaves. Pairs formed are counted by rename
(``EV_MOP_PAIRED``). Stale pointers rejected by formation are not counted.

Flush, fence and grouping
--------------------------

* ``br_kill`` / ``flush_all``: output register, pending redirect, pending heads and detector
  window and assembly are cleared (the next instructions do not follow the old ones). Heads within
  ``MopScope - 1`` instructions of the flush are not trained.
* ``fence_i``: table valid bits, detector state and the pending write are cleared.
* ``grouping_off``: no pairs formed, no heads left pending, no table writes, no refusals
  counted.

Structures per configuration
----------------------------

=============================  ==========================  =================
Structure                      vision-host                 bringup-min
=============================  ==========================  =================
Decode slots                   4                           2
Held slots (at most)           6                           2
Pending heads (at most)        4                           2
MOP table entries              512                         64
MOP table array                512 x 42                    64 x 42
MOP table on ASAP7             4 x fakeregfile_128x64      flops
Detector window records        11                          9
=============================  ==========================  =================

Verification
------------

``make test-decode`` (both configurations) runs the unit bench ``dv/unit/decode`` with the
checker ``wh_decode_chk`` bound: about 120,000 cycles on a fixed seed, unreset registers
started from random values, and one reset in the middle of traffic. The bench's decoder
model recognises instructions by mask and match values and expands compressed instructions from
the format tables; the stimulus draws every encoding class from templates, near misses (a fixed
bit flipped), random 32-bit and 16-bit words, the all-zero parcel and fetch faults, with random
fetch predictions, bubbles, rename backpressure, kills and fences. The bench plays fetch: each
slot carries the pointer of its parcel from the table as the model mirrors it (in the
random-word phase now and then an arbitrary pointer), and in nine cycles of ten it sends a
lookup request on ``mop_lookup_i`` (a block of the program, an alias with the same index and
another tag, the block being written in that cycle or written in the cycle before), whose
response in the next cycle is compared with the mirror as it stood before that cycle's write,
a FENCE.I in either cycle making it a miss. Its macro-op model searches
the stream directly, mirrors the table and re-checks formation, pairs across groups included
(a pending head is checked on the instruction stream: the instructions after it in its group
and before the tail in the next); loop programs with dependence
chains over small register pools are changed under the table (stale pointers), moved to an
address with the same table index and another tag, and fetched across taken branches; a
directed program removes and restores a jump under a pointer trained across it; four
interleaved dependent chains, trained across groups, get an instruction between heads and
tails replaced now and then (CSR access, illegal word, a write of a source the tails read, a
branch or a jump), so that the pointers in flight are stale for the pending-head checks.
The bench models the held slots and the group cut from this specification and checks
``fetch_i.ready`` against the held count. Every output group, table write, redirect and event
total is compared; the run fails if an instruction class, a refusal reason, pairing, pairs
across groups (fewer than 100), the cut (fewer than 100 cuts), lookup hits on an entry written
the cycle before or turned into misses by FENCE.I were never exercised, or if more slots were
held than the capacity. Measured by ``make test-decode`` (fixed seed, random group sizes of 1
to ``DecodeWidth`` instructions): in one chain of dependent adds 0.92 of the instructions
leave decode in a formed pair at both configurations (0.79 at vision-host with pairs inside a
group only); in four interleaved chains 0.64 at vision-host, and none at bringup-min, where
every tail lies beyond the next group.

A planted fault in a copy (a serialising instruction between a pending head and its tail
ignored) passed the bench before the stale-chain phase was added, and fails it now.

The checker counts the heads that leave with their tail in the next group and the tails
marked there, for the groups rename takes, and prints both at the end of a run. At the top
level, with fetch's side of the lookup and a rename that does not yet pair across its two
stages: ``prog`` and ``progalt`` (grouping off) of alu, branch, rvc, fencei,
corner_sfence_fencei, corner_irq_pair, crc and sort at both configurations, and
``random.bringup-min.1`` to ``.3``, pass. ``make run ELF=build/programs/perf_chains4.elf``
(vision-host): 8,152 heads left decode with their tail in the next group and 8,144 tails
were marked there, over the run's 16,384 adds; rename formed 78 pairs in the measured part
(``EV_MOP_PAIRED``), so the per-chain figure stays that of single operations (2,048 adds per
chain in 4,134 cycles). ``prog.vision-host.hpm_events`` fails with grouping on: its workload's
only split case was the four interleaved chains, now paired across groups, so
``EV_MOP_REF_SPLIT`` does not move; it is in the known failures.

Timing estimate
---------------

Run once on this unit alone (vision-host, not part of CI): Yosys mapping to the ASAP7 RVT
slow-corner cells, OpenROAD global placement, ``repair_design`` and ``repair_timing``, the RAMs
as black boxes, a 2.5 ns clock and 100 ps input delay on the fetch slots. Worst setup slack
-28 ps, on the path fetch slot -> JAL target check (20-bit add) -> redirect slot selection ->
kept slots -> output register; the formation check (expansion, decode, pair checks, claims) is
next. That run predates the held slots, which add a select of held and fetch slots (by a
registered count) ahead of expansion and the cut's gating of the output valid bits and of the
held-slot shift after formation; it has not been repeated. The table lookup has since moved to
fetch (no block-address prediction in D1), and the pending-head checks were added in parallel
with the in-group pair checks; no timing run covers them. A real synthesis with the wrapper's
RAM macros is still to be run.

Not built yet
-------------

* Pairs whose tail lies beyond the next decode group: refused as split (at bringup-min any
  offset past the next group's two slots).
* A head whose pointer reaches a slot that a decode redirect drops is refused as split, even
  when a cut in the same group keeps that slot for the next group.
* Pending heads found to be refused in the next group still reach rename marked ``mop_head``
  (rename issues them as single operations); the checks that need only the head's own group
  are not made early to leave them unmarked.
* Deleting pointers on observed last-arriving operands at execute (the reference filters at
  execution time; here the filter is static, at detection).
* Training of heads cut off by a flush; merging partial passes through a block.
