// Sv39 address translation of the reference model (RISC-V privileged specification, Sv39
// and the virtual-memory section): a three-level walk through the model's memory with the
// permission, U/SUM/MXR, superpage-alignment and reserved-bit checks, the PBMT field (Svpbmt:
// reserved unless menvcfg.PBMTE, encoding 3 always reserved), and the A and D bits: with
// menvcfg.ADUE (Svadu) the PTE is updated in memory, without it (Svade) a page fault is
// raised where A or D would have to change. PMP checks every access and every page-table
// access (as S-mode, with the access fault of the original access). The model has no TLB, so
// sfence.vma needs no action here.
class wh_rv_mmu;

  typedef enum int {
    AccFetch,
    AccLoad,
    AccStore
  } access_e;

  localparam int unsigned PteV = 0;
  localparam int unsigned PteR = 1;
  localparam int unsigned PteW = 2;
  localparam int unsigned PteX = 3;
  localparam int unsigned PteU = 4;
  localparam int unsigned PteA = 6;
  localparam int unsigned PteD = 7;
  localparam int unsigned PtePbmtLo = 61;
  localparam int unsigned PteN = 63;
  localparam bit [1:0] PbmtReserved = 2'd3;

  wh_sparse_mem mem;
  wh_rv_csr_file csr;
  // Main memory; every other physical address raises an access fault unless it is listed as
  // a device range.
  bit [63:0] mem_base = 64'h8000_0000;
  bit [63:0] mem_size = 64'h8000_0000;
  bit [63:0] dev_lo[$];
  bit [63:0] dev_hi[$];
  // The debug module's memory region (debug ROM, program buffer, data registers): accessible
  // and executable in debug mode only (every other access is an access fault, as on Spike),
  // served inside the core; its contents are not the model's (see wh_rv_model).
  localparam bit [63:0] DebugLo = 64'(wh_cfg_pkg::DebugBase);
  localparam bit [63:0] DebugHi = 64'(wh_cfg_pkg::DebugBase) + 64'(wh_cfg_pkg::DebugSize) - 1;
  // Ranges the bench's memory answers with an error: access faults.
  bit [63:0] fault_lo[$];
  bit [63:0] fault_hi[$];

  function new(wh_sparse_mem mem, wh_rv_csr_file csr);
    this.mem = mem;
    this.csr = csr;
  endfunction

  static function bit in_debug_region(bit [63:0] pa);
    return pa - DebugLo <= DebugHi - DebugLo;
  endfunction

  function bit pma_ok(bit [63:0] pa);
    if (in_debug_region(pa)) return csr.debug_mode;
    foreach (fault_lo[i]) if (pa >= fault_lo[i] && pa <= fault_hi[i]) return 1'b0;
    if (pa >= mem_base && pa - mem_base < mem_size) return 1'b1;
    foreach (dev_lo[i]) if (pa >= dev_lo[i] && pa <= dev_hi[i]) return 1'b1;
    return 1'b0;
  endfunction

  static function bit [4:0] page_fault_cause(access_e acc);
    unique case (acc)
      AccFetch: return 5'd12;
      AccLoad:  return 5'd13;
      default:  return 5'd15;
    endcase
  endfunction

  static function bit [4:0] access_fault_cause(access_e acc);
    unique case (acc)
      AccFetch: return 5'd1;
      AccLoad:  return 5'd5;
      default:  return 5'd7;
    endcase
  endfunction

  // PMA and PMP check of a physical address (AMOs need read and write permission).
  function bit phys_ok(bit [63:0] pa, access_e acc, bit [1:0] eff_priv, bit amo);
    if (!pma_ok(pa)) return 1'b0;
    return csr.pmp_ok(pa, eff_priv, acc == AccFetch, acc == AccLoad || amo, acc == AccStore);
  endfunction

  // Translates `va`; returns 1 and the physical address, or 0 and the exception cause. The
  // physical memory and PMP checks of the final address are included.
  function bit translate(bit [63:0] va, access_e acc, output bit [63:0] pa, output bit [4:0] cause,
                         input bit amo = 1'b0);
    bit [ 1:0] eff_priv = csr.priv;
    bit [63:0] pt_base;
    bit [63:0] pte;
    bit [63:0] pte_addr;
    bit [43:0] ppn_low_mask;
    cause = '0;
    pa = va;
    // MPRV does not apply in debug mode (dcsr.mprven = 0).
    if (acc != AccFetch && csr.mstatus[wh_rv_csr_file::StMprv] && csr.priv == 2'b11 &&
        !csr.debug_mode)
      eff_priv = csr.mpp();
    if (eff_priv == 2'b11 || csr.satp[63:60] == 4'd0) begin
      if (!phys_ok(va, acc, eff_priv, amo)) begin
        cause = access_fault_cause(acc);
        return 1'b0;
      end
      return 1'b1;
    end
    if (va[63:39] != {25{va[38]}}) begin
      cause = page_fault_cause(acc);
      return 1'b0;
    end
    pt_base = {8'h0, csr.satp[43:0], 12'h0};
    for (int level = 2; level >= 0; level--) begin
      pte_addr = pt_base + 64'({va[12+9*level+:9], 3'b000});
      if (!phys_ok(pte_addr, AccLoad, 2'b01, 1'b0)) begin
        cause = access_fault_cause(acc);
        return 1'b0;
      end
      pte = mem.read(pte_addr, 8);
      // Bits 60:54 are reserved; N (Svnapot) is not implemented.
      if (!pte[PteV] || (!pte[PteR] && pte[PteW]) || pte[60:54] != 0 || pte[PteN]) begin
        cause = page_fault_cause(acc);
        return 1'b0;
      end
      if (!pte[PteR] && !pte[PteX]) begin
        // Pointer to the next level: A, D, U and PBMT are reserved and must be clear.
        if (level == 0 || pte[PteA] || pte[PteD] || pte[PteU] || pte[PtePbmtLo+:2] != 0) begin
          cause = page_fault_cause(acc);
          return 1'b0;
        end
        pt_base = {8'h0, pte[53:10], 12'h0};
        continue;
      end
      // A superpage's PPN bits below its level must be zero.
      ppn_low_mask = (44'h1 << (9 * level)) - 44'h1;
      if (!leaf_ok(pte, acc, eff_priv) || (pte[53:10] & ppn_low_mask) != 0 || !pbmt_ok(pte)) begin
        cause = page_fault_cause(acc);
        return 1'b0;
      end
      if (!pte[PteA] || (acc == AccStore && !pte[PteD])) begin
        if (!csr.menvcfg[wh_rv_csr_file::EnvAdue]) begin
          cause = page_fault_cause(acc);
          return 1'b0;
        end
        if (!phys_ok(pte_addr, AccStore, 2'b01, 1'b0)) begin
          cause = access_fault_cause(acc);
          return 1'b0;
        end
        pte[PteA] = 1'b1;
        if (acc == AccStore) pte[PteD] = 1'b1;
        mem.write(pte_addr, 8, pte);
      end
      pa = {8'h0, pte[53:10] & ~ppn_low_mask, 12'h0} | (va & {8'h0, ppn_low_mask, 12'hFFF});
      break;
    end
    if (!phys_ok(pa, acc, eff_priv, amo)) begin
      cause = access_fault_cause(acc);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // Svpbmt: a leaf's PBMT field must be 0 unless menvcfg.PBMTE; encoding 3 is reserved. PMA,
  // NC and IO change the memory type only, which the model does not see.
  function bit pbmt_ok(bit [63:0] pte);
    if (!csr.menvcfg[wh_rv_csr_file::EnvPbmte]) return pte[PtePbmtLo+:2] == 2'd0;
    return pte[PtePbmtLo+:2] != PbmtReserved;
  endfunction

  function bit leaf_ok(bit [63:0] pte, access_e acc, bit [1:0] eff_priv);
    bit sum = csr.mstatus[wh_rv_csr_file::StSum];
    if (eff_priv == 2'b00 && !pte[PteU]) return 1'b0;
    if (eff_priv == 2'b01 && pte[PteU] && (acc == AccFetch || !sum)) begin
      return 1'b0;
    end
    unique case (acc)
      AccFetch: return pte[PteX];
      AccLoad:  return pte[PteR] || (csr.mstatus[wh_rv_csr_file::StMxr] && pte[PteX]);
      default:  return pte[PteW];
    endcase
  endfunction

endclass
