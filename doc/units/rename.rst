Rename and macro-op formation
=============================

``wh_rename`` (``rtl/rename/``) is stages RN1 and RN2 of the stage map (architecture,
"Pipeline (vision-host)"). It maps the architectural registers of one decode group to physical
registers, forms the macro-op pairs that decode marked (within a group, and across two groups
by attaching a tail to its head's entry), converts their dependences so that a pair waits on
and broadcasts one tag, takes branch checkpoints, gives every operation its branch mask, and
writes the reorder buffer, the issue queue and the load and store queues at the end of RN2,
all or nothing for the part of the group it takes. The scheme follows "Macro-op Scheduling and
Execution", chapter 6 (dependence conversion at rename, section 6.3).

Interfaces
----------

========================  ===========================================================
``decode_i``              ``wh_decode_if.rename``: the decode group, valid/ready
``rob_o``                 ``wh_rob_alloc_if.rename``: one ROB entry per instruction
``iq_o``                  ``wh_dispatch_if.rename``: one issue-queue entry per op or pair;
                          attach of a tail to an entry dispatched the cycle before
``lsq_o``                 ``wh_lsq_alloc_if.rename``: load and store queue allocation, with
                          each slot's branch mask
``commit_i``              ``wh_commit_if.sink``: frees, committed map, ready bits
``flush_i``               ``wh_flush_if.sink``: ``br_kill`` restore, ``kill_mask`` and
                          ``resolve_mask`` (checkpoint release and masks), ``flush_all``
``sched_wakeup_i``        ``wh_wakeup_if.sink`` (N=4): ALU0, ALU1, BRU, MUL tags
``exec_wakeup_i``         ``wh_wakeup_if.sink`` (N=1): divider and CSR results
``lsu_wakeup_i``          ``wh_wakeup_if.sink`` (N=2): load pipes
``perf_o``                ``wh_perf_if.source``: EV_MOP_PAIRED, EV_RENAME_STALL,
                          EV_ROB_FULL, EV_IQ_FULL, EV_LSQ_FULL
========================  ===========================================================

Submodules: ``wh_rename_map`` (speculative map, committed map, checkpoints),
``wh_free_list`` (free-register FIFO), ``wh_busy_table`` (ready bit and wake tag per physical
register), ``wh_ckpt_alloc`` (checkpoint allocation, release and the mask of live
checkpoints), ``wh_rename_lookup`` (RN1: classification, producers, map and wake-tag reads),
``wh_rename_hold`` (the RN2 group register), ``wh_rename_group`` (RN2: registers, pairs and
dependence conversion of the run), ``wh_rename_attach`` (pairs across groups),
``wh_rename_order`` (ordering classes of each uop and the hold of loads behind a FENCE).

Structures and sizes
--------------------

==========================  ===================  ==================
Structure                   vision-host          bringup-min
==========================  ===================  ==================
Group width (DecodeWidth)   4                    2
Physical registers          128                  48
Free list (FIFO, flops)     128 x 7              16 x 6
Speculative/committed map   32 x 7 each          32 x 6 each
Checkpoints                 16 x (32 x 7 + ptr)  4 x (32 x 6 + ptr)
Wake-tag table              128 x 7              48 x 6
Busy (ready) table          128 x 1              48 x 1
==========================  ===================  ==================

Physical register 0 is the permanent mapping of x0 and is never allocated. At reset
architectural register r maps to physical register r, registers 32 and up are in the free
list, and every register is ready. The checkpoint array holds 3,584 bits at vision-host, under
the 4,096-bit limit for flop tables, so it is built from flops and restores in one cycle.

Map table, wake tags and pairs
------------------------------

Each architectural register maps to the physical register its readers read. A second table,
indexed by physical register, gives the wake tag a reader of that register waits on; it is
written when the register is allocated. For an ordinary producer the wake tag is the register
itself. For the head of a formed pair it is the pair's tag: the tail's register when the tail
writes ``rd``, otherwise the head's register. So every later consumer of the head's result
reads the head's register (written to the register file when the head executes) and waits on
the pair's broadcast, until ``rd`` is redefined, and a restore of a checkpoint keeps the
conversion because the wake tag belongs to the physical register, not to the map.

The head's register is never broadcast. Its ready bit is set when the head commits (its
value has been written by then). A source is ready at dispatch when the ready bit of its wake
tag or of its register is set, or when one of the seven wakeup buses carries the wake tag in
the dispatch cycle. The register test covers one hazard: the tail's register may be freed and
allocated again while a map entry still names it as the wake tag of the head's register; that
can only happen after the head committed, so the head's register is already ready.

A pair is formed from a uop with ``mop_head`` and the uop ``mop_offset`` slots later when:
both are taken in the same dispatch cycle, the later uop has ``mop_tail``, no branch that
takes a checkpoint lies strictly between them, and the pair has at most ``IqSources`` (3)
external sources (decode guarantees this; the checker asserts it). Otherwise both are
dispatched as single ops. The pair is one ``iq_dispatch_t`` with ``is_pair`` set, in the slot
of its head: ``src_tag`` holds the external sources of head and tail (the head-to-tail edge is
excluded and marked in the tail's ``rs1_from_head`` / ``rs2_from_head``), ``dst_tag`` the pair
tag. Both halves get their own ROB entry and, when they write ``rd``, their own register.

Pairs across rename groups
--------------------------

The design follows "Macro-op Scheduling and Execution", section 6.3 (a tail inserted into a
group already sent).

A head whose MOP pointer reaches past its group (``mop_offset`` beyond the group's last slot)
is dispatched with ``tail_pending`` when, in the cycle RN2 takes the group's last slots and RN1
passes the next group on, its tail in RN1's group is marked ``mop_tail``, needs the issue
queue, is neither a head nor the target of a head of its own group, reads the head's result
(RN1 found the head as the source's producer, so nothing between them redefines the head's
register) and no checkpointed branch lies between them. Its entry's destination tag is the
head's own register. In the next cycle that group is in RN2; when the run taken includes the
tail, rename writes the tail into the head's entry (``attach_valid`` at the head's dispatch
slot of the previous cycle, ``attach_tail`` its renamed uop with ``rs1_from_head`` or
``rs2_from_head``, ``attach_src_*`` its other source, if any) and gives the tail no entry of its
own; the wake tag of the tail's destination is the head's register, which the entry
broadcasts. The tail's consumers then read the tail's register and wait on the pair's
broadcast; the head's register is freed no earlier than the tail's retirement (nothing between
them redefines it), so the tag stays allocated while readers wait on it. When the run does not
take the tail in that cycle (a stall, a kill, a flush, a run cut before it), the head issues as
a single operation and the tail is renamed alone later. Every head of a group may be pending at
once (four interleaved chains pair all four). The ROB record of a pending head has
``mop_head`` set, its tail's ``mop_tail`` only when attached.

Group handling and timing
-------------------------

RN1 (``wh_rename_lookup``) works on decode's output register: it classifies each uop, finds
each source's producer (the latest earlier slot of the group, else the latest slot of the
group in RN2 still to be taken, whose register and tag RN2 writes at the end of the cycle and
which RN2 bypasses in the next cycle), reads the map, the wake tag and the ready bits for the
rest, and passes its group to RN2 only in a cycle where RN2 is empty or takes its last slots
(``decode_i.ready``), never with a kill or a flush. RN2 holds the group (``wh_rename_hold``);
the part taken in a cycle is a run of slots from slot 0, cut by the ordering rules below; after
a partial take the rest of the group moves down to slot 0, and sources produced by the slots
taken turn into bypassed sources. While a group waits in RN2 its sources' ready bits take every
wakeup of their tag and retirement of their register. Outputs are compacted: output slot j
carries the j-th taken instruction and ROB identifier ``rob_o.tail_id + j``. A group is written
one cycle after decode's output register holds it at the earliest; the mispredict path is
8 cycles from resolution to issue (architecture, "Pipeline (vision-host)").

Branch masks (architecture, "Timing rules that cross units", "Branch masks"): each renamed
operation, the halves of a pair and an attached tail included, and each load and store queue
allocation carries ``br_mask``: the checkpoints that are live at the start of the cycle less
that cycle's ``resolve_mask``, plus the checkpoints taken by older slots of the same run.
``has_ckpt`` and ``ckpt`` name a branch's own checkpoint.

Ordering rules (``wh_rename_order``), decided from the uop's op, CSR address, ``rs1`` field
and FENCE bits; decode's ``serialize`` bit is used for the system instructions only (decode
marks every CSR access, which rename refines):

* Drain before and after: FENCE.I, SFENCE.VMA, MRET, SRET, DRET and WFI, and a CSR write
  with side effects on fetch, translation, interrupts or the counters' configuration, are
  taken only as the first uop of their run, only while the ROB is empty
  (``commit_i.head_valid`` low) and alone; nothing after them is taken until the ROB is
  empty again, and the ROB restarts fetch after them (rename sets
  ``rob_alloc_t.serialize`` for such a CSR write). A CSR access writes when it is CSRRW or
  CSRRWI, or CSRRS, CSRRC, CSRRSI or CSRRCI with a non-zero ``rs1`` field. Every CSR write
  has side effects except to the trap state that a later trap or xRET reads at commit
  (``mepc``, ``mcause``, ``mtval``, ``mtvec``, ``medeleg``, ``sepc``, ``scause``,
  ``stval``, ``stvec``, ``dpc``), the scratch registers (``mscratch``, ``sscratch``,
  ``dscratch0``) and the counter values (``mcycle``, ``minstret``, ``mhpmcounter3`` to
  ``31``); an unknown address counts as having side effects.
* Every other CSR access (every read, and the writes without side effects above) is taken
  like an ordinary uop, with older instructions in flight and younger ones renamed after it
  in the same run. The scheduler selects it only while it is the ROB head (see the scheduler
  page), so it executes non-speculatively after every older instruction has retired: it
  reads every older effect (``minstret`` counts the older instructions and not itself), the
  CSR file's one pending write is always its own, and it meets no older multiply or divide
  on the MDU port. Its destination is written and broadcast as for any MDU result, and the
  younger instructions behind it execute meanwhile.
* FENCE (unprivileged ISA specification, "Memory Ordering Instructions"): a FENCE
  whose successor set names reads (R or I) and whose predecessor set is not empty holds every
  later load, LR, SC and AMO at rename (the run ends before it) until the FENCE has retired
  and, when the predecessor set names writes (W or O), the store queue is empty
  (``lsq_o.sq_free`` = SqEntries), so the committed older stores have been written to the
  cache. Other instructions, stores included, are not held: stores are written to memory in
  order after commit, behind every older access. Rename is in order, so the instructions
  after the first held load wait with it. A FENCE whose successor set names only W or
  O holds nothing. A FENCE is never refetched after (FENCE RW,RW does not wait for
  instruction fetch). A branch kill of the youngest such FENCE moves the wait to the killing
  branch (an older FENCE may still be in flight); ``flush_all`` ends the hold.

The taken run is written only when the ROB and issue queue are ready (the issue queue only
when a slot of the run needs an entry of its own: a tail attached to the previous cycle's
pending head needs none, so a group of such tails is taken while the queue is full, and a
pairing across groups survives a full queue), the load and store queues have enough free
entries, the free list holds a register for every ``rd``, and enough
checkpoints are free; otherwise nothing is written and the stall events count. Branches
(conditional and JALR) take a checkpoint of the map after their own rename and of the free
list head. A JAL takes one too unless it was predicted taken to its own target
(``pred_taken`` and ``pred_target`` = pc + imm, compared without a carry chain): a JAL that
fetch did not predict (a BTB miss) or predicted to another address (a stale or aliased BTB
target) is checked by the branch unit, and its kill restores that checkpoint. FU_SYS uops and uops with a fetch or decode exception get a ROB
entry only (complete at dispatch), no register, no issue-queue entry.

CSR instructions in immediate form (``src2_imm``) carry the 5-bit immediate in the uop's
``rs1`` field; rename moves it to bits [16:12] of the execute uop's ``imm``, above the CSR
address in bits [11:0], where the CSR port reads it.

For SFENCE.VMA, which has no ``rd``, rename places the registers of ``rs1`` and ``rs2`` in
the ROB record's ``rd_preg`` and ``old_preg`` fields (``rd_valid`` clear), so that commit can
read the address and ASID filters from the register file. The ROB record also carries the
fetch-fault flag ``exc_upper`` (a fault on the second half of a 32-bit instruction, set by
decode) and the branch prediction ``br_taken`` (the commit trace's direction unless the
branch unit's kill corrects it).

Flush behaviour
---------------

``br_kill``: no group is taken and both stages are emptied; the speculative map and the
free-list head are restored from checkpoint ``br_ckpt`` at the end of the cycle. Checkpoint
release: at the end of every cycle, the checkpoints whose bit is in ``resolve_mask``, and with
``br_kill`` those whose bit is in ``kill_mask`` or whose owner's branch mask shares a bit with
it (the mispredicted branch's own and every younger branch's; one AND-OR per checkpoint, no ROB
identifier compare), are freed and can be taken again from the next cycle. ``flush_all``
(wins over ``br_kill``): the speculative map is replaced by the committed map including this
cycle's commits, the free-list head returns to the committed head (every speculatively
allocated register is free again), every checkpoint is released, both stages, the pending
heads and the serialisation wait are cleared.

Commit: for each retiring instruction with ``rd_valid`` the committed map takes ``rd_preg``,
``old_preg`` is pushed at the free-list tail, the committed head advances, and the ready bit of
``rd_preg`` is set. A retiring branch releases nothing (its checkpoint was freed when it
resolved).

Performance events
------------------

EV_MOP_PAIRED (pairs dispatched and tails attached), EV_RENAME_STALL (cycles with a valid group that takes
nothing because of a resource; serialisation waits are not counted), EV_ROB_FULL, EV_IQ_FULL,
EV_LSQ_FULL (cycles stalled by that resource).

Verification
------------

``make test-rename`` (``dv/unit/rename/``, both configurations, the bound checker
``wh_rename_chk`` on): random groups against a model written from this page; JALs predicted
to their target, not predicted and predicted to a stale target (a kill of such a JAL is a
cover point of the pass condition); CSR accesses of every form to plain registers and to
registers with side effects; FENCEs with random predecessor and successor sets ahead of loads
(cycles a load waits behind a FENCE and CSR accesses with younger instructions in their run
are cover points of the pass condition); fetch faults on either half. The checker asserts
that a uop that drains before it is taken first into an empty ROB, one that drains after it
alone, and that no held load is taken. CSR accesses without side effects taken with older
instructions in flight are a cover point of the pass condition.

The bench plays the execute unit's branch broadcasts as the architecture document defines them:
every checkpointed branch resolves once, as predicted (``resolve_mask``) or as a mispredict
(``br_kill`` with ``kill_mask``, now and then with younger mispredicts of the same cycle), and
a branch retires only after it resolved. The model checks every operation's and every load and
store allocation's ``br_mask``, that no checkpoint is taken while live or in the cycle it is
released, and the free checkpoint count every cycle; resolutions in the cycle of a run,
multiple mispredicts and checkpoints taken again the cycle after their release are cover points
of the pass condition. It models the RN2 register (a group taken from decode only when RN2 is
empty or takes its last slots, ``decode_i.ready`` checked every cycle; such moves are a cover
point). It marks heads whose tail lies in the next group and marks that tail, mostly dependent
on the head, and checks ``tail_pending`` on every entry, every ``attach_valid``, the attached
tail's uop, its source 2 and the wake tag its destination's readers get; attached tails and
pending heads left single are cover points of the pass condition.

Run on the tree of this page: ``make test-rename`` passes at both configurations. At the
top level, with the execute unit's mask broadcasts: ``make prog.bringup-min.branch``,
``prog.vision-host.jal_far``, ``prog.vision-host.ras_leaf`` and ``random.bringup-min.1`` to
``.3`` pass. With the scheduler's attach writes and decode's and fetch's pointers across
groups merged as well, ``make run ELF=build/programs/perf_chains4.elf`` at vision-host forms
1,673 pairs (244 refused) and measures 8,326 instructions in 4,197 cycles in its measured
region, 0.496 per chain (target at least 0.7, architecture document: missed; 0.508 with
grouping off): with every chain paired, each pair holds its ALU lane for two cycles, so the two
lanes carry two instructions a cycle, the single-operation bound. ``perf_chain1`` forms 2,114
pairs and measures 1.032 instructions per cycle (target 0.9: met).

``make perf`` was run once on that merged tree (11 targets met, 5 missed). Against the figures
measured before rename had two stages: the mean mispredict recovery (EV_MISP_RECOVERY) reads
6.993 cycles (5.988 before; target at most 14: met), one cycle more as the stage map says; the
kernel suite's geometric-mean IPC reads 1.493 (1.514 before; target at least 1.5: missed; sort
1.280, CRC 1.125, list walk 1.274, matrix multiply 2.711), the tree also holding the other
units' changes of the same merge; the four-chain figure 0.496 (0.504 before: missed).

Not built yet
-------------

Speculative load wakeup with replay does not touch rename (ready bits are set by the load
pipes' non-speculative wakeups). Decode is trusted to mark only legal pair kinds; rename
checks sources, split and intervening branches only. Decode's pair formation does not know
that a mispredictable JAL takes a checkpoint, so a pair it marks across such a JAL is
dispatched as two single ops without a refusal event. A pending head whose tail is not attached
counts no refusal in rename (decode counts ``EV_MOP_REF_SPLIT``).

A FENCE holds the loads after it at rename until it retires, not only until the older
accesses it names are done; with W or O in its predecessor set it also waits for stores
renamed after it to drain.
