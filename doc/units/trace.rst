Instruction trace port
======================

``wh_etrace`` (``rtl/trace/``, encodings in ``wh_etrace_pkg``) drives the instruction trace
ingress port of "Efficient Trace for RISC-V" (chapter "Hart to encoder interface", section
"Instruction Trace Interface"), in its multiple-retirement form: CommitWidth blocks a cycle
(4 at vision-host, 2 at bringup-min), enough for every retirement of a cycle to end a block.
The port is ``wh_core``'s ``etrace_*`` outputs; its signals and their meaning for an encoder
or a checker are in the integration document ("Instruction trace port"). This page gives how
the blocks are built.

Interfaces
----------

* ``trace_i`` (``wh_trace_if.monitor``): the ROB's commit trace register (``wh_rob_trace``):
  per slot the PC, the encoding (16 bits for a compressed instruction), the compressed flag
  and the branch type (4 not taken, 5 taken, 0 otherwise); per cycle the trap, interrupt,
  cause, ``tval``, the trap's PC and the privilege.
* ``asid_i``: ``satp.ASID`` from the CSR file (``wh_ctrl_if.satp`` bits 59:44);
  ``debug_mode_i``: ``wh_sys_if.halted``. Both are registered here in the cycle of the commit
  decision and again in the cycle the commit trace register loads (from the commit
  broadcast, one cycle later), so they describe the same retirement cycle: a write of
  ``satp`` retires with the old ASID, the instructions after it (fetched after its flush)
  carry the new one; DRET is traced in debug mode, a debug-mode entry in the mode it
  interrupts.
* Outputs: ``itype_o``, ``iretire_o``, ``ilastsize_o``, ``iaddr_o`` per block, ``cause_o``,
  ``tval_o``, ``priv_o``, ``context_o`` per cycle.

Function
--------

1. Type of each retired slot: the ROB's branch type when non-zero; otherwise from the
   encoding: JAL (C.J as JAL x0) and JALR (C.JR as JALR x0, C.JALR as JALR x1) after the
   specification's jump classification ("Jump classification and target inference": calls
   link x1 or x5, returns jump from x1 or x5 linking neither, a co-routine swap links one and
   jumps from the other, jumps link x0, everything else is "other"; JAL and JALR with
   rs1 = x0, whose target is the immediate alone, are inferable, every other JALR
   uninferable), MRET, SRET and DRET as 3; everything else 0.
2. Block of each slot: the number of slots before it with a non-zero type (a prefix count).
   The instructions of block b are the retired slots with that number, so each block ends
   with its first special instruction and the last block with the last retirement.
3. Per block: ``iretire`` = the sum of 1 (compressed) or 2 halfwords over its slots,
   ``ilastsize`` = 1 unless its last slot is compressed, ``iaddr`` = the PC of its first slot,
   ``itype`` = the type of its last slot.
4. A trap of the cycle is reported on the block after the last special instruction: itype 1
   (exception) or 2 (interrupt, and a debug-mode entry); when that block retires nothing its
   ``iaddr`` is the trap's PC (the excepting or interrupted instruction). The ROB decides traps
   only at its head: an exception or interrupt retires nothing in its cycle, except a WFI that
   an interrupt wakes or a finished memory access at the ROB head, which retires as block 0
   with itype 2. A trap therefore always falls on block 0, never beyond the last block.
5. ``cause``, ``tval`` come from the commit trace (the trap's), ``priv`` is the commit trace's
   privilege, or 4 in debug mode; ``context`` the ASID.

Timing
------

The ROB registers its commit decision (the commit broadcast, cycle C+1 for a decision in C),
the commit trace register loads from it in C+1 and shows the retirement in C+2; the port's
registers load one cycle later, so the port shows in cycle C+3 what retired in C. ``itype`` and ``iretire`` are
reset and are zero in every cycle without a retirement or trap; the address, size and
per-cycle fields are loaded only in cycles with one (they hold their value otherwise). There is
no handshake: an encoder must take a cycle's blocks in that cycle (the specification's optional
stall is not provided).

Structures
----------

CommitWidth x (4 + 4 + 1 + 64) bits of block registers, 64 + 64 + 5 + 3 + 16 bits of per-cycle
registers, the ASID and debug-mode registers, and per slot a decoder of the jump encodings.

Verification
------------

The bound checker ``dv/assertions/trace/`` checks the port's structure in every top-level
run: blocks are used from block 0 upwards with no empty block before a used one, itype 1 or 2
appears only on block 0, which is then the newest used block, a block of itype 0 retires
something and is the last used block, the sizes add up (``iretire`` at least 2 when
``ilastsize`` is 1), the halfwords of a cycle equal those the commit trace retired, and the
block after one that ends sequentially (itype 0 or 4), in the same cycle or a later one,
starts right after it (so a taken branch reported as not taken fails a run; a bench built
with the taken and not-taken codes of the ROB swapped in ``wh_etrace`` failed ``branch.S`` on
bringup-min with this assertion). The bench's E-Trace checker
(``dv/env/wh_etrace_checker.sv``) rebuilds the program flow from the port and the program
image in every top-level run and compares each instruction address, trap and itype with the
commit stream (test plan, "E-Trace program flow").
