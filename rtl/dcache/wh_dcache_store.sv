// Store port of the L1 data cache: committed stores, AMO, LR/SC, store-port loads, device
// loads and stores, cache-block operations and the walkers' A/D updates (a PTE compare-and-swap).
// Cacheable OP_STORE requests take the store pipeline (wh_dcache_store_pipe), one a cycle,
// answered in the cycle of acceptance (resp_valid with req_ready): A reads the tag copy, L
// compares and reads the word's bank, W writes the merged word (no bank write mask) and the
// dirty bit; a miss in L merges its bytes into the line's MSHR one cycle later (merge_*) or
// allocates one (write-allocate). Every other request, and a store parked for want of an
// MSHR, takes the serial engine (wh_dcache_store_serial), one at a time, once the pipeline is
// empty: A tag read; A+1 compare (here) and bank read; AMO/LR/SC/load capture the old word in
// A+2, write and respond in A+3; a miss waits for its refill and looks up again; a failed
// refill is answered with resp_err. Device requests are single bus transfers; FENCE.I and the
// cache-block operations act through the install engine (clean_*, cbo_*). Acceptance: a
// walker update goes before the LSU's request unless that is to the same line (an older
// committed store), at most SqEntries times in a row. This module also holds the tag compare,
// the tag reads and the MSHR lookups of the pipeline and the serial engine. arr_busy_o keeps
// installs off the arrays during a lookup or write; ins_block_i holds this port while an
// install is pending or running. hz_*_o: lines of answered stores not yet written (loads
// refuse them). lk_priv_o / dev_priv_o: AxPROT[0] of the request (req_priv; walker updates 1).
module wh_dcache_store
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_dcache_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    // Requests from the load-store unit
    wh_dc_store_if.dcache st_i,
    // A/D updates from the page walkers
    wh_pte_update_if.dcache upd_i,
    // Install interlock
    input logic ins_block_i,
    output logic arr_busy_o,
    output logic busy_o,  // a request or an answered store is in progress
    // Tag copy of the store port (read only here; the install engine shares the read)
    output logic tag_re_o,
    output dc_set_t tag_set_o,
    input dc_tag_row_t tag_rdata_i,
    output dc_set_t set_o,  // set of the lookup in progress
    input logic [DcacheWays-1:0] way_valid_i,  // valid bits of set_o
    // Data banks: one read and one write a cycle, never of one bank
    output logic [DcBanks-1:0] bank_busy_o,  // banks reserved this cycle
    output logic bank_re_o,
    output dc_bank_t bank_rd_o,
    output dc_bank_addr_t bank_raddr_o,
    output logic bank_we_o,
    output dc_bank_t bank_wr_o,
    output dc_bank_addr_t bank_waddr_o,
    output logic [63:0] bank_wdata_o,
    input logic [DcBanks-1:0][63:0] bank_rdata_i,
    output logic dirty_we_o,  // set the dirty bit of {dirty_set_o, dirty_way_o}
    output dc_set_t dirty_set_o,
    output dc_way_t dirty_way_o,
    // MSHR lookup (requester DcLookupStore) and the store bytes merged into an MSHR
    output logic lk_valid_o,
    output logic lk_write_o,  // the lookup is a store's (its MSHR may hold the read)
    output logic lk_probe_o,  // the lookup only looks (cache-block management)
    output logic lk_priv_o,  // the lookup's access is privileged
    output dc_line_addr_t lk_line_o,
    input logic lk_ok_i,
    input logic lk_full_i,
    input dc_mshr_id_t lk_mshr_i,
    input logic mshr_any_free_i,
    input logic mshr_st_pend_i,  // some MSHR holds store bytes
    output logic mshr_wait_o,  // waiting for a free MSHR
    output logic merge_valid_o,
    output dc_mshr_id_t merge_mshr_o,
    output dc_bank_t merge_word_o,
    output logic [63:0] merge_data_o,
    output logic [7:0] merge_mask_o,
    input logic refill_valid_i,
    input dc_mshr_id_t refill_mshr_i,
    input logic refill_err_i,
    // Lines of answered stores not yet in the arrays: L stage, W stage, parked store
    output logic [2:0] hz_valid_o,
    output dc_line_addr_t [2:0] hz_line_o,
    // Evictions, for the reservation
    input logic evict_valid_i,
    input dc_line_addr_t evict_line_i,
    // Device read
    output logic dev_ar_valid_o,
    input logic dev_ar_taken_i,
    input logic dev_r_valid_i,
    input logic [AxiDataWidth-1:0] dev_r_data_i,
    input logic dev_r_err_i,
    // Device write
    output logic dev_aw_req_o,
    input logic dev_sent_i,
    input logic dev_b_i,
    input logic dev_b_err_i,
    output paddr_t dev_paddr_o,
    output mem_size_e dev_size_o,
    output logic [63:0] dev_wdata_o,
    output logic [7:0] dev_mask_o,
    output logic dev_priv_o,
    // Write-back of every dirty line (FENCE.I)
    output logic clean_req_o,
    input logic clean_done_i,
    // Line operation of cbo.clean, cbo.flush, cbo.inval on a present way
    output logic cbo_req_o,
    output dc_line_addr_t cbo_line_o,
    output dc_way_t cbo_way_o,
    output logic cbo_wb_o,
    output logic cbo_inv_o,
    input logic cbo_done_i,
    input logic wbb_busy_i,  // some write-back waits for its B response
    // Prefetcher training: the pipeline's lookup in L
    output logic tr_valid_o,
    output logic tr_miss_o,
    output dc_line_addr_t tr_line_o,
    // Events: a store-port lookup missed
    output logic miss_o
);

  localparam int unsigned DeferWidth = $clog2(SqEntries + 1);
  localparam int unsigned WordAddrBits = PAddrWidth - DcWordBits;

  typedef logic [WordAddrBits-1:0] word_addr_t;

  // Serial engine state seen here
  logic                           s_idle;
  logic                           s_ready;
  logic                           s_reread;
  logic                           s_arr_busy;
  logic                           quiet_q;
  paddr_t                         paddr_q;
  logic          [          63:0] wdata_q;
  logic          [           7:0] mask_q;
  logic                           priv_q;
  logic                           is_store;
  logic                           is_zero;
  logic                           is_mgmt;
  logic                           sc_fail;
  dc_mshr_id_t                    mshr_q;
  logic                           z_merge;
  dc_bank_t                       zero_word_q;
  logic                           s_resp_valid;
  logic                           s_resp_err;
  logic                           s_upd;
  // Store pipeline: L (lookup) and W (write) stages
  logic                           l_valid_q;
  logic                           l_reread_q;  // L must read its tag again before the lookup
  paddr_t                         l_paddr_q;
  logic          [          63:0] l_wdata_q;
  logic          [           7:0] l_mask_q;
  logic                           l_priv_q;
  logic                           w_valid_q;
  word_addr_t                     w_word_q;
  dc_way_t                        w_way_q;
  // Merge of store bytes into an MSHR, one cycle after the lookup
  logic                           mg_valid_q;
  dc_mshr_id_t                    mg_mshr_q;
  dc_bank_t                       mg_word_q;
  logic          [          63:0] mg_data_q;
  logic          [           7:0] mg_mask_q;

  logic          [DeferWidth-1:0] upd_defer_q;

  logic                           req_fast;
  logic                           fast_ready;
  logic                           serial_ready;
  logic                           accept_fast;
  logic                           accept_serial;
  logic                           lsu_same_line;
  logic                           upd_first;
  logic                           accept_lsu;
  logic                           accept_upd;
  op_e                            req_op;
  logic                           req_uncached;
  paddr_t                         req_paddr;
  mem_size_e                      req_size;
  logic          [          63:0] req_wdata;
  logic          [           7:0] req_mask;
  logic          [DcacheWays-1:0] match;
  logic                           hit;
  dc_way_t                        hit_way;
  // L stage
  logic                           l_go;  // L looks up this cycle
  logic                           l_read;  // L needs the old word from its bank
  logic                           l_stall;  // that bank is written by W: read the tag again
  logic                           l_hit;
  logic                           l_miss;
  logic                           l_park;  // a miss without an MSHR
  logic                           l_merge;  // a miss merged into or allocated an MSHR
  logic                           s_lookup;  // the serial engine looks up this cycle
  logic                           s_merge;
  logic          [          63:0] w_merged;
  logic          [           1:0] l_hz_valid;
  dc_line_addr_t [           1:0] l_hz_line;

  // ---------------------------------------------------------------------------------------
  // Acceptance. A walker update waits only for an LSU request to its own line: the LSU
  // presents committed stores in order, so such a request is older than the update and must
  // not be reordered with it. After SqEntries of them (the most that can have been committed
  // before the update arrived) the update goes first, so it cannot be starved.
  // A cacheable store enters L when L is empty or moves on (not parked, not stalled); any
  // other request needs the pipeline empty (W may finish its write in the same cycle).
  // ---------------------------------------------------------------------------------------
  assign lsu_same_line = st_i.req_valid &&
      (st_i.req_paddr[PAddrWidth-1:DcOffsetBits] == upd_i.req_paddr[PAddrWidth-1:DcOffsetBits]);
  assign upd_first = upd_i.req_valid && (!lsu_same_line || (upd_defer_q == DeferWidth'(SqEntries)));
  assign req_fast = (st_i.req_op == OP_STORE) && !st_i.req_uncached;
  assign fast_ready = s_ready && !ins_block_i && (!l_valid_q || (l_go && !l_stall));
  assign serial_ready = s_ready && !ins_block_i && !l_valid_q && !mg_valid_q;
  assign st_i.req_ready = !upd_first &&
      (req_fast ? fast_ready :
       (serial_ready && !((st_i.req_op == OP_FENCE_I) && mshr_st_pend_i)));
  assign upd_i.req_ready = upd_first && serial_ready;
  assign accept_lsu = st_i.req_valid && st_i.req_ready;
  assign accept_upd = upd_i.req_valid && upd_i.req_ready;
  assign accept_fast = accept_lsu && req_fast;
  assign accept_serial = (accept_lsu && !req_fast) || accept_upd;

  // The request accepted by the serial engine: a walker update is a cacheable AMOOR.D.
  always_comb begin
    if (upd_first) begin
      req_op       = OP_AMOOR;
      req_uncached = 1'b0;
      req_paddr    = upd_i.req_paddr;
      req_size     = MEM_D;
      req_wdata    = upd_i.req_bits;
      req_mask     = 8'hFF;
    end else begin
      req_op       = st_i.req_op;
      req_uncached = st_i.req_uncached;
      req_paddr    = st_i.req_paddr;
      req_size     = st_i.req_size;
      req_wdata    = st_i.req_wdata;
      req_mask     = st_i.req_mask;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Tag compare, of the serial engine's lookup or of L (never both in one cycle)
  // ---------------------------------------------------------------------------------------
  assign set_o = s_lookup ? paddr_q[DcOffsetBits+:DcIndexBits] :
                            l_paddr_q[DcOffsetBits+:DcIndexBits];

  always_comb begin
    dc_tag_t tag;
    tag = s_lookup ? paddr_q[PAddrWidth-1-:DcTagBits] : l_paddr_q[PAddrWidth-1-:DcTagBits];
    hit_way = '0;
    for (int w = DcacheWays - 1; w >= 0; w--) begin
      match[w] = way_valid_i[w] && (tag_rdata_i[w] == tag);
      if (match[w]) begin
        hit_way = dc_way_t'(w);
      end
    end
  end

  assign hit = |match;

  // ---------------------------------------------------------------------------------------
  // Store pipeline. L looks up when the serial engine is idle and its tag output is current
  // (a store parked in the serial engine goes first; the store behind it reads its tag
  // again). A partial store reads its word's bank, unless W writes that word in this cycle
  // (the merged word is forwarded); when W writes another word of the same bank, L reads its
  // tag again and looks up in the next cycle, when W is empty.
  // ---------------------------------------------------------------------------------------
  wh_dcache_store_pipe u_pipe (
      .clk_i        (clk_i),
      .rst_i        (rst_i),
      .accept_i     (accept_fast),
      .req_paddr_i  (st_i.req_paddr),
      .req_wdata_i  (st_i.req_wdata),
      .req_mask_i   (st_i.req_mask),
      .req_priv_i   (st_i.req_priv),
      .serial_idle_i(s_idle),
      .ins_block_i  (ins_block_i),
      .hit_i        (hit),
      .hit_way_i    (hit_way),
      .lk_ok_i      (lk_ok_i),
      .lk_full_i    (lk_full_i),
      .l_valid_o    (l_valid_q),
      .l_reread_o   (l_reread_q),
      .l_paddr_o    (l_paddr_q),
      .l_wdata_o    (l_wdata_q),
      .l_mask_o     (l_mask_q),
      .l_priv_o     (l_priv_q),
      .l_go_o       (l_go),
      .l_read_o     (l_read),
      .l_stall_o    (l_stall),
      .l_hit_o      (l_hit),
      .l_miss_o     (l_miss),
      .l_park_o     (l_park),
      .l_merge_o    (l_merge),
      .bank_rdata_i (bank_rdata_i),
      .w_valid_o    (w_valid_q),
      .w_word_o     (w_word_q),
      .w_way_o      (w_way_q),
      .w_merged_o   (w_merged),
      .hz_valid_o   (l_hz_valid),
      .hz_line_o    (l_hz_line)
  );

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      mg_valid_q <= 1'b0;
    end else begin
      mg_valid_q <= l_merge || s_merge || z_merge;
    end
  end

  // Store bytes into the MSHR of a miss, from L or from a parked store
  assign s_merge = s_lookup && is_store && !hit && lk_ok_i;

  always_ff @(posedge clk_i) begin
    if (z_merge) begin
      mg_mshr_q <= mshr_q;
      mg_word_q <= zero_word_q;
      mg_data_q <= '0;
      mg_mask_q <= 8'hFF;
    end else if (l_merge || s_merge) begin
      mg_mshr_q <= lk_mshr_i;
      mg_word_q <= s_merge ? paddr_q[DcWordBits+:DcBankBits] : l_paddr_q[DcWordBits+:DcBankBits];
      mg_data_q <= s_merge ? wdata_q : l_wdata_q;
      mg_mask_q <= s_merge ? mask_q : l_mask_q;
    end
  end

  assign merge_valid_o = mg_valid_q;
  assign merge_mshr_o = mg_mshr_q;
  assign merge_word_o = mg_word_q;
  assign merge_data_o = mg_data_q;
  assign merge_mask_o = mg_mask_q;

  // Answered stores not yet in the arrays
  assign hz_valid_o[1:0] = l_hz_valid;
  assign hz_line_o[1:0] = l_hz_line;
  assign hz_valid_o[2] = quiet_q && !s_idle;
  assign hz_line_o[2] = paddr_q[PAddrWidth-1:DcOffsetBits];

  // ---------------------------------------------------------------------------------------
  // Tag reads and MSHR lookups of the pipeline and the serial engine
  // ---------------------------------------------------------------------------------------
  // Tag reads: an accepted cacheable request, L reading again, the serial engine's repeat
  always_comb begin
    tag_re_o  = 1'b0;
    tag_set_o = req_paddr[DcOffsetBits+:DcIndexBits];
    if (accept_fast) begin
      tag_re_o  = 1'b1;
      tag_set_o = st_i.req_paddr[DcOffsetBits+:DcIndexBits];
    end else if (accept_serial) begin
      tag_re_o = (!req_uncached || op_is_cbo(req_op)) && (req_op != OP_FENCE_I);
    end else if (l_stall || (l_valid_q && l_reread_q && s_idle && !ins_block_i)) begin
      tag_re_o  = 1'b1;
      tag_set_o = l_paddr_q[DcOffsetBits+:DcIndexBits];
    end else if (s_reread && !ins_block_i) begin
      tag_re_o  = 1'b1;
      tag_set_o = paddr_q[DcOffsetBits+:DcIndexBits];
    end
  end

  // MSHR lookup: L's miss or the serial engine's
  assign lk_valid_o = l_miss || (s_lookup && !sc_fail && !hit);
  assign lk_line_o  = s_lookup ? paddr_q[PAddrWidth-1:DcOffsetBits] :
                                 l_paddr_q[PAddrWidth-1:DcOffsetBits];
  assign lk_write_o = l_miss || (s_lookup && (is_store || is_zero));
  assign lk_probe_o = s_lookup && is_mgmt;
  assign lk_priv_o = s_lookup ? priv_q : l_priv_q;
  assign miss_o = lk_valid_o && !lk_probe_o;
  assign tr_valid_o = l_go && !l_stall;
  assign tr_miss_o = l_miss;
  assign tr_line_o = l_paddr_q[PAddrWidth-1:DcOffsetBits];

  assign st_i.resp_valid = accept_fast || (s_resp_valid && !s_upd);
  assign st_i.resp_err = !accept_fast && s_resp_err;
  assign upd_i.resp_valid = s_resp_valid && s_upd;
  assign upd_i.resp_err = s_resp_err;

  // ---------------------------------------------------------------------------------------
  // Serial engine and the port's data-bank accesses
  // ---------------------------------------------------------------------------------------
  wh_dcache_store_serial u_serial (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .accept_i       (accept_serial),
      .accept_upd_i   (accept_upd),
      .req_op_i       (req_op),
      .req_uncached_i (req_uncached),
      .req_paddr_i    (req_paddr),
      .req_size_i     (req_size),
      .req_wdata_i    (req_wdata),
      .req_mask_i     (req_mask),
      .req_priv_i     (upd_first || st_i.req_priv),
      .req_expect_i   (upd_i.req_expect),
      .l_park_i       (l_park),
      .l_paddr_i      (l_paddr_q),
      .l_wdata_i      (l_wdata_q),
      .l_mask_i       (l_mask_q),
      .l_priv_i       (l_priv_q),
      .l_go_i         (l_go),
      .l_read_i       (l_read),
      .l_stall_i      (l_stall),
      .l_hit_i        (l_hit),
      .w_valid_i      (w_valid_q),
      .w_word_i       (w_word_q),
      .w_way_i        (w_way_q),
      .w_merged_i     (w_merged),
      .hit_i          (hit),
      .hit_way_i      (hit_way),
      .lk_valid_i     (lk_valid_o),
      .lk_ok_i        (lk_ok_i),
      .lk_full_i      (lk_full_i),
      .lk_mshr_i      (lk_mshr_i),
      .mshr_any_free_i(mshr_any_free_i),
      .ins_block_i    (ins_block_i),
      .refill_valid_i (refill_valid_i),
      .refill_mshr_i  (refill_mshr_i),
      .refill_err_i   (refill_err_i),
      .evict_valid_i  (evict_valid_i),
      .evict_line_i   (evict_line_i),
      .idle_o         (s_idle),
      .ready_o        (s_ready),
      .lookup_o       (s_lookup),
      .reread_o       (s_reread),
      .arr_busy_o     (s_arr_busy),
      .quiet_o        (quiet_q),
      .paddr_o        (paddr_q),
      .wdata_o        (wdata_q),
      .mask_o         (mask_q),
      .priv_o         (priv_q),
      .is_store_o     (is_store),
      .is_zero_o      (is_zero),
      .is_mgmt_o      (is_mgmt),
      .sc_fail_o      (sc_fail),
      .mshr_o         (mshr_q),
      .z_merge_o      (z_merge),
      .zero_word_o    (zero_word_q),
      .wait_mshr_o    (mshr_wait_o),
      .resp_valid_o   (s_resp_valid),
      .resp_err_o     (s_resp_err),
      .resp_rdata_o   (st_i.resp_rdata),
      .upd_o          (s_upd),
      .resp_pte_o     (upd_i.resp_pte),
      .resp_changed_o (upd_i.resp_changed),
      .bank_busy_o    (bank_busy_o),
      .bank_re_o      (bank_re_o),
      .bank_rd_o      (bank_rd_o),
      .bank_raddr_o   (bank_raddr_o),
      .bank_we_o      (bank_we_o),
      .bank_wr_o      (bank_wr_o),
      .bank_waddr_o   (bank_waddr_o),
      .bank_wdata_o   (bank_wdata_o),
      .bank_rdata_i   (bank_rdata_i),
      .dirty_we_o     (dirty_we_o),
      .dirty_set_o    (dirty_set_o),
      .dirty_way_o    (dirty_way_o),
      .dev_ar_valid_o (dev_ar_valid_o),
      .dev_ar_taken_i (dev_ar_taken_i),
      .dev_r_valid_i  (dev_r_valid_i),
      .dev_r_data_i   (dev_r_data_i),
      .dev_r_err_i    (dev_r_err_i),
      .dev_aw_req_o   (dev_aw_req_o),
      .dev_sent_i     (dev_sent_i),
      .dev_b_i        (dev_b_i),
      .dev_b_err_i    (dev_b_err_i),
      .dev_paddr_o    (dev_paddr_o),
      .dev_size_o     (dev_size_o),
      .dev_wdata_o    (dev_wdata_o),
      .dev_mask_o     (dev_mask_o),
      .dev_priv_o     (dev_priv_o),
      .clean_req_o    (clean_req_o),
      .clean_done_i   (clean_done_i),
      .cbo_req_o      (cbo_req_o),
      .cbo_line_o     (cbo_line_o),
      .cbo_way_o      (cbo_way_o),
      .cbo_wb_o       (cbo_wb_o),
      .cbo_inv_o      (cbo_inv_o),
      .cbo_done_i     (cbo_done_i),
      .wbb_busy_i     (wbb_busy_i)
  );

  // A request or an answered store in progress; the arrays held by L, W, a merge or the
  // serial engine
  assign busy_o = !s_idle || l_valid_q || w_valid_q || mg_valid_q;
  assign arr_busy_o = l_go || w_valid_q || mg_valid_q || s_arr_busy;

  // The serial engine's byte offset is used there only (bank read and write, device requests).
  logic unused_offset;
  assign unused_offset = ^paddr_q[DcWordBits-1:0];

  // Walker updates deferred behind LSU requests to their line
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      upd_defer_q <= '0;
    end else if (accept_upd) begin
      upd_defer_q <= '0;
    end else if (accept_lsu && upd_i.req_valid) begin
      upd_defer_q <= upd_defer_q + 1'b1;
    end
  end

endmodule
