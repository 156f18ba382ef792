/* Whistler-CPU control and status registers: addresses, fields and performance event
 * numbers (document "Registers"). Usable from C and from assembly. */
#ifndef WH_CSR_H
#define WH_CSR_H

/* Supervisor registers */
#define WH_CSR_SSTATUS        0x100
#define WH_CSR_SIE            0x104
#define WH_CSR_STVEC          0x105
#define WH_CSR_SCOUNTEREN     0x106
#define WH_CSR_SSCRATCH       0x140
#define WH_CSR_SEPC           0x141
#define WH_CSR_SCAUSE         0x142
#define WH_CSR_STVAL          0x143
#define WH_CSR_SIP            0x144
#define WH_CSR_SATP           0x180

/* Machine registers */
#define WH_CSR_MSTATUS        0x300
#define WH_CSR_MISA           0x301
#define WH_CSR_MEDELEG        0x302
#define WH_CSR_MIDELEG        0x303
#define WH_CSR_MIE            0x304
#define WH_CSR_MTVEC          0x305
#define WH_CSR_MCOUNTEREN     0x306
#define WH_CSR_MCOUNTINHIBIT  0x320
#define WH_CSR_MHPMEVENT3     0x323 /* mhpmevent3..10 at 0x323..0x32A */
#define WH_CSR_MSCRATCH       0x340
#define WH_CSR_MEPC           0x341
#define WH_CSR_MCAUSE         0x342
#define WH_CSR_MTVAL          0x343
#define WH_CSR_MIP            0x344
#define WH_CSR_TSELECT        0x7A0 /* trigger module (RISC-V External Debug Support 0.13.2) */
#define WH_CSR_TDATA1         0x7A1
#define WH_CSR_TDATA2         0x7A2
#define WH_CSR_TDATA3         0x7A3
#define WH_CSR_TINFO          0x7A4
#define WH_CSR_DCSR           0x7B0
#define WH_CSR_DPC            0x7B1
#define WH_CSR_DSCRATCH0      0x7B2
#define WH_CSR_DSCRATCH1      0x7B3
#define WH_CSR_MWHCTL         0x7C0 /* custom core control */
#define WH_CSR_MCYCLE         0xB00
#define WH_CSR_MINSTRET       0xB02
#define WH_CSR_MHPMCOUNTER3   0xB03 /* mhpmcounter3..10 at 0xB03..0xB0A */
#define WH_CSR_CYCLE          0xC00
#define WH_CSR_TIME           0xC01
#define WH_CSR_INSTRET        0xC02
#define WH_CSR_HPMCOUNTER3    0xC03 /* hpmcounter3..10 at 0xC03..0xC0A */
#define WH_CSR_MVENDORID      0xF11
#define WH_CSR_MARCHID        0xF12
#define WH_CSR_MIMPID         0xF13
#define WH_CSR_MHARTID        0xF14

/* Number of programmable counters and the first one */
#define WH_HPM_COUNTERS       8
#define WH_HPM_FIRST          3

/* mstatus fields */
#define WH_MSTATUS_SIE        (1UL << 1)
#define WH_MSTATUS_MIE        (1UL << 3)
#define WH_MSTATUS_SPIE       (1UL << 5)
#define WH_MSTATUS_MPIE       (1UL << 7)
#define WH_MSTATUS_SPP        (1UL << 8)
#define WH_MSTATUS_MPP_SHIFT  11
#define WH_MSTATUS_MPP_MASK   (3UL << 11)
#define WH_MSTATUS_MPRV       (1UL << 17)
#define WH_MSTATUS_SUM        (1UL << 18)
#define WH_MSTATUS_MXR        (1UL << 19)
#define WH_MSTATUS_TVM        (1UL << 20)
#define WH_MSTATUS_TW         (1UL << 21)
#define WH_MSTATUS_TSR        (1UL << 22)

/* Privilege levels (MPP, SPP) */
#define WH_PRIV_U             0
#define WH_PRIV_S             1
#define WH_PRIV_M             3

/* mie / mip bits */
#define WH_IRQ_SSI            (1UL << 1)
#define WH_IRQ_MSI            (1UL << 3)
#define WH_IRQ_STI            (1UL << 5)
#define WH_IRQ_MTI            (1UL << 7)
#define WH_IRQ_SEI            (1UL << 9)
#define WH_IRQ_MEI            (1UL << 11)

/* dcsr fields; dcsr, dpc, dscratch0 and dscratch1 are accessible in debug mode only */
#define WH_DCSR_PRV_MASK      (3UL << 0)
#define WH_DCSR_STEP          (1UL << 2)
#define WH_DCSR_CAUSE_SHIFT   6
#define WH_DCSR_CAUSE_MASK    (7UL << 6)
#define WH_DCSR_STOPTIME      (1UL << 9)
#define WH_DCSR_STOPCOUNT     (1UL << 10)
#define WH_DCSR_STEPIE        (1UL << 11)
#define WH_DCSR_EBREAKU       (1UL << 12)
#define WH_DCSR_EBREAKS       (1UL << 13)
#define WH_DCSR_EBREAKM       (1UL << 15)
#define WH_DCSR_CAUSE_EBREAK  1
#define WH_DCSR_CAUSE_TRIGGER 2
#define WH_DCSR_CAUSE_HALTREQ 3
#define WH_DCSR_CAUSE_STEP    4
#define WH_DCSR_CAUSE_RESETHALTREQ 5

/* Debug program in the debug module's region (DebugBase 0, 4 KiB): entered on a debug-mode
 * entry and on EBREAK in debug mode; other exceptions in debug mode go to the exception
 * address. */
#define WH_DEBUG_BASE           0x0UL
#define WH_DEBUG_SIZE           0x1000UL
#define WH_DEBUG_HALT_ADDR      0x800UL
#define WH_DEBUG_EXCEPTION_ADDR 0x808UL
/* Commit trace: a debug-mode entry is an interrupt with cause 16 + dcsr.cause */
#define WH_TRACE_DEBUG_CAUSE    16

/* mtvec / stvec mode */
#define WH_TVEC_DIRECT        0UL
#define WH_TVEC_VECTORED      1UL

/* satp */
#define WH_SATP_MODE_BARE     (0UL << 60)
#define WH_SATP_MODE_SV39     (8UL << 60)
#define WH_SATP_ASID_SHIFT    44
#define WH_SATP_ASID_MASK     (0xFFFFUL << 44) /* 16 ASID bits */
#define WH_SATP_PPN_MASK      0x00000FFFFFFFFFFFUL

/* mcountinhibit / mcounteren bits */
#define WH_COUNTER_CY         (1UL << 0)
#define WH_COUNTER_TM         (1UL << 1)
#define WH_COUNTER_IR         (1UL << 2)
#define WH_COUNTER_HPM(n)     (1UL << (n)) /* n = 3..10 */

/* CSR_MWHCTL fields */
#define WH_MWHCTL_GROUPING_OFF (1UL << 0)

/* Environment configuration, Sstc, PMP, Sscofpmf, bus-error record */
#define WH_CSR_SENVCFG        0x10A
#define WH_CSR_STIMECMP       0x14D
#define WH_CSR_MENVCFG        0x30A
#define WH_CSR_PMPCFG0        0x3A0 /* pmpcfg0 and pmpcfg2 (RV64: even numbers only) */
#define WH_CSR_PMPADDR0       0x3B0 /* pmpaddr0..15 at 0x3B0..0x3BF */
#define WH_CSR_MBUSERR        0x7C1 /* custom: first imprecise bus error */
#define WH_CSR_SCOUNTOVF      0xDA0
#define WH_CSR_MCONFIGPTR     0xF15
#define WH_ENVCFG_FIOM        (1UL << 0)
#define WH_ENVCFG_CBIE_SHIFT  4
#define WH_ENVCFG_CBIE_MASK   (3UL << 4) /* 0 illegal, 1 flush, 3 invalidate */
#define WH_ENVCFG_CBCFE       (1UL << 6)
#define WH_ENVCFG_CBZE        (1UL << 7)
#define WH_MENVCFG_ADUE       (1UL << 61)
#define WH_MENVCFG_PBMTE      (1UL << 62)
#define WH_MENVCFG_STCE       (1UL << 63)
#define WH_PMP_R              (1UL << 0)
#define WH_PMP_W              (1UL << 1)
#define WH_PMP_X              (1UL << 2)
#define WH_PMP_TOR            (1UL << 3)
#define WH_PMP_NAPOT          (3UL << 3)
#define WH_PMP_L              (1UL << 7)
#define WH_PMP_GRAIN          4096UL
#define WH_HPMEVENT_OF        (1UL << 63)
#define WH_HPMEVENT_MINH      (1UL << 62)
#define WH_HPMEVENT_SINH      (1UL << 61)
#define WH_HPMEVENT_UINH      (1UL << 60)
#define WH_IRQ_LCOFI          (1UL << 13)
#define WH_IRQ_BUS_ERROR      (1UL << 24)
#define WH_MBUSERR_VALID      (1UL << 63)
#define WH_MBUSERR_KIND_SHIFT 60
#define WH_MBUSERR_KIND_MASK  (3UL << 60)
#define WH_MBUSERR_ADDR_MASK  0x000000FFFFFFFFFFUL
#define WH_MBUSERR_KIND_STORE     0 /* write response error on a committed store */
#define WH_MBUSERR_KIND_WRITEBACK 1 /* write response error on a dirty-line write-back */
#define WH_MBUSERR_KIND_PROTOCOL  2 /* response with an ID not in flight or a wrong RLAST */
#define WH_MBUSERR_KIND_OTHER     3

/* Performance events: values of mhpmeventN */
#define WH_EV_NONE            0
#define WH_EV_CYCLES          1
#define WH_EV_INSTRET         2
#define WH_EV_FETCH_BUBBLE    3
#define WH_EV_ICACHE_MISS     4
#define WH_EV_ITLB_MISS       5
#define WH_EV_BR_RESOLVED     6
#define WH_EV_BR_MISPREDICT   7
#define WH_EV_DECODE_REDIRECT 8
#define WH_EV_MOP_PAIRED      9
#define WH_EV_MOP_REFUSED     10
#define WH_EV_MOP_REF_CYCLE   11
#define WH_EV_MOP_REF_LASTARR 12
#define WH_EV_MOP_REF_SPLIT   13
#define WH_EV_RENAME_STALL    14
#define WH_EV_ROB_FULL        15
#define WH_EV_IQ_FULL         16
#define WH_EV_LSQ_FULL        17
#define WH_EV_ISSUED          18
#define WH_EV_SCHED_REPLAY    19
#define WH_EV_LOAD            20
#define WH_EV_STORE           21
#define WH_EV_DCACHE_MISS     22
#define WH_EV_MSHR_FULL       23
#define WH_EV_BANK_CONFLICT   24
#define WH_EV_STLF            25
#define WH_EV_ORDER_VIOLATION 26
#define WH_EV_DTLB_MISS       27
#define WH_EV_PAGE_WALK       28
#define WH_EV_EXCEPTION       29
#define WH_EV_INTERRUPT       30
#define WH_EV_AXI_READ_BEAT   31
#define WH_EV_AXI_WRITE_BEAT  32
#define WH_EV_WRITEBACK       33
#define WH_EV_FTQ_FULL        34
#define WH_EV_ICACHE_PREFETCH 35
#define WH_EV_BR_MISP_DIR     36
#define WH_EV_BR_MISP_TARGET  37
#define WH_EV_BR_MISP_RETURN  38
#define WH_EV_MISP_RECOVERY   39
#define WH_EV_STALL_IQ        40
#define WH_EV_DTLB_WALK       41
#define WH_EV_REPLAY_MISS     42 /* load wakeups withdrawn: the data cache missed */
#define WH_EV_REPLAY_CONFLICT 43 /* ... the data cache did not answer (bank conflict, nack) */
#define WH_EV_REPLAY_TLB      44 /* ... the data TLB missed */
#define WH_EV_LQ_FULL         45
#define WH_EV_SQ_FULL         46
#define WH_EV_STORESET_WAIT   47
#define WH_EV_STORE_DRAIN_STALL 48
#define WH_EV_MSHR_FULL_LOAD  49
#define WH_EV_MSHR_FULL_STORE 50
#define WH_EV_DC_PREFETCH     51
#define WH_EV_DC_PREFETCH_HIT 52
#define WH_EV_BUS_ERROR       53
/* Top-down accounting of dispatch slots, DecodeWidth a cycle ("Registers", "Top-down
 * accounting") */
#define WH_EV_TD_DISPATCHED   54
#define WH_EV_TD_RECOVERY     55
#define WH_EV_TD_FRONTEND     56
#define WH_EV_TD_MEMORY       57
#define WH_EV_TD_CORE         58
#define WH_EV_TD_DISP_RECOVERY 59
#define WH_EV_COUNT           60

#ifndef __ASSEMBLER__
#define WH_STR_(x) #x
#define WH_STR(x)  WH_STR_(x)
#define wh_csr_read(csr) ({ unsigned long v_; \
  __asm__ volatile ("csrr %0, " WH_STR(csr) : "=r"(v_)); v_; })
#define wh_csr_write(csr, val) ({ \
  __asm__ volatile ("csrw " WH_STR(csr) ", %0" :: "rK"((unsigned long)(val)) : "memory"); })
#define wh_csr_set(csr, val) ({ \
  __asm__ volatile ("csrs " WH_STR(csr) ", %0" :: "rK"((unsigned long)(val)) : "memory"); })
#define wh_csr_clear(csr, val) ({ \
  __asm__ volatile ("csrc " WH_STR(csr) ", %0" :: "rK"((unsigned long)(val)) : "memory"); })
#endif

#endif /* WH_CSR_H */
