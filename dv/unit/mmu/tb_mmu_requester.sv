// Requester model of one wh_tlb_if port in the MMU bench. Picks a virtual address from the
// bench's pool (or, for directed tests, the next address queued by issue()), holds the
// request (retrying every cycle) until resp_hit, then checks the fault bits, the physical
// address and the cacheable attribute against ref_translate with the privilege, satp, SUM,
// MXR, menvcfg and PMP of the answer's cycle. A random request sometimes is dropped before
// its answer, as a flushed access would be. A request unanswered for MaxWait cycles is a
// hang. In a cycle with sfence.vma the L1 TLBs still hold the entries the fence clears (at
// the end of the cycle), so an answer may carry the translation of the tables before the
// words the bench rewrote next to the fence (pt_prev): a random answer then agrees with the
// reference over the current tables or over those. A directed answer in that cycle is
// counted unchecked (last.in_fence set), and its test checks it; so is every directed answer
// while ref_check is clear (a test that changed the tables ahead of its fence, when the TLBs
// may still hold the old leaf). Each answer records the number of sfence.vma cycles before
// it (last.fences, against fences). A store first asks without req_dirty_ok, as a store that
// may not commit; a dirty-wait answer is checked against the reference and the store asks
// again with req_dirty_ok, as the load-store unit does at the ROB head, unless
// stop_on_dirty_wait is set (directed tests: the dirty wait is then the answer). Directed
// tests read the answer (last, and the answer count).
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
  // Answers and the last one, for directed tests
  int unsigned answers;
  answer_t     last;
  int unsigned fences;
  bit          stop_on_dirty_wait;
  bit          ref_check;
  int unsigned dirty_waits;

  // Queues a directed request; it is presented from the next rising edge.
  task automatic issue(xlen_t va, bit store);
    dq_vaddr.push_back(va);
    dq_store.push_back(store);
  endtask

  // Counts an answer of a directed test and records it.
  function automatic void record(bit dirty_wait);
    answers++;
    last.dirty_wait = dirty_wait;
    last.in_fence   = sfence_i;
    last.fences     = fences;
    if (!dirty_wait) begin
      last.page_fault   = tlb.resp_page_fault;
      last.access_fault = tlb.resp_access_fault;
      last.paddr        = tlb.resp_paddr;
      last.cacheable    = tlb.resp_cacheable;
    end
  endfunction

  initial begin
    tlb.req_valid = 1'b0;
    tlb.req_vaddr = '0;
    tlb.req_store = 1'b0;
    tlb.req_exec = Exec;
    tlb.req_dirty_ok = 1'b0;
    stop_on_dirty_wait = 0;
    ref_check = 1;
    dirty_waits = 0;
    last = '{default: 0};
    fences = 0;
    busy_o = 0;
    done_o = 0;
    faults_o = 0;
    wait_cycles = 0;
    directed_q = 0;
    answers = 0;
  end

  // The reference translation of the request in this cycle; with prev set, over the tables
  // as they were before the words rewritten next to the sfence.vma being raised (pt_prev).
  function automatic result_t expected(bit prev);
    if (prev) begin
      return ref_translate_prev(tlb.req_vaddr, Exec, tlb.req_store, priv_t'(priv_i), satp_i, sum_i,
                                mxr_i);
    end
    return ref_translate(tlb.req_vaddr, Exec, tlb.req_store, priv_t'(priv_i), satp_i, sum_i, mxr_i);
  endfunction

  // The hit of this cycle carries r's fault bits, and without a fault its address and
  // cacheable attribute.
  function automatic bit hit_agrees(result_t r);
    return (tlb.resp_page_fault == r.page_fault) && (tlb.resp_access_fault == r.access_fault) &&
        (r.page_fault || r.access_fault ||
         ((tlb.resp_paddr == r.paddr) && (tlb.resp_cacheable == r.cacheable)));
  endfunction

  // The answer of this cycle agrees with r: a hit as above, with the A/D bits already in
  // memory; a dirty wait for a store without req_dirty_ok that r permits with D clear, or with
  // D set (the TLB may hold the leaf without D while memory has it: a walk of the other side
  // read the PTE before the update).
  function automatic bit agrees(result_t r);
    if (tlb.resp_dirty_wait) begin
      return tlb.req_store && !tlb.req_dirty_ok && !r.page_fault && (r.dirty_wait || r.d_set);
    end
    return hit_agrees(r) && !r.ad_missing;
  endfunction

  // Reports an answer that does not agree with r.
  function automatic void report(result_t r);
    string access;
    access = Exec ? "fetch" : (tlb.req_store ? "store" : "load");
    if (tlb.resp_dirty_wait) begin
      fail($sformatf(
           "port %0d va %h %s dirty_ok %0b: dirty wait, expected pf %0b af %0b wait %0b",
           PortId,
           tlb.req_vaddr,
           access,
           tlb.req_dirty_ok,
           r.page_fault,
           r.access_fault,
           r.dirty_wait
           ));
    end else if (hit_agrees(r)) begin
      fail($sformatf(
           "port %0d va %h %s: answered before A/D were set in the PTE",
           PortId,
           tlb.req_vaddr,
           access
           ));
    end else begin
      fail($sformatf(
           "port %0d va %h %s priv %0d: pf %0b af %0b pa %h c %0b, expected %0b %0b %h %0b",
           PortId,
           tlb.req_vaddr,
           access,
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
  endfunction

  always @(posedge clk_i) begin
    if (rst_i) begin
      tlb.req_valid <= 1'b0;
      busy_o = 0;
    end else begin
      if (tlb.req_valid) begin
        wait_cycles++;
        if (directed_q && (sfence_i || !ref_check) && (tlb.resp_hit || tlb.resp_dirty_wait)) begin
          // Counted unchecked for the test; a dirty wait it does not stop on asks again.
          if (tlb.resp_hit || stop_on_dirty_wait) begin
            record(tlb.resp_dirty_wait);
            tlb.req_valid <= 1'b0;
            busy_o = 0;
          end
        end else if (tlb.resp_hit || tlb.resp_dirty_wait) begin
          result_t r;
          r = expected(1'b0);
          if (!agrees(r) && !(sfence_i && pt_prev.size() != 0 && agrees(expected(1'b1)))) begin
            report(r);
          end
          if (tlb.resp_dirty_wait) begin
            dirty_waits++;
            if (stop_on_dirty_wait) begin
              record(1'b1);
              tlb.req_valid <= 1'b0;
              busy_o = 0;
            end else begin
              tlb.req_dirty_ok <= 1'b1;
            end
          end else begin
            if (tlb.resp_page_fault || tlb.resp_access_fault) faults_o++;
            done_o++;
            record(1'b0);
            tlb.req_valid <= 1'b0;
            busy_o = 0;
          end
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
      if (sfence_i) fences++;
    end
  end

endmodule
