/* Link script of the test programs: code and data in main memory from 0x8000_0000, the
   tohost/fromhost block Spike polls, a 64 KiB stack below 0x8010_0000, and code that must
   sit at a fixed place (.farcode, from 0x801F_F000, across the 2 MiB boundary at
   0x8020_0000), and code of the bench's high ROM window (.hirom, from 0x1_0000_0000, an
   executable device region above 4 GiB). The boot stub is linked separately at 0x8FFF_F000,
   above every program. */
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
  .rodata : {
    *(.rodata .rodata.* .srodata .srodata.*)
  }
  .data : {
    *(.data .data.*)
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  }
  .bss (NOLOAD) : {
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(8);
    __bss_end = .;
  }
  _end = .;
  .farcode 0x801FF000 : {
    *(.farcode)
  }
  .hirom 0x100000000 : {
    *(.hirom)
  }
  __stack_top = 0x80100000;
  ASSERT(_end <= 0x800F0000, "program overlaps the stack")
}
