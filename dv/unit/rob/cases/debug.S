# Debug mode at the top level: a halt request from the bench's debug agent, EBREAK into debug
# mode, three single steps (one over a taken jump), EBREAK and an exception inside the debug
# program, dcsr.stopcount, EBREAK from U-mode with ebreaku and a change of dcsr.prv, and the
# illegal cases outside debug mode (dcsr access, DRET).
# Run with the bench's halt request at a cycle inside the wait loop, e.g. +debug_req_at=2000
# (the program waits up to 100000 loop iterations and fails with code 3 without a halt).
# The debug program at 0x8FFF_E000 (dcsr.cause, dpc) records what it saw in dbg_data; the
# test program checks it. Registers t3, t4, a6, a7, s8, s9 belong to the debug program.
# Built without RVC so that every instruction is 4 bytes (dpc + 4 skips an EBREAK), like the
# suite's assembly programs but with its own link script:
#   riscv64-unknown-elf-gcc -march=rv64imac_zicsr_zifencei -mabi=lp64 -mcmodel=medany
#     -nostdlib -nostartfiles -static -Wl,--no-relax -Idv/tests/common
#     -T dv/unit/rob/cases/debug_link.ld dv/unit/rob/cases/debug.S -o debug.elf
#include "test_macros.h"

#define DBG_CNT      0
#define DBG_REENTER  8
#define DBG_HALT_DPC 16
#define DBG_HALT_DCSR 24
#define DBG_EBRK_DPC 32
#define DBG_STEP_N   40
#define DBG_STEPS    48
#define DBG_STOP_CYC 72
#define DBG_STOP_INS 80
#define DBG_EXC      88
#define DBG_REENTERED 96
#define DBG_U_DCSR   104
#define DBG_RESUME   112
#define DBG_RUN_CYC  120

#define DCSR_STEP      0x4
#define DCSR_STOPCOUNT 0x400
#define DCSR_EBREAKU   0x1000
#define DCSR_EBREAKM   0x8000
#define CSR_DCSR       0x7b0
#define CSR_DPC        0x7b1
#define CSR_DSCRATCH0  0x7b2

  .option norvc
  .section .text.init
  .globl _start
_start:
  la    t0, handler
  csrw  mtvec, t0
  li    s10, 0                 # illegal-instruction traps taken
  # Outside debug mode dcsr and DRET are illegal.
  csrr  a0, CSR_DCSR
  CHECK(1, s10, 1)
  dret
  CHECK(2, s10, 2)

  # Wait for the halt request; the debug program counts its entries in DBG_CNT.
  la    s0, dbg_data
  li    s1, 0
  li    s3, 100000
wait_loop:
  addi  s1, s1, 1
  ld    a0, DBG_CNT(s0)
  bnez  a0, halted
  blt   s1, s3, wait_loop
wait_end:
  EXIT_CODE(3)
halted:
  # Entered from the wait loop: cause 3 (halt request), prv 3 (M), dpc inside the loop.
  ld    a0, DBG_HALT_DCSR(s0)
  srli  a1, a0, 6
  andi  a1, a1, 7
  CHECK(4, a1, 3)
  andi  a1, a0, 3
  CHECK(5, a1, 3)
  srli  a1, a0, 28
  CHECK(6, a1, 4)
  ld    a0, DBG_HALT_DPC(s0)
  la    a1, wait_loop
  bltu  a0, a1, fail_dpc
  la    a1, wait_end
  bgeu  a0, a1, fail_dpc
  # Inside the debug program: EBREAK restarted it, the misaligned load went to the
  # exception address, stopcount stopped mcycle and minstret.
  ld    a0, DBG_REENTERED(s0)
  CHECK(7, a0, 1)
  ld    a0, DBG_EXC(s0)
  CHECK(8, a0, 1)
  ld    a0, DBG_STOP_CYC(s0)
  CHECK(9, a0, 0)
  ld    a0, DBG_STOP_INS(s0)
  CHECK(10, a0, 0)
  ld    a0, DBG_RUN_CYC(s0)
  beqz  a0, fail_run
  ld    a0, DBG_CNT(s0)
  CHECK(11, a0, 2)             # the halt and the EBREAK re-entry
  # The debug program set ebreakm and ebreaku: EBREAK enters debug mode (cause 1), which
  # resumes after it with dcsr.step set.
  li    s2, 0
ebreak_site:
  ebreak
step1:
  addi  s2, s2, 1
step2:
  j     step3
  addi  s2, s2, 100            # skipped by the jump
step3:
  addi  s2, s2, 1
after_steps:
  CHECK(12, s2, 2)
  ld    a0, DBG_EBRK_DPC(s0)
  la    a1, ebreak_site
  CHECK_REG(13, a0, a1)
  ld    a0, DBG_STEP_N(s0)
  CHECK(14, a0, 3)
  ld    a0, DBG_STEPS(s0)
  la    a1, step2
  CHECK_REG(15, a0, a1)
  ld    a0, DBG_STEPS + 8(s0)
  la    a1, step3
  CHECK_REG(16, a0, a1)
  ld    a0, DBG_STEPS + 16(s0)
  la    a1, after_steps
  CHECK_REG(17, a0, a1)
  CHECK(18, s10, 2)            # no trap since the DRET check
  # EBREAK in U-mode with ebreaku: the debug program sees prv 0 and resumes in M-mode.
  ENTER_U(user_code)
user_code:
  ebreak
  csrr  a0, mstatus            # legal: the hart is in M-mode again
  CHECK(19, s10, 2)
  ld    a0, DBG_U_DCSR(s0)
  andi  a1, a0, 3
  CHECK(20, a1, 0)
  srli  a1, a0, 6
  andi  a1, a1, 7
  CHECK(21, a1, 1)
  ld    a0, DBG_CNT(s0)
  CHECK(22, a0, 7)             # halt, re-entry, EBREAK, three steps, EBREAK from U
  PASS
fail_dpc:
  EXIT_CODE(23)
fail_run:
  EXIT_CODE(24)

  # Illegal instruction: count it and skip the instruction; anything else fails.
handler:
  csrr  t0, mcause
  li    t1, 2
  bne   t0, t1, bad_trap
  addi  s10, s10, 1
  SKIP_MRET
bad_trap:
  EXIT_CODE(25)

# ------------------------------------------------------------------------------------------
# Debug program: debug-mode entries and EBREAK in debug mode at +0, other exceptions at +8.
# ------------------------------------------------------------------------------------------
  .section .debug_program, "ax", @progbits
  .globl dbg_halt_entry
dbg_halt_entry:
  j     dbg_entry
  nop
dbg_exception_entry:
  j     dbg_exception

dbg_entry:
  la    a7, dbg_data
  ld    a6, DBG_CNT(a7)
  addi  a6, a6, 1
  sd    a6, DBG_CNT(a7)
  ld    t3, DBG_REENTER(a7)
  bnez  t3, dbg_reentered
  csrr  t3, CSR_DCSR
  srli  t4, t3, 6
  andi  t4, t4, 7
  li    a6, 3
  beq   t4, a6, dbg_halt
  li    a6, 1
  beq   t4, a6, dbg_ebreak
  li    a6, 4
  beq   t4, a6, dbg_step
  # Unexpected cause: end the run from the debug program.
  EXIT_CODE(26)

dbg_halt:
  sd    t3, DBG_HALT_DCSR(a7)
  csrr  t4, CSR_DPC
  sd    t4, DBG_HALT_DPC(a7)
  csrw  CSR_DSCRATCH0, t4
  # stopcount: mcycle and minstret do not move in debug mode.
  li    t4, DCSR_STOPCOUNT
  csrs  CSR_DCSR, t4
  csrr  t3, mcycle
  csrr  t4, minstret
  nop
  nop
  csrr  s8, mcycle
  csrr  s9, minstret
  sub   s8, s8, t3
  sub   s9, s9, t4
  sd    s8, DBG_STOP_CYC(a7)
  sd    s9, DBG_STOP_INS(a7)
  # Without stopcount mcycle counts.
  li    t4, DCSR_STOPCOUNT
  csrc  CSR_DCSR, t4
  csrr  t3, mcycle
  nop
  csrr  s8, mcycle
  sub   s8, s8, t3
  sd    s8, DBG_RUN_CYC(a7)
  # EBREAK in debug mode restarts the debug program with dcsr and dpc unchanged.
  li    t3, 1
  sd    t3, DBG_REENTER(a7)
  ebreak
  EXIT_CODE(27)
dbg_reentered:
  sd    zero, DBG_REENTER(a7)
  li    t3, 1
  sd    t3, DBG_REENTERED(a7)
  csrr  t3, CSR_DPC
  csrr  t4, CSR_DSCRATCH0
  bne   t3, t4, dbg_fail
  # A misaligned load in debug mode goes to the exception address.
  la    t3, dbg_after_exception
  sd    t3, DBG_RESUME(a7)
  ld    t4, 1(a7)
  EXIT_CODE(28)
dbg_exception:
  la    a7, dbg_data
  li    t3, 1
  sd    t3, DBG_EXC(a7)
  ld    t3, DBG_RESUME(a7)
  jr    t3
dbg_after_exception:
  li    t4, DCSR_EBREAKM | DCSR_EBREAKU
  csrs  CSR_DCSR, t4
  dret

dbg_ebreak:
  andi  t4, t3, 3
  beqz  t4, dbg_ebreak_user
  csrr  t4, CSR_DPC
  sd    t4, DBG_EBRK_DPC(a7)
  addi  t4, t4, 4
  csrw  CSR_DPC, t4
  li    t4, DCSR_STEP
  csrs  CSR_DCSR, t4
  dret
dbg_ebreak_user:
  sd    t3, DBG_U_DCSR(a7)
  csrr  t4, CSR_DPC
  addi  t4, t4, 4
  csrw  CSR_DPC, t4
  li    t4, 3                  # resume in M-mode
  csrs  CSR_DCSR, t4
  dret

dbg_step:
  ld    t4, DBG_STEP_N(a7)
  slli  a6, t4, 3
  add   a6, a6, a7
  csrr  t3, CSR_DPC
  sd    t3, DBG_STEPS(a6)
  addi  t4, t4, 1
  sd    t4, DBG_STEP_N(a7)
  li    a6, 3
  bne   t4, a6, 1f
  li    t4, DCSR_STEP
  csrc  CSR_DCSR, t4
1:
  dret
dbg_fail:
  EXIT_CODE(29)

  .data
  .balign 64
dbg_data:
  .fill 16, 8, 0

TOHOST_BLOCK
