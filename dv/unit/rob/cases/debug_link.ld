/* Link script of the debug-mode program: the test program in main memory from 0x8000_0000
   (as the suite's programs), the debug program at the core's debug halt address 0x8FFF_E000,
   below the boot stub at 0x8FFF_F000. */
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
  . = 0x8FFFE000;
  .debug_program : {
    *(.debug_program)
  }
  ASSERT(. <= 0x8FFFF000, "debug program overlaps the boot stub")
}
