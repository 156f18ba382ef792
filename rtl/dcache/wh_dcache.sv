// L1 data cache: 64-byte lines, write-back, write-allocate, physically indexed and tagged.
//
// Load ports (wh_dc_load_if): request T, tag read T, compare and bank read T+1, response T+2
// (hit, miss with MSHR, nack, error); the page-walker port borrows an idle load pipe. Eight
// data banks hold one 8-byte word of each line; two pipes proceed in one cycle unless they
// address different words of one bank (pipe 1 is refused), or a line that an answered store
// has not yet written. Store port (wh_dc_store_if): committed stores one a cycle, answered at
// acceptance; other requests (cache-block operations too) and the walkers' A/D updates
// (wh_pte_update_if) one at a time (wh_dcache_store). Misses go to the MSHRs, which also take
// the bytes of missing stores; the install engine writes a refilled line in two cycles
// (victim read, then line write), moves a dirty victim to the write-back buffer and pulses
// refill_valid on all load ports in the second. Walker reads wait after an SFENCE.VMA until
// the stores committed before it are in. Bus side (wh_mem_if): AR through a one-entry
// register, R by tag, AW/W/B from the write-back buffer's engine. Errors: a failed refill is
// not installed; its refill pulse carries refill_err, the store port answers resp_err, a
// waiting walker gets resp_err on its retry; lost store bytes and write-back B errors are
// reported on bus_err_o (imprecise).
module wh_dcache
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_dcache_pkg::*;
#(
    parameter bit       PrefetchEnable = 1'b1,          // stream prefetcher (0: bench only)
    parameter mem_map_t MemMap         = DefaultMemMap  // physical memory map
) (
    input logic clk_i,
    input logic rst_i,
    wh_dc_load_if.dcache ld0_i,  // load pipe 0
    wh_dc_load_if.dcache ld1_i,  // load pipe 1
    wh_dc_load_if.dcache ptw_i,  // page walkers: lowest priority, may be refused
    wh_dc_store_if.dcache st_i,  // in-order port of the load-store unit
    wh_pte_update_if.dcache pte_upd_i,  // page walkers' A/D updates, on the store port
    wh_dc_clean_if.dcache clean_o,  // FENCE.I clean completed, to the ROB
    wh_mem_if.client mem_o,  // refills, write-backs, device transfers
    wh_bus_err_if.source bus_err_o,  // committed-store and write-back bus errors
    wh_ctrl_if.sink ctrl_i,  // privilege of loads and stores, for AxPROT[0]
    wh_perf_if.source perf_o  // data-cache events (see the unit's page)
);

  // ---------------------------------------------------------------------------------------
  // Parameter checks
  // ---------------------------------------------------------------------------------------
  if ((DcacheWays < 2) || ((DcacheWays & (DcacheWays - 1)) != 0)) begin : gen_ways_check
    $error("wh_dcache: DcacheWays must be a power of two of at least 2");
  end
  if ((DcSets < 2) || ((DcSets & (DcSets - 1)) != 0) || (DcSets * LineBytes > 4096))
  begin : gen_sets_check
    $error("wh_dcache: the set count must be a power of two and one way at most 4 KiB");
  end
  if ((DcacheMshrs < 1) || (DcacheMshrs > 8)) begin : gen_mshr_check
    $error("wh_dcache: DcacheMshrs must be 1..8 (bus tags 0..7)");
  end
  if ((DcacheWbEntries < 1) || (DcacheWbEntries > 8)) begin : gen_wb_check
    $error("wh_dcache: DcacheWbEntries must be 1..8 (bus tags 0..7)");
  end
  if ((DcBeats != 4) || (DcBanks != 8)) begin : gen_bus_check
    $error("wh_dcache: expects 64-byte lines on a 128-bit bus");
  end

  localparam int unsigned P = DcLoadPipes;


  // ---------------------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------------------
  // Load ports mapped onto the pipes
  logic                                                ptw_hold;
  logic                                                st_busy;
  logic                                                conflict;
  logic                                                ptw_bus_err;
  // Pipe lookup stage
  logic          [              P-1:0]                 s1_valid;
  paddr_t        [              P-1:0]                 s1_paddr;
  logic          [              P-1:0]                 s1_src;
  logic          [              P-1:0]                 s1_early_nack;
  logic          [              P-1:0]                 s1_hit;
  dc_way_t       [              P-1:0]                 s1_way;
  logic          [              P-1:0]                 s1_read;
  // Line state
  logic          [         DcSets-1:0][DcacheWays-1:0] valid_q;
  logic          [              P-1:0]                 s1_ptw;  // the lookup is a walker read
  logic                                                refill_err;
  logic                                                st_err;
  logic                                                wb_err;
  dc_line_addr_t                                       wb_err_line;
  paddr_t                                              st_err_addr;
  paddr_t                                              wb_err_addr;
  logic                                                err_hold_q;  // an error waits
  bus_err_kind_e                                       err_hold_kind_q;
  paddr_t                                              err_hold_addr_q;
  logic                                                err_hold_set;  // the next waits
  bus_err_kind_e                                       err_hold_kind;
  paddr_t                                              err_hold_addr;
  logic                                                err_dropped;  // counted, not presented
  // Tag arrays
  logic                                                tag_we;
  dc_set_t                                             tag_wset;
  dc_tag_row_t                                         tag_wdata;
  logic                                                st_tag_en;
  dc_set_t                                             st_tag_addr;
  dc_tag_row_t                                         st_tag_rdata;
  // Data banks
  logic          [        DcBanks-1:0][          63:0] bank_rdata;
  // Store port
  logic                                                st_arr_busy;
  logic                                                st_tag_re;
  dc_set_t                                             st_tag_set;
  dc_set_t                                             st_set;
  logic          [        DcBanks-1:0]                 st_bank_busy;
  logic                                                st_bank_re;
  dc_bank_t                                            st_bank_rd;
  dc_bank_addr_t                                       st_bank_raddr;
  logic                                                st_bank_we;
  dc_bank_t                                            st_bank_wr;
  dc_bank_addr_t                                       st_bank_waddr;
  logic          [               63:0]                 st_bank_wdata;
  logic                                                st_dirty_we;
  dc_set_t                                             st_dirty_set;
  dc_way_t                                             st_dirty_way;
  logic                                                st_miss;
  logic          [                2:0]                 st_hz_valid;
  dc_line_addr_t [                2:0]                 st_hz_line;
  logic                                                sfence_hold_q;
  logic                                                mg_valid;
  dc_mshr_id_t                                         mg_mshr;
  dc_bank_t                                            mg_word;
  logic          [               63:0]                 mg_data;
  logic          [                7:0]                 mg_mask;
  logic                                                mshr_st_pend;
  logic                                                fill_dirty;
  logic                                                st_tr_valid;
  logic          [   DcOffsetBits-1:0]                 fill_st_off;
  logic                                                st_lk_write;
  logic                                                st_lk_probe;
  logic                                                st_lk_priv;
  logic                                                st_dev_priv;
  logic                                                cbo_req;
  dc_line_addr_t                                       cbo_line;
  dc_way_t                                             cbo_way;
  logic                                                cbo_wb;
  logic                                                cbo_inv;
  logic                                                cbo_done;
  logic          [                5:0]                 st_recent_q;  // since a keeping miss
  logic                                                demand_full;
  logic                                                pf_keep;
  logic                                                st_tr_miss;
  dc_line_addr_t                                       st_tr_line;
  logic                                                dev_ar_valid;
  logic                                                dev_ar_taken;
  logic                                                dev_r_valid;
  logic                                                dev_aw_req;
  logic                                                dev_sent;
  logic                                                dev_b;
  logic                                                dev_b_err;
  paddr_t                                              dev_paddr;
  mem_size_e                                           dev_size;
  logic          [               63:0]                 dev_wdata;
  logic          [                7:0]                 dev_mask;
  // MSHRs
  logic          [      DcLookups-1:0]                 lk_valid;
  dc_line_addr_t [      DcLookups-1:0]                 lk_line;
  logic          [      DcLookups-1:0]                 lk_ok;
  logic          [      DcLookups-1:0]                 lk_full;
  dc_mshr_id_t   [      DcLookups-1:0]                 lk_mshr;
  logic                                                mshr_any_free;
  logic                                                mshr_store_wait;
  logic                                                mshr_ar_valid;
  dc_line_addr_t                                       mshr_ar_line;
  dc_mshr_id_t                                         mshr_ar_id;
  logic                                                mshr_ar_taken;
  logic                                                mshr_r_valid;
  logic                                                fill_valid;
  dc_mshr_id_t                                         fill_mshr;
  dc_mshr_id_t                                         fill_sel;
  dc_line_addr_t                                       fill_line;
  dc_line_t                                            fill_data;
  logic                                                fill_err;
  logic                                                fill_done;
  // Write-back buffer
  logic                                                wbb_push;
  dc_line_addr_t                                       wbb_push_line;
  dc_line_t                                            wbb_push_data;
  logic                                                wbb_free;
  logic          [DcacheWbEntries-1:0]                 wbb_busy;
  dc_line_addr_t [DcacheWbEntries-1:0]                 wbb_line;
  // Install engine
  logic                                                ins_busy;
  logic                                                ins_read;
  logic                                                ins_bank_we;
  dc_set_t                                             ins_set;
  dc_way_t                                             ins_way;
  logic                                                ins_block;
  logic                                                evict_valid;
  dc_line_addr_t                                       evict_line;
  logic                                                refill_valid;
  dc_mshr_id_t                                         refill_mshr;
  logic                                                clean_req;
  logic                                                clean_done;
  // AR stage
  logic                                                ar_valid_q;
  paddr_t                                              ar_addr_q;
  logic          [                7:0]                 ar_len_q;
  // Stream prefetcher
  logic          [              P-1:0]                 pf_pipe;
  logic          [              P-1:0]                 pf_take;
  paddr_t                                              pf_paddr;
  logic          [              P-1:0]                 pf_s1;
  logic          [              P-1:0]                 pf_resp;
  logic          [              P-1:0]                 pf_demand;
  logic          [              P-1:0]                 pf_miss;
  logic          [              P-1:0]                 pf_hit;
  logic          [              P-1:0]                 lk_demand;  // pipe lookups that miss
  logic          [              P-1:0]                 lk_alloc;
  logic                                                mshr_room;
  logic          [                1:0]                 pf_ev_issued;
  logic                                                mshr_pend_alloc;
  logic          [              P-1:0]                 pf_ev_useful;
  logic          [                2:0]                 ar_size_q;
  logic                                                ar_cacheable_q;
  logic          [                3:0]                 ar_tag_q;
  logic                                                ar_priv_q;
  logic                                                mshr_ar_priv;
  logic                                                acc_priv;
  logic                                                dev_priv_q;

  // ---------------------------------------------------------------------------------------
  // Load side: the load ports, the walker and the prefetch on the two pipes (wh_dcache_load)
  // ---------------------------------------------------------------------------------------
  // After an SFENCE.VMA a walker read waits until the stores committed before it have left
  // the store queue and the store port (st_i.req_pending, st_busy), so the walk reads the page
  // tables as those stores left them. Draining stores hold no other walk.
  assign ptw_hold = sfence_hold_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      sfence_hold_q <= 1'b0;
    end else if (ctrl_i.sfence_vma) begin
      sfence_hold_q <= 1'b1;
    end else if (!st_i.req_pending && !st_busy) begin
      sfence_hold_q <= 1'b0;
    end
  end

  wh_dcache_load u_load (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .ld0_i          (ld0_i),
      .ld1_i          (ld1_i),
      .ptw_i          (ptw_i),
      .ptw_hold_i     (ptw_hold),
      .pf_pipe_i      (pf_pipe),
      .pf_paddr_i     (pf_paddr),
      .pf_take_o      (pf_take),
      .pf_s1_i        (pf_s1),
      .pf_resp_i      (pf_resp),
      .tag_we_i       (tag_we),
      .tag_wset_i     (tag_wset),
      .tag_wdata_i    (tag_wdata),
      .conflict_o     (conflict),
      .valid_i        (valid_q),
      .ins_busy_i     (ins_busy),
      .st_bank_busy_i (st_bank_busy),
      .st_hz_valid_i  (st_hz_valid),
      .st_hz_line_i   (st_hz_line),
      .s1_valid_o     (s1_valid),
      .s1_paddr_o     (s1_paddr),
      .s1_src_o       (s1_src),
      .s1_early_nack_o(s1_early_nack),
      .s1_hit_o       (s1_hit),
      .s1_way_o       (s1_way),
      .s1_read_o      (s1_read),
      .s1_ptw_o       (s1_ptw),
      .lk_valid_o     (lk_valid[P-1:0]),
      .lk_line_o      (lk_line[P-1:0]),
      .lk_ok_i        (lk_ok[P-1:0]),
      .lk_full_i      (lk_full[P-1:0]),
      .lk_mshr_i      (lk_mshr[P-1:0]),
      .bank_rdata_i   (bank_rdata),
      .refill_valid_i (refill_valid),
      .refill_mshr_i  (refill_mshr),
      .refill_err_i   (refill_err),
      .fill_line_i    (fill_line),
      .ptw_bus_err_o  (ptw_bus_err)
  );

  // Imprecise errors: a refill that failed while its MSHR held the bytes of committed stores
  // (those stores are lost; the record takes the first one's address), a write-back with a
  // B error. One is presented a cycle, the oldest first: an error waiting in the register,
  // then a store's, then a write-back's. One not presented waits in the register; when a
  // waiting error meets both new ones, the write-back error is dropped from bus_err_o and
  // counted in EV_BUS_ERROR here (the bus interface unit counts the presented ones), so every
  // error is counted and the record keeps the first.
  assign st_err      = refill_err && fill_dirty;
  assign st_err_addr = {fill_line, fill_st_off};
  assign wb_err_addr = {wb_err_line, {DcOffsetBits{1'b0}}};
  assign err_dropped = err_hold_q && st_err && wb_err;

  always_comb begin
    bus_err_o.valid = err_hold_q || st_err || wb_err;
    bus_err_o.kind  = BUS_ERR_WRITEBACK;
    bus_err_o.addr  = wb_err_addr;
    if (err_hold_q) begin
      bus_err_o.kind = err_hold_kind_q;
      bus_err_o.addr = err_hold_addr_q;
    end else if (st_err) begin
      bus_err_o.kind = BUS_ERR_STORE;
      bus_err_o.addr = st_err_addr;
    end
  end

  // The error that waits next: the store's behind a waiting one, else the write-back's behind
  // a waiting or a store error.
  always_comb begin
    err_hold_set  = (err_hold_q && (st_err || wb_err)) || (st_err && wb_err);
    err_hold_kind = BUS_ERR_WRITEBACK;
    err_hold_addr = wb_err_addr;
    if (err_hold_q && st_err) begin
      err_hold_kind = BUS_ERR_STORE;
      err_hold_addr = st_err_addr;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      err_hold_q <= 1'b0;
    end else begin
      err_hold_q <= err_hold_set;
    end
  end

  always_ff @(posedge clk_i) begin
    if (err_hold_set) begin
      err_hold_kind_q <= err_hold_kind;
      err_hold_addr_q <= err_hold_addr;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Store port and its tag copy (shared with the install engine's victim read)
  // ---------------------------------------------------------------------------------------
  wh_dcache_store u_store (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .st_i           (st_i),
      .upd_i          (pte_upd_i),
      .ins_block_i    (ins_block),
      .arr_busy_o     (st_arr_busy),
      .busy_o         (st_busy),
      .tag_re_o       (st_tag_re),
      .tag_set_o      (st_tag_set),
      .tag_rdata_i    (st_tag_rdata),
      .set_o          (st_set),
      .way_valid_i    (valid_q[st_set]),
      .bank_busy_o    (st_bank_busy),
      .bank_re_o      (st_bank_re),
      .bank_rd_o      (st_bank_rd),
      .bank_raddr_o   (st_bank_raddr),
      .bank_we_o      (st_bank_we),
      .bank_wr_o      (st_bank_wr),
      .bank_waddr_o   (st_bank_waddr),
      .bank_wdata_o   (st_bank_wdata),
      .bank_rdata_i   (bank_rdata),
      .dirty_we_o     (st_dirty_we),
      .dirty_set_o    (st_dirty_set),
      .dirty_way_o    (st_dirty_way),
      .lk_valid_o     (lk_valid[DcLookupStore]),
      .lk_write_o     (st_lk_write),
      .lk_probe_o     (st_lk_probe),
      .lk_priv_o      (st_lk_priv),
      .lk_line_o      (lk_line[DcLookupStore]),
      .lk_ok_i        (lk_ok[DcLookupStore]),
      .lk_full_i      (lk_full[DcLookupStore]),
      .lk_mshr_i      (lk_mshr[DcLookupStore]),
      .mshr_any_free_i(mshr_any_free),
      .mshr_st_pend_i (mshr_st_pend),
      .mshr_wait_o    (mshr_store_wait),
      .merge_valid_o  (mg_valid),
      .merge_mshr_o   (mg_mshr),
      .merge_word_o   (mg_word),
      .merge_data_o   (mg_data),
      .merge_mask_o   (mg_mask),
      .refill_valid_i (refill_valid),
      .refill_mshr_i  (refill_mshr),
      .refill_err_i   (refill_err),
      .hz_valid_o     (st_hz_valid),
      .hz_line_o      (st_hz_line),
      .evict_valid_i  (evict_valid),
      .evict_line_i   (evict_line),
      .dev_ar_valid_o (dev_ar_valid),
      .dev_ar_taken_i (dev_ar_taken),
      .dev_r_valid_i  (dev_r_valid),
      .dev_r_data_i   (mem_o.r_data),
      .dev_r_err_i    (mem_o.r_err),
      .dev_aw_req_o   (dev_aw_req),
      .dev_sent_i     (dev_sent),
      .dev_b_i        (dev_b),
      .dev_b_err_i    (dev_b_err),
      .dev_paddr_o    (dev_paddr),
      .dev_size_o     (dev_size),
      .dev_wdata_o    (dev_wdata),
      .dev_mask_o     (dev_mask),
      .dev_priv_o     (st_dev_priv),
      .clean_req_o    (clean_req),
      .clean_done_i   (clean_done),
      .cbo_req_o      (cbo_req),
      .cbo_line_o     (cbo_line),
      .cbo_way_o      (cbo_way),
      .cbo_wb_o       (cbo_wb),
      .cbo_inv_o      (cbo_inv),
      .cbo_done_i     (cbo_done),
      .wbb_busy_i     (|wbb_busy),
      .tr_valid_o     (st_tr_valid),
      .tr_miss_o      (st_tr_miss),
      .tr_line_o      (st_tr_line),
      .miss_o         (st_miss)
  );

  assign st_tag_en   = st_tag_re || ins_read || tag_we;
  assign st_tag_addr = tag_we ? tag_wset : (ins_read ? ins_set : st_tag_set);

  wh_ram_1p #(
      .Width($bits(dc_tag_row_t)),
      .Depth(DcSets)
  ) u_st_tag_ram (
      .clk_i  (clk_i),
      .en_i   (st_tag_en),
      .we_i   (tag_we),
      .addr_i (st_tag_addr),
      .wdata_i(tag_wdata),
      .rdata_o(st_tag_rdata)
  );

  // ---------------------------------------------------------------------------------------
  // Data banks (owner per cycle: install engine, store port, load pipe 0, load pipe 1)
  // ---------------------------------------------------------------------------------------
  wh_dcache_banks u_banks (
      .clk_i          (clk_i),
      .ins_busy_i     (ins_busy),
      .ins_bank_we_i  (ins_bank_we),
      .ins_set_i      (ins_set),
      .ins_way_i      (ins_way),
      .fill_data_i    (fill_data),
      .st_bank_busy_i (st_bank_busy),
      .st_bank_re_i   (st_bank_re),
      .st_bank_rd_i   (st_bank_rd),
      .st_bank_raddr_i(st_bank_raddr),
      .st_bank_we_i   (st_bank_we),
      .st_bank_wr_i   (st_bank_wr),
      .st_bank_waddr_i(st_bank_waddr),
      .st_bank_wdata_i(st_bank_wdata),
      .s1_valid_i     (s1_valid),
      .s1_pf_i        (pf_s1),
      .s1_paddr_i     (s1_paddr),
      .s1_way_i       (s1_way),
      .s1_read_i      (s1_read),
      .bank_rdata_o   (bank_rdata)
  );

  // ---------------------------------------------------------------------------------------
  // MSHRs and write-back buffer
  // ---------------------------------------------------------------------------------------
  assign mshr_r_valid = mem_o.r_valid && (mem_o.r_tag != DcDeviceTag);
  assign dev_r_valid  = mem_o.r_valid && (mem_o.r_tag == DcDeviceTag);

  wh_dcache_mshr u_mshr (
      .clk_i        (clk_i),
      .rst_i        (rst_i),
      .lk_valid_i   (lk_valid),
      .lk_line_i    (lk_line),
      .lk_pf_i      ({1'b0, pf_s1}),
      .pf_keep_i    (pf_keep),
      .lk_priv_i    ({st_lk_priv, acc_priv || s1_ptw[1], acc_priv || s1_ptw[0]}),
      .lk_ok_o      (lk_ok),
      .lk_full_o    (lk_full),
      .lk_mshr_o    (lk_mshr),
      .lk_alloc_o   (lk_alloc),
      .any_free_o   (mshr_any_free),
      .room_o       (mshr_room),
      .pend_alloc_o (mshr_pend_alloc),
      .store_wait_i (mshr_store_wait),
      .st_write_i   (st_lk_write),
      .st_probe_i   (st_lk_probe),
      .wbb_busy_i   (wbb_busy),
      .wbb_line_i   (wbb_line),
      .ar_valid_o   (mshr_ar_valid),
      .ar_line_o    (mshr_ar_line),
      .ar_mshr_o    (mshr_ar_id),
      .ar_priv_o    (mshr_ar_priv),
      .ar_taken_i   (mshr_ar_taken),
      .r_valid_i    (mshr_r_valid),
      .r_mshr_i     (dc_mshr_id_t'(mem_o.r_tag)),
      .r_data_i     (mem_o.r_data),
      .r_err_i      (mem_o.r_err),
      .r_last_i     (mem_o.r_last),
      .fill_valid_o (fill_valid),
      .fill_mshr_o  (fill_mshr),
      .fill_sel_i   (fill_sel),
      .fill_line_o  (fill_line),
      .fill_data_o  (fill_data),
      .fill_err_o   (fill_err),
      .fill_done_i  (fill_done),
      .fill_dirty_o (fill_dirty),
      .fill_st_off_o(fill_st_off),
      .merge_valid_i(mg_valid),
      .merge_mshr_i (mg_mshr),
      .merge_word_i (mg_word),
      .merge_data_i (mg_data),
      .merge_mask_i (mg_mask),
      .st_pend_o    (mshr_st_pend)
  );

  // Stream prefetcher: requests lines ahead of the demand misses on an idle load pipe; its
  // lookups are not demand misses (EV_DCACHE_MISS) and its responses go to no port. It may
  // take every MSHR, except within 64 cycles of a store-port miss or of a demand miss refused
  // for want of an MSHR, or while a store waits for one (one then stays for demand misses).
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      st_recent_q <= '0;
    end else if (lk_valid[DcLookupStore] || demand_full) begin
      st_recent_q <= '1;
    end else if (st_recent_q != '0) begin
      st_recent_q <= st_recent_q - 1'b1;
    end
  end

  assign demand_full = (lk_valid[0] && lk_full[0] && !pf_s1[0]) ||
                       (lk_valid[1] && lk_full[1] && !pf_s1[1]);
  assign pf_keep = (st_recent_q != '0) || mshr_store_wait;
  for (genvar p = 0; p < P; p++) begin : gen_pf_view
    assign pf_demand[p] = s1_valid[p] && !s1_src[p] && !s1_early_nack[p];
    assign pf_miss[p]   = lk_valid[p] && !s1_src[p];
    assign pf_hit[p]    = s1_valid[p] && s1_hit[p] && !s1_early_nack[p];
    assign lk_demand[p] = lk_valid[p] && !pf_s1[p];
  end

  wh_dcache_prefetch #(
      .Enable(PrefetchEnable),
      .MemMap(MemMap)
  ) u_prefetch (
      .clk_i       (clk_i),
      .rst_i       (rst_i),
      .room_i      (mshr_room),
      .pend_alloc_i(mshr_pend_alloc),
      .cross_ok_i  (ctrl_i.ld_st_priv == PRIV_M),
      .pf_pipe_o   (pf_pipe),
      .pf_paddr_o  (pf_paddr),
      .pf_take_i   (pf_take),
      .pf_s1_o     (pf_s1),
      .s1_demand_i (pf_demand),
      .s1_miss_i   (pf_miss),
      .s1_line_i   ({lk_line[1], lk_line[0]}),
      .s1_hit_i    (pf_hit),
      .lk_ok_i     (lk_ok[P-1:0]),
      .lk_alloc_i  (lk_alloc),
      .st_demand_i (st_tr_valid),
      .st_miss_i   (st_tr_miss),
      .st_line_i   (st_tr_line),
      .pf_resp_o   (pf_resp),
      .ev_issued_o (pf_ev_issued),
      .ev_useful_o (pf_ev_useful)
  );

  wh_dcache_wbb u_wbb (
      .clk_i        (clk_i),
      .rst_i        (rst_i),
      .push_i       (wbb_push),
      .push_line_i  (wbb_push_line),
      .push_data_i  (wbb_push_data),
      .free_o       (wbb_free),
      .busy_o       (wbb_busy),
      .line_o       (wbb_line),
      .dev_req_i    (dev_aw_req),
      .dev_paddr_i  (dev_paddr),
      .dev_size_i   (dev_size),
      .dev_wdata_i  (dev_wdata),
      .dev_mask_i   (dev_mask),
      .dev_priv_i   (dev_priv_q),
      .dev_sent_o   (dev_sent),
      .dev_b_o      (dev_b),
      .dev_b_err_o  (dev_b_err),
      .wb_err_o     (wb_err),
      .wb_err_line_o(wb_err_line),
      .mem_o        (mem_o)
  );

  // ---------------------------------------------------------------------------------------
  // Install engine, line state, FENCE.I clean
  // ---------------------------------------------------------------------------------------
  wh_dcache_fill u_fill (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .fill_valid_i   (fill_valid),
      .fill_mshr_i    (fill_mshr),
      .fill_line_i    (fill_line),
      .fill_err_i     (fill_err),
      .fill_dirty_i   (fill_dirty),
      .fill_sel_o     (fill_sel),
      .fill_done_o    (fill_done),
      .st_arr_busy_i  (st_arr_busy),
      .block_o        (ins_block),
      .st_dirty_we_i  (st_dirty_we),
      .st_set_i       (st_dirty_set),
      .st_way_i       (st_dirty_way),
      .clean_req_i    (clean_req),
      .clean_done_o   (clean_done),
      .cbo_req_i      (cbo_req),
      .cbo_line_i     (cbo_line),
      .cbo_way_i      (cbo_way),
      .cbo_wb_i       (cbo_wb),
      .cbo_inv_i      (cbo_inv),
      .cbo_done_o     (cbo_done),
      .valid_o        (valid_q),
      .busy_o         (ins_busy),
      .read_o         (ins_read),
      .bank_we_o      (ins_bank_we),
      .set_o          (ins_set),
      .way_o          (ins_way),
      .tag_rdata_i    (st_tag_rdata),
      .bank_rdata_i   (bank_rdata),
      .tag_we_o       (tag_we),
      .tag_wdata_o    (tag_wdata),
      .wbb_free_i     (wbb_free),
      .wbb_busy_i     (|wbb_busy),
      .wbb_push_o     (wbb_push),
      .wbb_push_line_o(wbb_push_line),
      .wbb_push_data_o(wbb_push_data),
      .refill_valid_o (refill_valid),
      .refill_mshr_o  (refill_mshr),
      .refill_err_o   (refill_err),
      .evict_valid_o  (evict_valid),
      .evict_line_o   (evict_line)
  );

  assign tag_wset     = ins_set;

  // The store port answers OP_FENCE_I in the cycle the clean completes.
  assign clean_o.done = clean_req && clean_done;

  // ---------------------------------------------------------------------------------------
  // AR stage: one registered request, device access first
  // ---------------------------------------------------------------------------------------
  wh_dcache_ar u_ar (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .dev_ar_valid_i (dev_ar_valid),
      .dev_paddr_i    (dev_paddr),
      .dev_size_i     (dev_size),
      .dev_priv_i     (st_dev_priv),
      .dev_ar_taken_o (dev_ar_taken),
      .mshr_ar_valid_i(mshr_ar_valid),
      .mshr_ar_line_i (mshr_ar_line),
      .mshr_ar_id_i   (mshr_ar_id),
      .mshr_ar_priv_i (mshr_ar_priv),
      .mshr_ar_taken_o(mshr_ar_taken),
      .ar_ready_i     (mem_o.ar_ready),
      .ar_valid_o     (ar_valid_q),
      .ar_addr_o      (ar_addr_q),
      .ar_len_o       (ar_len_q),
      .ar_size_o      (ar_size_q),
      .ar_cacheable_o (ar_cacheable_q),
      .ar_tag_o       (ar_tag_q),
      .ar_priv_o      (ar_priv_q)
  );

  assign mem_o.ar_valid     = ar_valid_q;
  assign mem_o.ar_addr      = ar_addr_q;
  assign mem_o.ar_len       = ar_len_q;
  assign mem_o.ar_size      = ar_size_q;
  assign mem_o.ar_cacheable = ar_cacheable_q;
  assign mem_o.ar_instr     = 1'b0;
  assign mem_o.ar_priv      = ar_priv_q;

  // AxPROT[0]: a load in M or S mode (the effective privilege of loads and stores, MPRV
  // applied), a page-walk read always; a store-port request carries its own (req_priv: a
  // committed store the privilege it executed in, also after a return to a lower mode).
  assign acc_priv           = (ctrl_i.ld_st_priv != PRIV_U);

  always_ff @(posedge clk_i) begin
    if (dev_aw_req && !dev_sent) begin
      dev_priv_q <= st_dev_priv;
    end
  end
  assign mem_o.ar_tag = ar_tag_q;

  // ---------------------------------------------------------------------------------------
  // Performance events
  // ---------------------------------------------------------------------------------------
  always_comb begin
    perf_o.inc = '0;
    perf_o.inc[EV_DCACHE_MISS] = 3'(lk_demand[0]) + 3'(lk_demand[1]) + 3'(st_miss);
    perf_o.inc[EV_MSHR_FULL] = 3'(!mshr_any_free);
    perf_o.inc[EV_BANK_CONFLICT] = 3'(conflict);
    perf_o.inc[EV_WRITEBACK] = 3'(wbb_push);
    // Misses refused for want of an MSHR, by requester
    perf_o.inc[EV_MSHR_FULL_LOAD] = 3'(lk_valid[0] && lk_full[0] && !s1_src[0]) +
                                    3'(lk_valid[1] && lk_full[1] && !s1_src[1]);
    perf_o.inc[EV_MSHR_FULL_STORE] = 3'(lk_valid[DcLookupStore] && lk_full[DcLookupStore]);
    perf_o.inc[EV_DC_PREFETCH] = 3'(pf_ev_issued);
    perf_o.inc[EV_DC_PREFETCH_HIT] = 3'(pf_ev_useful[0]) + 3'(pf_ev_useful[1]);
    // Walker reads answered with a bus error, and imprecise errors dropped from bus_err_o
    // (the precise faults of loads and stores are counted by the load-store unit, the
    // presented imprecise ones by the bus interface)
    perf_o.inc[EV_BUS_ERROR] = 3'(ptw_bus_err) + 3'(err_dropped);
  end

  // Only the privilege of loads and stores is used here.
  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl_i.priv, ctrl_i.satp, ctrl_i.sum, ctrl_i.mxr, ctrl_i.grouping_off,
                         ctrl_i.fence_i, ctrl_i.sfence_vma, ctrl_i.sfence_use_vaddr,
                         ctrl_i.sfence_vaddr, ctrl_i.sfence_use_asid, ctrl_i.sfence_asid,
                         ctrl_i.pmp_cfg, ctrl_i.pmp_addr, ctrl_i.menvcfg, ctrl_i.senvcfg};


endmodule
