// Machine state from the CSR file to the units: privilege and translation controls, the
// macro-op grouping switch, and one-cycle invalidation pulses: the cycle after SFENCE.VMA
// requests its update, two cycles after FENCE.I commits (after its flush broadcast). The PMP entries and
// the environment-configuration registers are the raw CSR values (the WARL fields already
// legalised); each consumer decodes the fields it needs.
interface wh_ctrl_if;
  import wh_pkg::*;
  import wh_cfg_pkg::*;

  localparam int unsigned PmpCount = (PmpRegions == 0) ? 1 : PmpRegions;

  priv_e priv;  // current privilege (instruction fetch)
  priv_e ld_st_priv;  // effective privilege of loads and stores (MPRV applied)
  logic [63:0] satp;
  logic sum;  // mstatus.SUM
  logic mxr;  // mstatus.MXR
  logic grouping_off;  // CSR_MWHCTL bit 0
  logic fence_i;  // invalidate the instruction cache and the MOP pointer table
  logic sfence_vma;  // invalidate TLB entries matching the filters below
  logic sfence_use_vaddr;
  xlen_t sfence_vaddr;
  logic sfence_use_asid;
  logic [15:0] sfence_asid;
  logic [PmpCount-1:0][7:0] pmp_cfg;  // pmpNcfg: L, A[1:0], X, W, R
  logic [PmpCount-1:0][53:0] pmp_addr;  // pmpaddrN: physical address bits 55:2
  xlen_t menvcfg;  // FIOM, CBIE, CBCFE, CBZE, PBMTE, ADUE, STCE
  xlen_t senvcfg;  // FIOM, CBIE, CBCFE, CBZE

  modport csr(
      output priv,
      output ld_st_priv,
      output satp,
      output sum,
      output mxr,
      output grouping_off,
      output fence_i,
      output sfence_vma,
      output sfence_use_vaddr,
      output sfence_vaddr,
      output sfence_use_asid,
      output sfence_asid,
      output pmp_cfg,
      output pmp_addr,
      output menvcfg,
      output senvcfg
  );
  modport sink(
      input priv,
      input ld_st_priv,
      input satp,
      input sum,
      input mxr,
      input grouping_off,
      input fence_i,
      input sfence_vma,
      input sfence_use_vaddr,
      input sfence_vaddr,
      input sfence_use_asid,
      input sfence_asid,
      input pmp_cfg,
      input pmp_addr,
      input menvcfg,
      input senvcfg
  );
endinterface
