// Requester model of one wh_tlb_if port in the MMU bench. Picks a virtual address from the
// bench's pool (or, for directed tests, the next address queued by issue()), holds the
// request (retrying every cycle) until resp_hit, then checks the fault bits, the physical
// address and the cacheable attribute against ref_translate with the privilege, satp, SUM,
// MXR, menvcfg and PMP of the answer's cycle. A random request sometimes is dropped before
// its answer, as a flushed access would be. A request unanswered for MaxWait cycles is a
// hang. An answer in a cycle with sfence.vma is not checked: the tables changed in that cycle
// and the invalidation takes effect at its end. A store first asks without req_dirty_ok, as
// a store that may not commit; a dirty-wait answer is checked against the reference (the
// leaf permits the store; D clear in memory, or set while the TLB held the leaf without it) and the store asks again with req_dirty_ok, as the
// load-store unit does at the ROB head, unless stop_on_dirty_wait is set (directed tests:
// the dirty wait is then the answer). Directed tests read the answer (last, and the answer
// count).
module tb_mmu_requester #(
    parameter int unsigned PortId = 0,
    parameter bit          Exec   = 1'b0
) (
    input  logic                clk_i,
    input  logic                rst_i,
    input  bit                  enable_i,
    input  int                  priv_i,
    input  logic         [63:0] satp_i,
    input  bit                  sum_i,
    input  bit                  mxr_i,
    input  bit                  sfence_i,  // answers in an sfence.vma cycle may predate the change
    output bit                  busy_o,
    output int unsigned         done_o,
    output int unsigned         faults_o,
           wh_tlb_if.req        tlb
);

  import tb_mmu_pkg::*;

  localparam int unsigned MaxWait = 3000;

  int unsigned wait_cycles;
  bit          directed_q;
  xlen_t       dq_vaddr           [$];
  bit          dq_store           [$];
  // Last answer, for directed tests
  int unsigned answers;
  bit          last_page_fault;
  bit          last_access_fault;
  paddr_t      last_paddr;
  bit          last_cacheable;
  bit          last_dirty_wait;
  bit          stop_on_dirty_wait;
  int unsigned dirty_waits;

  // Queues a directed request; it is presented from the next rising edge.
  task automatic issue(xlen_t va, bit store);
    dq_vaddr.push_back(va);
    dq_store.push_back(store);
  endtask

  // Queues a request and waits for its answer.
  task automatic lookup(xlen_t va, bit store);
    int unsigned n;
    n = answers;
    issue(va, store);
    while (answers == n) @(negedge clk_i);
  endtask

  initial begin
    tlb.req_valid = 1'b0;
    tlb.req_vaddr = '0;
    tlb.req_store = 1'b0;
    tlb.req_exec = Exec;
    tlb.req_dirty_ok = 1'b0;
    stop_on_dirty_wait = 0;
    dirty_waits = 0;
    last_dirty_wait = 0;
    busy_o = 0;
    done_o = 0;
    faults_o = 0;
    wait_cycles = 0;
    directed_q = 0;
    answers = 0;
  end

  always @(posedge clk_i) begin
    if (rst_i) begin
      tlb.req_valid <= 1'b0;
      busy_o = 0;
    end else begin
      if (tlb.req_valid) begin
        wait_cycles++;
        if ((tlb.resp_hit || tlb.resp_dirty_wait) && sfence_i) begin
          tlb.req_valid <= 1'b0;
          busy_o = 0;
        end else if (tlb.resp_dirty_wait) begin
          result_t r;
          r = ref_translate(tlb.req_vaddr, Exec, tlb.req_store, priv_t'(priv_i), satp_i, sum_i,
                            mxr_i);
          // The TLB may hold the leaf without D while memory has it (a walk of the other
          // side read the PTE before the update): then the reference has no dirty wait, but
          // the store is still permitted.
          if (!tlb.req_store || tlb.req_dirty_ok || r.page_fault ||
              (!r.dirty_wait && !r.d_set)) begin
            fail($sformatf(
                 "port %0d va %h %s dirty_ok %0b: dirty wait, expected pf %0b af %0b wait %0b",
                 PortId,
                 tlb.req_vaddr,
                 tlb.req_store ? "store" : "load",
                 tlb.req_dirty_ok,
                 r.page_fault,
                 r.access_fault,
                 r.dirty_wait
                 ));
          end
          dirty_waits++;
          if (stop_on_dirty_wait) begin
            last_dirty_wait = 1;
            answers++;
            tlb.req_valid <= 1'b0;
            busy_o = 0;
          end else begin
            tlb.req_dirty_ok <= 1'b1;
          end
        end else if (tlb.resp_hit) begin
          result_t r;
          r = ref_translate(tlb.req_vaddr, Exec, tlb.req_store, priv_t'(priv_i), satp_i, sum_i,
                            mxr_i);
          if (tlb.resp_page_fault != r.page_fault || tlb.resp_access_fault != r.access_fault ||
              (!r.page_fault && !r.access_fault &&
               (tlb.resp_paddr != r.paddr || tlb.resp_cacheable != r.cacheable))) begin
            fail($sformatf(
                 "port %0d va %h %s priv %0d: pf %0b af %0b pa %h c %0b, expected %0b %0b %h %0b",
                 PortId,
                 tlb.req_vaddr,
                 Exec ? "fetch" : (tlb.req_store ? "store" : "load"),
                 priv_i,
                 tlb.resp_page_fault,
                 tlb.resp_access_fault,
                 tlb.resp_paddr,
                 tlb.resp_cacheable,
                 r.page_fault,
                 r.access_fault,
                 r.paddr,
                 r.cacheable
                 ));
          end
          if (r.ad_missing) begin
            fail($sformatf(
                 "port %0d va %h %s: answered before A/D were set in the PTE",
                 PortId,
                 tlb.req_vaddr,
                 Exec ? "fetch" : (tlb.req_store ? "store" : "load")
                 ));
          end
          if (r.page_fault || r.access_fault) faults_o++;
          done_o++;
          answers++;
          last_page_fault   = tlb.resp_page_fault;
          last_access_fault = tlb.resp_access_fault;
          last_paddr        = tlb.resp_paddr;
          last_cacheable    = tlb.resp_cacheable;
          last_dirty_wait   = 0;
          tlb.req_valid <= 1'b0;
          busy_o = 0;
        end else if (wait_cycles > MaxWait) begin
          fail($sformatf(
               "port %0d va %h: no answer after %0d cycles", PortId, tlb.req_vaddr, MaxWait));
          tlb.req_valid <= 1'b0;
          busy_o = 0;
        end else if (!directed_q && $urandom_range(999) < 20) begin
          tlb.req_valid <= 1'b0;
          busy_o = 0;
        end
      end else if (dq_vaddr.size() != 0) begin
        tlb.req_valid <= 1'b1;
        tlb.req_vaddr <= dq_vaddr.pop_front();
        tlb.req_store <= !Exec && dq_store.pop_front();
        tlb.req_dirty_ok <= 1'b0;
        directed_q = 1;
        busy_o = 1;
        wait_cycles = 0;
      end else if (enable_i && $urandom_range(99) < 50) begin
        tlb.req_valid <= 1'b1;
        tlb.req_vaddr <= pick_vaddr();
        tlb.req_store <= !Exec && ($urandom_range(99) < 40);
        tlb.req_dirty_ok <= 1'b0;
        directed_q = 0;
        busy_o = 1;
        wait_cycles = 0;
      end
    end
  end

endmodule
