// Shared state and the reference translation of the MMU bench. The page-table memory holds
// 64-bit words; ref_translate follows the Sv39 translation process of the RISC-V privileged
// specification (section "Virtual Address Translation Process"), with this core's choices:
// hardware A/D update (a permitted access to a leaf without A, or a store without D, must
// find the bits set in memory when it is answered: ad_missing), page tables only
// in cacheable main memory (a PTE read elsewhere is an access fault), a PPN above 40 bits is
// an access fault of the access, and the physical memory attributes of the configuration.
package tb_mmu_pkg;

  typedef logic [63:0] xlen_t;
  typedef logic [39:0] paddr_t;

  localparam paddr_t MemBase = 40'h00_8000_0000;
  localparam paddr_t MemTop = 40'h01_0000_0000;
  localparam paddr_t DeviceTop = 40'h00_8000_0000;
  // PTE reads from this page answer with a bus error.
  localparam paddr_t BusErrorPage = 40'h00_8FFF_F000;

  typedef enum int {
    PRIV_U = 0,
    PRIV_S = 1,
    PRIV_M = 3
  } priv_t;

  typedef struct {
    bit     page_fault;
    bit     access_fault;
    paddr_t paddr;
    bit     cacheable;
    bit     ad_missing;    // answered while memory still lacks A (or D for a store)
  } result_t;

  logic [63:0] pt_mem[paddr_t];  // indexed by the word's address (bits 2:0 zero)
  int unsigned errors;

  // Virtual pages the requesters draw from: base address and size (log2 bytes).
  xlen_t va_base[$];
  int unsigned va_bits[$];

  function automatic xlen_t pick_vaddr();
    int unsigned k;
    xlen_t       off;
    k = $urandom_range(99);
    if (k < 3) return {$urandom(), $urandom()};  // usually not canonical
    if (k < 10) return {{25{1'b0}}, 9'($urandom_range(200, 511)), 18'($urandom()), 12'h0};
    k   = $urandom_range(va_base.size() - 1);
    off = {$urandom(), $urandom()} & ((64'd1 << va_bits[k]) - 1);
    return va_base[k] + {off[63:3], 3'b000};
  endfunction

  function automatic void fail(string msg);
    $display("tb_mmu error at %0t: %s", $time, msg);
    errors++;
  endfunction

  function automatic logic [63:0] pt_read(paddr_t a);
    return pt_mem.exists(a) ? pt_mem[a] : 64'h0;
  endfunction

  function automatic void pma(paddr_t pa, bit exec, output bit ok, output bit cacheable);
    bit in_mem = (pa >= MemBase) && (pa < MemTop);
    bit in_dev = (pa < DeviceTop);
    cacheable = in_mem;
    ok = in_mem || (in_dev && !exec);
  endfunction

  function automatic result_t ref_translate(xlen_t va, bit exec, bit store, priv_t priv,
                                            logic [63:0] satp, bit sum, bit mxr);
    result_t        r;
    logic    [43:0] ppn;
    logic    [63:0] pte;
    paddr_t         a;
    int             i;
    bit             ok;
    bit             leaf;
    r.page_fault = 0;
    r.access_fault = 0;
    r.cacheable = 0;
    r.ad_missing = 0;
    r.paddr = va[39:0];
    if (priv == PRIV_M || satp[63:60] != 4'd8) begin
      if (va[63:40] != 0) begin
        r.access_fault = 1;
        return r;
      end
      pma(r.paddr, exec, ok, r.cacheable);
      r.access_fault = !ok;
      return r;
    end
    if (va[63:38] != 0 && va[63:38] != '1) begin
      r.page_fault = 1;
      return r;
    end
    ppn = satp[43:0];
    i = 2;
    leaf = 0;
    while (!leaf) begin
      a = {ppn[27:0], 12'h0} + paddr_t'(va[12+9*i+:9] * 8);
      if (ppn[43:28] != 0 || a < MemBase || a >= MemTop || {a[39:12], 12'h0} == BusErrorPage) begin
        r.access_fault = 1;
        return r;
      end
      pte = pt_read(a);
      if (!pte[0] || (!pte[1] && pte[2]) || pte[63:54] != 0) begin
        r.page_fault = 1;
        return r;
      end
      if (pte[1] || pte[3]) begin
        leaf = 1;
      end else begin
        i--;
        if (i < 0) begin
          r.page_fault = 1;
          return r;
        end
        ppn = pte[53:10];
      end
    end
    // Leaf: permissions, superpage alignment, A and D.
    begin
      bit type_ok;
      bit priv_ok;
      logic [43:0] lppn;
      lppn = pte[53:10];
      if (exec) type_ok = pte[3];
      else if (store) type_ok = pte[2];
      else type_ok = pte[1] || (mxr && pte[3]);
      if (priv == PRIV_U) priv_ok = pte[4];
      else priv_ok = !pte[4] || (sum && !exec);
      if (!type_ok || !priv_ok) r.page_fault = 1;
      if (i > 0 && (lppn & ((44'd1 << (9 * i)) - 1)) != 0) r.page_fault = 1;
      if (r.page_fault) return r;
      if (!pte[6] || (store && !pte[7])) r.ad_missing = 1;
      if (lppn[43:28] != 0) begin
        r.access_fault = 1;
        return r;
      end
      r.paddr = {lppn[27:0], va[11:0]};
      if (i >= 1) r.paddr[20:12] = va[20:12];
      if (i >= 2) r.paddr[29:21] = va[29:21];
      pma(r.paddr, exec, ok, r.cacheable);
      r.access_fault = !ok;
    end
    return r;
  endfunction

endpackage
