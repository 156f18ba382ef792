// The register header against the core: every CSR address the header defines is read with the
// address from the header as the instruction's immediate (an address the core does not
// implement raises an illegal-instruction exception, and the start-up code's trap handler
// fails the run), and every field mask and value the header defines is written where the
// document "Registers" makes it writable and read back (a legal value each, after the WARL
// rules there). Addresses that are accessible in debug mode only (dcsr, dpc, dscratch0,
// dscratch1) must trap here with the header's address in the instruction that mtval reports,
// and the debug region must fault at the header's halt and exception addresses.
//
// The first part is compared with Spike: standard registers whose values Spike and the core
// share. From wh_spike_until_begin on only the reference model checks the run: the custom
// registers (mwhctl, mbuserr) that Spike lacks, the event selectors mhpmevent3..10 (hardwired
// to 0 on Spike), the counters written and read back (Spike's hpm counters are hardwired and
// its counts differ), scountovf (it reflects the selectors' OF bits), the bus-error interrupt
// bit 24 (custom), the trigger registers (Spike's reset values are its own), FIOM (Spike reads
// it 0) and mstatus written with ones (Spike keeps FS writable without F). Where Spike and
// the bench platform reset differently (the CLINT's mtimecmp, PMP entry 0) the program sets
// the value first.
//
// Not checked: the dcsr fields (dcsr is accessible in debug mode only; the debug tests read
// it through the debugger), and so an address of a debug-mode register is told apart only
// from the M-mode registers, not from an unimplemented address, which traps alike; the
// mbuserr fields other than its reset value (a record needs a bench-injected bus error: the
// bus-error programs check them). main() returns the number of the first check that failed,
// 0 when every check held.
#include <stdint.h>

#include "include/wh_csr.h"
#include "wh_perf.h"

// One CSR instruction with the address as the immediate: the assembler rejects an address
// that is not a constant, and the core decodes exactly the header's value.
#define CSR_READ(a)                                                   \
  ({                                                                  \
    unsigned long v_;                                                 \
    __asm__ volatile("csrr %0, %1" : "=r"(v_) : "i"(a) : "memory");  \
    v_;                                                               \
  })
#define CSR_WRITE(a, v) \
  __asm__ volatile("csrw %0, %1" ::"i"(a), "r"((unsigned long)(v)) : "memory")
#define CSR_SET(a, v) \
  __asm__ volatile("csrs %0, %1" ::"i"(a), "r"((unsigned long)(v)) : "memory")
#define CSR_CLEAR(a, v) \
  __asm__ volatile("csrc %0, %1" ::"i"(a), "r"((unsigned long)(v)) : "memory")

// mstatus bits that the document fixes outside the header's fields: UXL = SXL = 2.
#define MSTATUS_XLEN_FIELDS 0x0000000A00000000UL
#define MSTATUS_FIELDS                                                                       \
  (WH_MSTATUS_SIE | WH_MSTATUS_MIE | WH_MSTATUS_SPIE | WH_MSTATUS_MPIE | WH_MSTATUS_SPP |  \
   WH_MSTATUS_MPP_MASK | WH_MSTATUS_MPRV | WH_MSTATUS_SUM | WH_MSTATUS_MXR |               \
   WH_MSTATUS_TVM | WH_MSTATUS_TW | WH_MSTATUS_TSR)
// Standard interrupts (Spike has them all; bit 24 is checked in the model-only part).
#define IRQ_STANDARD                                                                        \
  (WH_IRQ_SSI | WH_IRQ_MSI | WH_IRQ_STI | WH_IRQ_MTI | WH_IRQ_SEI | WH_IRQ_MEI |          \
   WH_IRQ_LCOFI)
#define IRQ_DELEGABLE (WH_IRQ_SSI | WH_IRQ_STI | WH_IRQ_SEI | WH_IRQ_LCOFI)
#define ENVCFG_FIELDS (WH_ENVCFG_FIOM | WH_ENVCFG_CBIE_MASK | WH_ENVCFG_CBCFE | WH_ENVCFG_CBZE)
#define MENVCFG_FIELDS (ENVCFG_FIELDS | WH_MENVCFG_ADUE | WH_MENVCFG_PBMTE | WH_MENVCFG_STCE)
#define HPM_BITS (((1UL << WH_HPM_COUNTERS) - 1) << WH_HPM_FIRST)
#define HPMEVENT_FILTERS (WH_HPMEVENT_MINH | WH_HPMEVENT_SINH | WH_HPMEVENT_UINH)
// Encoding of a CSR instruction: the address in bits 31:20, SYSTEM opcode.
#define INSN_CSR(insn) ((insn) >> 20)
#define INSN_OPCODE(insn) ((insn) & 0x7FUL)
#define OPCODE_SYSTEM 0x73UL
#define CAUSE_ILLEGAL_INSTRUCTION 2
#define CAUSE_LOAD_ACCESS 5
#define CAUSE_NONE 0xFFFFUL
// The bench platform's CLINT timer compare (integration guide, "Memory map"); Spike's CLINT
// is at the same address. Its reset value differs between the two (Spike's 0 makes MTIP
// pending), so the program sets it to its maximum before it reads mip.
#define CLINT_MTIMECMP 0x02004000UL

_Static_assert(WH_HPM_FIRST == 3, "mhpmcounter3 is the first programmable counter");
_Static_assert(WH_HPM_COUNTERS == 8, "the reads below cover eight counters");

static volatile unsigned long fail_first;
static volatile unsigned long checks_done;
static volatile unsigned long sink;

// The record of the expected-trap handler below: mcause and mtval of the last trap.
volatile unsigned long hdr_trap_rec[2];

// A handler for the probes that must trap: it records mcause and mtval and skips the
// (32-bit) instruction. The start-up code's handler, which fails the run, is restored after
// each probe.
__asm__(
    "  .section .text\n"
    "  .balign 4\n"
    "hdr_trap:\n"
    "  addi  sp, sp, -16\n"
    "  sd    t0, 0(sp)\n"
    "  sd    t1, 8(sp)\n"
    "  la    t0, hdr_trap_rec\n"
    "  csrr  t1, mcause\n"
    "  sd    t1, 0(t0)\n"
    "  csrr  t1, mtval\n"
    "  sd    t1, 8(t0)\n"
    "  csrr  t1, mepc\n"
    "  addi  t1, t1, 4\n"
    "  csrw  mepc, t1\n"
    "  ld    t0, 0(sp)\n"
    "  ld    t1, 8(sp)\n"
    "  addi  sp, sp, 16\n"
    "  mret\n");

static void check(unsigned long num, int ok) {
  checks_done = checks_done + 1;
  if (!ok && fail_first == 0) {
    fail_first = num;
  }
}

// Around a probe: the recording handler in, the record cleared; then the fail handler back.
static unsigned long probe_begin(void) {
  unsigned long handler;
  __asm__ volatile("la %0, hdr_trap" : "=r"(handler));
  hdr_trap_rec[0] = CAUSE_NONE;
  hdr_trap_rec[1] = 0;
  unsigned long old = CSR_READ(WH_CSR_MTVEC);
  CSR_WRITE(WH_CSR_MTVEC, handler);
  return old;
}

static void probe_end(unsigned long old) { CSR_WRITE(WH_CSR_MTVEC, old); }

// A CSR that is accessible in debug mode only: the read must raise an illegal-instruction
// exception whose mtval is the instruction, with the header's address in it.
#define DEBUG_ONLY_CSR(num, a)                                                        \
  do {                                                                                \
    unsigned long old_ = probe_begin();                                               \
    sink = CSR_READ(a);                                                               \
    probe_end(old_);                                                                  \
    check(num, hdr_trap_rec[0] == CAUSE_ILLEGAL_INSTRUCTION);                         \
    check(num, INSN_CSR(hdr_trap_rec[1]) == (unsigned long)(a));                      \
    check(num, INSN_OPCODE(hdr_trap_rec[1]) == OPCODE_SYSTEM);                        \
  } while (0)

// A load in the debug region: a load access fault with mtval = the address.
static void debug_region_load(unsigned long num, unsigned long addr) {
  unsigned long old = probe_begin();
  unsigned long v;
  __asm__ volatile(
      ".option push\n"
      ".option norvc\n"
      "ld %0, 0(%1)\n"
      ".option pop\n"
      : "=r"(v)
      : "r"(addr)
      : "memory");
  probe_end(old);
  sink = v;
  check(num, hdr_trap_rec[0] == CAUSE_LOAD_ACCESS);
  check(num, hdr_trap_rec[1] == addr);
}

// Every address of the header that Spike implements as the core does, read once.
static void read_shared_addresses(void) {
  sink = CSR_READ(WH_CSR_SSTATUS);
  sink = CSR_READ(WH_CSR_SIE);
  sink = CSR_READ(WH_CSR_STVEC);
  sink = CSR_READ(WH_CSR_SCOUNTEREN);
  sink = CSR_READ(WH_CSR_SSCRATCH);
  sink = CSR_READ(WH_CSR_SEPC);
  sink = CSR_READ(WH_CSR_SCAUSE);
  sink = CSR_READ(WH_CSR_STVAL);
  sink = CSR_READ(WH_CSR_SIP);
  sink = CSR_READ(WH_CSR_SATP);
  sink = CSR_READ(WH_CSR_MSTATUS);
  sink = CSR_READ(WH_CSR_MISA);
  sink = CSR_READ(WH_CSR_MEDELEG);
  sink = CSR_READ(WH_CSR_MIDELEG);
  sink = CSR_READ(WH_CSR_MIE);
  sink = CSR_READ(WH_CSR_MTVEC);
  sink = CSR_READ(WH_CSR_MCOUNTEREN);
  sink = CSR_READ(WH_CSR_MCOUNTINHIBIT);
  sink = CSR_READ(WH_CSR_MSCRATCH);
  sink = CSR_READ(WH_CSR_MEPC);
  sink = CSR_READ(WH_CSR_MCAUSE);
  sink = CSR_READ(WH_CSR_MTVAL);
  sink = CSR_READ(WH_CSR_MIP);
  // Counters: compared by register number only (their counts differ from Spike's).
  sink = CSR_READ(WH_CSR_MCYCLE);
  sink = CSR_READ(WH_CSR_MINSTRET);
  sink = CSR_READ(WH_CSR_CYCLE);
  sink = CSR_READ(WH_CSR_TIME);
  sink = CSR_READ(WH_CSR_INSTRET);
  sink = CSR_READ(WH_CSR_MVENDORID);
  sink = CSR_READ(WH_CSR_MARCHID);
  sink = CSR_READ(WH_CSR_MIMPID);
  sink = CSR_READ(WH_CSR_MHARTID);
  sink = CSR_READ(WH_CSR_SENVCFG);
  sink = CSR_READ(WH_CSR_STIMECMP);
  sink = CSR_READ(WH_CSR_MENVCFG);
  sink = CSR_READ(WH_CSR_PMPCFG0);
  sink = CSR_READ(WH_CSR_PMPCFG0 + 2);
  sink = CSR_READ(WH_CSR_PMPADDR0 + 0);
  sink = CSR_READ(WH_CSR_PMPADDR0 + 1);
  sink = CSR_READ(WH_CSR_PMPADDR0 + 2);
  sink = CSR_READ(WH_CSR_PMPADDR0 + 3);
  sink = CSR_READ(WH_CSR_PMPADDR0 + 4);
  sink = CSR_READ(WH_CSR_PMPADDR0 + 5);
  sink = CSR_READ(WH_CSR_PMPADDR0 + 6);
  sink = CSR_READ(WH_CSR_PMPADDR0 + 7);
  sink = CSR_READ(WH_CSR_PMPADDR0 + 8);
  sink = CSR_READ(WH_CSR_PMPADDR0 + 9);
  sink = CSR_READ(WH_CSR_PMPADDR0 + 10);
  sink = CSR_READ(WH_CSR_PMPADDR0 + 11);
  sink = CSR_READ(WH_CSR_PMPADDR0 + 12);
  sink = CSR_READ(WH_CSR_PMPADDR0 + 13);
  sink = CSR_READ(WH_CSR_PMPADDR0 + 14);
  sink = CSR_READ(WH_CSR_PMPADDR0 + 15);
  sink = CSR_READ(WH_CSR_SCOUNTOVF);
  sink = CSR_READ(WH_CSR_MCONFIGPTR);
}

// A field that is writable: set it, it reads 1; clear it, it reads 0.
#define RW_BITS(num, a, bits)                         \
  do {                                                \
    CSR_SET(a, bits);                                 \
    check(num, (CSR_READ(a) & (bits)) == (bits));     \
    CSR_CLEAR(a, bits);                               \
    check(num, (CSR_READ(a) & (bits)) == 0);          \
  } while (0)

static void check_mstatus(void) {
  unsigned long saved = CSR_READ(WH_CSR_MSTATUS);
  // mie is 0 throughout, so MIE set takes no interrupt.
  CSR_WRITE(WH_CSR_MIE, 0);
  RW_BITS(10, WH_CSR_MSTATUS, WH_MSTATUS_SIE);
  RW_BITS(11, WH_CSR_MSTATUS, WH_MSTATUS_MIE);
  RW_BITS(12, WH_CSR_MSTATUS, WH_MSTATUS_SPIE);
  RW_BITS(13, WH_CSR_MSTATUS, WH_MSTATUS_MPIE);
  RW_BITS(14, WH_CSR_MSTATUS, WH_MSTATUS_SPP);
  RW_BITS(15, WH_CSR_MSTATUS, WH_MSTATUS_SUM);
  RW_BITS(16, WH_CSR_MSTATUS, WH_MSTATUS_MXR);
  RW_BITS(17, WH_CSR_MSTATUS, WH_MSTATUS_TVM);
  RW_BITS(18, WH_CSR_MSTATUS, WH_MSTATUS_TW);
  RW_BITS(19, WH_CSR_MSTATUS, WH_MSTATUS_TSR);
  // MPP: each legal privilege through the shift and mask; MPRV with MPP = M (M's own loads).
  static const unsigned long privs[3] = {WH_PRIV_U, WH_PRIV_S, WH_PRIV_M};
  for (unsigned i = 0; i < 3; i++) {
    CSR_CLEAR(WH_CSR_MSTATUS, WH_MSTATUS_MPP_MASK);
    CSR_SET(WH_CSR_MSTATUS, privs[i] << WH_MSTATUS_MPP_SHIFT);
    unsigned long mpp = (CSR_READ(WH_CSR_MSTATUS) & WH_MSTATUS_MPP_MASK) >> WH_MSTATUS_MPP_SHIFT;
    check(20 + i, mpp == privs[i]);
  }
  RW_BITS(23, WH_CSR_MSTATUS, WH_MSTATUS_MPRV);
  CSR_WRITE(WH_CSR_MSTATUS, saved);
}

static void check_interrupt_bits(void) {
  CSR_CLEAR(WH_CSR_MSTATUS, WH_MSTATUS_MIE | WH_MSTATUS_SIE);
  // mie: every standard enable of the header.
  RW_BITS(30, WH_CSR_MIE, WH_IRQ_SSI);
  RW_BITS(31, WH_CSR_MIE, WH_IRQ_MSI);
  RW_BITS(32, WH_CSR_MIE, WH_IRQ_STI);
  RW_BITS(33, WH_CSR_MIE, WH_IRQ_MTI);
  RW_BITS(34, WH_CSR_MIE, WH_IRQ_SEI);
  RW_BITS(35, WH_CSR_MIE, WH_IRQ_MEI);
  RW_BITS(36, WH_CSR_MIE, WH_IRQ_LCOFI);
  CSR_WRITE(WH_CSR_MIE, 0);
  // mip: the software-written pending bits (STIP while menvcfg.STCE is 0).
  CSR_CLEAR(WH_CSR_MENVCFG, WH_MENVCFG_STCE);
  RW_BITS(37, WH_CSR_MIP, WH_IRQ_SSI);
  RW_BITS(38, WH_CSR_MIP, WH_IRQ_STI);
  RW_BITS(39, WH_CSR_MIP, WH_IRQ_SEI);
  RW_BITS(40, WH_CSR_MIP, WH_IRQ_LCOFI);
  // mideleg: exactly the supervisor interrupts are delegable.
  CSR_WRITE(WH_CSR_MIDELEG, ~0UL);
  check(41, CSR_READ(WH_CSR_MIDELEG) == IRQ_DELEGABLE);
  // sie and sip: the delegated bits through the supervisor view.
  RW_BITS(42, WH_CSR_SIE, WH_IRQ_SSI);
  RW_BITS(43, WH_CSR_SIE, WH_IRQ_STI);
  RW_BITS(44, WH_CSR_SIE, WH_IRQ_SEI);
  RW_BITS(45, WH_CSR_SIE, WH_IRQ_LCOFI);
  RW_BITS(46, WH_CSR_SIP, WH_IRQ_SSI);
  CSR_WRITE(WH_CSR_MIDELEG, 0);
  check(47, CSR_READ(WH_CSR_SIE) == 0);
  check(48, (CSR_READ(WH_CSR_MIP) & (WH_IRQ_SSI | WH_IRQ_STI | WH_IRQ_LCOFI)) == 0);
}

static void check_tvec_satp(void) {
  unsigned long saved = CSR_READ(WH_CSR_MTVEC);
  const unsigned long base = 0x80001000UL;
  CSR_WRITE(WH_CSR_MTVEC, base | WH_TVEC_VECTORED);
  check(50, CSR_READ(WH_CSR_MTVEC) == (base | WH_TVEC_VECTORED));
  CSR_WRITE(WH_CSR_MTVEC, base | WH_TVEC_DIRECT);
  check(51, CSR_READ(WH_CSR_MTVEC) == (base | WH_TVEC_DIRECT));
  CSR_WRITE(WH_CSR_MTVEC, saved);
  CSR_WRITE(WH_CSR_STVEC, base | WH_TVEC_VECTORED);
  check(52, CSR_READ(WH_CSR_STVEC) == (base | WH_TVEC_VECTORED));
  CSR_WRITE(WH_CSR_STVEC, base | WH_TVEC_DIRECT);
  check(53, CSR_READ(WH_CSR_STVEC) == (base | WH_TVEC_DIRECT));
  // satp: M-mode is not translated, so Sv39 with any ASID and PPN is written and read back.
  // Every bit below MODE written: exactly the header's ASID and PPN fields read back.
  CSR_WRITE(WH_CSR_SATP, WH_SATP_MODE_SV39 | (~0UL >> 4));
  unsigned long satp = WH_SATP_MODE_SV39 | WH_SATP_ASID_MASK | WH_SATP_PPN_MASK;
  check(54, CSR_READ(WH_CSR_SATP) == satp);
  satp = WH_SATP_MODE_SV39 | (0x5AUL << WH_SATP_ASID_SHIFT) | 0x80123UL;
  CSR_WRITE(WH_CSR_SATP, satp);
  check(55, CSR_READ(WH_CSR_SATP) == satp);
  // The ASID field through its shift: every ASID bit, and no bit of MODE or PPN.
  CSR_WRITE(WH_CSR_SATP, WH_SATP_MODE_SV39 | (0xFFFFUL << WH_SATP_ASID_SHIFT));
  check(56, CSR_READ(WH_CSR_SATP) == (WH_SATP_MODE_SV39 | WH_SATP_ASID_MASK));
  CSR_WRITE(WH_CSR_SATP, WH_SATP_MODE_BARE);
  check(57, CSR_READ(WH_CSR_SATP) == 0);
}

static void check_envcfg(void) {
  RW_BITS(61, WH_CSR_MENVCFG, WH_ENVCFG_CBCFE);
  RW_BITS(62, WH_CSR_MENVCFG, WH_ENVCFG_CBZE);
  RW_BITS(63, WH_CSR_MENVCFG, WH_MENVCFG_ADUE);
  RW_BITS(64, WH_CSR_MENVCFG, WH_MENVCFG_PBMTE);
  RW_BITS(65, WH_CSR_MENVCFG, WH_MENVCFG_STCE);
  // CBIE: the legal values 1 (flush) and 3 (invalidate) through the shift and mask.
  CSR_WRITE(WH_CSR_MENVCFG, 1UL << WH_ENVCFG_CBIE_SHIFT);
  check(66, (CSR_READ(WH_CSR_MENVCFG) & WH_ENVCFG_CBIE_MASK) >> WH_ENVCFG_CBIE_SHIFT == 1);
  CSR_WRITE(WH_CSR_MENVCFG, 3UL << WH_ENVCFG_CBIE_SHIFT);
  check(67, (CSR_READ(WH_CSR_MENVCFG) & WH_ENVCFG_CBIE_MASK) >> WH_ENVCFG_CBIE_SHIFT == 3);
  CSR_WRITE(WH_CSR_MENVCFG, 0);
  check(69, CSR_READ(WH_CSR_MENVCFG) == 0);
  // senvcfg: the cache-block fields; the menvcfg-only fields read 0 there.
  const unsigned long cb = WH_ENVCFG_CBIE_MASK | WH_ENVCFG_CBCFE | WH_ENVCFG_CBZE;
  CSR_WRITE(WH_CSR_SENVCFG, cb);
  check(70, CSR_READ(WH_CSR_SENVCFG) == cb);
  CSR_WRITE(WH_CSR_SENVCFG, cb | WH_MENVCFG_ADUE | WH_MENVCFG_PBMTE | WH_MENVCFG_STCE);
  check(71, CSR_READ(WH_CSR_SENVCFG) == cb);
  CSR_WRITE(WH_CSR_SENVCFG, 0);
  check(72, CSR_READ(WH_CSR_SENVCFG) == 0);
}

static void check_counter_enables(void) {
  const unsigned long bits = WH_COUNTER_CY | WH_COUNTER_TM | WH_COUNTER_IR | HPM_BITS;
  CSR_WRITE(WH_CSR_MCOUNTEREN, bits);
  check(80, CSR_READ(WH_CSR_MCOUNTEREN) == bits);
  CSR_WRITE(WH_CSR_MCOUNTEREN, 0);
  CSR_WRITE(WH_CSR_SCOUNTEREN, bits);
  check(81, CSR_READ(WH_CSR_SCOUNTEREN) == bits);
  CSR_WRITE(WH_CSR_SCOUNTEREN, 0);
  // mcountinhibit: CY, IR and the programmable counters; TM is not a field (reads 0).
  unsigned long saved = CSR_READ(WH_CSR_MCOUNTINHIBIT);
  CSR_WRITE(WH_CSR_MCOUNTINHIBIT, WH_COUNTER_CY | WH_COUNTER_IR | HPM_BITS);
  check(82, CSR_READ(WH_CSR_MCOUNTINHIBIT) == (WH_COUNTER_CY | WH_COUNTER_IR | HPM_BITS));
  CSR_WRITE(WH_CSR_MCOUNTINHIBIT, WH_COUNTER_TM);
  check(83, CSR_READ(WH_CSR_MCOUNTINHIBIT) == 0);
  CSR_WRITE(WH_CSR_MCOUNTINHIBIT, saved);
}

static void check_pmp(void) {
  // Grain: pmpaddr0 written with ones under OFF reads the low G bits as 0; 4 << G is the
  // grain in bytes.
  CSR_WRITE(WH_CSR_PMPCFG0, 0);
  CSR_WRITE(WH_CSR_PMPADDR0, ~0UL);
  unsigned long a = CSR_READ(WH_CSR_PMPADDR0);
  check(90, ((a & (~a + 1)) << 2) == WH_PMP_GRAIN);
  // pmp0cfg fields: R, W, X with TOR, then NAPOT (entry 0 binds S and U only: no L).
  CSR_WRITE(WH_CSR_PMPADDR0, 0x80000000UL >> 2);
  unsigned long cfg = WH_PMP_R | WH_PMP_W | WH_PMP_X | WH_PMP_TOR;
  CSR_WRITE(WH_CSR_PMPCFG0, cfg);
  check(91, (CSR_READ(WH_CSR_PMPCFG0) & 0xFF) == cfg);
  cfg = WH_PMP_R | WH_PMP_X | WH_PMP_NAPOT;
  CSR_WRITE(WH_CSR_PMPCFG0, cfg);
  check(92, (CSR_READ(WH_CSR_PMPCFG0) & 0xFF) == cfg);
  // L on pmp7cfg (entry 7 exists in both configurations), OFF: it matches no access, and the
  // locked byte ignores a later write.
  cfg = WH_PMP_L | WH_PMP_R;
  CSR_WRITE(WH_CSR_PMPCFG0, cfg << 56);
  check(93, (CSR_READ(WH_CSR_PMPCFG0) >> 56) == cfg);
  CSR_WRITE(WH_CSR_PMPCFG0, 0);
  check(94, CSR_READ(WH_CSR_PMPCFG0) == (cfg << 56));
  CSR_WRITE(WH_CSR_PMPADDR0, 0);
}

static void check_debug_access(void) {
  DEBUG_ONLY_CSR(100, WH_CSR_DCSR);
  DEBUG_ONLY_CSR(101, WH_CSR_DPC);
  DEBUG_ONLY_CSR(102, WH_CSR_DSCRATCH0);
  DEBUG_ONLY_CSR(103, WH_CSR_DSCRATCH1);
  // The debug region: its first and last doublewords and the halt and exception entries.
  debug_region_load(104, WH_DEBUG_BASE);
  debug_region_load(105, WH_DEBUG_BASE + WH_DEBUG_HALT_ADDR);
  debug_region_load(106, WH_DEBUG_BASE + WH_DEBUG_EXCEPTION_ADDR);
  debug_region_load(107, WH_DEBUG_BASE + WH_DEBUG_SIZE - 8);
}

// ---------------------------------------------------------------------------------------
// Checked by the reference model only (Spike lacks these registers or their values).
// ---------------------------------------------------------------------------------------

// The selector of counter N (3..10) written with value v and read back.
#define EVENT_RW(num, n, v)                                   \
  do {                                                        \
    CSR_WRITE(WH_CSR_MHPMEVENT3 + (n) - WH_HPM_FIRST, v);     \
    check(num, CSR_READ(WH_CSR_MHPMEVENT3 + (n) - WH_HPM_FIRST) == (unsigned long)(v)); \
  } while (0)
// Counter N (3..10), inhibited: the value written reads back from both aliases.
#define COUNTER_RW(num, n, v)                                                \
  do {                                                                       \
    CSR_WRITE(WH_CSR_MHPMCOUNTER3 + (n) - WH_HPM_FIRST, v);                  \
    check(num, CSR_READ(WH_CSR_MHPMCOUNTER3 + (n) - WH_HPM_FIRST) == (v));   \
    check(num, CSR_READ(WH_CSR_HPMCOUNTER3 + (n) - WH_HPM_FIRST) == (v));    \
  } while (0)

static const unsigned char events[] = {
    WH_EV_NONE,           WH_EV_CYCLES,          WH_EV_INSTRET,         WH_EV_FETCH_BUBBLE,
    WH_EV_ICACHE_MISS,    WH_EV_ITLB_MISS,       WH_EV_BR_RESOLVED,     WH_EV_BR_MISPREDICT,
    WH_EV_DECODE_REDIRECT, WH_EV_MOP_PAIRED,     WH_EV_MOP_REFUSED,     WH_EV_MOP_REF_CYCLE,
    WH_EV_MOP_REF_LASTARR, WH_EV_MOP_REF_SPLIT,  WH_EV_RENAME_STALL,    WH_EV_ROB_FULL,
    WH_EV_IQ_FULL,        WH_EV_LSQ_FULL,        WH_EV_ISSUED,          WH_EV_SCHED_REPLAY,
    WH_EV_LOAD,           WH_EV_STORE,           WH_EV_DCACHE_MISS,     WH_EV_MSHR_FULL,
    WH_EV_BANK_CONFLICT,  WH_EV_STLF,            WH_EV_ORDER_VIOLATION, WH_EV_DTLB_MISS,
    WH_EV_PAGE_WALK,      WH_EV_EXCEPTION,       WH_EV_INTERRUPT,       WH_EV_AXI_READ_BEAT,
    WH_EV_AXI_WRITE_BEAT, WH_EV_WRITEBACK,       WH_EV_FTQ_FULL,        WH_EV_ICACHE_PREFETCH,
    WH_EV_BR_MISP_DIR,    WH_EV_BR_MISP_TARGET,  WH_EV_BR_MISP_RETURN,  WH_EV_MISP_RECOVERY,
    WH_EV_STALL_IQ,       WH_EV_DTLB_WALK,       WH_EV_REPLAY_MISS,     WH_EV_REPLAY_CONFLICT,
    WH_EV_REPLAY_TLB,     WH_EV_LQ_FULL,         WH_EV_SQ_FULL,         WH_EV_STORESET_WAIT,
    WH_EV_STORE_DRAIN_STALL, WH_EV_MSHR_FULL_LOAD, WH_EV_MSHR_FULL_STORE, WH_EV_DC_PREFETCH,
    WH_EV_DC_PREFETCH_HIT, WH_EV_BUS_ERROR,      WH_EV_TD_DISPATCHED,   WH_EV_TD_RECOVERY,
    WH_EV_TD_FRONTEND,    WH_EV_TD_MEMORY,       WH_EV_TD_CORE,         WH_EV_TD_DISP_RECOVERY};
_Static_assert(sizeof(events) == WH_EV_COUNT, "one entry per event number");

static void check_events(void) {
  unsigned long inhibit = CSR_READ(WH_CSR_MCOUNTINHIBIT);
  // The header's event numbers are 0..WH_EV_COUNT - 1, each one selectable.
  for (unsigned i = 0; i < sizeof(events); i++) {
    check(200, events[i] == i);
    EVENT_RW(201, 3, events[i]);
  }
  // The last event number is selectable, whatever the table above lists.
  EVENT_RW(199, 3, WH_EV_COUNT - 1);
  // WH_EV_COUNT is the first number without an event: it stores 0.
  CSR_WRITE(WH_CSR_MHPMEVENT3, WH_EV_COUNT);
  check(202, CSR_READ(WH_CSR_MHPMEVENT3) == 0);
  // Every selector of the header's counters, with the privilege filters.
  EVENT_RW(203, 3, WH_EV_INSTRET | WH_HPMEVENT_MINH);
  EVENT_RW(204, 4, WH_EV_CYCLES | WH_HPMEVENT_SINH);
  EVENT_RW(205, 5, WH_EV_LOAD | WH_HPMEVENT_UINH);
  EVENT_RW(206, 6, WH_EV_STORE | HPMEVENT_FILTERS);
  EVENT_RW(207, 7, WH_EV_TD_DISPATCHED);
  EVENT_RW(208, 8, WH_EV_TD_FRONTEND);
  EVENT_RW(209, 9, WH_EV_TD_MEMORY);
  EVENT_RW(210, 10, WH_EV_TD_DISP_RECOVERY);
  // The selector after the last programmable counter reads 0: the header's count is the
  // core's.
  CSR_WRITE(WH_CSR_MHPMEVENT3 + WH_HPM_COUNTERS, WH_EV_INSTRET);
  check(211, CSR_READ(WH_CSR_MHPMEVENT3 + WH_HPM_COUNTERS) == 0);
  // OF, written by software, is seen in scountovf at the counter's bit.
  EVENT_RW(212, 3, WH_EV_NONE | WH_HPMEVENT_OF);
  check(213, CSR_READ(WH_CSR_SCOUNTOVF) == (1UL << 3));
  EVENT_RW(214, 10, WH_EV_NONE | WH_HPMEVENT_OF);
  check(215, CSR_READ(WH_CSR_SCOUNTOVF) == ((1UL << 3) | (1UL << 10)));
  EVENT_RW(216, 3, WH_EV_NONE);
  EVENT_RW(217, 4, WH_EV_NONE);
  EVENT_RW(218, 5, WH_EV_NONE);
  EVENT_RW(219, 6, WH_EV_NONE);
  EVENT_RW(220, 7, WH_EV_NONE);
  EVENT_RW(221, 8, WH_EV_NONE);
  EVENT_RW(222, 9, WH_EV_NONE);
  EVENT_RW(223, 10, WH_EV_NONE);
  check(224, CSR_READ(WH_CSR_SCOUNTOVF) == 0);
  // Counter values: inhibited, each reads back what was written through both addresses.
  CSR_WRITE(WH_CSR_MCOUNTINHIBIT, WH_COUNTER_CY | WH_COUNTER_IR | HPM_BITS);
  CSR_WRITE(WH_CSR_MCOUNTEREN, 0);
  COUNTER_RW(230, 3, 0x0123456789ABCDE3UL);
  COUNTER_RW(231, 4, 0x0123456789ABCDE4UL);
  COUNTER_RW(232, 5, 0x0123456789ABCDE5UL);
  COUNTER_RW(233, 6, 0x0123456789ABCDE6UL);
  COUNTER_RW(234, 7, 0x0123456789ABCDE7UL);
  COUNTER_RW(235, 8, 0x0123456789ABCDE8UL);
  COUNTER_RW(236, 9, 0x0123456789ABCDE9UL);
  COUNTER_RW(237, 10, 0x0123456789ABCDEAUL);
  // The counter after the last programmable one reads 0.
  CSR_WRITE(WH_CSR_MHPMCOUNTER3 + WH_HPM_COUNTERS, 0x55UL);
  check(238, CSR_READ(WH_CSR_MHPMCOUNTER3 + WH_HPM_COUNTERS) == 0);
  check(239, CSR_READ(WH_CSR_HPMCOUNTER3 + WH_HPM_COUNTERS) == 0);
  CSR_WRITE(WH_CSR_MCYCLE, 0x1000UL);
  check(240, CSR_READ(WH_CSR_MCYCLE) == 0x1000UL);
  check(241, CSR_READ(WH_CSR_CYCLE) == 0x1000UL);
  CSR_WRITE(WH_CSR_MINSTRET, 0x2000UL);
  check(242, CSR_READ(WH_CSR_MINSTRET) == 0x2000UL);
  // mcycle counts again once CY is clear.
  CSR_CLEAR(WH_CSR_MCOUNTINHIBIT, WH_COUNTER_CY);
  check(243, CSR_READ(WH_CSR_MCYCLE) > 0x1000UL);
  CSR_WRITE(WH_CSR_MCOUNTINHIBIT, inhibit);
}

// Every mstatus bit written: the header's fields and the fixed XLEN fields read back, nothing
// else. Spike keeps FS (and so SD) writable without the F extension, which the privileged
// architecture allows with S-mode; the core reads them 0, so this is not compared with Spike.
static void check_mstatus_all(void) {
  unsigned long saved = CSR_READ(WH_CSR_MSTATUS);
  CSR_WRITE(WH_CSR_MIE, 0);
  CSR_WRITE(WH_CSR_MSTATUS, ~0UL);
  check(260, CSR_READ(WH_CSR_MSTATUS) == (MSTATUS_FIELDS | MSTATUS_XLEN_FIELDS));
  // sstatus: the supervisor view of the same bits (UXL included).
  check(261, CSR_READ(WH_CSR_SSTATUS) ==
                 (WH_MSTATUS_SIE | WH_MSTATUS_SPIE | WH_MSTATUS_SPP | WH_MSTATUS_SUM |
                  WH_MSTATUS_MXR | (MSTATUS_XLEN_FIELDS & 0x0000000300000000UL)));
  CSR_WRITE(WH_CSR_MSTATUS, saved);
}

// FIOM: writable on the core; Spike reads it 0 in both registers (the field is WARL).
static void check_envcfg_fiom(void) {
  RW_BITS(270, WH_CSR_MENVCFG, WH_ENVCFG_FIOM);
  RW_BITS(271, WH_CSR_SENVCFG, WH_ENVCFG_FIOM);
  CSR_WRITE(WH_CSR_MENVCFG, MENVCFG_FIELDS);
  check(272, CSR_READ(WH_CSR_MENVCFG) == MENVCFG_FIELDS);
  CSR_WRITE(WH_CSR_MENVCFG, 0);
  CSR_WRITE(WH_CSR_SENVCFG, MENVCFG_FIELDS);
  check(273, CSR_READ(WH_CSR_SENVCFG) == ENVCFG_FIELDS);
  CSR_WRITE(WH_CSR_SENVCFG, 0);
}

static void check_custom(void) {
  // mwhctl: GROUPING_OFF set and cleared; the value the bench started with is restored.
  unsigned long saved = CSR_READ(WH_CSR_MWHCTL);
  CSR_WRITE(WH_CSR_MWHCTL, WH_MWHCTL_GROUPING_OFF);
  check(250, CSR_READ(WH_CSR_MWHCTL) == WH_MWHCTL_GROUPING_OFF);
  CSR_WRITE(WH_CSR_MWHCTL, 0);
  check(251, CSR_READ(WH_CSR_MWHCTL) == 0);
  CSR_WRITE(WH_CSR_MWHCTL, ~0UL);
  check(252, CSR_READ(WH_CSR_MWHCTL) == WH_MWHCTL_GROUPING_OFF);
  // The driver's grouping switch (sw/wh_perf.h) sets and clears that bit.
  wh_perf_grouping(0);
  check(274, (CSR_READ(WH_CSR_MWHCTL) & WH_MWHCTL_GROUPING_OFF) != 0);
  wh_perf_grouping(1);
  check(275, (CSR_READ(WH_CSR_MWHCTL) & WH_MWHCTL_GROUPING_OFF) == 0);
  CSR_WRITE(WH_CSR_MWHCTL, saved);
  // mbuserr: no bus error in this run, so no record and no pending bus-error interrupt.
  unsigned long rec = CSR_READ(WH_CSR_MBUSERR);
  check(253, (rec & WH_MBUSERR_VALID) == 0);
  check(254, ((rec & WH_MBUSERR_KIND_MASK) >> WH_MBUSERR_KIND_SHIFT) == WH_MBUSERR_KIND_STORE);
  check(255, (rec & WH_MBUSERR_ADDR_MASK) == 0);
  check(256, (CSR_READ(WH_CSR_MIP) & WH_IRQ_BUS_ERROR) == 0);
  // The bus-error interrupt enable (custom bit 24), machine level only.
  CSR_CLEAR(WH_CSR_MSTATUS, WH_MSTATUS_MIE);
  RW_BITS(257, WH_CSR_MIE, WH_IRQ_BUS_ERROR);
  CSR_WRITE(WH_CSR_MIE, ~0UL);
  check(258, CSR_READ(WH_CSR_MIE) == (IRQ_STANDARD | WH_IRQ_BUS_ERROR));
  CSR_WRITE(WH_CSR_MIE, 0);
  CSR_WRITE(WH_CSR_MIDELEG, WH_IRQ_BUS_ERROR);
  check(259, CSR_READ(WH_CSR_MIDELEG) == 0);
  // The trigger registers: read at every header address.
  sink = CSR_READ(WH_CSR_TSELECT);
  sink = CSR_READ(WH_CSR_TDATA1);
  sink = CSR_READ(WH_CSR_TDATA2);
  sink = CSR_READ(WH_CSR_TDATA3);
  sink = CSR_READ(WH_CSR_TINFO);
}

static void __attribute__((noinline)) model_only_checks(void) {
  // The comparison with Spike ends at the first instruction of this range.
  __asm__ volatile(
      "  .globl wh_spike_until_begin\n"
      "wh_spike_until_begin:\n"
      "  nop\n"
      "  .globl wh_spike_until_end\n"
      "wh_spike_until_end:\n" ::
          : "memory");
  sink = CSR_READ(WH_CSR_MHPMEVENT3);
  sink = CSR_READ(WH_CSR_MHPMCOUNTER3);
  sink = CSR_READ(WH_CSR_HPMCOUNTER3);
  check_mstatus_all();
  check_envcfg_fiom();
  check_events();
  check_custom();
}

int main(void) {
  volatile uint64_t *mtimecmp = (volatile uint64_t *)CLINT_MTIMECMP;
  *mtimecmp = ~0ULL;
  // The load back orders the device write before the CSR reads that follow.
  sink = *mtimecmp;
  // PMP entry 0 over all memory, as Spike resets it (the core resets every entry to OFF).
  CSR_WRITE(WH_CSR_PMPADDR0, ~0UL);
  CSR_WRITE(WH_CSR_PMPCFG0, WH_PMP_R | WH_PMP_W | WH_PMP_X | WH_PMP_NAPOT);
  read_shared_addresses();
  check_mstatus();
  check_interrupt_bits();
  check_tvec_satp();
  check_envcfg();
  check_counter_enables();
  check_pmp();
  check_debug_access();
  model_only_checks();
  // Every check ran: a check skipped by a wrong branch would leave this short.
  if (fail_first == 0 && checks_done < 200) {
    return 999;
  }
  return (int)fail_first;
}
