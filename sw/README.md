# Whistler-CPU software interface

What firmware sees of the core, for machine-mode code:

- `include/wh_csr.h`: CSR addresses, fields and the performance event numbers (`WH_EV_*`) of
  the document "Registers". It works in C and in assembly (`.S`, through the C
  preprocessor); the CSR access macros (`wh_csr_read`, `wh_csr_write`, `wh_csr_set`,
  `wh_csr_clear`) are defined for C only and use GCC statement expressions.
- `wh_perf.h`, `wh_perf.c`: the performance counter driver. It programs one of the eight
  counters `mhpmcounter3..10` with an event, starts, stops, reads and writes it, reads
  `mcycle` and `minstret`, starts and stops several counters in one cycle, switches
  macro-op grouping off and on for A/B measurements, and measures the top-down breakdown
  of dispatch slots over a window ("Registers", section "Top-down accounting").

## Building

The toolchain is the bare-metal GCC for RISC-V (Debian's `gcc-riscv64-unknown-elf`, GCC 14;
the project's own programs are built with it). Compile the driver with the firmware, with
the flags the project's test programs use:

    riscv64-unknown-elf-gcc -march=rv64imac_zicsr_zifencei -mabi=lp64 -mcmodel=medany \
        -O2 -ffreestanding -Wall -I<clone>/sw -c <clone>/sw/wh_perf.c -o wh_perf.o

and compile every source that includes `wh_perf.h` with `-I<clone>/sw` and the same
`-march`, `-mabi` and `-mcmodel`. Where only the CSR header is wanted, add
`-I<clone>/sw/include` and include `wh_csr.h`.

- `-march=rv64imac_zicsr_zifencei`: the core's ISA. GCC 12 and later need `_zicsr` for the
  CSR instructions the driver and the header's macros emit, and `_zifencei` for FENCE.I.
  The core has no F or D extension: do not add them, and do not build with `-march=native`.
  Firmware that uses the cache-block operations (`cbo.clean`, `cbo.flush`, `cbo.inval`,
  `cbo.zero`; integration guide, "AXI4 master") adds `_zicbom_zicboz`, which GCC 14 accepts.
- `-mabi=lp64`: integer calling convention, no floating-point registers.
- `-mcmodel=medany`: main memory starts at 0x8000_0000 in the default memory map, outside
  the +-2 GiB around address 0 that the default `medlow` model reaches.
- `-ffreestanding`: the driver needs no C library; it includes only `<stdint.h>`, and its
  64-bit divisions compile to the M extension's `divu`.

The driver's functions access machine-mode CSRs and must run in M-mode. S-mode and U-mode
code reads the counters as `cycle`, `instret` and `hpmcounter3..10` where `mcounteren` (and,
for U-mode, `scounteren`) allows it.

## Tests

`make topdown.vision-host` and `make topdown.bringup-min` build `dv/tests/cases/sw_topdown.c`
with this driver (the flags above) and run it on the core. It calls `wh_topdown_begin`,
`wh_topdown_end` and `wh_topdown_permille` (and through them `wh_perf_program`,
`wh_perf_write`, `wh_perf_read`, `wh_perf_cycles`, `wh_perf_instret` and
`wh_perf_inhibit_swap`), then `wh_perf_start` and `wh_perf_stop` on a counter of retired
instructions, and the driver's refusal of counter numbers outside 3..10; the check fails
unless the breakdown adds up and every start and stop check holds. The same program is
compared with Spike's commit log by `make prog.<config>.sw_topdown`.

`wh_perf_grouping` writes the custom CSR `mwhctl` (0x7C0), which Spike does not have: the
register-header program (`dv/tests/cases/csr_header.c`, `make prog.<config>.csr_header`)
calls it after the part of the run that Spike checks, turning grouping off and on and reading
the bit back, checked by the reference model. The grouping switch itself is also tested
through the bench's boot code, which sets the same bit for the `progalt.*` runs.
