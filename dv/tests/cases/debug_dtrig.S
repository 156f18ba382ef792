# Data-match triggers through the debug module (RISC-V External Debug Support, "Trigger
# Module", mcontrol6 with select 1): the program waits in phase 1 while the bench's debugger
# (wh_debug_dtrig_test) sets triggers and runs dt_body and dt_user, which the program never
# runs on its own; dt_body ends in an EBREAK (the debugger sets dcsr.ebreakm). The values
# compared are in dt_data and in a3, a4, a5 and s2, set here; the M-mode handler records
# mcause and mtval of a breakpoint exception in s4 and s5 and halts by EBREAK. Spike:
# compared up to the first debug-mode entry.
#include "test_macros.h"
#include "debug_macros.h"

  .option norvc
  .section .text.init
  .globl _start
_start:
  PMP_ALLOW_ALL
  la    t0, mhandler
  csrw  mtvec, t0
  li    s11, 0
  la    s1, dt_data
  addi  s3, s1, 48
  li    a3, 0x1000
  li    a4, 0x2345
  li    a5, 0x67
  li    s2, 0x5555
  li    s4, 0
  li    s5, 0
  DBG_PHASE(1)
  REQUIRE_COVER(DebugDtrigLoad)
  REQUIRE_COVER(DebugDtrigZext)
  REQUIRE_COVER(DebugDtrigSized)
  REQUIRE_COVER(DebugDtrigStore)
  REQUIRE_COVER(DebugDtrigNapot)
  REQUIRE_COVER(DebugDtrigChain)
  REQUIRE_COVER(DebugDtrigMixedChain)
  REQUIRE_COVER(DebugDtrigMask)
  REQUIRE_COVER(DebugDtrigLr)
  REQUIRE_COVER(DebugDtrigSc)
  REQUIRE_COVER(DebugDtrigAction0)
  REQUIRE_COVER(DebugDtrigExecSize)
  PASS

  .globl dt_body, dt_lw, dt_lb, dt_sd, dt_sw, dt_sb, dt_lr, dt_sc, dt_end
  .globl dt_user, dt_handler_halt
  .balign 16
dt_body:
  ld    a6, 0(s1)
dt_lw:
  lw    a7, 8(s1)
dt_lb:
  lb    t3, 16(s1)
dt_sd:
  sd    a3, 24(s1)
dt_sw:
  sw    a4, 32(s1)
dt_sb:
  sb    a5, 40(s1)
dt_lr:
  lr.d  t4, (s3)
dt_sc:
  sc.d  t5, s2, (s3)
dt_end:
  ebreak
  j     dt_end

dt_user:
  ld    a6, 0(s1)
  ecall

  # Any trap records mcause and mtval in s4 and s5 and halts by EBREAK.
  .balign 64
mhandler:
  csrr  s5, mtval
  csrr  s4, mcause
dt_handler_halt:
  ebreak
  j     dt_handler_halt

  .data
  .balign 64
  .globl dt_data
dt_data:
  .dword 0x1122334455667788
  .dword 0x0000000080000001
  .dword 0x00000000000000ab
  .dword 0
  .dword 0
  .dword 0
  .dword 0x5555

TOHOST_BLOCK
