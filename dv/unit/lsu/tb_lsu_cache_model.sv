// Data-cache and DTLB model of the load-store unit bench.
//
// DTLB: identity translation, answered in the cycle of the request; a random 5% of the
// cycles answer every request with a miss and a walk finishes (refill) 3 to 15 cycles later.
// Pages at TbFaultBase fault, addresses below TbMemBase are uncached.
// Load ports: a request in T is answered in T+2 from cache_mem: a hit (75%), a miss with a
// random MSHR whose refill follows 4 to 30 cycles later (10%), or a nack; no answer after a
// kill in T+1; an error (with hit) at TbErrBase, or a miss there whose refill fails
// (refill_err: the last MSHR is kept for such misses, so no other load waits on it). With
// HitOnly every load hits and the DTLB never misses. A device address on a load port fails
// the run.
// Store port: random ready, one request at a time, answered 1 to 4 cycles after acceptance,
// when the store, AMO, LR/SC, device access or cache-block operation is performed on
// cache_mem with an LR reservation (any store or AMO to the line clears it). Accepted
// stores are handed to the bench (st_fire_o) for its order check.
module tb_lsu_cache_model
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import tb_lsu_mem_pkg::*;
#(
    parameter bit HitOnly = 1'b0
) (
    input  logic                 clk_i,
    input  logic                 rst_i,
           wh_tlb_if.mmu         tlb0,
           wh_tlb_if.mmu         tlb1,
           wh_dc_load_if.dcache  ld0,
           wh_dc_load_if.dcache  ld1,
           wh_dc_store_if.dcache st,
    output logic                 st_fire_o,
    output int unsigned          tlb_misses_o,
    output int unsigned          dc_misses_o
);

  localparam int unsigned MshrIds = DcacheMshrs;

  // ---------------------------------------------------------------------------------------
  // DTLB
  // ---------------------------------------------------------------------------------------
  logic miss_cycle_q;
  int   refill_at;
  int   now;

  function automatic void tlb_answer(input logic valid, input xlen_t va, input logic miss,
                                     output logic hit, output paddr_t pa, output logic pf,
                                     output logic cacheable);
    hit       = !miss;
    pa        = va[PAddrWidth-1:0];
    pf        = is_fault(longint'(va));
    cacheable = (longint'(va) >= TbMemBase);
    if (!valid) begin
      hit = 1'b0;
    end
  endfunction

  always_comb begin
    logic pf0;
    logic pf1;
    tlb_answer(tlb0.req_valid, tlb0.req_vaddr, miss_cycle_q, tlb0.resp_hit, tlb0.resp_paddr, pf0,
               tlb0.resp_cacheable);
    tlb_answer(tlb1.req_valid, tlb1.req_vaddr, miss_cycle_q, tlb1.resp_hit, tlb1.resp_paddr, pf1,
               tlb1.resp_cacheable);
    tlb0.resp_page_fault   = pf0;
    tlb1.resp_page_fault   = pf1;
    tlb0.resp_access_fault = 1'b0;
    tlb1.resp_access_fault = 1'b0;
    tlb0.resp_dirty_wait   = 1'b0;
    tlb1.resp_dirty_wait   = 1'b0;
  end

  logic refill_q;
  assign tlb0.refill = refill_q;
  assign tlb1.refill = refill_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      miss_cycle_q <= 1'b0;
      refill_q     <= 1'b0;
      refill_at = -1;
      now       = 0;
      tlb_misses_o <= 0;
    end else begin
      now = now + 1;
      if (miss_cycle_q && (tlb0.req_valid || tlb1.req_valid)) begin
        tlb_misses_o <= tlb_misses_o + 1;
        if (refill_at < 0) begin
          refill_at = now + 2 + $urandom_range(12);
        end
      end
      miss_cycle_q <= !HitOnly && ($urandom_range(99) < 5);
      refill_q     <= (refill_at == now);
      if (refill_at == now) begin
        refill_at = -1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Load ports
  // ---------------------------------------------------------------------------------------
  int mshr_refill_at[MshrIds];

  typedef struct {
    bit              valid;
    longint unsigned addr;
  } lreq_t;

  lreq_t s1[2];

  task automatic answer(int p, lreq_t r, logic kill, output logic valid, output logic hit,
                        output logic miss, output logic nack, output logic err,
                        output logic [63:0] data, output logic [$clog2(MshrIds)-1:0] mshr);
    int k;
    valid = r.valid && !kill;
    hit   = 1'b0;
    miss  = 1'b0;
    nack  = 1'b0;
    err   = 1'b0;
    data  = cache_word(r.addr);
    mshr  = '0;
    if (r.valid && (r.addr < TbMemBase)) begin
      $fatal(1, "FAIL lsu: device address %h on load port %0d", r.addr, p);
    end
    k = HitOnly ? 0 : $urandom_range(99);
    if (is_err(r.addr) && (k < 40)) begin
      hit = 1'b1;
      err = 1'b1;
    end else if (is_err(r.addr) && (k < 80)) begin
      // A miss whose refill fails, on the MSHR kept for such lines
      miss = 1'b1;
      mshr = ($clog2(MshrIds))'(MshrIds - 1);
      if (mshr_refill_at[MshrIds-1] < 0) begin
        mshr_refill_at[MshrIds-1] = now + 4 + $urandom_range(26);
      end
    end else if (k < 75) begin
      hit = 1'b1;
    end else if (k < 85) begin
      int m;
      m    = $urandom_range(MshrIds - 2);
      miss = 1'b1;
      mshr = m[$clog2(MshrIds)-1:0];
      if (mshr_refill_at[m] < 0) begin
        mshr_refill_at[m] = now + 4 + $urandom_range(26);
      end
    end else begin
      nack = 1'b1;
    end
  endtask

  logic refill_valid_q;
  logic [$clog2(MshrIds)-1:0] refill_mshr_q;
  assign ld0.refill_valid = refill_valid_q;
  assign ld0.refill_mshr  = refill_mshr_q;
  assign ld1.refill_valid = refill_valid_q;
  assign ld1.refill_mshr  = refill_mshr_q;
  assign ld0.refill_err   = refill_valid_q && (refill_mshr_q == ($clog2(MshrIds))'(MshrIds - 1));
  assign ld1.refill_err   = ld0.refill_err;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      s1[0].valid = 1'b0;
      s1[1].valid = 1'b0;
      ld0.resp_valid <= 1'b0;
      ld1.resp_valid <= 1'b0;
      refill_valid_q <= 1'b0;
      dc_misses_o    <= 0;
      for (int m = 0; m < MshrIds; m++) begin
        mshr_refill_at[m] = -1;
      end
    end else begin
      logic v;
      logic h;
      logic mi;
      logic n;
      logic e;
      logic [63:0] d;
      logic [$clog2(MshrIds)-1:0] ms;
      // Requests of the previous cycle are in T+1 now; answer those of two cycles ago.
      answer(0, s1[0], ld0.kill, v, h, mi, n, e, d, ms);
      ld0.resp_valid <= v;
      ld0.resp_hit   <= h;
      ld0.resp_miss  <= mi;
      ld0.resp_nack  <= n;
      ld0.resp_err   <= e;
      ld0.resp_data  <= d;
      ld0.resp_mshr  <= ms;
      if (v && mi) dc_misses_o <= dc_misses_o + 1;
      answer(1, s1[1], ld1.kill, v, h, mi, n, e, d, ms);
      ld1.resp_valid <= v;
      ld1.resp_hit   <= h;
      ld1.resp_miss  <= mi;
      ld1.resp_nack  <= n;
      ld1.resp_err   <= e;
      ld1.resp_data  <= d;
      ld1.resp_mshr  <= ms;
      s1[0].valid = ld0.req_valid;
      s1[0].addr  = longint'(ld0.req_paddr);
      s1[1].valid = ld1.req_valid;
      s1[1].addr  = longint'(ld1.req_paddr);
      refill_valid_q <= 1'b0;
      for (int m = 0; m < MshrIds; m++) begin
        if (mshr_refill_at[m] == now) begin
          refill_valid_q <= 1'b1;
          refill_mshr_q  <= m[$clog2(MshrIds)-1:0];
          mshr_refill_at[m] = -1;
          break;
        end else if ((mshr_refill_at[m] >= 0) && (mshr_refill_at[m] < now)) begin
          mshr_refill_at[m] = now + 1;  // one refill per cycle
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Store port
  // ---------------------------------------------------------------------------------------
  logic                   busy;
  int                     resp_at;
  op_e                    op_q;
  logic                   unc_q;
  longint unsigned        addr_q;
  mem_size_e              size_q;
  logic            [63:0] wdata_q;
  logic            [ 7:0] mask_q;
  logic                   resv_valid;
  longint unsigned        resv_line;
  logic                   ready_q;

  assign st.req_ready = ready_q && !busy;
  assign st_fire_o    = st.req_valid && st.req_ready;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      busy          <= 1'b0;
      ready_q       <= 1'b0;
      st.resp_valid <= 1'b0;
      resv_valid = 1'b0;
      resp_at    = -1;
    end else begin
      ready_q       <= HitOnly || ($urandom_range(99) < 70);
      st.resp_valid <= 1'b0;
      if (st.req_valid && st.req_ready) begin
        busy    <= 1'b1;
        op_q    <= st.req_op;
        unc_q   <= st.req_uncached;
        addr_q  <= longint'(st.req_paddr);
        size_q  <= st.req_size;
        wdata_q <= st.req_wdata;
        mask_q  <= st.req_mask;
        resp_at = now + 1 + $urandom_range(3);
      end
      if (busy && (resp_at == now)) begin
        logic [63:0] old;
        busy <= 1'b0;
        old = cache_word(addr_q);
        if ($test$plusargs("trace")) begin
          $display("[%0d] store port %s %h resv %0d %h", now, op_q.name(), addr_q, resv_valid,
                   resv_line);
        end
        st.resp_valid <= 1'b1;
        st.resp_err   <= 1'b0;
        st.resp_rdata <= old;
        if (is_err(addr_q)) begin
          st.resp_err <= 1'b1;
        end else begin
          unique case (op_q)
            OP_STORE: begin
              wr_cache(addr_q, wdata_q, mask_q);
              if (resv_valid && (resv_line == (addr_q >> 6))) resv_valid = 1'b0;
            end
            OP_LOAD: ;
            OP_FENCE_I: ;
            // Cache-block operations: zero writes its block; the others leave the values (the
            // model is the whole memory); all but clean drop a reservation on the line
            OP_CBO_ZERO: begin
              for (int k = 0; k < 8; k++) begin
                wr_cache(((addr_q >> 6) << 6) + longint'(8 * k), '0, 8'hff);
              end
              if (resv_valid && (resv_line == (addr_q >> 6))) resv_valid = 1'b0;
            end
            OP_CBO_CLEAN: ;
            OP_CBO_FLUSH, OP_CBO_INVAL: begin
              if (resv_valid && (resv_line == (addr_q >> 6))) resv_valid = 1'b0;
            end
            OP_LR: begin
              resv_valid = 1'b1;
              resv_line  = addr_q >> 6;
            end
            OP_SC: begin
              if (resv_valid && (resv_line == (addr_q >> 6))) begin
                wr_cache(addr_q, wdata_q, mask_q);
                st.resp_rdata <= 64'd0;
              end else begin
                st.resp_rdata <= 64'd1;
              end
              resv_valid = 1'b0;
            end
            default: begin
              wr_cache(addr_q, tb_amo_ref_pkg::amo_ref(op_q, size_q, addr_q[2], old, wdata_q),
                       mask_q);
              if (resv_valid && (resv_line == (addr_q >> 6))) resv_valid = 1'b0;
            end
          endcase
          if (unc_q && (op_q != OP_LOAD) && (op_q != OP_STORE)) begin
            $fatal(1, "FAIL lsu: uncached %s on the store port", op_q.name());
          end
        end
      end
    end
  end

endmodule
