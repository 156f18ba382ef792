// Shared state and the reference translation of the MMU bench. The page-table memory holds
// 64-bit words; ref_translate follows the Sv39 translation process of the RISC-V privileged
// specification (section "Virtual Address Translation Process"), with its "Physical Memory
// Protection", "Svadu" and "Svpbmt" sections, and this core's choices: PMP with a 4 KiB
// granularity checked on every PTE read, on the A/D update (a write) as S-mode accesses and on
// the final address at the effective privilege; menvcfg.ADUE selecting the hardware A/D update
// (a permitted access to a leaf without A, or a store without D, must find the bits set in
// memory when it is answered: ad_missing) or a page fault, and D set only for a store that
// will commit (a store that may not, whose leaf permits it with D clear, is told to wait:
// dirty_wait, memory unchanged); menvcfg.PBMTE enabling the PBMT
// field (NC and IO pages not cacheable); page tables only in cacheable main memory (a PTE
// read elsewhere is an access fault), a PPN above 40 bits an access fault of the access, and
// the physical memory attributes of the configuration, where the debug region (0x0-0xFFF) is
// accessible in debug mode only (debug_mode, driven to the MMU): every other access to it is
// an access fault (integration guide, "Memory map").
package tb_mmu_pkg;

  typedef logic [63:0] xlen_t;
  typedef logic [39:0] paddr_t;

  localparam paddr_t MemBase = 40'h00_8000_0000;
  localparam paddr_t MemTop = 40'h01_0000_0000;
  localparam paddr_t DeviceTop = 40'h00_8000_0000;
  localparam paddr_t DebugTop = 40'h00_0000_1000;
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
    bit     dirty_wait;    // a store that may not set D: the leaf permits it, D clear
    bit     d_set;         // the leaf permits the access and has D set
  } result_t;

  // A requester's last answer, for directed tests.
  typedef struct {
    bit          page_fault;
    bit          access_fault;
    paddr_t      paddr;
    bit          cacheable;
    bit          dirty_wait;
    bit          in_fence;      // given in an sfence.vma cycle
    int unsigned fences;        // sfence.vma cycles the port saw before the answer's cycle
  } answer_t;

  logic [63:0] pt_mem[paddr_t];  // indexed by the word's address (bits 2:0 zero)
  // Words rewritten next to the sfence.vma being raised, with the values they held before.
  logic [63:0] pt_prev[paddr_t];
  int unsigned errors;

  // PMP CSRs and the menvcfg bits, as the bench drives them to the MMU.
  localparam int unsigned PmpN = wh_cfg_pkg::PmpRegions;
  logic [7:0] pmp_cfg[PmpN];
  logic [53:0] pmp_addr[PmpN];
  bit menvcfg_adue;
  bit menvcfg_pbmte;
  bit debug_mode;  // the hart's debug mode, as the bench drives it to the MMU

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

  // Rewrites a page-table word in the cycle of an sfence.vma, keeping its old value.
  function automatic void pt_write_fenced(paddr_t a, logic [63:0] v);
    if (!pt_prev.exists(a)) pt_prev[a] = pt_read(a);
    pt_mem[a] = v;
  endfunction

  function automatic void pma(paddr_t pa, bit exec, output bit ok, output bit cacheable);
    bit in_mem = (pa >= MemBase) && (pa < MemTop);
    bit in_dev = (pa < DeviceTop);
    bit in_dbg = (pa < DebugTop);
    cacheable = in_mem;
    ok = in_mem || (in_dev && !in_dbg && !exec) || (in_dbg && debug_mode);
  endfunction

  // PMP (privileged specification, "Physical Memory Protection"): the lowest-numbered entry
  // that matches the 8-byte access decides; M-mode obeys only locked entries; S and U fail
  // without a match. Returns the permitted access types {x, w, r}.
  function automatic bit [2:0] pmp_perms(paddr_t pa, priv_t priv);
    logic [63:0] a;
    logic [63:0] lo;
    logic [63:0] hi;
    logic [63:0] size;
    int          t;
    bit          hit;
    a = 64'(pa);
    for (int i = 0; i < PmpN; i++) begin
      hit = 0;
      unique case (pmp_cfg[i][4:3])
        2'd1: begin
          lo  = (i == 0) ? 64'd0 : 64'({pmp_addr[i-1], 2'b00});
          hi  = 64'({pmp_addr[i], 2'b00});
          hit = (a >= lo) && (a < hi);
        end
        2'd2:
        hit = (64'({pmp_addr[i], 2'b00}) == {a[63:3], 3'b000}) ||
                    (64'({pmp_addr[i], 2'b00}) == {a[63:3], 3'b100});
        2'd3: begin
          t = 0;
          while (t < 54 && pmp_addr[i][t]) t++;
          size = 64'd1 << (t + 3);
          hit  = ((a & ~(size - 1)) == (64'({pmp_addr[i], 2'b00}) & ~(size - 1)));
        end
        default: ;
      endcase
      if (hit) begin
        if (priv == PRIV_M && !pmp_cfg[i][7]) return 3'b111;
        return {pmp_cfg[i][2], pmp_cfg[i][1], pmp_cfg[i][0]};
      end
    end
    return (priv == PRIV_M) ? 3'b111 : 3'b000;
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
    bit      [ 2:0] perms;
    logic    [ 1:0] pbmt;
    r.page_fault = 0;
    r.access_fault = 0;
    r.cacheable = 0;
    r.ad_missing = 0;
    r.dirty_wait = 0;
    r.d_set = 0;
    r.paddr = va[39:0];
    if (priv == PRIV_M || satp[63:60] != 4'd8) begin
      if (va[63:40] != 0) begin
        r.access_fault = 1;
        return r;
      end
      pma(r.paddr, exec, ok, r.cacheable);
      perms = pmp_perms(r.paddr, priv);
      r.access_fault = !ok || !(exec ? perms[2] : (store ? perms[1] : perms[0]));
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
      // PTE reads are S-mode accesses for PMP.
      perms = pmp_perms(a, PRIV_S);
      if (ppn[43:28] != 0 || a < MemBase || a >= MemTop || {a[39:12], 12'h0} == BusErrorPage ||
          !perms[0]) begin
        r.access_fault = 1;
        return r;
      end
      pte  = pt_read(a);
      pbmt = pte[62:61];
      // Reserved bits 60:54, N (Svnapot is not implemented), and PBMT: zero in a pointer; in a
      // leaf 3 is reserved and any value needs menvcfg.PBMTE.
      if (!pte[0] || (!pte[1] && pte[2]) || pte[60:54] != 0 || pte[63] ||
          (pbmt != 0 && (!(pte[1] || pte[3]) || pbmt == 2'd3 || !menvcfg_pbmte))) begin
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
      // A and D: Svade faults, Svadu updates the PTE (a write, checked against PMP). The
      // privileged specification requires the D update to be exact: a store that may not
      // commit waits with memory unchanged (the PTE write check comes with the update).
      if (store && !pte[7] && menvcfg_adue) r.dirty_wait = 1;
      r.d_set = pte[7];
      if (!pte[6] || (store && !pte[7])) begin
        if (!menvcfg_adue) r.page_fault = 1;
        else if (!pmp_perms(a, PRIV_S) [1]) r.access_fault = 1;
        else r.ad_missing = 1;
      end
      if (r.page_fault || r.access_fault) return r;
      if (lppn[43:28] != 0) begin
        r.access_fault = 1;
        return r;
      end
      r.paddr = {lppn[27:0], va[11:0]};
      if (i >= 1) r.paddr[20:12] = va[20:12];
      if (i >= 2) r.paddr[29:21] = va[29:21];
      pma(r.paddr, exec, ok, r.cacheable);
      r.cacheable = r.cacheable && (pbmt == 2'd0);
      perms = pmp_perms(r.paddr, priv);
      // Instructions are fetched through the instruction cache: not from an NC or IO page.
      r.access_fault = !ok || (exec && pbmt != 2'd0) ||
          !(exec ? perms[2] : (store ? perms[1] : perms[0]));
    end
    return r;
  endfunction

  // ref_translate over the tables as they were before the words of pt_prev were rewritten.
  function automatic result_t ref_translate_prev(xlen_t va, bit exec, bit store, priv_t priv,
                                                 logic [63:0] satp, bit sum, bit mxr);
    logic    [63:0] now[paddr_t];
    result_t        r;
    foreach (pt_prev[a]) begin
      now[a]    = pt_read(a);
      pt_mem[a] = pt_prev[a];
    end
    r = ref_translate(va, exec, store, priv, satp, sum, mxr);
    foreach (now[a]) pt_mem[a] = now[a];
    return r;
  endfunction

endpackage
