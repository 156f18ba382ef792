# Start-up code of the C programs: stack and global pointer, .bss cleared, a machine-mode
# trap handler that ends the run with a failure, main() called, and its return code reported
# through tohost as (code << 1) | 1 (0 passes).

  .section .text.init
  .globl _start
_start:
  .option push
  .option norelax
  la    gp, __global_pointer$
  .option pop
  la    sp, __stack_top
  la    t0, wh_trap_fail
  csrw  mtvec, t0
  la    t0, __bss_start
  la    t1, __bss_end
1:
  bgeu  t0, t1, 2f
  sd    zero, 0(t0)
  addi  t0, t0, 8
  j     1b
2:
  call  main
  j     wh_exit

# Any trap in a C program is a failure; the code is 0x100 + mcause.
  .balign 4
wh_trap_fail:
  csrr  a0, mcause
  addi  a0, a0, 0x100
  j     wh_exit

  .globl wh_exit
wh_exit:
  slli  a0, a0, 1
  ori   a0, a0, 1
  la    t0, tohost
3:
  sd    a0, 0(t0)
  j     3b

  .section .tohost, "aw", @progbits
  .balign 64
  .globl tohost
tohost:
  .dword 0
  .balign 64
  .globl fromhost
fromhost:
  .dword 0
