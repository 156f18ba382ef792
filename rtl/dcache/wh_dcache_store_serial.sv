// Serial engine of the data cache's store port: every request but a cacheable store (AMO,
// LR/SC, store-port loads, device loads and stores, FENCE.I clean, cache-block operations,
// the walkers' A/D updates), one at a time, and a store parked for want of an MSHR.
// accept_i in A (wh_dcache_store accepts and reads the tag); A+1 looks up (lookup_o: the
// parent compares the tag and asks the MSHRs), a hit reads the word's bank; AMO, LR, SC,
// loads and updates capture the old word in A+2, and in A+3 write, set or clear the
// reservation and respond (resp_*); a miss waits for its MSHR's refill_valid (or a free
// MSHR) and looks up again; a failed refill is answered with resp_err. Device requests are
// single bus transfers (dev_*). FENCE.I waits for clean_done_i; clean, flush and inval act on
// a present way through the install engine (cbo_*) and answer once no write-back awaits its
// B; cbo.zero writes a zero word a cycle into the line or its MSHR (z_merge_o), through an NC
// or IO page then flushes the line. Also the store port's bank port: L's or this engine's
// read, W's or this engine's write (never of one bank), the dirty bit, and the banks reserved
// from registered state.
module wh_dcache_store_serial
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_dcache_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    // Request accepted by the serial engine (acceptance in wh_dcache_store)
    input logic accept_i,
    input logic accept_upd_i,  // ... a walker update
    input op_e req_op_i,
    input logic req_uncached_i,
    input paddr_t req_paddr_i,
    input mem_size_e req_size_i,
    input logic [63:0] req_wdata_i,
    input logic [7:0] req_mask_i,
    input logic req_priv_i,  // privileged (a walker update always)
    input logic [63:0] req_expect_i,  // a walker update's expected PTE
    // Store pipeline: a store parked for want of an MSHR, L's lookup, W's write
    input logic l_park_i,
    input paddr_t l_paddr_i,
    input logic [63:0] l_wdata_i,
    input logic [7:0] l_mask_i,
    input logic l_priv_i,
    input logic l_go_i,
    input logic l_read_i,
    input logic l_stall_i,
    input logic l_hit_i,
    input logic w_valid_i,
    input logic [PAddrWidth-DcWordBits-1:0] w_word_i,
    input dc_way_t w_way_i,
    input logic [63:0] w_merged_i,
    // Tag compare and MSHR lookup of this engine's lookup (lookup_o)
    input logic hit_i,
    input dc_way_t hit_way_i,
    input logic lk_valid_i,
    input logic lk_ok_i,
    input logic lk_full_i,
    input dc_mshr_id_t lk_mshr_i,
    input logic mshr_any_free_i,
    input logic ins_block_i,  // an install is pending or running
    input logic refill_valid_i,
    input dc_mshr_id_t refill_mshr_i,
    input logic refill_err_i,
    input logic evict_valid_i,  // evictions, for the reservation
    input dc_line_addr_t evict_line_i,
    // State, for the acceptance, the pipeline, the tag reads and the MSHR lookup
    output logic idle_o,  // nothing in service
    output logic ready_o,  // may accept (idle, or a parked store's write)
    output logic lookup_o,  // looks up this cycle
    output logic reread_o,  // reads its tag again
    output logic arr_busy_o,  // holds the arrays this cycle
    output logic quiet_o,  // the request in service was answered already (a parked store)
    output paddr_t paddr_o,
    output logic [63:0] wdata_o,
    output logic [7:0] mask_o,
    output logic priv_o,
    output logic is_store_o,
    output logic is_zero_o,
    output logic is_mgmt_o,  // cbo.clean, cbo.flush, cbo.inval
    output logic sc_fail_o,  // an SC without its reservation
    output dc_mshr_id_t mshr_o,  // MSHR of the miss
    output logic z_merge_o,  // cbo.zero writes a zero word into that MSHR
    output dc_bank_t zero_word_o,  // ... this word
    output logic wait_mshr_o,  // waiting for a free MSHR
    // Response, to the load-store unit or (upd_o) to the walkers
    output logic resp_valid_o,
    output logic resp_err_o,
    output logic [63:0] resp_rdata_o,
    output logic upd_o,
    output logic [63:0] resp_pte_o,
    output logic resp_changed_o,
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
    input logic wbb_busy_i  // some write-back waits for its B response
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

  localparam int unsigned WordAddrBits = PAddrWidth - DcWordBits;

  st_state_e            state_q;
  st_state_e            state_d;
  op_e                  op_q;
  paddr_t               paddr_q;
  mem_size_e            size_q;
  logic          [63:0] wdata_q;
  logic          [ 7:0] mask_q;
  dc_way_t              way_q;
  dc_mshr_id_t          mshr_q;
  logic          [63:0] old_q;
  logic                 quiet_q;  // the request in service was answered already
  logic                 resv_valid_q;
  dc_line_addr_t        resv_line_q;
  logic                 wait_mshr_q;
  logic                 priv_q;  // the request in service is privileged
  dc_bank_t             zero_word_q;  // cbo.zero: word written this cycle
  logic                 zero_hit_q;  // ... into the present line, else its MSHR
  logic                 nc_q;  // a cache-block operation through an NC or IO page
  logic                 upd_q;  // the request in service is a walker update
  logic          [63:0] expect_q;  // its expected PTE
  logic                 cas_ok;  // the old word is the expected PTE
  logic                 s_lookup;
  logic                 resp_valid;
  logic                 resp_err;
  logic                 fill_failed;
  logic                 resv_ok;
  logic                 sc_fail;
  logic                 is_store;
  logic                 is_sc;
  logic                 is_lr;
  logic                 is_zero;  // cbo.zero
  logic                 is_mgmt;  // cbo.clean, cbo.flush, cbo.inval
  logic                 z_merge;  // cbo.zero writes a zero word into its MSHR
  logic                 zero_last;
  logic                 amo_writes;
  logic          [63:0] amo_result;
  logic          [63:0] mask_bits;
  logic                 resv_set;
  logic                 resv_clr;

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

  // The refill the request waits for failed: the line was not installed.
  assign fill_failed = (state_q == ST_WAIT_FILL) && refill_valid_i && refill_err_i &&
                       (refill_mshr_i == mshr_q);
  assign resv_ok = resv_valid_q && (resv_line_q == paddr_q[PAddrWidth-1:DcOffsetBits]);
  assign sc_fail = is_sc && !resv_ok;

  // State seen by the acceptance, the store pipeline, the tag reads and the MSHR lookup
  assign s_lookup = (state_q == ST_LOOKUP);
  assign idle_o = (state_q == ST_IDLE);
  assign ready_o = (state_q == ST_IDLE) || (state_q == ST_WRITE);
  assign lookup_o = s_lookup;
  assign reread_o = (state_q == ST_REREAD);
  // A line operation keeps installs off, so the way it names keeps its line.
  assign arr_busy_o = (state_q == ST_LOOKUP) || (state_q == ST_WRITE) ||
                      (state_q == ST_AMO_RD) || (state_q == ST_AMO_WR) ||
                      (state_q == ST_CBO_LINE) || (state_q == ST_CBO_ZERO);
  assign quiet_o = quiet_q;
  assign paddr_o = paddr_q;
  assign wdata_o = wdata_q;
  assign mask_o = mask_q;
  assign priv_o = priv_q;
  assign is_store_o = is_store;
  assign is_zero_o = is_zero;
  assign is_mgmt_o = is_mgmt;
  assign sc_fail_o = sc_fail;
  assign mshr_o = mshr_q;
  assign z_merge_o = z_merge;
  assign zero_word_o = zero_word_q;
  // Set from a lookup that found no MSHR until the repeated lookup, so loads cannot take
  // every freed MSHR first.
  assign wait_mshr_o = wait_mshr_q;

  // Next state
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ST_IDLE, ST_WRITE: begin
        state_d = ST_IDLE;
        if (l_park_i) begin
          state_d = ST_WAIT_MSHR;
        end else if (accept_i) begin
          if (req_op_i == OP_FENCE_I) begin
            state_d = ST_CLEAN;
          end else if (!req_uncached_i || op_is_cbo(req_op_i)) begin
            state_d = ST_LOOKUP;
          end else if (req_op_i == OP_LOAD) begin
            state_d = ST_DEV_AR;
          end else if (req_op_i == OP_STORE) begin
            state_d = ST_DEV_AW;
          end else begin
            state_d = ST_ERR;
          end
        end
      end
      ST_LOOKUP: begin
        if (sc_fail) begin
          state_d = ST_IDLE;
        end else if (hit_i) begin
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
    resp_valid   = 1'b0;
    resp_rdata_o = old_q;
    resp_err     = 1'b0;
    unique case (state_q)
      ST_LOOKUP: begin
        resp_valid   = sc_fail;
        resp_rdata_o = 64'd1;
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
        resp_valid   = 1'b1;
        resp_rdata_o = is_sc ? 64'd0 : old_q;
      end
      ST_DEV_R: begin
        resp_valid = dev_r_valid_i;
        resp_rdata_o = paddr_q[3] ? dev_r_data_i[127:64] : dev_r_data_i[63:0];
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

  assign resp_valid_o = resp_valid;
  assign resp_err_o = resp_err;
  assign upd_o = upd_q;
  // A walker update writes only while the PTE is the one the walker read; the arrays and the
  // port stay held from the read in A+2 to the write in A+3, so no other writer comes between.
  assign cas_ok = !upd_q || (old_q == expect_q);
  assign resp_pte_o = cas_ok ? (old_q | wdata_q) : old_q;
  assign resp_changed_o = !cas_ok;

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
    if (l_go_i && l_read_i && !l_stall_i) begin
      bank_busy_o[l_paddr_i[DcWordBits+:DcBankBits]] = 1'b1;
    end
    if (w_valid_i) begin
      bank_busy_o[w_word_i[DcBankBits-1:0]] = 1'b1;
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
    bank_rd_o    = l_paddr_i[DcWordBits+:DcBankBits];
    bank_raddr_o = {l_paddr_i[DcOffsetBits+:DcIndexBits], hit_way_i};
    if (s_lookup) begin
      bank_re_o    = hit_i && !sc_fail;
      bank_rd_o    = paddr_q[DcWordBits+:DcBankBits];
      bank_raddr_o = {paddr_q[DcOffsetBits+:DcIndexBits], hit_way_i};
    end else if (l_hit_i && l_read_i) begin
      bank_re_o = 1'b1;
    end
  end

  always_comb begin
    bank_we_o    = 1'b0;
    bank_wr_o    = w_word_i[DcBankBits-1:0];
    bank_waddr_o = {w_word_i[DcBankBits+:DcIndexBits], w_way_i};
    bank_wdata_o = w_merged_i;
    dirty_set_o  = w_word_i[DcBankBits+:DcIndexBits];
    dirty_way_o  = w_way_i;
    if (w_valid_i) begin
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

  // Reservation: LR sets it; SC, a store or AMO to the line, and an eviction of the line
  // clear it. A store merged into an MSHR cannot hit_i a reserved line (that line is in the
  // cache, or its eviction cleared the reservation).
  assign resv_set = (state_q == ST_AMO_WR) && is_lr;
  assign resv_clr = ((state_q == ST_LOOKUP) && is_sc) ||
                    (bank_we_o && resv_valid_q &&
                     (resv_line_q == (w_valid_i ? w_word_i[WordAddrBits-1:DcBankBits] :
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
      zero_word_q  <= '0;
      nc_q         <= 1'b0;
    end else begin
      state_q <= state_d;
      if (l_park_i) begin
        upd_q   <= 1'b0;
        quiet_q <= 1'b1;
      end else if (accept_i) begin
        upd_q   <= accept_upd_i;
        quiet_q <= 1'b0;
      end else if (state_d == ST_IDLE) begin
        quiet_q <= 1'b0;
      end
      if (l_park_i) begin
        wait_mshr_q <= 1'b1;
      end else if (state_q == ST_LOOKUP) begin
        wait_mshr_q <= lk_valid_i && lk_full_i;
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
      if (accept_i) begin
        nc_q <= req_uncached_i && op_is_cbo(req_op_i);
      end else if ((state_q == ST_CBO_ZERO) && zero_last) begin
        nc_q <= 1'b0;
      end
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    if (l_park_i) begin
      op_q    <= OP_STORE;
      priv_q  <= l_priv_i;
      paddr_q <= l_paddr_i;
      size_q  <= MEM_D;
      wdata_q <= l_wdata_i;
      mask_q  <= l_mask_i;
    end else if ((state_q == ST_CBO_ZERO) && zero_last && nc_q) begin
      op_q <= OP_CBO_FLUSH;
    end else if (accept_i) begin
      expect_q <= req_expect_i;
      priv_q  <= req_priv_i;
      op_q    <= req_op_i;
      paddr_q <= req_paddr_i;
      size_q  <= req_size_i;
      wdata_q <= req_wdata_i;
      mask_q  <= req_mask_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s_lookup && hit_i) begin
      way_q <= hit_way_i;
    end
    if (s_lookup) begin
      zero_hit_q <= hit_i;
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
