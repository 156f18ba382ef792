// Physical memory map the bench presents to the core, shared by the AXI slave agent and the
// reference model (which raises access faults where the bench answers with an error):
//   0x0000_1000..0x0000_1FFF  boot ROM window: the device tree blob at 0x1020 (+dtb=<file>),
//                             where Spike's boot ROM has it and where the boot stub's a1
//                             points (plain memory otherwise: a store is not refused)
//   0x0010_0000..0x0010_0FFF  HTIF window: plain memory, uncached on the core, for a tohost
//                             and fromhost that a program polls (Spike: a RAM region there,
//                             SPIKE_OPTS -m)
//   0x0200_0000..0x020B_FFFF  CLINT: msip, mtimecmp (wh_irq_device), mtime at 0x0200_BFF8
//                             (the platform time on time_i, read-only; wh_platform_mem)
//   0x0300_0000..0x0300_FFFF  error window: every access answers SLVERR
//   0x0C00_0000..0x0CFF_FFFF  PLIC registers (plain memory; source 1 routed by wh_irq_device)
//   0x1000_0000..0x1000_00FF  console UART, a 16550 (wh_console_uart; IER drives source 1)
//   0x8000_0000..0xFFFF_FFFF  main memory
//   0x1_0000_0000..0x1_0000_FFFF  high ROM window: plain memory above 4 GiB that the bench's
//                             core map (tb, BenchMemMap) makes an executable device region,
//                             so a program runs code from a second executable region
//                             (Spike: a RAM region there, SPIKE_OPTS -m)
// Every other address answers DECERR. The device windows are Spike's, so a program that
// touches them behaves alike on Spike, where the error window and the gaps are unmapped
// addresses (access faults as well). The device tree of this platform is dv/env/wh_bench.dts. PMP: 16 entries on vision-host, 8 on bringup-min, with a
// 4 KiB grain (Spike: --pmpregions=N --pmpgranularity=4096).
class wh_platform;

  localparam bit [63:0] RomLo = 64'h0000_1000;
  localparam bit [63:0] RomHi = 64'h0000_1FFF;
  localparam bit [63:0] DtbAddr = 64'h0000_1020;
  localparam bit [63:0] HtifLo = 64'h0010_0000;
  localparam bit [63:0] HtifHi = 64'h0010_0FFF;
  localparam bit [63:0] MtimeAddr = 64'h0200_BFF8;
  localparam bit [63:0] ClintLo = 64'h0200_0000;
  localparam bit [63:0] ClintHi = 64'h020B_FFFF;
  localparam bit [63:0] SlverrLo = 64'h0300_0000;
  localparam bit [63:0] SlverrHi = 64'h0300_FFFF;
  localparam bit [63:0] PlicLo = 64'h0C00_0000;
  localparam bit [63:0] PlicHi = 64'h0CFF_FFFF;
  localparam bit [63:0] UartLo = 64'h1000_0000;
  localparam bit [63:0] UartHi = 64'h1000_00FF;
  localparam bit [63:0] MemLo = 64'h8000_0000;
  localparam bit [63:0] MemHi = 64'hFFFF_FFFF;
  localparam bit [63:0] HiRomLo = 64'h1_0000_0000;
  localparam bit [63:0] HiRomHi = 64'h1_0000_FFFF;

  static function bit in_device(bit [63:0] addr);
    return (addr >= ClintLo && addr <= ClintHi) || (addr >= PlicLo && addr <= PlicHi) ||
        in_uart(addr) || (addr >= RomLo && addr <= RomHi) || (addr >= HtifLo && addr <= HtifHi) ||
        (addr >= HiRomLo && addr <= HiRomHi);
  endfunction

  static function bit in_uart(bit [63:0] addr);
    return addr >= UartLo && addr <= UartHi;
  endfunction

  static function bit in_memory(bit [63:0] addr);
    return addr >= MemLo && addr <= MemHi;
  endfunction

  static function bit in_slverr(bit [63:0] addr);
    return addr >= SlverrLo && addr <= SlverrHi;
  endfunction

  localparam int unsigned PmpRegionsMain = 16;
  localparam int unsigned PmpRegionsBringup = 8;

  static function int unsigned pmp_regions(string config_name);
    return (config_name == "bringup-min") ? PmpRegionsBringup : PmpRegionsMain;
  endfunction

  // The device windows are accessible for the model; the error window and the gaps fault.
  static function void configure_model(wh_rv_mmu mmu, string config_name);
    mmu.csr.pmp_regions = pmp_regions(config_name);
    mmu.mem_base = MemLo;
    mmu.mem_size = MemHi - MemLo + 1;
    mmu.dev_lo = '{ClintLo, PlicLo, UartLo, RomLo, HtifLo, HiRomLo};
    mmu.dev_hi = '{ClintHi, PlicHi, UartHi, RomHi, HtifHi, HiRomHi};
  endfunction

endclass
