Fetch and branch prediction
===========================

Function
--------

The fetch unit predicts the path of the program one 16-byte fetch block per cycle, records
each predicted block in a fetch target queue (FTQ), requests the blocks from the L1
instruction cache in FTQ order, cuts the returned bytes into instructions (16-bit RVC and
32-bit, including a 32-bit instruction whose upper half lies in the next block) and delivers
up to ``FetchWidth`` instructions a cycle to decode. It is steered by three redirect sources,
trains its predictors from the branch unit with the branches that retire, and frees FTQ
entries as commit passes them.

The predictor is decoupled from instruction fetch: prediction runs ahead of the I-cache while
the FTQ has free entries, so a cache miss does not stop prediction and a prediction stall does
not stop the delivery of blocks already predicted.

Modules
-------

=====================  =======================================================================
``wh_fetch``           Unit top: redirect priority, wiring, performance events.
``wh_fetch_pkg``       Local types and sizes: FTQ records, BTB and history widths.
``wh_fetch_bpu``       Predictor pipeline (P0 address, P1 result), next-PC select, global
                       history, return stack control, the tables' training ports.
``wh_fetch_train``     Resolution records held until their branch retires; BTB and counter
                       writes of the retired ones.
``wh_fetch_btb``       Branch target buffer: one ``wh_ram_2p`` per way, valid bits in flops.
``wh_fetch_bht``       gshare direction counters: eight ``wh_ram_2p`` banks, one per parcel, and a
                       training copy of each bank for the read-modify-write update.
``wh_fetch_ras``       Circular return address stack with a depth count.
``wh_fetch_ftq``       FTQ storage and its head, prediction and fetch pointers.
``wh_fetch_ifu``       I-cache request side: ITLB, request credits, MOP pointer lookup, block
                       queue.
``wh_fetch_align``     Parcel aligner and the fetch buffer feeding ``wh_fetch_if``.
=====================  =======================================================================

Interfaces
----------

* ``wh_fetch_if.fetch`` (``fetch_o``): up to ``FetchWidth`` ``fetch_slot_t`` a cycle from the
  fetch buffer, valid bits contiguous from slot 0, taken as a group when ``ready`` is high.
* ``wh_icache_if.fetch`` (``icache_o``): one 16-byte block request a cycle; ``kill`` on every
  redirect cancels the requests made before that cycle (the request made in the redirect cycle
  itself is the first of the new path and is kept).
* ``wh_mop_lookup_if.fetch`` (``mop_o``): the MOP pointer table lookup of every block
  requested from the I-cache (MOP pointers, below): ``req`` and ``blk_pc`` in F1 from the F1
  flop, ``hit`` and ``ptrs`` taken in F2.
* ``wh_tlb_if.req`` (``itlb_o``): translation of the block address in the request cycle (F0);
  a miss holds the request and it is retried every cycle until a hit.
* ``wh_redirect_if.fetch``: ``commit_redirect_i`` > ``br_redirect_i`` > ``dec_redirect_i``
  when several arrive in one cycle. All three arrive from flops of their sources.
* ``wh_bp_update_if.fetch`` (``bp_update_i``): one resolved control-flow instruction a cycle,
  held until it retires (Training, below). In a branch redirect's cycle the branch unit sends
  the mispredicted branch itself, which the mispredict events use.
* ``wh_commit_if.sink`` (``commit_i``): ``ftq_idx`` of retiring instructions; it frees FTQ
  entries and confirms the held resolutions.
* ``wh_perf_if.source`` (``perf_o``): ``EV_FETCH_BUBBLE`` (cycles in which decode was ready and
  fetch offered nothing), ``EV_FTQ_FULL`` (cycles the FTQ is full), and for each branch-unit
  redirect one of ``EV_BR_MISP_DIR`` (a conditional branch whose direction was wrong: predicted
  not taken, or predicted taken and not taken), ``EV_BR_MISP_RETURN`` (a return or coroutine
  swap) and ``EV_BR_MISP_TARGET`` (any other: a jump, call or indirect jump, or a conditional
  branch predicted taken and taken, to another target). Fetch knows the kind from the redirect
  and whether it predicted the branch taken at its slot from the FTQ entry. ITLB misses are
  counted by the MMU (``EV_ITLB_MISS``), once per miss; fetch does not count them again.

Commit redirects and the privilege of the first fetch
------------------------------------------------------

A commit redirect (trap, xRET, serialising instruction, refetch) arrives with the core's
``flush_all``, from flops of the ROB, and changes the privilege or ``satp`` in the same cycle:
the CSR file holds the new values from the next cycle. In its own cycle the commit redirect
therefore only empties fetch: it is the outermost term of the next state of every state flop
it touches (the block queue and its credits, the MOP lookup stages, the aligner and the fetch
buffer, the P1 and pending PC valid bits, the training module's ordinal state), and it gates
the FTQ allocation, the prediction write, the aligner's cut and the ITLB and I-cache request,
one or two levels in all. Fetch registers it, and in the next cycle the registered copy is the
highest-priority redirect: it moves the FTQ pointers, repairs history and return stack, and
requests its block, translated with the privilege and translation in effect for the
instruction fetched. No branch or decode redirect can come in that cycle (the flush removed
every instruction that could send one). A commit redirect therefore reaches decode one cycle
later than the others (5 cycles from the redirect to decode instead of 4). So every request
fetch makes is translated with the privilege and ``satp`` of the instructions it fetches, and
the ITLB's answer, a fault included, holds from the request's first cycle: no request needs a
second look.

Pipeline and timing
-------------------

============  ===============================================================================
P0 / F0       Next-PC select: redirect, pending block, or the P1 prediction of the previous
              block. BTB and BHT read addresses from it; FTQ entry allocated and its start
              state (PC, global history, return stack pointers) written. The I-cache request
              of this cycle (ITLB in the same cycle) is, in this order: the redirect PC; the
              pending PC when fetch has caught up with prediction (bypass); the P1 block's
              fall-through guess; the registered PC of the stored entry at the fetch pointer.
P1            BTB and BHT data for the block: hit ways, first taken slot, target (the return
              stack top for a return). The prediction record is written into the FTQ; global
              history and return stack are updated; the next block's PC feeds P0 in this same
              cycle (one block per cycle, no bubble on a taken prediction).
F1            I-cache array read (``wh_icache``); the F1 flop of the request (block address)
              makes the MOP pointer table lookup.
F2            I-cache hit and way select, response T+2 into the block queue; the MOP lookup's
              hit and pointers are captured for the request.
F3            The aligner cuts up to ``AlignWidth`` instructions from the head block of the
              block queue into the fetch buffer; each slot takes the MOP pointer of its parcel.
D1            Decode reads the first ``FetchWidth`` entries of the fetch buffer, from flops,
              through ``wh_fetch_if``.
============  ===============================================================================

A branch or decode redirect in cycle X requests the new block from the I-cache in X (F0); the
response enters the block queue in X+2 (F2), the aligner cuts it in X+3 (F3) and decode reads
it from the fetch buffer in X+4 (D1), as the architecture's stage map gives it (kill and
redirect in S+3, D1 in S+7). An earlier version offered the aligner's cut to decode in the
same cycle when the fetch buffer was empty (X+3); that put the cut logic, decode and the MOP
formation check in one cycle and is removed.

Redirect timing. Every redirect arrives from a flop of its source. The request address of a
redirect cycle is the redirect PC itself, through the redirect priority mux and the request
mux: no FTQ read or pointer arithmetic lies between the redirect and the ITLB. Without a
redirect the request is chosen among registers (the FTQ and pending state of the previous
cycle), and the PC of a stored entry comes from ``if_pc_q``, a register the FTQ loads with the
PC of the entry the fetch pointer will name (the block allocated in that cycle, or the next
stored entry when the pointer advances), so the 64:1 FTQ read is off the request path too. A
redirect allocates the entry after the one it names, which fails only when the FTQ is full and
it names the youngest entry; fetch finds this per source from the registered pointers and
selects it with the redirect (then the PC waits in the pending register, as before).

The I-cache request comes from the FTQ entry at the fetch pointer when that entry was
allocated in an earlier cycle, and from the pending PC (bypass) when the fetch pointer equals
the entry being allocated from that register. A P0 PC computed by this cycle's P1
prediction is not bypassed: that would put the ITLB and the I-cache request behind the BTB
compare and target select in one cycle. Instead, when the fetch pointer equals an entry whose
PC comes from P1, ``wh_fetch_ifu`` requests the P1 block's fall-through block (the P1 PC
register plus 16, no prediction on the path) in that cycle as a guess. P1's "no taken branch"
result arrives late in the cycle and goes only into registers: if it holds, the fetch pointer
moves past the entry as for any request; if P1 predicted a taken branch, a drop mark is queued
with the request, its response is discarded when it arrives, and the entry is requested from
the FTQ in the next cycle. After a redirect in X the first block is therefore requested in X
and the second in X+1 unless the first is predicted taken (then in X+2, and from then on one
block a cycle one entry behind prediction). A guess whose translation faults is not requested.
A request, guess or not, is made only when the block queue has room for every response in
flight (credits), because the I-cache has no response back-pressure; a discarded guess holds a
credit until its response arrives.

MOP pointers
------------

Decode's macro-op pairing takes a MOP pointer per instruction from the MOP pointer table,
which records one pointer per 16-bit parcel of a fetch block (``wh_mop_lookup_if``). Fetch
makes the lookup a stage before its blocks reach decode, so decode receives the pointers
registered with the instructions. A request accepted by the I-cache in F0 moves into the F1
flop (block virtual address and the request's place among the requests in flight); from that
flop fetch sends ``req`` with ``blk_pc`` in F1, in the cycle of the I-cache array read. The
table answers in F2 with ``hit`` and ``ptrs``; fetch writes them into a per-request store (one
place per request in flight, the same ring as the drop marks), and when the block's I-cache
response arrives it is queued with them (an F2 response, the earliest, takes the lookup result
directly). A redirect drops the lookup in F1 together with the requests it kills; the request
of the redirect cycle keeps its lookup. Fault blocks and blocks answered with ``resp_fault``
carry no pointers.

The aligner gives each slot the pointer of the parcel it starts at when the block's lookup hit
(``fetch_slot_t.mop_ptr``), else 0 (no pair). A 32-bit instruction that starts in parcel 7 and
ends in the next block takes the pointer of parcel 7 of its first block, saved with its lower
half, though it carries the later block's FTQ entry. A pointer read before an invalidation of
the table never reaches decode after it: the table makes a response in flight miss (the
interface's rule), and FENCE.I restarts fetch through a commit redirect, which empties every
block and pointer held in fetch.

Structures and sizes
--------------------

.. list-table::
   :header-rows: 1

   * - Structure
     - vision-host
     - bringup-min
   * - FTQ entries (prediction at most 8 blocks ahead of fetch)
     - 64
     - 8
   * - BTB entries / ways (sets)
     - 512 / 4 (128)
     - 64 / 2 (32)
   * - BTB entry in RAM (one 64-bit word): partial tag, kind, end slot, target bits [38:1]
     - 20 + 3 + 3 + 38 bits
     - 20 + 3 + 3 + 38 bits
   * - Direction counters (rows x counters), RAM words (rows a word), global history bits,
       taken-run bits
     - 512 x 8, 128 x 64 bits (4), 9, 5
     - 64 x 8, 32 x 32 bits (2), 6, 5
   * - Return stack entries
     - 16
     - 8
   * - Block queue (16-byte blocks) / aligner width / fetch buffer (instructions)
     - 4 / 8 / 16
     - 4 / 4 / 8

The BTB is indexed by the block address bits above the 16-byte offset and tagged with a
20-bit partial tag: the block address bits above the set index, the bits of the 39-bit
virtual address beyond the tag's width folded in by XOR, so that an entry fills one 64-bit RAM
word. Two blocks with the same set and partial tag share entries; a false match only
mispredicts (decode redirects a taken prediction on a non-branch and drops the way, the branch
unit corrects a wrong target or direction). Each entry records one control-flow instruction of
the block: its kind (``br_kind_e``), its target and its *end slot*, the parcel that holds its
last 16 bits. A 32-bit branch that starts in parcel 7 is therefore recorded in the next block
with end slot 0, which is where fetch must stop and turn. A lookup hits a way when the entry is
valid, the tag matches and the end slot is at or after the block's start offset. Several ways
may hit one block (one branch each).

Direction prediction is gshare: the row index is the block address bits [4+H-1:4] XOR a
history term (H bits); each row holds eight 2-bit counters, one per parcel. The history term
of block n is the history before block n-1, shifted by one, with the outcome of block n-1
(1 when it ended with a predicted taken branch) in bit 0. When block n-1 held a predicted
branch that is exactly the global history before block n; when it held none, the history
was not shifted and the term differs from it by that shift (``bht_row`` in
``wh_fetch_pkg``). This is the history lagged by one block: in the prediction loop the next
block's RAM word address takes only registered history (the P1 register ``ghist_q``), XORed
with the next PC, and the late P1 outcome reaches only bit 0 of the row, a word select bit
that the counter table registers and applies after its RAM read. Neither the shift decision
(whether block n-1 held a branch in range) nor the first-taken outcome lies between the
BTB compare and the RAM address. Each FTQ entry records, besides its history, whether the
block before it held a predicted branch (``prev_br``), so training recomputes the same row;
a redirect from entry X gives the new block the term of X's history shifted with the
redirecting instruction's outcome (when it is a branch), and a P0 PC that waits in the
pending register keeps its flag with it.

The row also takes a taken-run term. The taken run counts the blocks in a row whose predicted
branch was taken (5 bits, saturating at 31; a block with a not-taken branch clears it, a
block without a branch leaves it). Once the run before block n-1 reaches ``GhistWidth`` - 1
(8 at vision-host, 5 at bringup-min), where the history term is all ones and tells one
iteration of a loop from the next no longer, the run is XORed into the row's upper bits
(``run_hash``: bits [8:4] at vision-host, [5:1] at bringup-min; bit 0 stays the late
outcome's); below that the term is 0 and the row is the plain gshare row. So a loop of up
to 31 trips predicts its exit, with the run, like the history, lagged by one block: the row of
block n takes the registered run before block n-1, from flops beside the BTB read. Each FTQ
entry keeps the run before its block (repair: a redirect from X restores X's run and applies
the redirecting branch's outcome) and the run before the block before (training recomputes
the row). Rows are packed
into RAM words (four rows, 64 bits, at vision-host; two rows, 32 bits, at bringup-min): the
lookup reads the word and selects its row from the registered low row bits, and a training
update rewrites the whole word by read-modify-write (Training, below). A conditional hit is taken
when its counter's
upper bit is set; jumps, calls, returns and indirect jumps are always taken. The block ends at
the first taken slot; without one it falls through to the next block.

The global history holds one bit per fetch block that contained a predicted branch (a hit in
range): 1 when the block ended with a taken branch, 0 otherwise. The FTQ entry keeps the
history before its block; training recomputes the row from it, and a redirect restores it and
shifts in the redirecting instruction's outcome when that instruction is a branch.

The return stack follows the return-address stack hints of the unprivileged specification
(JALR): a call (``BR_CALL``: JAL or JALR writing ra or t0) pushes, a return (``BR_RET``: JALR
reading ra or t0 and writing neither) pops, and a coroutine swap (``BR_CORET``: JALR whose rd
and rs1 are both link registers, and different) pops, then pushes. A block that ends with a
predicted call pushes the return address (the parcel after the end slot); a predicted return or
swap takes its target from the stack top while the stack is not empty (else the BTB target).
The stack is circular: ``RasEntries`` slots, a top pointer and a depth that saturates at
``RasEntries``; a push moves the top up and writes there, a pop moves it down, a swap writes
over the top entry. Nesting deeper than ``RasEntries`` overwrites the oldest entries.

Each FTQ entry checkpoints the state before its block: top pointer, depth and the addresses of
the top two entries. A redirect restores the pointer and depth, writes the two entries back,
then applies the redirecting instruction's own push, pop or swap (the return address of a
redirecting call comes from the FTQ entry's pre-decode record, below). A wrong path overwrites
only slots above the checkpointed top, which are free again after the repair, or, after one or
two returns, the two checkpointed entries; only a wrong path that returns three levels up
before calling again corrupts an older entry.

Arrays and macros
-----------------

The predictor's arrays are shaped for the ASAP7 RAM wrappers (``wh_ram_2p``, mapped in
``rtl/common/asap7/``), which tile an array from the macro of lowest cost (``wh_asap7_pkg``):

.. list-table::
   :header-rows: 1

   * - Array
     - vision-host: shape, macro
     - bringup-min: shape, macro
   * - BTB, one ``wh_ram_2p`` per way
     - 4 x (128 x 64 bits), one ``fakeregfile_128x64`` each (full)
     - 2 x (32 x 64 bits), two ``fakeregfile_32x46`` columns each (70 % used)
   * - Direction counters, prediction and training copies
     - 2 x (128 x 64 bits), one ``fakeregfile_128x64`` each (full)
     - 2 x (32 x 32 bits), one ``fakeregfile_32x46`` each (70 % used)

An array of 4,096 bits or less (all of bringup-min's) takes a macro only when the tiling uses
at least 60 % of the bits it allocates, and stays in flops otherwise. Before these shapes, the
BTB entry was 72 bits (two 64-bit macro columns, 56 % used) and the counters were sixteen
banks of 2-bit words (a 2-bit word in a 64-bit macro uses 3 %). The FTQ, block queue, fetch
buffer, return stack and training records stay in flops (several read ports, or small).

FTQ
---

Each entry holds: block start PC (with its start offset), global history and whether the block
before held a predicted branch, the return stack checkpoint before the block; the prediction
(taken, end slot, kind, way, target, slots with a hit, the raw tag match and end slot of every
way); and a pre-decode record written by the aligner (which parcels start a 32-bit instruction,
the end parcel of every instruction delivered, whether the whole block has been cut, and the
end slot of the first call in the block). Pointers carry a wrap bit: head (oldest live entry),
prediction pointer (next entry to allocate) and fetch pointer (next entry to request). Commit
moves the head to the ``ftq_idx`` of its youngest retiring instruction, which frees every older
entry: the release is a pointer move (a select of the youngest valid slot and its wrap bit)
from ``wh_commit_if``, which the ROB drives from flops one cycle after its commit decision; no
ROB identifier is compared. The head entry itself is freed in the next cycle once the aligner
has cut its whole block and the last retired instruction is its last delivered one (its
ordinal, counted in retirement order, is one less than the number of delivered instructions);
an entry cut short by a redirect is freed when a later entry's instruction retires. Prediction
runs at most 8 blocks ahead of the fetch pointer (``PredAhead``): the FTQ holds the blocks
between fetch and commit, and a predictor further ahead would only run deeper down wrong paths.
A redirect from entry X keeps X and moves the prediction and fetch pointers to X+1; the new
path starts in X+1 in the same cycle. Branch and decode redirects must name a live entry (the
checker asserts it). A commit redirect taken with an empty ROB (``commit_i.head_valid`` low)
carries a stale index, which may even fall inside the live range: such a redirect, and any
redirect index outside the live entries, restarts after the head (the entry of the last retired
instruction, or the one after it; nothing retires in that cycle). The history and return stack
are then repaired from the head entry's record, the nearest to the committed state that the FTQ
holds; this affects prediction only. Taking a stale index inside the live range as real would
move the pointers past entries that never retire and, with the FTQ full, stop fetch for good.

Training
--------

Only branches that retire train the predictor. The branch unit resolves branches out of
order and also on wrong paths (a younger branch can resolve before an older mispredict); so a
``bp_update`` is not written at once but held in one of ``TrainRecs`` records (16 at
vision-host, 8 at bringup-min) until its own instruction retires. When it arrives, the record
takes everything the writes need from the FTQ entry, which is live then: the branch's end slot
(32-bit start bit at the branch's parcel, or slot 0 when the branch started in the previous
block), BTB set, tag and the ways that matched the block, the counter row (block address XOR
the entry's history), and the branch's *ordinal*, the number of instructions the aligner
delivered in that entry before it. Commit names each retiring instruction's entry; the ordinal
of a retirement is its predecessor's plus one in the same entry, else 0. A record is confirmed
when its entry and ordinal retire (in the cycle it arrives, too), dropped when its entry is
freed first (the branch was killed) or when a redirect discards its entry (an entry younger
than the one the redirect names). One confirmed record a cycle trains, the lowest first; an
update that finds every record in use is dropped. Several branches retiring in one cycle are
all confirmed and train in the following cycles.

A taken branch writes the BTB way that already matched it, or else a way that matched nothing
in the block (round-robin), or else the round-robin way; a not-taken conditional branch without
an entry allocates none. A conditional branch updates its counter by read-modify-write: the
counter's word is read from a training copy of the table in the cycle the record trains, the
counter incremented or decremented with saturation in the next, and the word written into both
copies; an update of the same word in that next cycle takes the word just written. So every instance
of a branch counts,
however many were in flight when they were predicted. After reset the counters are swept to
weakly not-taken (one word per cycle); until the sweep ends, conditional hits are predicted not
taken and training writes to the counters are dropped.

Alignment
---------

The aligner works on a window of the head block: a saved lower half (from the previous block)
followed by the eight parcels, from the start offset to the end slot (the taken slot, or 7).
Instruction starts are found in parallel (a parcel starts an instruction when it is the first of
the window or the previous instruction ends just before it) and packed in order into up to
``AlignWidth`` = min(2 x ``FetchWidth``, 8) slots a cycle, so one block a cycle enters the fetch
buffer and the buffer, which merges blocks, can feed decode ``FetchWidth`` a cycle. The buffer
accepts a cut only when it has room for ``AlignWidth`` more. A 32-bit instruction starting in
parcel 7 of a block that falls through saves its lower half and continues with parcel 0 of the
next block, which has the next FTQ entry; the instruction carries the later entry's ``ftq_idx``.
The instruction that ends at a taken slot carries ``pred_taken``, the kind and the target. Hits
at other slots (not-taken conditional branches) carry ``pred_kind = BR_COND``.

If a taken slot falls in the first half of a 32-bit instruction (possible only with a stale
BTB entry, e.g. after the code changed), the instructions before it are delivered, the BTB way
is invalidated, and fetch redirects itself to that instruction's PC in the next cycle (lowest
redirect priority; the fetch buffer keeps the older instructions). A decode redirect of kind
``BR_NONE`` (a taken prediction on a non-branch) also invalidates the predicting way.

Faults
------

An ITLB page fault or access fault on a block, or a translation to a non-cacheable address
(the device region is not executable, and fetch reads whole lines), stops requests; when every
older response has arrived, a fault block enters the block queue and the aligner delivers one
slot with ``exc_valid`` at the next instruction's PC (``EXC_INSTR_PAGE_FAULT`` for a page
fault, else ``EXC_INSTR_ACCESS``). An I-cache response with ``resp_fault`` gives
``EXC_INSTR_ACCESS`` in the same way. After a fault slot fetch delivers nothing until a
redirect. A 32-bit instruction whose upper half is in a faulting block (a page or region that
faults) takes the fault at its own PC with ``fetch_slot_t.exc_upper`` set: the privileged
specification's trap value ("Machine Trap Value Register") is then the address of the faulting
half, the instruction's PC + 2; decode carries the bit in the micro-op to the ROB. An ITLB miss
(``resp_hit`` low) holds the request until a hit.

Flush behaviour
---------------

Any external redirect kills the I-cache requests in flight, empties the block queue, the MOP
lookup stages, the fetch buffer and the saved half, drops the group on ``wh_fetch_if`` in that
cycle, discards the P1 prediction, restores history and return stack from the FTQ entry and
starts P0 at the new PC. The self-redirect does the same except that the fetch buffer is kept.
A commit redirect does the emptying in its own cycle and the rest in the next (Commit
redirects, above).

Measured supply on the core
---------------------------

The FTQ holds the blocks from prediction to commit, so with 16 entries it bounded the window
(the kernels average 2.4 to 3.6 instructions a block, against a 128-entry ROB). At 64 entries,
with the head entry freed once its last instruction retires, the ROB bounds it. ``make perf``
at vision-host, kernel IPC before (16 entries, training at resolution) and after (64 entries
and the training, return stack and commit-redirect changes above): sort 0.807 / 0.831, CRC
1.075 / 1.104, list walk 1.270 / 1.268, matrix multiply 2.249 / 2.707; geometric mean 1.254 /
1.332 (target 1.5, missed). With the aligner bypass and the I-cache changes (stream prefetch,
pseudo-LRU, take-over of orphaned refills) as well: sort 0.851, CRC 1.104, list walk 1.271,
matrix multiply 2.756, geometric mean 1.347; ``make perf``'s mispredict estimate 12.97 cycles
(14.17 before). The paragraph below was measured before these changes.

The stage-map changes (MOP pointer lookup from fetch, commit redirect in two cycles, redirect
requests from registers, no aligner bypass, the BTB and counter shapes), measured with ``make
perf`` at vision-host on this unit merged with decode's side of the MOP lookup, against the
figures the README gives for the tree before them (``make perf`` there too): kernel geometric
mean 1.521 against 1.514 (sort 1.285 / 1.330, CRC 1.177 / 1.088, list walk 1.312 / 1.315,
matrix multiply 2.698 / 2.757); mispredict resolution to correct-path issue 7.000 cycles on
average against 5.988 (EV_MISP_RECOVERY, perf_recovery), and ``make perf``'s estimate 13.791
against 12.889 (perf_mispred); one dependent add chain with grouping on 1.032 IPC (1.018). The
added mispredict cycle is the aligner bypass removed for the stage map (decode reads a
redirect's block in X+4, F0 to D1, instead of X+3); the stage map's own figure is 8 cycles, the
requirement's 14. Which of the kernel changes come from decode's side has not been measured
apart.

Run at vision-host with the 100-cycle bench memory (``make run``), counting over the kernels'
measured regions and, with a bound probe outside the repository, per cycle over the whole run.
With 16 FTQ entries the FTQ is full in 46 % (sort) to 84 % (list) of the cycles: fetch is held
because the entries are freed only at commit, not because of fetch bubbles. A 32-entry FTQ
(configuration change, measured on a copy) removes most empty decode cycles and shortens the
matrix multiply region from 44,241 to 37,753 cycles and sort from 67,274 to 65,466, but CRC
(55,802 against 53,285) and the list walk (27,053) do not gain: they are bound by dependence
chains and load latency in the back end. Mispredictions (``bp_update`` with ``mispredict``
over resolved branches, whole run): sort 12.9 %, CRC 0.55 %, list walk 0.92 %, matrix multiply
3.9 % (its 24-trip inner loop exit is beyond the reach of the global history). From the cycle
of a branch redirect (``br_kill``) to the select of the first younger operation: 6 cycles at
least, 6.4 on average in sort. The fall-through guess after a redirect gains 0.3 % on sort and
nothing measurable on the others; without the same-line condition, wrong guesses started
refills and cost the matrix multiply 3 %.

Front-end share of the kernels
------------------------------

``make perf`` ends with a front-end report per kernel (``make perf-frontend``, FRONTEND lines):
each of the four kernels is built again with the four counters of its measured region on
front-end events, in two sets (``EV_FETCH_BUBBLE``, ``EV_ICACHE_MISS``, ``EV_MISP_RECOVERY``,
``EV_BR_MISPREDICT``; ``EV_FTQ_FULL``, ``EV_DECODE_REDIRECT``, ``EV_BR_MISP_DIR``,
``EV_BR_MISP_TARGET``), and run at vision-host with the 100-cycle memory, grouping on. The
event numbers of a set are larger than a compressed load-immediate takes, so the variant's
region sits 2 to 4 bytes from the main build's and its cycle count differs from it by up to
1.3 %. Measured with ``make perf`` on this unit with the lagged history, before the
taken-run term (the figures of the main runs: sort IPC 1.239, CRC 1.125, list walk 1.271,
matrix multiply 2.750; geometric mean 1.486):

.. list-table::
   :header-rows: 1

   * - Kernel
     - Cycles
     - Fetch empty, decode ready
     - Mispredicts (x 4 cycles F0 to D1)
     - Decode redirects
     - I-cache misses
     - FTQ full
     - Mean recovery (EV_MISP_RECOVERY / EV_BR_MISPREDICT)
   * - sort
     - 42,212
     - 7,302 (17.3 %)
     - 1,853 (7,412)
     - 10
     - 3
     - 0
     - 7.62
   * - CRC
     - 46,011
     - 11
     - 3 (12)
     - 0
     - 0
     - 0
     - 10.67
   * - list walk
     - 17,507
     - 157 (0.9 %)
     - 60 (240)
     - 0
     - 0
     - 0
     - 6.00
   * - matrix multiply
     - 36,278
     - 2,489 (6.9 %)
     - 620 (2,480)
     - 0
     - 0
     - 0
     - 8.00

The cycles in which fetch left a ready decode empty are no more than the refill that the
redirects explain (the stage map's four cycles from F0 to D1 each): beyond it at most 9
cycles a kernel remain for taken-branch turns, the aligner and I-cache misses, and the FTQ
(64 entries) is never full.
Nearly all of sort's mispredicts (1,833) and all of the matrix multiply's are in direction:
sort's data-dependent comparisons and the exit of the matrix multiply's 24-trip inner loop,
which the 9-bit history cannot reach. The front end's share of the kernels is therefore the
direction predictor's accuracy and the redirect refill, not fetch bubbles: the fall-through
guess dropped on a taken P1 prediction and the branches a block loses beyond the BTB ways
cost nothing measurable on these kernels at vision-host. Instructions per FTQ entry are not
reported: no event counts FTQ entries.

The taken-run term (Structures and sizes) was built for the matrix multiply's loop exits.
Measured with ``make run`` of each kernel as ``make perf`` runs it (vision-host, 100-cycle
memory, grouping on), on a bench built from this RTL before two of its signals were given
names (``p1_run_term``, ``rep_run_term``; the unit bench gave the same cycle counts before
and after): sort 42,455 cycles, IPC 1.234 (1,878 mispredicts, 1,853 before); CRC 46,022,
1.124 (537 mispredicts, 3 before: its data-dependent branch now breaks runs that the loop's
rows see, at no cost in cycles); list walk 18,023, 1.223 (138 mispredicts, 52 before);
matrix multiply 31,411, 3.218 (83 mispredicts, 620 before); geometric mean 1.529 against
the requirements' 1.5 (1.486 before). In the front-end runs: fetch left a ready decode empty
7,389 cycles in sort, 2,146 in CRC, 390 in the list walk and 298 in the matrix multiply.
``make perf`` as a whole (its other targets, the second versions of the kernels, grouping off
and the FTQ-full and decode-redirect counts) was not run with the taken-run term.

Synonyms and the cache index
----------------------------

``wh_icache_if`` carries only the physical address, so the I-cache is physically indexed and
tagged, and has no synonyms even though a vision-host way is 8 KiB, larger than a 4 KiB page
(index bit 12 is above the page offset). The translation is done in the request cycle and the
I-cache registers the address before its array read, so the ITLB is never in series with the
array access. A virtually indexed variant would take bit 12 from the virtual address; then one
physical line could sit in two sets, and fence.i, refills and invalidations would have to
search or forbid both; this is not built.

Not built yet
-------------

* The aligner cuts one block a cycle; a taken branch early in a block therefore limits that
  cycle's supply (the fetch buffer evens it out towards decode).
* When fetch has caught up with prediction and P1 predicts a taken branch, the fall-through
  guess is dropped and the target block is requested a cycle later (a bubble); a guess of the
  taken target would put the BTB compare and target select in front of the ITLB request.
  On the kernels this costs at most 9 cycles each (Front-end share of the kernels).
* No event counts FTQ entries, so instructions per FTQ entry are not measured.
* The taken run counts the taken branches of any branch in a row, so a data-dependent branch
  inside a loop breaks it and moves the loop's rows: CRC's mispredicts rose from 3 to 537 and
  the list walk's from 52 to 138 with the term (the matrix multiply's fell from 620 to 83). A
  run per branch (a loop predictor) is not built.
* ``make perf`` as a whole has not been run with the taken-run term (Front-end share of the
  kernels).
* The training records still find a record whose entry commit frees by comparing FTQ
  pointers with the head after this cycle's commit (one compare per record), not from a
  count; the FTQ head itself moves by pointer.
* None of this unit's changes for the stage map has been through synthesis yet.
* The return stack loses entries when calls nest deeper than ``RasEntries``, or when a wrong
  path returns three levels up and then calls.
* Training takes one branch a cycle from the branch unit's single ``bp_update``; resolutions
  the branch unit does not send (all but one of a cycle's correctly predicted ones) never
  train.

Verification
------------

``make test-fetch`` runs ``tb_fetch`` (dv/unit/fetch) in both configurations from random initial
state with the checker ``wh_fetch_chk`` bound. A generated program (leaf functions, functions
calling them, a main loop of straight code, counted loops, forward skips, jumps and calls, mixed
16-bit and 32-bit encodings) sits behind an in-order I-cache model with random extra latency,
random access faults and kill, and an identity ITLB with random misses. The bench plays decode,
execute and commit from a reference model of the program: it checks the PC, bits and length of
every correct-path instruction, redirects every misprediction after a random delay (branch or
decode redirect, sometimes with a losing lower-priority redirect in the same cycle), injects
commit refetches, recovers from I-cache access faults and ITLB page and access faults, sends one
``bp_update`` a cycle and commits in order (an instruction that redirects from the branch unit
or decode retires only after its redirect); like the branch unit, it also resolves wrong-path
branches before their redirect, taken to a target no program holds, and checks that no
correct-path prediction ever names such a target; some commit redirects taken with nothing left to
retire carry a stale FTQ index, drawn over every index (the bench drives ``head_valid`` from its
model of the ROB). Once the code changes under a commit redirect (stale BTB entries
then point into 32-bit instructions or at non-branches), and once the unit is reset under
traffic. It checks that loop, always-taken, never-taken, jump and return mispredictions stay
within bounds in the second half, that returns predicted from the stack are right, that each
alignment case, fault, redirect source and the self-redirect occurred, and that the first
instruction after a redirect is offered to decode 4 cycles after it (the stage map's F0 to D1;
measured: 4), and a commit redirect, restarted from its registered copy, 5 cycles (measured:
5); the checker asserts that no request leaves in a commit redirect's cycle. A MOP table model
answers every lookup the cycle after it from the block address
(blocks never held, always held, or held with a random miss per lookup as after an
invalidation); the bench checks that each lookup comes the cycle after its block's I-cache
request and names that block, and that every correct-path slot carries the pointer of the
parcel it starts at (0 without a hit), a 32-bit instruction across two blocks included (each
run reports the slots checked exactly; a copy of the unit without the F2 pass-through of the
lookup result failed at once). A second run
(``+loop_only``) checks that a five-trip loop is predicted exactly by the global history
(measured: no misprediction in the second half). A third (``+stream``) measures the bandwidth on
3,000 straight instructions of mixed encodings closed by a jump, with decode always ready: at
least 0.95 x ``FetchWidth`` required, measured 4.00 (vision-host) and 2.00 (bringup-min)
instructions per cycle. Directed programs, each with an exact bound written from its
construction: ``+leaf_calls`` (a caller making ``RasEntries`` + 4 leaf calls in a row, two
levels deep, with random-behaviour branches in the leaves: no return mispredicted after
warm-up), ``+coroutine`` (``RasEntries`` rounds of call, coroutine swap back and forth and
return inside a called function: no return or swap mispredicted), ``+long_loop`` (a 24-trip
loop, predicted with many iterations in flight: at most one misprediction per exit; with the
taken-run term no misprediction in the second half in either configuration), ``+conflict``
(loops in blocks that all map to one BTB set, twice as many branches as ways: the instruction
stream stays correct while the set is replaced). The first two fail on
the linked stack whose allocation pointer never moved back and on a stack without the swap.
Throughput of the random program: 0.85 instructions per cycle
(vision-host, 85 % decode readiness, 10 % slow I-cache answers) and 0.74 (bringup-min). The
benches were also run once, outside ``make test``, with the ASAP7 RAM mapping (rtl/common/asap7
and its macro models) in place of the behavioural RAMs: both passed.

The lagged history term was measured with ``make test-fetch`` against the tree before it
(history of the same cycle in the row): loop misprediction rate of the random program in the
second half 0.333 against 0.334 at bringup-min (bound 0.34) and 0.094 against 0.089 at
vision-host; the five-trip loop of ``+loop_only`` stays without a misprediction in both
configurations, and the loop rows of the directed runs are the same as before in both
(``+long_loop``: 0.111 at bringup-min, 0.083 at vision-host). With the taken-run term as
well (as built): random program 0.173 at bringup-min and 0.045 at vision-host,
``+long_loop`` 0.000 in both, ``+conflict`` 0.488 and 0.575.

A longer global history hashed into the row (32 blocks at vision-host, 18 at bringup-min;
history bit c x R + r to row bits r and (r + 2c) mod R) was built, measured and not kept.
In the unit bench it lowered the random program's loop rate to 0.034 (vision-host) and 0.117
(bringup-min) and ``+long_loop`` to 0.029 and 0.048. On the kernels at vision-host (``make
run`` with the 100-cycle memory, grouping on) the matrix multiply's inner-loop exits became
predictable (620 to 90 mispredicts, 36,278 to 31,714 cycles in the front-end run) but sort's
data-dependent branches lost what the short history had learned (1,853 to 3,086
mispredicts, IPC 1.239 to 0.979) and CRC went from 3 to 31 mispredicts (46,011 to 46,059
cycles): the geometric mean fell. The taken-run term (Structures and sizes) gives the loop
exits without lengthening the history of branchy code.
