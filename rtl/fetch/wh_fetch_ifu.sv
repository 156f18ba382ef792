// Instruction fetch request side (F0): translates the block at the FTQ fetch pointer (or the
// one predicted this cycle, when fetch has caught up) through the ITLB, requests it from the
// I-cache, and collects the responses in order in a block queue read by the aligner.
// Handshakes: a request is made only when the block queue has room for it and for every
// response in flight (the I-cache has no response back-pressure). A redirect kills the
// requests in flight and empties the queue; its own request is the first of the new path. A
// commit redirect (flush_i) empties everything and makes no request: its registered copy
// redirects in the next cycle, under the new privilege and satp.
// Caught up with a P1 prediction, fetch requests the P1 block's fall-through (same I-cache
// line) as a guess: the fetch pointer moves on only if P1 predicts no taken branch
// (guess_ok_i, late, into registers only); otherwise the response is dropped on arrival and
// the entry is requested in the next cycle. An ITLB fault stops requests and, once the older
// responses are in, queues a fault block; a response with resp_fault is queued as a fault
// block and also stops requests, until the next redirect.
// MOP pointers: the accepted request's block address is held in the F1 flop, which makes the
// MOP table lookup (wh_mop_lookup_if); hit and pointers are captured in F2 by the request's
// place in flight and queued with its response (taken directly when that arrives in F2).
module wh_fetch_ifu
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_fetch_pkg::*;
#(
    parameter int unsigned BqDepth = 4
) (
    input logic clk_i,
    input logic rst_i,
    // Commit redirect (empties everything, no request) and other redirects (kill)
    input logic flush_i,
    input logic redirect_i,
    input logic redirect_ok_i,  // its FTQ entry is allocated
    input xlen_t redirect_pc_i,
    // FTQ fetch pointer
    input logic if_valid_i,
    input logic if_bypass_i,
    input logic if_guess_i,  // fetch pointer is this cycle's P1 entry
    input xlen_t seq_pc_i,  // guessed PC: the P1 block's fall-through
    input logic guess_ok_i,  // late: the guess is this cycle's P0 PC
    input ftq_idx_t if_idx_i,
    input xlen_t if_pc_i,
    input xlen_t pend_pc_i,  // P0 PC from the pending register (bypass)
    output logic if_adv_o,
    // Translation and I-cache
    wh_tlb_if.req itlb_o,
    wh_icache_if.fetch icache_o,
    wh_mop_lookup_if.fetch mop_o,
    // Block queue head
    output logic bq_valid_o,
    output logic [127:0] bq_data_o,
    output logic bq_fault_o,
    output exc_cause_e bq_cause_o,
    output ftq_idx_t bq_idx_o,
    output logic bq_mop_hit_o,
    output mop_ptr_t [FetchParcels-1:0] bq_mop_ptrs_o,
    input logic bq_pop_i
);

  localparam int unsigned BqPtrWidth = $clog2(BqDepth);

  typedef logic [BqPtrWidth:0] bq_cnt_t;

  typedef logic [BqPtrWidth-1:0] bq_ptr_t;
  typedef mop_ptr_t [FetchParcels-1:0] mop_ptrs_t;

  typedef struct packed {
    logic [127:0] data;
    logic         fault;
    exc_cause_e   cause;
    ftq_idx_t     idx;
    logic         mop_hit;
    mop_ptrs_t    mop_ptrs;
  } block_t;

  if ((BqDepth & (BqDepth - 1)) != 0 || BqDepth < 2) begin : gen_depth_check
    $error("wh_fetch_ifu: BqDepth must be a power of two, at least 2");
  end

  block_t bq_q[BqDepth];
  logic [BqPtrWidth-1:0] bq_head_q;
  logic [BqPtrWidth-1:0] bq_tail_q;
  bq_cnt_t bq_count_q;
  bq_cnt_t inflight_q;
  logic [BqDepth-1:0] drop_q;  // per request in flight: drop its response
  logic [BqPtrWidth-1:0] drop_rd_q;
  logic [BqPtrWidth-1:0] drop_wr_q;
  ftq_idx_t resp_idx_q;
  logic stop_q;
  // MOP lookup: F1 and F2 stages of the request accepted in F0, and the lookup result of
  // every request in flight, by its place in request order (as the drop marks).
  logic f1_valid_q;
  xlen_t f1_pc_q;
  bq_ptr_t f1_slot_q;
  logic f2_valid_q;
  bq_ptr_t f2_slot_q;
  logic [BqDepth-1:0] mop_hit_q;
  mop_ptrs_t mop_ptrs_q[BqDepth];
  logic mop_f2_now;
  logic resp_mop_hit;
  mop_ptrs_t resp_mop_ptrs;

  bq_cnt_t bq_count_eff;
  bq_cnt_t inflight_eff;
  ftq_idx_t resp_idx_eff;
  logic cand;
  logic cand_nr;  // request without a redirect, from registered state
  xlen_t cand_pc;
  logic tlb_fault;
  logic req_fire;
  logic fault_push;
  logic resp_arrive;
  logic resp_push;
  logic guess_fire;
  logic guess;
  logic bq_push;
  logic bq_pop;
  block_t push_blk;

  // State after this cycle's redirect: nothing in flight, queue empty.
  assign bq_count_eff = redirect_i ? '0 : bq_count_q;
  assign inflight_eff = redirect_i ? '0 : inflight_q;
  // After a redirect the first response is for the fetch pointer's entry, which the FTQ has
  // already moved past the redirecting entry.
  assign resp_idx_eff = redirect_i ? if_idx_i : resp_idx_q;

  // ---------------------------------------------------------------------------------------
  // Request
  // ---------------------------------------------------------------------------------------
  // A redirect requests its own PC when its FTQ entry is allocated (redirect_ok_i); the request
  // address is the redirect PC or, without a redirect, a choice among registers (pending PC,
  // guessed fall-through, the registered PC of the entry at the fetch pointer), so no pointer
  // arithmetic lies between the redirect and the ITLB. A guess stays in the line of the block
  // before it, so a wrong one never starts a refill.
  assign guess = !redirect_i && if_guess_i && (seq_pc_i[$clog2(LineBytes)-1:BlockOffWidth] != '0);
  assign cand_nr = !stop_q && (if_valid_i || if_bypass_i || guess) &&
                   ((bq_count_q + inflight_q) < bq_cnt_t'(BqDepth));
  assign cand = !flush_i && (redirect_i ? redirect_ok_i : cand_nr);
  always_comb begin
    if (redirect_i) begin
      cand_pc = redirect_pc_i;
    end else if (if_bypass_i) begin
      cand_pc = pend_pc_i;
    end else if (guess) begin
      cand_pc = seq_pc_i;
    end else begin
      cand_pc = if_pc_i;
    end
  end

  assign itlb_o.req_valid = cand;
  assign itlb_o.req_vaddr = {cand_pc[XLEN-1:BlockOffWidth], {BlockOffWidth{1'b0}}};
  assign itlb_o.req_store = 1'b0;
  assign itlb_o.req_exec = 1'b1;
  assign itlb_o.req_dirty_ok = 1'b0;

  // The MMU decides which addresses are executable (the memory map's executable regions, the
  // debug region in debug mode only, no Svpbmt NC or IO page): every other fetch answers with
  // an access fault. The instruction cache reads an executable device region in whole lines.
  assign tlb_fault = itlb_o.resp_hit && (itlb_o.resp_page_fault || itlb_o.resp_access_fault);

  assign icache_o.req_valid = cand && itlb_o.resp_hit && !tlb_fault;
  assign icache_o.req_paddr = {
    itlb_o.resp_paddr[PAddrWidth-1:BlockOffWidth], {BlockOffWidth{1'b0}}
  };
  assign icache_o.kill = redirect_i || flush_i;
  assign req_fire = icache_o.req_valid && icache_o.req_ready;

  // The fault block waits for every older response, so the queue stays in program order. A
  // guess that faults is not requested; the entry is handled from the FTQ in the next cycle.
  assign fault_push = cand && tlb_fault && !guess && (inflight_eff == '0);
  assign guess_fire = req_fire && guess;
  assign if_adv_o = (req_fire && (!guess || guess_ok_i)) || fault_push;

  // ---------------------------------------------------------------------------------------
  // Block queue
  // ---------------------------------------------------------------------------------------
  assign resp_arrive = icache_o.resp_valid && !redirect_i;
  assign resp_push = resp_arrive && !drop_q[drop_rd_q];
  assign bq_push = resp_push || fault_push;
  assign bq_pop = bq_pop_i && !redirect_i;

  always_comb begin
    push_blk.idx = resp_idx_eff;
    if (fault_push) begin
      push_blk.data     = '0;
      push_blk.fault    = 1'b1;
      push_blk.cause    = itlb_o.resp_page_fault ? EXC_INSTR_PAGE_FAULT : EXC_INSTR_ACCESS;
      push_blk.mop_hit  = 1'b0;
      push_blk.mop_ptrs = '0;
    end else begin
      push_blk.data     = icache_o.resp_data;
      push_blk.fault    = icache_o.resp_fault;
      push_blk.cause    = EXC_INSTR_ACCESS;
      push_blk.mop_hit  = resp_mop_hit && !icache_o.resp_fault;
      push_blk.mop_ptrs = resp_mop_ptrs;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bq_push) begin
      bq_q[redirect_i?'0 : bq_tail_q] <= push_blk;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || flush_i) begin
      bq_head_q  <= '0;
      bq_tail_q  <= '0;
      bq_count_q <= '0;
      inflight_q <= '0;
      resp_idx_q <= '0;
      stop_q     <= 1'b0;
    end else begin
      if (redirect_i) begin
        bq_head_q <= '0;
        bq_tail_q <= BqPtrWidth'(bq_push);
      end else begin
        bq_head_q <= bq_head_q + BqPtrWidth'(bq_pop);
        bq_tail_q <= bq_tail_q + BqPtrWidth'(bq_push);
      end
      bq_count_q <= bq_count_eff + bq_cnt_t'(bq_push) - bq_cnt_t'(bq_pop);
      inflight_q <= inflight_eff + bq_cnt_t'(req_fire) - bq_cnt_t'(resp_arrive);
      resp_idx_q <= resp_idx_eff + ftq_idx_t'(bq_push);
      if (redirect_i) begin
        stop_q <= fault_push;
      end else if (fault_push || (resp_push && icache_o.resp_fault)) begin
        stop_q <= 1'b1;
      end
    end
  end

  // Drop marks, one per request in flight in request order (responses come in that order).
  // A redirect kills every older request; the one of the redirect cycle is never a guess.
  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      drop_q[redirect_i?'0 : drop_wr_q] <= guess_fire && !guess_ok_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || flush_i) begin
      drop_rd_q <= '0;
      drop_wr_q <= '0;
    end else if (redirect_i) begin
      drop_rd_q <= '0;
      drop_wr_q <= BqPtrWidth'(req_fire);
    end else begin
      drop_rd_q <= drop_rd_q + BqPtrWidth'(resp_arrive);
      drop_wr_q <= drop_wr_q + BqPtrWidth'(req_fire);
    end
  end

  // ---------------------------------------------------------------------------------------
  // MOP pointer lookup (F1 request from a flop, F2 capture)
  // ---------------------------------------------------------------------------------------
  // The request of a redirect cycle is the first of the new path and is kept; older ones in
  // F1 are dropped by the redirect (their place in flight is reused).
  always_ff @(posedge clk_i) begin
    if (rst_i || flush_i) begin
      f1_valid_q <= 1'b0;
      f2_valid_q <= 1'b0;
    end else begin
      f1_valid_q <= req_fire;
      f2_valid_q <= f1_valid_q && !redirect_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (req_fire) begin
      f1_pc_q   <= cand_pc;
      f1_slot_q <= redirect_i ? '0 : drop_wr_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (f1_valid_q) begin
      f2_slot_q <= f1_slot_q;
    end
  end

  assign mop_o.req    = f1_valid_q;
  assign mop_o.blk_pc = f1_pc_q;

  always_ff @(posedge clk_i) begin
    if (f2_valid_q) begin
      mop_hit_q[f2_slot_q]  <= mop_o.hit;
      mop_ptrs_q[f2_slot_q] <= mop_o.ptrs;
    end
  end

  // The response of the request in F2 arrives with its own lookup result.
  assign mop_f2_now    = f2_valid_q && (f2_slot_q == drop_rd_q);
  assign resp_mop_hit  = mop_f2_now ? mop_o.hit : mop_hit_q[drop_rd_q];
  assign resp_mop_ptrs = mop_f2_now ? mop_o.ptrs : mop_ptrs_q[drop_rd_q];

  assign bq_valid_o = (bq_count_q != '0);
  assign bq_data_o  = bq_q[bq_head_q].data;
  assign bq_fault_o = bq_q[bq_head_q].fault;
  assign bq_cause_o = bq_q[bq_head_q].cause;
  assign bq_idx_o   = bq_q[bq_head_q].idx;
  assign bq_mop_hit_o  = bq_q[bq_head_q].mop_hit;
  assign bq_mop_ptrs_o = bq_q[bq_head_q].mop_ptrs;

  logic unused_ifu;
  assign unused_ifu = ^{
    cand_pc[BlockOffWidth-1:0],
    itlb_o.resp_paddr[BlockOffWidth-1:0],
    itlb_o.refill
  };

endmodule
