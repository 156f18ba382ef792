# A trap before firmware writes mtvec (RISC-V privileged specification, "Reset": mtvec's
# reset value is implementation-defined; integration guide, "Reset": it is the reset
# address). The program never writes mtvec. Its first run finds mcause = 0 and performs a
# load from an address outside every region, which takes a load access fault; the trap goes
# to the reset address, where the bench's boot stub runs again and enters the program a
# second time. The second run finds mcause = 5 and checks mtval and mepc. A core whose mtvec
# reset value is 0 traps into the debug region, where every fetch outside debug mode faults
# again: the run never ends. Spike resets mtvec to 0 (and loops there): from
# wh_spike_until_begin on only the reference model checks the run, and Spike stops after a
# bounded number of instructions (wh_spike_bounded).
#include "test_macros.h"

  .equ NO_REGION, 0x2000000000

  .option norvc
  .section .text.init
  .globl _start
_start:
  csrr  t0, mcause
  bnez  t0, second_run
  li    a0, NO_REGION
  .globl wh_spike_until_begin
wh_spike_until_begin:
fault_insn:
  ld    a1, 0(a0)
  EXIT_CODE(1)
second_run:
  CHECK(2, t0, 5)
  csrr  t1, mtval
  li    t2, NO_REGION
  CHECK_REG(3, t1, t2)
  csrr  t1, mepc
  la    t2, fault_insn
  CHECK_REG(4, t1, t2)
  csrr  t1, mtvec
  CHECK(5, t1, 0x8ffff000)
  PASS
  .globl wh_spike_bounded
wh_spike_bounded:

  /* The range Spike is not compared over ends above the boot stub (0x8FFF_F000), which the
     trap enters: the comparison ends at the faulting load. */
  .globl wh_spike_until_end
  .set  wh_spike_until_end, 0x90000000

TOHOST_BLOCK
