Execute and bypass
==================

The execute block ``wh_exec`` holds the physical register file, the write-back bypass network,
two ALU lanes and the branch port, each with a waiting station for macro-op pairs, the
branch unit, the multiply/divide unit with the CSR port, and the register-read stage of the two memory ports. It receives the
operations that the scheduler selected on its six issue ports and reports results to the ROB,
the scheduler, fetch and the load-store unit. The macro-op execution datapath follows
"Macro-op Scheduling and Execution", section 6.6.1 (sequencing the two instructions of a pair
through one issue slot) and section 8.2.8 (waiting station and local forwarding).

Interfaces
----------

============================  ===============================================================
``issue_i`` (wh_issue_if)     operations in their register-read stage, one per port; a pair on
                              ALU0/ALU1 as head in ``uop`` and tail in ``tail``;
                              ``port_block`` and ``div_busy`` back to the scheduler
``agu_o`` (wh_agu_if)         memory operations with their operands to the LSU: MEM0/MEM1 in
                              their register-read stage on slots 0/1, store tails on slot 0
``ldwb_i`` (wh_regwrite_if)   two load write-back ports from the LSU
``complete_o`` (N=4)          completions of ALU0, ALU1, BRU, MDU
``wakeup_o`` (N=1)            tag broadcast of the divider and the CSR port
``flush_o`` (branch)          ``br_kill``, ``kill_mask``, ``br_rob_id``, ``br_ckpt``,
                              ``resolve_mask`` out; ``flush_all`` in
``redirect_o``                mispredict redirect to fetch
``bp_update_o``               predictor training, one per cycle
``csr_o`` (wh_csr_if.exec)    CSR read and write request to the CSR file
``sfence_rd_i`` (N=2)          SFENCE.VMA operand reads for commit, same cycle
``perf_o``                    ``EV_BR_RESOLVED``, ``EV_BR_MISPREDICT``
============================  ===============================================================

Pipeline and timing
-------------------

For an operation selected in cycle S:

=====  ======================================================================================
S+1    RR: register-file read, bypass from the write-back registers, PC-relative target
       (pc + imm), link (pc + 2 or pc + 4) and the predicted-target compare of a conditional
       branch or JAL. Memory operations leave on ``agu_o`` in this cycle.
S+2    EX: second bypass compare against the write-back registers, ALU, branch resolution,
       CSR request, multiplier stage 1, divider operand capture.
S+3    WB: result register; register-file write at the end of the cycle; ``complete_o``.
       The branches resolved in S+2 drive the kill and resolve broadcast on ``flush_o`` and
       ``redirect_o`` here, from flops.
=====  ======================================================================================

Bypass sources are the write-back registers of ALU0, ALU1, BRU and MDU and the two
``ldwb_i`` ports (valid in the cycle they write). Each operand is compared by physical register
number in RR and again in EX; the EX compare catches values that appear one cycle after RR,
such as the tail of a pair that a consumer selected two cycles after the pair's select.
Memory operations have no EX stage in this block, so their RR stage also forwards the result
of a pair tail that is in the EX stage of ALU0, ALU1 or BRU in the same cycle (the only producer whose value
is not yet in a write-back register two cycles after its broadcast).

An operand whose ``rsN_valid`` is clear reads as zero.

Pairs and waiting stations
--------------------------

A pair on lane k arrives with ``is_pair[k]``: the head in ``uop[k]``, the tail in ``tail[k]``.

=====  ======================================================================================
S+1    head in RR; the tail is held in the lane's waiting station
S+2    head in EX; the tail reads its external operands on the lane's read ports (the
       scheduler gives the lane nothing in S+1, so its RR stage is free)
S+3    head in WB; tail in EX with the head's result forwarded from the lane's own
       write-back register (``rs1_from_head``/``rs2_from_head``); an operand marked
       ``from_head`` takes no part in the bypass compares, so this local path is the only
       source of the head's value
S+4    tail in WB
=====  ======================================================================================

Head and tail write the register file and complete separately on the lane's completion port,
in S+3 and S+4. A tail may be:

* an ALU operation;
* a branch: the lane resolves it like the branch unit and takes part in the mispredict
  arbitration in S+3, so its ``br_kill`` is driven in S+4; the tail's mispredict kills only
  operations younger than the tail (those whose mask holds the tail's checkpoint bit), never
  its head;
* a store: the lane computes nothing; it sends the store on ``agu_o`` slot 0 in S+3 with
  ``rs1_data`` and ``rs2_data`` taken through the EX bypass (the head's result for an operand
  marked ``from_head``). The scheduler keeps MEM0 free in that cycle. The LSU completes the
  store.

The BRU port uses the same lane module with the ALU and the waiting station: it executes
branches and, when the scheduler has no branch ready for it, single ALU operations and pairs
(``is_pair[2]``, ``tail[2]``), with the same RR, EX and WB timing, the same tail sequencing
and the same broadcast at select + 1. A pair with a store tail never arrives there (the
scheduler steers those to ALU0 only), so the BRU lane's store outputs are left unconnected:
agu slot 0 takes the store tails of ALU0 and ALU1. Its tail result goes to the memory ports'
bypass like the lanes' (below). So three ports sequence pairs: a pair holds its port for two
cycles (the tail reads its external operand on the port's read ports in S+2), and three
ports carry up to three instructions a cycle as pairs, beside singles.

Branch unit
-----------

BEQ, BNE, BLT, BGE, BLTU, BGEU, JAL and JALR. The target of a conditional branch and of JAL is
pc + imm (computed in RR, with its compare against the predicted target); JALR's is
(rs1 + imm) with bit 0 cleared (computed in EX). The JALR target check does not wait for that
add: RR computes P - imm for the predicted target P, and EX compares rs1 with P - imm and
P - imm + 1 (the two values whose sum with imm, bit 0 cleared, is an even P). JAL and
JALR write the link pc + 2 (compressed) or pc + 4. A resolution mispredicts when the direction
differs from ``pred_taken`` or, for a taken branch, the target differs from ``pred_target``.
The redirect PC is the target when taken and the fall-through otherwise.

Up to three branches resolve per cycle (the BRU and a branch tail in each lane).
``wh_branch_arb`` turns the resolutions of cycle C into the branch broadcast of the
architecture document ("Timing rules that cross units", "Branch masks"), driven in C+1 from
flops with no logic after them:

* ``kill_mask``: the OR of ``br_mask_bit(ckpt)`` of every branch that mispredicted in C (every
  branch that can mispredict in execute owns a checkpoint); ``br_kill`` is high with it.
* ``br_rob_id`` and ``br_ckpt``: those of the oldest mispredict of C, the one that no other
  mispredict of C kills, selected by a one-hot AND-OR in C in front of the flops.
* ``resolve_mask``: the bits of the branches with ``has_ckpt`` that resolved as predicted in C
  and that no mispredict of C kills.

Whether a resolution is killed by a mispredict of the same cycle (which also decides the
oldest) is found with the masks: resolution i is killed by mispredict j when ``br_mask`` of i
holds the bit of j's checkpoint, a bit select on the early checkpoint number ANDed with the
late mispredict decision. No ROB identifiers are compared. Resolutions killed in C by the
broadcast of C take no part (each EX stage drops them by mask).

The redirect and the predictor update keep their timing: every resolution is registered as it
is, together with two one-hot selects (the oldest mispredict and the resolution that trains
the predictor), and in C+1 the selects pick among the registers (one AND-OR level) to drive
``redirect_o`` with the correct next PC, ``ftq_idx``, direction and kind, and
``bp_update_o``. ``redirect_o`` and ``bp_update_o`` are suppressed in a cycle with
``flush_all``; a resolution cycle with ``flush_all`` drives no kill and no resolve.
``bp_update_o`` carries one resolution per cycle: the oldest mispredict if there is one,
otherwise the first correctly predicted branch in the order BRU, ALU0, ALU1; other correctly
predicted branches of that cycle are not trained.

The redirect ``kind`` is ``BR_COND`` for conditional branches; for jumps it is the uop's
``br_kind`` as decode wrote it, or ``BR_JUMP`` (JAL) and ``BR_INDIR`` (JALR) when that is
``BR_NONE``.

Multiply/divide unit and CSR port
---------------------------------

Port MDU has its own RR and EX stages like the lanes. From EX it feeds:

Multiplier (``wh_mul``)
  Fully pipelined, one operation per cycle: EX1 (S+2) forms sixteen 16x16 partial products
  of the unsigned operands and, for the signed forms, two correction rows and a constant;
  EX2 (S+3) reduces the 19 rows with a carry-save tree to two; EX3 (S+4) does the final
  128-bit add and selects the low word (MUL, MULW sign-extended) or the high word (MULH,
  MULHSU, MULHU). The MDU write-back register takes the result in S+5. The scheduler
  broadcasts the tag in S+3.

Divider (``wh_div``)
  Iterative radix 2, one quotient bit per cycle. After capture it takes the magnitudes (one
  cycle), then normalises the dividend by its leading-zero count, so the loop runs only for
  the dividend's significant bits (one cycle); a zero divisor, a zero dividend or a divisor
  larger than the dividend finish without iterating. A final cycle applies the signs. Word
  forms run on the sign- or zero-extended low words and sign-extend bit 31 of the result.
  Division by zero gives all ones and the dividend as remainder; the most negative value
  divided by -1 gives the dividend and remainder 0 (both follow from the magnitude algorithm
  and the zero-divisor rule). When the result is ready and the multiplier has no result
  entering write-back, the divider broadcasts ``wakeup_o`` in cycle X and the MDU write-back
  register holds it in X+1. ``issue_i.div_busy`` is high while a divide is in EX or in the
  divider (from registers; the scheduler blocks divides itself in the divide's RR cycle), so
  no second divide issues until the divider has broadcast its result; multiplies keep issuing
  on MDU while a divide iterates. When the result is ready but a multiply result enters
  write-back, ``issue_i.port_block[3]`` is high until the divider's result is accepted: no new
  multiply is selected, so the ones in flight drain within the multiplier's three stages and
  the divide waits at most four cycles.

CSR port
  A FU_CSR operation sends ``csr_o`` in EX (S+2): ``op``, ``addr`` = ``imm[11:0]``,
  ``wdata`` = rs1 value, or the zero-extended uimm ``imm[16:12]`` when ``src2_imm`` is set
  (CSRRWI, CSRRSI, CSRRCI). ``write`` is set for CSRRW/CSRRWI, and for the set and clear
  forms when the source register is not x0 (``rs1_valid``) or the uimm is not zero. Decode
  packs ``imm`` as {15'b0, uimm, csr}. ``wakeup_o`` broadcasts rd in S+2 and the read value
  is in write-back in S+3. An illegal access completes with ``EXC_ILLEGAL_INSTR`` and
  ``exc_tval`` zero; the ROB holds the instruction bits.

The MDU write-back register has one source per cycle: a CSR operation executes at the ROB
head (the scheduler selects it only there, so no older multiply or divide is in flight, and
not two cycles after a multiply, whose result would enter write-back in the CSR operation's
write-back cycle), and the divider waits for a cycle without a multiplier or CSR result (the
multiplier has priority; the port block above bounds the wait).

Register file
-------------

``wh_prf`` holds ``PhysRegs`` 64-bit registers (128 in vision-host, 48 in bringup-min) as a
flop array with 11 combinational read ports (two each for ALU0, ALU1, BRU, MDU, MEM0, one for
MEM1) and six write ports (ALU0, ALU1, BRU, MDU, two loads), written at the end of the cycle.
It is not behind the RAM wrappers: the one- and two-port wrappers cannot provide this number
of ports in one cycle. Rename guarantees that no two write ports write the same register in a
cycle.

The commit trace carries no register values (the requirements' trace port carries PC, retire
count and trap cause), so the file has no trace read ports; the bench's scoreboard takes the
destination values from a monitor bound into the core (``dv/env/wh_rd_value_mon.sv``), which
keeps a copy of the file from its write ports. Before, the file had 15 read ports (four for
the trace). SFENCE.VMA reads its rs1 and rs2 at the ROB head through ``sfence_rd_i`` on the
MDU port's two read ports: it drains before and after it, so it is the only instruction in
flight, and the ports are switched to it in every cycle without an MDU operation in register
read (``issue_i.valid[3]`` low). The freed ports are deleted rather than given to an issue
port: the ALU lanes, the BRU and the MDU have two each already, and a second read on MEM1
would only help with stores on MEM1, which the load-store unit does not accept.

Kills and branch masks
----------------------

Every register of the block that holds an operation carries its ``br_mask``: the RR-to-EX
registers of the lanes and of the MDU, the waiting stations, the write-back registers, the
three multiplier stages, the divider and the MDU write-back register (which also serves the
CSR port). Each applies the broadcast of the cycle it is in (``wh_exec_pkg::op_killed``: the
AND of its mask with ``kill_mask`` and an OR of ``BranchCkpts`` bits, or ``flush_all``), and
every mask it writes has the cycle's ``resolve_mask`` cleared (``br_mask_resolve``). The
divider rewrites its mask in every busy cycle, so a checkpoint resolved while it iterates,
and reused by a younger branch from the next cycle on, cannot kill it. A killed operation
writes no register, completes nothing, resolves no branch and sends nothing on ``agu_o``; a
branch killed in EX takes no part in the broadcast of the next cycle.

The register-read stages (lanes, MDU, memory ports) and the waiting-station load apply the
broadcast of this cycle and of the previous one: ``kill_rr``/``resolve_rr`` are the OR of the
two, from flops. The scheduler's grant register is meant to apply the broadcast of the select
cycle itself (the architecture document's rule that nothing written at the end of C holds a
bit resolved or killed in C); with the second term an operation selected in the cycle of a
kill or resolve is also right when it does not. Applying a broadcast twice is harmless: a
checkpoint freed in C is allocated again no earlier than C+1, and an operation in register
read in C+1 was renamed before that, so it cannot hold the bit of the new owner.

Masks leave the block with the current cycle's resolves applied: on ``agu_o`` (memory
operations in RR, store tails in EX) the LSU receives a mask it may clear again.

``flush_all`` removes everything. No stage compares ROB identifiers to decide a kill;
``rob_id`` only names completions, the CSR request and the broadcast's ``br_rob_id``.

Performance events
------------------

``EV_BR_RESOLVED`` counts the branches resolved per cycle (0 to 3, including wrong-path
branches not yet killed, and those that a mispredict of the same cycle kills);
``EV_BR_MISPREDICT`` counts the cycles whose mispredicts drive ``br_kill``.
Both are counted in the cycle after resolution.

Timing notes
------------

The longest paths of the block, for the 400 MHz target. A trial synthesis of bringup-min
(Yosys with ABC, slow-corner RVT cells, no placement, fanout repair only) put the worst path
through EX (load write-back tag compare, bypass select, JALR add, target compare, arbitration)
at several nanoseconds, mostly unbuffered fanout; the JALR compare and the arbitration were
then restructured as described above. In the same trial after that change (about 142,000
cells, most of them the register-file read multiplexers) the worst paths end at ``agu_o``
(the tail forward: EX bypass, ALU add, memory-port bypass) and at the lane write-back
registers (EX bypass, ALU add); neither meets 2.5 ns in that unplaced, poorly buffered
netlist. The block has not been through the project's synthesis flow.

* RR: register-file read (128:1 multiplexer per port), bypass compare and select, then the
  RR-to-EX register; in parallel pc + imm (a 64-bit add) and its compare with the predicted
  target.
* EX: bypass select, then the 64-bit ALU, or the branch compare and the mispredict
  decision feeding three select bits; the JALR add only feeds the registered redirect PC.
* Memory RR: register-file read and bypass select, including the forward of a tail's EX
  result (ALU output into ``agu_o``), which the LSU registers. This path is the longest and
  is the first candidate for a change of the contract (a cycle later on ``agu_o``).
* Multiplier: a 16x16 product per digit pair in EX1, 19-row carry-save tree in EX2, 128-bit
  add in EX3.
* Divider: a 65-bit subtract per cycle.
* Kills: every stage decides a kill with the AND of its mask and ``kill_mask`` (both from
  flops) and an OR of ``BranchCkpts`` bits, and writes its next mask with one AND; the
  register-read stages first OR the previous cycle's masks, also from flops. The broadcast
  itself leaves ``wh_branch_arb`` from flops: in C the arbiter forms the masks (a bit decode
  of each checkpoint number, ANDed with the late mispredict decisions) and the one-hot
  AND-OR of the oldest mispredict's ``rob_id`` and ``ckpt``, after the mispredict decision in
  EX.

Verification
------------

``make test-exec``, ``test-mul`` and ``test-div`` build the benches with the checkers of
``dv/assertions/exec`` bound and run them on a fixed seed in both configurations, from random
initial register values.

``tb_exec`` plays the scheduler, the ROB, the LSU and the CSR file. It generates a random
program (single ALU operations and pairs without a store tail, also on the BRU port, which it
leaves empty in the cycle after a pair there; pairs with ALU, branch and store tails,
branches and jumps, multiplies, divides, loads, stores, CSR accesses with nothing older in flight),
issues each operation
at the earliest cycle the wakeup contract allows, and checks against its own model every
completion (port, cycle, ROB entry, exception), every register value (in the register file's
contents, and through ``sfence_rd_i`` in cycles without an MDU operation; a cover count of the
pass condition)
ports, every ``agu_o`` and ``csr_o`` request, the divider and CSR broadcasts, ``br_kill``,
the redirect, the predictor update and the branch events. It injects mispredicts on the BRU
and on branch tails (often in the same cycle), ``flush_all`` and resets under traffic, and
honours ``port_block`` and ``div_busy``; it fails unless multiplies issued while a divide
iterated, a divide result waited for a multiply to leave write-back, and a divide issued in
the cycle after the divider became free. It also measures a chain of dependent adds issued
at the earliest cycles (``make test-exec``, seed 1, both configurations): 0.49 per cycle as
single operations and 0.97 per cycle as pairs (the bench fails below 0.45 and 0.9). It fails
unless pairs executed on the BRU port (``make test-exec``, seed 1: pass, on BRU 429 pairs and
930 single ALU operations at vision-host, 382 and 797 at bringup-min).

The bench gives every operation the branch mask that rename would give it, from its own
model of the checkpoints written from the architecture document (``tb_ckpt_pool``: the
checkpointed branches in flight in program order, a checkpoint allocated again no earlier
than the cycle after the broadcast that freed it; rename stalls when none is free). Every
conditional branch and JALR owns a checkpoint, a JAL now and then none (it is then predicted
right). The bench applies each broadcast to its own copies of the masks, and hands an
operation to the block with the masks current, or, in a random quarter of the cycles, still
holding the bits resolved in the previous cycle. It kills by the ROB order (an independent
definition of the same set) and checks ``kill_mask``, ``resolve_mask`` and ``br_kill`` /
``br_rob_id`` / ``br_ckpt`` per cycle, the masks on ``agu_o``, and that no killed operation
completes, writes, resolves or leaves. It fails unless it reached: a broadcast with both a
kill and a resolve; a correct resolution dropped because a mispredict of its cycle kills it;
a resolve of a bit held by a multiply in flight and by the divide in the divider; a pair with
a branch tail killed while the tail waits in the station; a kill of the divide in the divider
and a kill of a younger branch while it iterates; a kill by a reused checkpoint whose earlier
owner an older operation in flight held at rename; an operation issued with a stale mask; and
a resolution of a JAL without a checkpoint.

``tb_mul`` and ``tb_div`` check the multiplier and the divider against 128-bit and integer
arithmetic written from the M extension, on corner and random operands, back to back; each
operation carries the mask of the checkpointed branches in flight (``tb_ckpt_pool``), and the
benches broadcast mask kills, resolves and ``flush_all``. The result must come with its mask
current, and a checkpoint the unit held and failed to clear kills it when the pool reuses the
checkpoint for a younger branch that then mispredicts (``tb_div`` counts such kills and fails
without them). ``tb_div`` also checks the latency bound per operand and the early outs.

Assumptions on other units
--------------------------

* The scheduler never presents an operation killed in an earlier cycle than the previous
  one, and presents masks that hold no bit resolved before the previous cycle (RR applies
  the previous cycle's broadcast as well as the current one).
* Rename gives every operation its ``br_mask`` and every checkpointed branch ``has_ckpt``
  and its ``ckpt``; every branch that can mispredict in execute owns a checkpoint.
* The scheduler selects nothing for ALU0, ALU1 or BRU in the cycle after a pair's select
  there, sends no pair with a store tail to BRU, keeps MEM0 free when a store tail uses
  ``agu_o`` slot 0, and issues at most one store tail per cycle.
* Pair heads are ALU operations; pair tails are ALU operations, branches or stores.
* Stores, loads and AMOs complete through the LSU.

Not built yet
-------------

* Speculative load wakeup and replay: the load write-back ports are used as given; no replay
  kill of operations in RR or EX.
* Training of more than one correctly predicted branch per cycle.
* Synthesis and timing of the block.
