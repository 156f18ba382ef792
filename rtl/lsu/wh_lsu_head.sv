// In-order store port of the load-store unit: drains committed stores and performs the
// operations that may run only at the ROB head (device loads, LR from the load queue; AMO and
// SC from the store queue), then hands their value to pipe 0 as a result operation.
//
// Handshakes: dc_st_o is valid/ready, answered by resp_valid. A drain request (a store, or a
// cache-block operation with its op) stays until accepted and its response, in the cycle of
// acceptance for a cacheable store (one a cycle), frees the store-queue head (drain_done_o).
// A head operation starts only when no committed store waits (drained_i) and no drain
// response is due; it is withdrawn before acceptance by
// flush_all, and a response after flush_all is dropped. The result (res_*) is offered until
// pipe 0 takes it. After a FENCE.I (fence_i_i) the port asks the cache to write back every
// dirty line (OP_FENCE_I) once the older stores have drained; nothing withdraws that request.
module wh_lsu_head
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_lsu_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_i,
    input  logic                     flush_all_i,
    input  logic                     fence_i_i,         // FENCE.I committed: clean the cache
    // Drain of committed stores
    input  logic                     drain_valid_i,
    input  paddr_t                   drain_paddr_i,
    input  mem_size_e                drain_size_i,
    input  logic              [63:0] drain_wword_i,
    input  logic              [ 7:0] drain_mask_i,
    input  logic                     drain_uncached_i,
    input  op_e                      drain_op_i,        // OP_STORE or a cache-block operation
    input  logic                     drain_priv_i,      // the store executed in M or S mode
    input  logic                     priv_i,            // M or S mode now (head operations)
    output logic                     drain_done_o,
    output logic                     drain_taken_o,     // the drain request is accepted
    input  logic                     drained_i,
    // Load-queue head operation
    input  logic                     lq_valid_i,
    input  lsu_op_t                  lq_op_i,
    input  xlen_t                    lq_vaddr_i,
    input  paddr_t                   lq_paddr_i,
    input  logic                     lq_uncached_i,
    output logic                     lq_start_o,
    output logic                     lq_done_o,
    // Store-queue head operation
    input  logic                     sq_valid_i,
    input  lsu_op_t                  sq_op_i,
    input  xlen_t                    sq_vaddr_i,
    input  paddr_t                   sq_paddr_i,
    input  logic              [63:0] sq_wword_i,
    input  logic              [ 7:0] sq_mask_i,
    input  logic                     sq_uncached_i,
    output logic                     sq_performed_o,
    output logic              [63:0] sq_wword_o,        // memory value the AMO wrote
    output logic                     sq_nowrite_o,      // the SC failed: nothing was written
    // Result to pipe 0
    output logic                     res_valid_o,
    output lsu_op_t                  res_op_o,
    output xlen_t                    res_vaddr_o,
    output logic              [63:0] res_data_o,
    output logic                     res_err_o,
    input  logic                     res_taken_i,
    // Data cache store port
           wh_dc_store_if.req        dc_st_o
);

  typedef enum logic [1:0] {
    H_IDLE   = 2'd0,
    H_REQ    = 2'd1,  // request offered to the cache
    H_WAIT   = 2'd2,  // accepted, waiting for the response
    H_RESULT = 2'd3   // value offered to pipe 0
  } head_state_e;

  head_state_e        state_q;
  head_state_e        state_d;
  logic               drain_busy_q;  // a drain request was accepted, its response is due
  logic               drop_q;  // flush_all after acceptance: the response is dropped
  logic               from_sq_q;
  lsu_op_t            op_q;
  xlen_t              vaddr_q;
  paddr_t             paddr_q;
  logic        [63:0] wword_q;
  logic        [ 7:0] mask_q;
  logic               uncached_q;
  logic        [63:0] data_q;
  logic               err_q;
  logic               start_lq;
  logic               start_clean;
  logic               resv_q;  // an LR was performed since the last flush
  logic               sc_local_fail;
  logic               clean_pend_q;  // a FENCE.I clean waits for the drain
  logic               clean_q;  // the request in service is the clean
  logic               start_sq;
  logic               drain_req;

  assign drain_req = (state_q == H_IDLE) && drain_valid_i && !drain_busy_q;
  // FENCE.I: once the stores committed before it have drained, the cache writes back every
  // dirty line, so that instruction fetch reads what the program stored.
  assign sc_local_fail = (sq_op_i.op == OP_SC) && !resv_q;
  assign start_clean = (state_q == H_IDLE) && !drain_busy_q && drained_i && clean_pend_q;
  assign start_lq = (state_q == H_IDLE) && !drain_busy_q && drained_i && lq_valid_i &&
                    !flush_all_i && !clean_pend_q;
  assign start_sq = (state_q == H_IDLE) && !drain_busy_q && drained_i && !lq_valid_i &&
                    sq_valid_i && !flush_all_i && !clean_pend_q;

  // Store port request: the head operation while it is offered, else the drain
  always_comb begin
    if (state_q == H_REQ) begin
      dc_st_o.req_valid = clean_q || !flush_all_i;
      dc_st_o.req_op       = clean_q ? OP_FENCE_I :
                             (from_sq_q ? op_q.op : (uncached_q ? OP_LOAD : OP_LR));
      dc_st_o.req_uncached = uncached_q && !clean_q;
      dc_st_o.req_paddr = paddr_q;
      dc_st_o.req_size = op_q.size;
      dc_st_o.req_wdata = wword_q;
      dc_st_o.req_mask = mask_q;
      dc_st_o.req_priv = priv_i;
    end else begin
      dc_st_o.req_valid    = drain_req;
      dc_st_o.req_op       = drain_op_i;
      dc_st_o.req_priv     = drain_priv_i;
      dc_st_o.req_uncached = drain_uncached_i;
      dc_st_o.req_paddr    = drain_paddr_i;
      dc_st_o.req_size     = drain_size_i;
      dc_st_o.req_wdata    = drain_wword_i;
      dc_st_o.req_mask     = drain_mask_i;
    end
  end

  // A cacheable store is answered at acceptance; a device store later.
  assign drain_done_o = dc_st_o.resp_valid && (drain_busy_q || (drain_req && dc_st_o.req_ready));
  // Committed stores still to drain, for the cache's page-walk hold after SFENCE.VMA
  assign dc_st_o.req_pending = !drained_i || drain_busy_q;
  assign drain_taken_o = drain_req && dc_st_o.req_ready;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      H_IDLE: begin
        if (start_sq && sc_local_fail) begin
          state_d = H_RESULT;
        end else if (start_lq || start_sq || start_clean) begin
          state_d = H_REQ;
        end
      end
      H_REQ: begin
        if (flush_all_i && !clean_q) begin
          state_d = H_IDLE;
        end else if (dc_st_o.req_ready) begin
          state_d = H_WAIT;
        end
      end
      H_WAIT: begin
        if (dc_st_o.resp_valid) begin
          state_d = (drop_q || flush_all_i || clean_q) ? H_IDLE : H_RESULT;
        end
      end
      H_RESULT: state_d = (res_taken_i || flush_all_i) ? H_IDLE : H_RESULT;
      default:  state_d = H_IDLE;
    endcase
  end

  // Result: an SC returns 0 or 1 in the lane of its address, so that the pipe's alignment
  // and sign extension give the architectural value.
  always_comb begin
    res_valid_o         = (state_q == H_RESULT);
    res_op_o            = op_q;
    res_op_o.kind       = LK_RESULT;
    res_op_o.op         = from_sq_q ? op_q.op : (uncached_q ? OP_LOAD : OP_LR);
    // AMO, SC and LR results are sign-extended from their size; a device load follows its
    // instruction.
    res_op_o.mem_signed = (from_sq_q || !uncached_q) ? 1'b1 : op_q.mem_signed;
    res_vaddr_o         = vaddr_q;
    res_data_o          = (op_q.op == OP_SC) ? (data_q << {vaddr_q[2:0], 3'b000}) : data_q;
    res_err_o           = err_q;
  end

  assign lq_start_o     = start_lq;
  assign lq_done_o      = (state_q == H_RESULT) && res_taken_i && !from_sq_q;
  assign sq_performed_o = (state_q == H_RESULT) && res_taken_i && from_sq_q;
  assign sq_nowrite_o   = (op_q.op == OP_SC) && (data_q != '0);

  // The value an AMO wrote, for the commit trace (the cache returns the old value only)
  wh_dcache_amo u_amo (
      .op_i     (op_q.op),
      .size_i   (op_q.size),
      .word_hi_i(paddr_q[2]),
      .old_i    (data_q),
      .src_i    (wword_q),
      .result_o (sq_wword_o)
  );

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      state_q      <= H_IDLE;
      drain_busy_q <= 1'b0;
      drop_q       <= 1'b0;
      clean_pend_q <= 1'b0;
      clean_q      <= 1'b0;
      resv_q       <= 1'b0;
    end else begin
      state_q <= state_d;
      if (fence_i_i) begin
        clean_pend_q <= 1'b1;
      end else if (start_clean) begin
        clean_pend_q <= 1'b0;
      end
      if (start_clean) begin
        clean_q <= 1'b1;
      end else if (start_lq || start_sq) begin
        clean_q <= 1'b0;
      end
      // The reservation does not survive a flush (trap, interrupt): an SC after one fails
      // here without reaching the cache, whose own reservation may still be set.
      if (flush_all_i || (sq_performed_o && (op_q.op == OP_SC))) begin
        resv_q <= 1'b0;
      end else if (lq_done_o && (op_q.op == OP_LR) && !err_q) begin
        resv_q <= 1'b1;
      end
      if (drain_req && dc_st_o.req_ready && !dc_st_o.resp_valid) begin
        drain_busy_q <= 1'b1;
      end else if (dc_st_o.resp_valid) begin
        drain_busy_q <= 1'b0;
      end
      if (state_q != H_WAIT) begin
        drop_q <= 1'b0;
      end else if (flush_all_i) begin
        drop_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_lq) begin
      from_sq_q  <= 1'b0;
      op_q       <= lq_op_i;
      vaddr_q    <= lq_vaddr_i;
      paddr_q    <= lq_paddr_i;
      wword_q    <= '0;
      mask_q     <= byte_mask(lq_op_i.size, lq_paddr_i[2:0]);
      uncached_q <= lq_uncached_i;
    end else if (start_sq) begin
      from_sq_q  <= 1'b1;
      op_q       <= sq_op_i;
      vaddr_q    <= sq_vaddr_i;
      paddr_q    <= sq_paddr_i;
      wword_q    <= sq_wword_i;
      mask_q     <= sq_mask_i;
      uncached_q <= sq_uncached_i;
    end
    if ((state_q == H_WAIT) && dc_st_o.resp_valid) begin
      data_q <= dc_st_o.resp_rdata;
      err_q  <= dc_st_o.resp_err;
    end else if (start_sq && sc_local_fail) begin
      data_q <= 64'd1;
      err_q  <= 1'b0;
    end
  end

endmodule
