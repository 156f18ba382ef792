# JAL and JALR: link values, calls and returns through ra, nested calls through t0, JALR with
# an offset and with bit 0 of the target set (cleared), a jump table.
#include "test_macros.h"

  .section .text.init
  .globl _start
_start:
  li    s0, 0
  jal   ra, f1
  CHECK(1, s0, 1)
  la    t1, f2
  jalr  ra, 0(t1)
  CHECK(2, s0, 3)
  la    t1, f1
  addi  t1, t1, -3
  jalr  ra, 3(t1)
  CHECK(3, s0, 4)
  la    t1, f1
  ori   t1, t1, 1
  jalr  ra, t1
  CHECK(4, s0, 5)
  # Link value of jal.
  jal   a0, 1f
1:
  la    a1, 1b
  sub   a0, a0, a1
  CHECK(5, a0, 0)
  # Nested call with t0 as the second link register.
  call  outer
  CHECK(6, s0, 15)
  # Jump table.
  li    s1, 0
  li    s2, 0
2:
  la    t1, table
  slli  t2, s2, 3
  add   t1, t1, t2
  ld    t1, 0(t1)
  jalr  ra, t1
  addi  s2, s2, 1
  li    t2, 4
  bne   s2, t2, 2b
  CHECK(7, s1, 0x4321)
  PASS

f1:
  addi  s0, s0, 1
  ret
f2:
  addi  s0, s0, 2
  jr    ra
outer:
  mv    s3, ra
  jal   t0, inner
  addi  s0, s0, 4
  mv    ra, s3
  ret
inner:
  addi  s0, s0, 6
  jr    t0
case0:
  slli  s1, s1, 4
  ori   s1, s1, 4
  ret
case1:
  slli  s1, s1, 4
  ori   s1, s1, 3
  ret
case2:
  slli  s1, s1, 4
  ori   s1, s1, 2
  ret
case3:
  slli  s1, s1, 4
  ori   s1, s1, 1
  ret

  .section .data
  .balign 8
table:
  .dword case0, case1, case2, case3

TOHOST_BLOCK
