// Store port of the L1 data cache: committed stores, AMO, LR/SC, store-port loads, device
// loads and stores, cache-block operations and the walkers' A/D updates (a PTE compare-and-swap).
// Cacheable OP_STORE requests take the store pipeline, one a cycle, answered in the cycle of
// acceptance (resp_valid with req_ready): A reads the tag copy, L compares and reads the
// word's bank, W writes the merged word (no bank write mask) and the dirty bit; a miss in L
// merges its bytes into the line's MSHR or allocates one (write-allocate). Every other request
// takes the serial engine, one at a time, once the pipeline is empty: A tag read; A+1 compare
// and bank read; AMO/LR/SC/load capture the old word in A+2, write and respond in A+3; a miss
// waits for its refill and looks up again; a failed refill is answered with resp_err. Device
// requests are single bus transfers (dev_ar_*, dev_aw_* through the write-back buffer). A
// walker update goes before the LSU's request unless that is to the same line (an older
// committed store), at most SqEntries times in a row. arr_busy_o keeps installs off the arrays
// during a lookup or write; ins_block_i holds this port while an install is pending or running.
// OP_FENCE_I (no MSHR holding store bytes) writes back every dirty line, answered when the last
// B is in. OP_CBO_*: clean/flush/inval probe the MSHRs, wait for a refill of their line, have
// the install engine write back and/or invalidate a present way (cbo_*), answer once no
// write-back awaits its B; zero writes 8 zero words into the line or its MSHR (allocated with
// the read held), through an NC or IO page (req_uncached) then flushes the line. hz_*_o:
// lines of answered stores not yet written (loads refuse them). lk_priv_o / dev_priv_o:
// AxPROT[0] of the request (req_priv; walker updates 1).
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

  typedef enum logic [4:0] {
    ST_IDLE      = 5'd0,
    ST_LOOKUP    = 5'd1,   // tag compare, bank read
    ST_WRITE     = 5'd2,   // parked store: merged word written
    ST_AMO_RD    = 5'd3,   // old word captured
    ST_AMO_WR    = 5'd4,   // AMO/SC write, reservation, response
    ST_WAIT_FILL = 5'd5,   // waiting for the MSHR of the miss
    ST_WAIT_MSHR = 5'd6,   // no MSHR was free
    ST_REREAD    = 5'd7,   // repeat the tag read
    ST_DEV_AR    = 5'd8,
    ST_DEV_R     = 5'd9,
    ST_DEV_AW    = 5'd10,
    ST_DEV_B     = 5'd11,
    ST_ERR       = 5'd12,  // uncached AMO, LR or SC: access fault
    ST_CLEAN     = 5'd13,  // FENCE.I: every dirty line written back
    ST_CBO_LINE  = 5'd14,  // clean/flush/inval: the install engine acts on the way
    ST_CBO_DRAIN = 5'd15,  // ... answered once no write-back waits for its B
    ST_CBO_ZERO  = 5'd16   // cbo.zero: one zero word a cycle into the line or its MSHR
  } st_state_e;

  localparam int unsigned DeferWidth = $clog2(SqEntries + 1);
  localparam int unsigned WordAddrBits = PAddrWidth - DcWordBits;

  typedef logic [WordAddrBits-1:0] word_addr_t;

  // Serial engine
  st_state_e                      state_q;
  st_state_e                      state_d;
  op_e                            op_q;
  paddr_t                         paddr_q;
  mem_size_e                      size_q;
  logic          [          63:0] wdata_q;
  logic          [           7:0] mask_q;
  dc_way_t                        way_q;
  dc_mshr_id_t                    mshr_q;
  logic          [          63:0] old_q;
  logic                           quiet_q;  // the request in service was answered already
  logic                           resv_valid_q;
  dc_line_addr_t                  resv_line_q;
  logic                           wait_mshr_q;
  logic                           priv_q;  // the request in service is privileged
  dc_bank_t                       zero_word_q;  // cbo.zero: word written this cycle
  logic                           zero_hit_q;  // ... into the present line, else its MSHR
  logic                           nc_q;  // a cache-block operation through an NC or IO page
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

  logic                           upd_q;  // the request in service is a walker update
  logic          [          63:0] expect_q;  // its expected PTE
  logic                           cas_ok;  // the old word is the expected PTE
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
  logic                           resp_valid;
  logic                           resp_err;
  op_e                            req_op;
  logic                           req_uncached;
  paddr_t                         req_paddr;
  mem_size_e                      req_size;
  logic          [          63:0] req_wdata;
  logic          [           7:0] req_mask;
  logic          [DcacheWays-1:0] match;
  logic                           hit;
  dc_way_t                        hit_way;
  logic                           fill_failed;
  logic                           resv_ok;
  logic                           sc_fail;
  logic                           is_store;
  logic                           is_sc;
  logic                           is_lr;
  logic                           is_zero;  // cbo.zero
  logic                           is_mgmt;  // cbo.clean, cbo.flush, cbo.inval
  logic                           z_merge;  // cbo.zero writes a zero word into its MSHR
  logic                           zero_last;
  logic                           amo_writes;
  logic          [          63:0] amo_result;
  logic          [          63:0] mask_bits;
  logic                           resv_set;
  logic                           resv_clr;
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

  assign is_store   = (op_q == OP_STORE);
  assign is_sc      = (op_q == OP_SC);
  assign is_lr      = (op_q == OP_LR);
  assign is_zero    = (op_q == OP_CBO_ZERO);
  assign is_mgmt    = op_is_cbo(op_q) && !is_zero;
  assign z_merge    = (state_q == ST_CBO_ZERO) && !zero_hit_q;
  assign zero_last  = (zero_word_q == dc_bank_t'(DcBanks - 1));
  assign amo_writes = !is_lr && (op_q != OP_LOAD);

  always_comb begin
    for (int i = 0; i < 8; i++) begin
      mask_bits[8*i+:8] = {8{mask_q[i]}};
    end
  end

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
  assign fast_ready = ((state_q == ST_IDLE) || (state_q == ST_WRITE)) && !ins_block_i &&
                      (!l_valid_q || (l_go && !l_stall));
  assign serial_ready = ((state_q == ST_IDLE) || (state_q == ST_WRITE)) && !ins_block_i &&
                        !l_valid_q && !mg_valid_q;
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
  assign s_lookup = (state_q == ST_LOOKUP);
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
      .serial_idle_i(state_q == ST_IDLE),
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
  assign hz_valid_o[2] = quiet_q && (state_q != ST_IDLE);
  assign hz_line_o[2] = paddr_q[PAddrWidth-1:DcOffsetBits];

  // ---------------------------------------------------------------------------------------
  // Serial engine
  // ---------------------------------------------------------------------------------------
  // The refill the request waits for failed: the line was not installed.
  assign fill_failed = (state_q == ST_WAIT_FILL) && refill_valid_i && refill_err_i &&
                       (refill_mshr_i == mshr_q);
  assign resv_ok = resv_valid_q && (resv_line_q == paddr_q[PAddrWidth-1:DcOffsetBits]);
  assign sc_fail = is_sc && !resv_ok;

  // Tag reads: an accepted cacheable request, L reading again, the serial engine's repeat
  always_comb begin
    tag_re_o  = 1'b0;
    tag_set_o = req_paddr[DcOffsetBits+:DcIndexBits];
    if (accept_fast) begin
      tag_re_o  = 1'b1;
      tag_set_o = st_i.req_paddr[DcOffsetBits+:DcIndexBits];
    end else if (accept_serial) begin
      tag_re_o = (!req_uncached || op_is_cbo(req_op)) && (req_op != OP_FENCE_I);
    end else if (l_stall || (l_valid_q && l_reread_q && (state_q == ST_IDLE) && !ins_block_i)) begin
      tag_re_o  = 1'b1;
      tag_set_o = l_paddr_q[DcOffsetBits+:DcIndexBits];
    end else if ((state_q == ST_REREAD) && !ins_block_i) begin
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

  // Set from a lookup that found no MSHR until the repeated lookup, so loads cannot take
  // every freed MSHR first.
  assign mshr_wait_o = wait_mshr_q;

  // Next state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE, ST_WRITE: begin
        state_d = ST_IDLE;
        if (l_park) begin
          state_d = ST_WAIT_MSHR;
        end else if (accept_serial) begin
          if (req_op == OP_FENCE_I) begin
            state_d = ST_CLEAN;
          end else if (!req_uncached || op_is_cbo(req_op)) begin
            state_d = ST_LOOKUP;
          end else if (req_op == OP_LOAD) begin
            state_d = ST_DEV_AR;
          end else if (req_op == OP_STORE) begin
            state_d = ST_DEV_AW;
          end else begin
            state_d = ST_ERR;
          end
        end
      end
      ST_LOOKUP: begin
        if (sc_fail) begin
          state_d = ST_IDLE;
        end else if (hit) begin
          state_d = is_store ? ST_WRITE : is_zero ? ST_CBO_ZERO : is_mgmt ? ST_CBO_LINE : ST_AMO_RD;
        end else if (lk_full_i) begin
          state_d = ST_WAIT_MSHR;
        end else if (is_store) begin
          // A parked store's bytes go into the MSHR; the install writes them.
          state_d = ST_IDLE;
        end else if (is_zero) begin
          state_d = ST_CBO_ZERO;
        end else if (is_mgmt && !lk_ok_i) begin
          // Neither in the arrays nor in an MSHR: nothing to operate on
          state_d = ST_CBO_DRAIN;
        end else begin
          state_d = ST_WAIT_FILL;
        end
      end
      ST_AMO_RD:    state_d = ST_AMO_WR;
      ST_AMO_WR:    state_d = ST_IDLE;
      ST_WAIT_FILL: begin
        if (fill_failed) begin
          // A management operation finds the line absent: the refill installed nothing
          state_d = is_mgmt ? ST_CBO_DRAIN : ST_IDLE;
        end else if (refill_valid_i && (refill_mshr_i == mshr_q)) begin
          state_d = ST_REREAD;
        end
      end
      ST_WAIT_MSHR: begin
        if (mshr_any_free_i) begin
          state_d = ST_REREAD;
        end
      end
      ST_REREAD: begin
        if (!ins_block_i) begin
          state_d = ST_LOOKUP;
        end
      end
      ST_DEV_AR: begin
        if (dev_ar_taken_i) begin
          state_d = ST_DEV_R;
        end
      end
      ST_DEV_R: begin
        if (dev_r_valid_i) begin
          state_d = ST_IDLE;
        end
      end
      ST_DEV_AW: begin
        if (dev_sent_i) begin
          state_d = ST_DEV_B;
        end
      end
      ST_DEV_B: begin
        if (dev_b_i) begin
          state_d = ST_IDLE;
        end
      end
      ST_ERR:       state_d = ST_IDLE;
      ST_CLEAN:     state_d = clean_done_i ? ST_IDLE : ST_CLEAN;
      ST_CBO_LINE:  state_d = cbo_done_i ? ST_CBO_DRAIN : ST_CBO_LINE;
      ST_CBO_DRAIN: state_d = wbb_busy_i ? ST_CBO_DRAIN : ST_IDLE;
      // Through an NC or IO page the zeros must reach memory: the line is flushed next
      ST_CBO_ZERO:  state_d = zero_last ? (nc_q ? ST_REREAD : ST_IDLE) : ST_CBO_ZERO;
      default:      state_d = ST_IDLE;
    endcase
  end

  // Responses, to the LSU or to the walkers. A pipeline store is answered at acceptance; a
  // parked store (quiet_q) is not answered again.
  always_comb begin
    resp_valid      = 1'b0;
    st_i.resp_rdata = old_q;
    resp_err        = 1'b0;
    unique case (state_q)
      ST_LOOKUP: begin
        resp_valid = sc_fail;
        st_i.resp_rdata = 64'd1;
      end
      ST_WAIT_FILL: begin
        resp_valid = fill_failed && !is_mgmt;
        resp_err   = 1'b1;
      end
      ST_CBO_DRAIN: begin
        resp_valid = !wbb_busy_i;
      end
      ST_CBO_ZERO: begin
        resp_valid = zero_last && !nc_q;
      end
      ST_AMO_WR: begin
        resp_valid = 1'b1;
        st_i.resp_rdata = is_sc ? 64'd0 : old_q;
      end
      ST_DEV_R: begin
        resp_valid = dev_r_valid_i;
        st_i.resp_rdata = paddr_q[3] ? dev_r_data_i[127:64] : dev_r_data_i[63:0];
        resp_err = dev_r_err_i;
      end
      ST_DEV_B: begin
        resp_valid = dev_b_i;
        resp_err   = dev_b_err_i;
      end
      ST_CLEAN: begin
        resp_valid = clean_done_i;
      end
      ST_ERR: begin
        resp_valid = 1'b1;
        resp_err   = 1'b1;
      end
      default: ;
    endcase
    if (quiet_q) begin
      resp_valid = 1'b0;
    end
  end

  assign st_i.resp_valid = accept_fast || (resp_valid && !upd_q);
  assign st_i.resp_err = !accept_fast && resp_err;
  assign upd_i.resp_valid = resp_valid && upd_q;
  assign upd_i.resp_err = resp_err;
  // A walker update writes only while the PTE is the one the walker read; the arrays and the
  // port stay held from the read in A+2 to the write in A+3, so no other writer comes between.
  assign cas_ok = !upd_q || (old_q == expect_q);
  assign upd_i.resp_pte = cas_ok ? (old_q | wdata_q) : old_q;
  assign upd_i.resp_changed = !cas_ok;

  // ---------------------------------------------------------------------------------------
  // Arrays: L's or the serial lookup's bank read; W's or the serial engine's bank write
  // ---------------------------------------------------------------------------------------
  wh_dcache_amo u_amo (
      .op_i     (op_q),
      .size_i   (size_q),
      .word_hi_i(paddr_q[2]),
      .old_i    (old_q),
      .src_i    (wdata_q),
      .result_o (amo_result)
  );

  // Banks reserved from registered state: L's bank when it may read (not while it waits or
  // stalls), W's, and the serial engine's word while it looks up or writes.
  always_comb begin
    bank_busy_o = '0;
    if (l_go && l_read && !l_stall) begin
      bank_busy_o[l_paddr_q[DcWordBits+:DcBankBits]] = 1'b1;
    end
    if (w_valid_q) begin
      bank_busy_o[w_word_q[DcBankBits-1:0]] = 1'b1;
    end
    if ((state_q == ST_LOOKUP) || (state_q == ST_WRITE) || (state_q == ST_AMO_WR)) begin
      bank_busy_o[paddr_q[DcWordBits+:DcBankBits]] = 1'b1;
    end
    if ((state_q == ST_CBO_ZERO) && zero_hit_q) begin
      bank_busy_o[zero_word_q] = 1'b1;
    end
  end

  always_comb begin
    bank_re_o    = 1'b0;
    bank_rd_o    = l_paddr_q[DcWordBits+:DcBankBits];
    bank_raddr_o = {l_paddr_q[DcOffsetBits+:DcIndexBits], hit_way};
    if (s_lookup) begin
      bank_re_o    = hit && !sc_fail;
      bank_rd_o    = paddr_q[DcWordBits+:DcBankBits];
      bank_raddr_o = {paddr_q[DcOffsetBits+:DcIndexBits], hit_way};
    end else if (l_hit && l_read) begin
      bank_re_o = 1'b1;
    end
  end

  always_comb begin
    bank_we_o    = 1'b0;
    bank_wr_o    = w_word_q[DcBankBits-1:0];
    bank_waddr_o = {w_word_q[DcBankBits+:DcIndexBits], w_way_q};
    bank_wdata_o = w_merged;
    dirty_set_o  = w_word_q[DcBankBits+:DcIndexBits];
    dirty_way_o  = w_way_q;
    if (w_valid_q) begin
      bank_we_o = 1'b1;
    end else if ((state_q == ST_WRITE) || ((state_q == ST_AMO_WR) && amo_writes && cas_ok)) begin
      bank_we_o    = 1'b1;
      bank_wr_o    = paddr_q[DcWordBits+:DcBankBits];
      bank_waddr_o = {paddr_q[DcOffsetBits+:DcIndexBits], way_q};
      dirty_set_o  = paddr_q[DcOffsetBits+:DcIndexBits];
      dirty_way_o  = way_q;
      if (state_q == ST_WRITE) begin
        bank_wdata_o = (bank_rdata_i[paddr_q[DcWordBits+:DcBankBits]] & ~mask_bits) |
                       (wdata_q & mask_bits);
      end else begin
        bank_wdata_o = (old_q & ~mask_bits) | (amo_result & mask_bits);
      end
    end else if ((state_q == ST_CBO_ZERO) && zero_hit_q) begin
      bank_we_o    = 1'b1;
      bank_wr_o    = zero_word_q;
      bank_waddr_o = {paddr_q[DcOffsetBits+:DcIndexBits], way_q};
      bank_wdata_o = '0;
      dirty_set_o  = paddr_q[DcOffsetBits+:DcIndexBits];
      dirty_way_o  = way_q;
    end
  end

  assign dirty_we_o = bank_we_o;
  assign busy_o = (state_q != ST_IDLE) || l_valid_q || w_valid_q || mg_valid_q;
  // A line operation keeps installs off, so the way it names keeps its line.
  assign arr_busy_o = l_go || w_valid_q || mg_valid_q || (state_q == ST_LOOKUP) ||
                      (state_q == ST_WRITE) || (state_q == ST_AMO_RD) ||
                      (state_q == ST_AMO_WR) || (state_q == ST_CBO_LINE) ||
                      (state_q == ST_CBO_ZERO);

  // Reservation: LR sets it; SC, a store or AMO to the line, and an eviction of the line
  // clear it. A store merged into an MSHR cannot hit a reserved line (that line is in the
  // cache, or its eviction cleared the reservation).
  assign resv_set = (state_q == ST_AMO_WR) && is_lr;
  assign resv_clr = ((state_q == ST_LOOKUP) && is_sc) ||
                    (bank_we_o && resv_valid_q &&
                     (resv_line_q == (w_valid_q ? w_word_q[WordAddrBits-1:DcBankBits] :
                                                  paddr_q[PAddrWidth-1:DcOffsetBits]))) ||
                    (evict_valid_i && (evict_line_i == resv_line_q));

  // Device requests
  assign dev_ar_valid_o = (state_q == ST_DEV_AR);
  assign clean_req_o = (state_q == ST_CLEAN);
  assign dev_aw_req_o = (state_q == ST_DEV_AW);
  assign dev_paddr_o = paddr_q;
  assign dev_size_o = size_q;
  assign dev_wdata_o = wdata_q;
  assign dev_mask_o = mask_q;
  assign dev_priv_o = priv_q;

  // Line operation: clean and flush write a dirty line back, flush and inval invalidate it
  assign cbo_req_o = (state_q == ST_CBO_LINE);
  assign cbo_line_o = paddr_q[PAddrWidth-1:DcOffsetBits];
  assign cbo_way_o = way_q;
  assign cbo_wb_o = (op_q != OP_CBO_INVAL);
  assign cbo_inv_o = (op_q != OP_CBO_CLEAN);

  // Control state
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      state_q      <= ST_IDLE;
      resv_valid_q <= 1'b0;
      wait_mshr_q  <= 1'b0;
      upd_q        <= 1'b0;
      quiet_q      <= 1'b0;
      upd_defer_q  <= '0;
      zero_word_q  <= '0;
      nc_q         <= 1'b0;
    end else begin
      state_q <= state_d;
      if (l_park) begin
        upd_q   <= 1'b0;
        quiet_q <= 1'b1;
      end else if (accept_serial) begin
        upd_q   <= accept_upd;
        quiet_q <= 1'b0;
      end else if (state_d == ST_IDLE) begin
        quiet_q <= 1'b0;
      end
      if (accept_upd) begin
        upd_defer_q <= '0;
      end else if (accept_lsu && upd_i.req_valid) begin
        upd_defer_q <= upd_defer_q + 1'b1;
      end
      if (l_park) begin
        wait_mshr_q <= 1'b1;
      end else if (state_q == ST_LOOKUP) begin
        wait_mshr_q <= lk_valid_o && lk_full_i;
      end
      if (resv_set) begin
        resv_valid_q <= 1'b1;
      end else if (resv_clr) begin
        resv_valid_q <= 1'b0;
      end
      if (state_q == ST_CBO_ZERO) begin
        zero_word_q <= zero_word_q + 1'b1;
      end else begin
        zero_word_q <= '0;
      end
      if (accept_serial) begin
        nc_q <= !upd_first && st_i.req_uncached && op_is_cbo(st_i.req_op);
      end else if ((state_q == ST_CBO_ZERO) && zero_last) begin
        nc_q <= 1'b0;
      end
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    if (l_park) begin
      op_q    <= OP_STORE;
      priv_q  <= l_priv_q;
      paddr_q <= l_paddr_q;
      size_q  <= MEM_D;
      wdata_q <= l_wdata_q;
      mask_q  <= l_mask_q;
    end else if ((state_q == ST_CBO_ZERO) && zero_last && nc_q) begin
      op_q <= OP_CBO_FLUSH;
    end else if (accept_serial) begin
      expect_q <= upd_i.req_expect;
      priv_q  <= upd_first || st_i.req_priv;
      op_q    <= req_op;
      paddr_q <= req_paddr;
      size_q  <= req_size;
      wdata_q <= req_wdata;
      mask_q  <= req_mask;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_lookup && hit) begin
      way_q <= hit_way;
    end
    if (s_lookup) begin
      zero_hit_q <= hit;
    end
    if (s_lookup && lk_ok_i) begin
      mshr_q <= lk_mshr_i;
    end
    if (state_q == ST_AMO_RD) begin
      old_q <= bank_rdata_i[paddr_q[DcWordBits+:DcBankBits]];
    end
    if (resv_set) begin
      resv_line_q <= paddr_q[PAddrWidth-1:DcOffsetBits];
    end
  end

endmodule
