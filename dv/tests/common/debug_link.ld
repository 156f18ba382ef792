/* Link script of the debug-mode programs: the test program as in link.ld (main memory from
   0x8000_0000, tohost block, data), and the debug program (section .debug_program) at the
   core's DebugHaltAddr 0x8FFF_E000, below the boot stub page at 0x8FFF_F000. */
OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;
  .text : {
    *(.text.init)
    *(.text .text.*)
  }
  . = ALIGN(0x1000);
  .tohost : {
    *(.tohost)
  }
  . = ALIGN(0x40);
  .data : {
    *(.data .data.*)
  }
  _end = .;
  ASSERT(_end <= 0x800F0000, "program overlaps the stack")
  . = 0x8FFFE000;
  .debug_program : {
    *(.debug_program)
  }
  ASSERT(. <= 0x8FFFF000, "debug program overlaps the boot stub")
}
