/* Link script of the boot stub: one page at 0x8FFF_F000. */
OUTPUT_ARCH(riscv)
ENTRY(_boot)

SECTIONS
{
  . = 0x8FFFF000;
  .text : {
    *(.text .text.*)
    *(.data .data.*)
  }
}
