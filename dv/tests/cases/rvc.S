# RV64C: every compressed form the machine supports, including the stack-pointer forms,
# compressed branches and jumps, and 32-bit instructions that straddle a 16-byte fetch block
# (the assembler's alignment puts them at odd parcel positions).
#include "test_macros.h"

  .section .text.init
  .globl _start
_start:
  .option push
  .option rvc
  la    sp, stack_top
  c.li  a0, 31
  c.addi a0, -1
  CHECK(1, a0, 30)
  c.lui a1, 0x1f
  CHECK(2, a1, 0x1f000)
  c.addiw a0, 2
  CHECK(3, a0, 32)
  c.addi16sp sp, -64
  c.addi4spn a2, sp, 16
  sub   a3, a2, sp
  CHECK(4, a3, 16)
  c.slli a0, 3
  CHECK(5, a0, 256)
  c.srli a0, 2
  CHECK(6, a0, 64)
  li    a4, -64
  c.srai a4, 3
  CHECK(7, a4, -8)
  c.andi a4, 0x1d
  CHECK(8, a4, 0x18)
  c.mv  a5, a4
  c.add a5, a0
  CHECK(9, a5, 0x58)
  c.sub a5, a4
  c.xor a5, a4
  c.or  a5, a4
  c.and a5, a0
  CHECK(10, a5, 0x40)
  li    a5, 0x7fffffff
  c.addw a5, a0
  CHECK(11, a5, 0xffffffff8000003f)
  c.subw a5, a0
  CHECK(12, a5, 0x7fffffff)
  # Loads and stores, register and stack-pointer based.
  li    s0, 0x1122334455667788
  c.sdsp s0, 8(sp)
  c.ldsp s1, 8(sp)
  CHECK(13, s1, 0x1122334455667788)
  c.swsp s0, 4(sp)
  c.lwsp a0, 4(sp)
  CHECK(14, a0, 0x55667788)
  mv    a2, sp
  c.sd  s0, 16(a2)
  c.ld  a3, 16(a2)
  CHECK(15, a3, 0x1122334455667788)
  c.sw  s0, 24(a2)
  c.lw  a3, 24(a2)
  CHECK(16, a3, 0x55667788)
  # Branches and jumps.
  li    a0, 0
  c.beqz a0, 1f
  c.li  a0, 5
1:
  c.bnez a0, 9f
  c.li  a1, 1
  c.bnez a1, 2f
  c.j   9f
2:
  c.j   3f
  c.j   9f
3:
  la    a4, func
  c.jalr a4
  CHECK(17, a1, 2)
  la    a4, 4f
  c.jr  a4
  c.j   9f
4:
  # 32-bit instructions at odd parcel positions, across fetch block boundaries.
  .balign 16
  c.nop
  addi  a0, zero, 1
  addi  a0, a0, 2
  addi  a0, a0, 3
  c.addi a0, 4
  addi  a0, a0, 5
  addi  a0, a0, 6
  c.nop
  addi  a0, a0, 7
  CHECK(18, a0, 28)
  c.addi16sp sp, 64
  PASS
9:
  EXIT_CODE(99)

func:
  c.addi a1, 1
  c.jr  ra
  .option pop

  .section .data
  .balign 16
stack:
  .zero 256
stack_top:

TOHOST_BLOCK
