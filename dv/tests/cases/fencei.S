# Zifencei and self-modifying code: an instruction is executed, overwritten by a store, and
# executed again after fence.i, which must fetch the new bits; the same for a whole function
# copied to a new address. Also runs FENCE in its ordinary forms.
#include "test_macros.h"

  .section .text.init
  .globl _start
_start:
  li    s0, 0
  call  patch_site
  CHECK(1, a0, 1)
  # Overwrite "li a0, 1" (addi a0, zero, 1) with "li a0, 2".
  la    t0, patch_site
  li    t1, 0x00200513
  sw    t1, 0(t0)
  fence.i
  call  patch_site
  CHECK(2, a0, 2)
  # Copy the function to a fresh buffer and run it there.
  la    t0, patch_site
  la    t1, code_buf
  lw    t2, 0(t0)
  sw    t2, 0(t1)
  lw    t2, 4(t0)
  sw    t2, 4(t1)
  li    t2, 0x00300513
  sw    t2, 0(t1)
  fence.i
  jalr  ra, t1
  CHECK(3, a0, 3)
  # Patch the copy again, run twice, then fence.i and run.
  li    t2, 0x00400513
  sw    t2, 0(t1)
  fence.i
  jalr  ra, t1
  CHECK(4, a0, 4)
  fence
  fence rw, rw
  fence w, r
  fence.tso
  PASS

  .balign 8
patch_site:
  .option push
  .option norvc
  addi  a0, zero, 1
  jalr  zero, 0(ra)
  .option pop

  .section .data
  .balign 64
code_buf:
  .zero 64

TOHOST_BLOCK
