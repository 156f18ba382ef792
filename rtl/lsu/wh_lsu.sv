// Load-store unit: load queue, store queue, two memory pipes and the in-order store port.
// Pipe p (one generate loop; pipe 0 also takes stores, AMO, LR, SC and the cache-block
// operations) takes port MEM<p> from register read (agu_i, S+1): address, DTLB and
// data-cache request in S+2, store-queue search in S+3, tag broadcast in S+4 (wakeup_o) on
// a hit or a forwarded value, register write and completion in S+5 (ldwb_o, complete_o).
// A scheduler load also broadcasts its tag in S+2 (spec_wakeup_o), withdrawn in S+4 unless
// it produces its value then. A store's address and data parts arrive together or apart on
// slot 0. A load that misses, is refused or waits (older store, walk) replays from the load
// queue; port_block[p] keeps the scheduler off a pipe while a replay or a head result waits.
// Loads pass older stores of unknown address unless the store-set predictor names one; a
// store's address is checked against younger loads that have their value (wh_lsu_viol), the
// oldest such load reported with refetch on complete_o[2] before the store completes there.
// Committed stores and cache-block operations drain in order through dc_st_o; device loads,
// LR, AMO and SC are performed there at the ROB head, their value returned through pipe 0.
// Kills free the entries whose branch mask meets kill_mask, or every uncommitted one
// (flush_all); every register holding an operation clears resolved bits and drops it by mask
// (architecture document, "Branch masks"). The data-cache request does not wait for the
// kill: a load killed in S+2 is cancelled in S+3 from a register (wh_lsu_pipe). Commit
// information (wh_commit_if, from flops) is applied as counts.
module wh_lsu
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_lsu_pkg::*;
#(
    parameter int unsigned SsClearLog = SsClearPeriodLog,  // store-set clear every 2^n cycles
    parameter mem_map_t    MemMap     = DefaultMemMap      // physical memory map
) (
    input logic                    clk_i,
    input logic                    rst_i,
          wh_lsq_alloc_if.lsu      alloc_i,        // entries allocated by rename
          wh_agu_if.lsu            agu_i,          // slot 0 MEM0 (loads, stores, AMO), slot 1 MEM1
          wh_regwrite_if.source    ldwb_o,         // N=2: load values to the register file
          wh_wakeup_if.source      wakeup_o,       // N=2: load tags, one cycle before ldwb_o
          wh_spec_wakeup_if.source spec_wakeup_o,  // N=2: load tags in S+2, cancel in S+4
          wh_complete_if.source    complete_o,     // N=3: pipe 0, pipe 1, stores
          wh_commit_if.sink        commit_i,
          wh_flush_if.sink         flush_i,
          wh_tlb_if.req            dtlb0_o,
          wh_tlb_if.req            dtlb1_o,
          wh_dc_load_if.req        dc_ld0_o,
          wh_dc_load_if.req        dc_ld1_o,
          wh_dc_store_if.req       dc_st_o,
          wh_store_info_if.lsu     store_info_o,
          wh_ctrl_if.sink          ctrl_i,
    input trig_set_t               trig_i = '0,    // load/store triggers (none if open)
          wh_perf_if.source        perf_o          // LSU events (see the unit's page)
);

  localparam int unsigned P = LsuPipes;

  if (LsuPipes != 2) begin : gen_pipes_check
    $error("wh_lsu: the unit has a translation and a cache port for each of two pipes");
  end

  if (spec_wakeup_o.N != LsuPipes) begin : gen_spec_check
    $error("wh_lsu: spec_wakeup_o must have one bus per load pipe");
  end
  localparam int unsigned CommitCntBits = $clog2(CommitWidth + 1);

  // Pipe connections
  wh_tlb_if pipe_tlb[P] ();
  wh_dc_load_if pipe_dc[P] ();
  logic        [            P-1:0]       inj_valid;
  lsu_op_t     [            P-1:0]       inj_op;
  xlen_t       [            P-1:0]       inj_vaddr;
  logic        [            P-1:0][63:0] inj_data;
  logic        [            P-1:0]       inj_err;
  logic        [            P-1:0]       inj_taken;
  logic        [            P-1:0]       wb_byp_valid;  // load write-backs for the base bypass
  preg_t       [            P-1:0]       r_preg;  // R-stage destinations, for the bypass compare
  logic        [            P-1:0]       pipe_st_addr;  // store parts carried (slot 0 only)
  logic        [            P-1:0]       pipe_st_data;
  cbo_ok_t     [            P-1:0]       pipe_cbo_ok;  // cache-block operations allowed
  logic        [            P-1:0]       x_lq_we;
  logic        [            P-1:0]       x_sq_we;
  logic        [            P-1:0]       x_sq_dwe;
  lsu_op_t     [            P-1:0]       x_op;
  xlen_t       [            P-1:0]       x_vaddr;
  paddr_t      [            P-1:0]       x_paddr;
  logic        [            P-1:0]       x_tlb_wait;
  logic        [            P-1:0]       x_tlb_ready;
  logic        [            P-1:0]       x_dirty_wait;
  logic        [            P-1:0]       x_exc;
  logic        [            P-1:0]       x_uncached;
  logic        [            P-1:0][63:0] x_raw;
  logic        [            P-1:0][ 7:0] x_mask;
  trig_vec_t   [            P-1:0]       x_trig_am;  // store trigger matches per half
  trig_vec_t   [            P-1:0]       x_trig_dm;
  trig_hit_t   [    SqEntries-1:0]       sq_trig;
  xlen_t       [    SqEntries-1:0]       sq_vaddr;
  logic        [            P-1:0]       s_valid;
  paddr_t      [            P-1:0]       s_paddr;
  logic        [            P-1:0][ 7:0] s_mask;
  rob_id_t     [            P-1:0]       s_rob;
  sq_idx_t     [            P-1:0]       s_sq_idx;
  sq_verdict_e [            P-1:0]       s_verdict;
  logic        [            P-1:0][63:0] s_fwd_word;
  sq_idx_t     [            P-1:0]       s_wait_idx;
  rob_id_t     [            P-1:0]       s_wait_rob;
  logic        [            P-1:0]       s_wait_cmt;
  lq_update_t  [            P-1:0]       r_upd;
  complete_t   [            P-1:0]       st_complete;
  complete_t   [            P-1:0]       pipe_complete;
  logic        [            P-1:0]       ev_tlb_miss;
  logic        [            P-1:0]       ev_cancel_miss;
  logic        [            P-1:0]       ev_cancel_conflict;
  logic        [            P-1:0]       ev_cancel_tlb;
  logic        [            P-1:0]       ev_stlf;
  logic        [            P-1:0]       ev_load;
  logic        [            P-1:0]       ev_store;
  logic        [            P-1:0]       ev_ss_wait;
  logic        [            P-1:0]       ev_bus_err;
  ss_dep_t     [            P-1:0]       x_dep;
  ss_dep_t     [            P-1:0]       s_dep;
  logic        [            P-1:0]       w_store_valid;
  br_mask_t    [            P-1:0]       w_br_mask;
  br_mask_t    [            P-1:0]       in_mask;  // mask of the operation from register read
  logic        [            P-1:0]       x_dep_ready;
  // Ordering check and store-set predictor
  lq_idx_t                               lq_head;
  logic        [    LqEntries-1:0]       lq_data;
  logic        [    LqEntries-1:0]       lq_fwd;
  rob_id_t     [    LqEntries-1:0]       lq_fwd_rob;
  rob_id_t     [    LqEntries-1:0]       lq_rob;
  paddr_t      [    LqEntries-1:0]       lq_paddr;
  logic        [    LqEntries-1:0][ 7:0] lq_mask;
  logic        [    LqEntries-1:0]       lq_kill;
  br_mask_t    [    LqEntries-1:0]       lq_br_mask;
  logic        [    SqEntries-1:0]       sq_kill;
  br_mask_t    [    SqEntries-1:0]       sq_br_mask;
  logic                                  viol;
  logic                                  train;
  lq_idx_t                               train_lq;
  sq_idx_t                               train_sq;
  logic                                  trained;
  logic                                  ss_clearing;
  logic        [            P-1:0]       lq_rp_err;
  // Queues
  logic        [            P-1:0]       lq_rp_valid;
  lsu_op_t     [            P-1:0]       lq_rp_op;
  xlen_t       [            P-1:0]       lq_rp_vaddr;
  logic        [            P-1:0]       lq_rp_taken;
  logic                                  sq_rp_valid;
  lsu_op_t                               sq_rp_op;
  xlen_t                                 sq_rp_vaddr;
  logic                                  sq_rp_taken;
  logic        [    SqEntries-1:0]       sq_valid;
  logic        [    SqEntries-1:0]       sq_addr_valid;
  logic        [    SqEntries-1:0]       sq_data_valid;
  rob_id_t     [    SqEntries-1:0]       sq_rob;
  logic                                  lq_hd_valid;
  lsu_op_t                               lq_hd_op;
  xlen_t                                 lq_hd_vaddr;
  paddr_t                                lq_hd_paddr;
  logic                                  lq_hd_uncached;
  logic                                  lq_hd_start;
  logic                                  lq_hd_done;
  logic                                  sq_hd_valid;
  lsu_op_t                               sq_hd_op;
  xlen_t                                 sq_hd_vaddr;
  paddr_t                                sq_hd_paddr;
  logic        [             63:0]       sq_hd_wword;
  logic        [              7:0]       sq_hd_mask;
  logic                                  sq_hd_uncached;
  logic                                  sq_hd_performed;
  logic        [             63:0]       sq_hd_perf_wword;
  logic                                  sq_hd_perf_nowrite;
  logic                                  drain_valid;
  paddr_t                                drain_paddr;
  mem_size_e                             drain_size;
  logic        [             63:0]       drain_wword;
  logic        [              7:0]       drain_mask;
  logic                                  drain_uncached;
  op_e                                   drain_op;
  logic                                  drain_priv;
  logic        [     LsuPipes-1:0]       w_store_line;
  logic                                  cbo_m;
  logic                                  cbo_u;
  cbo_ok_t                               cbo_ok;
  logic                                  untranslated;
  logic                                  drain_done;
  logic                                  drained;
  logic                                  drain_taken;
  logic                                  res_valid;
  lsu_op_t                               res_op;
  xlen_t                                 res_vaddr;
  logic        [             63:0]       res_data;
  logic                                  res_err;
  logic                                  res_taken;
  logic                                  tlb_refill;
  logic        [CommitCntBits-1:0]       commit_loads;
  logic        [CommitCntBits-1:0]       commit_stores;
  // Pipe 0 injection source this cycle
  logic                                  inj0_res;
  logic                                  inj0_sq;

  // ---------------------------------------------------------------------------------------
  // Pipes
  // ---------------------------------------------------------------------------------------
  // Pipe 0 carries the store-class operations: the store parts of slot 0 and the envcfg
  // checks of the cache-block operations; pipe 1 only loads.
  always_comb begin
    pipe_st_addr = '1;
    pipe_st_data = '1;
    pipe_cbo_ok = '0;
    pipe_st_addr[0] = agu_i.st_addr;
    pipe_st_data[0] = agu_i.st_data;
    pipe_cbo_ok[0] = cbo_ok;
  end

  for (genvar p = 0; p < P; p++) begin : gen_pipe
    wh_lsu_pipe #(
        .MemMap(MemMap)
    ) u_pipe (
        .clk_i               (clk_i),
        .rst_i               (rst_i),
        .in_valid_i          (agu_i.valid[p]),
        .in_uop_i            (agu_i.uop[p]),
        .in_rs1_i            (agu_i.rs1_data[p]),
        .in_rs2_i            (agu_i.rs2_data[p]),
        .in_st_addr_i        (pipe_st_addr[p]),
        .in_st_data_i        (pipe_st_data[p]),
        .in_mask_i           (in_mask[p]),
        .inj_valid_i         (inj_valid[p]),
        .inj_op_i            (inj_op[p]),
        .inj_vaddr_i         (inj_vaddr[p]),
        .inj_data_i          (inj_data[p]),
        .inj_err_i           (inj_err[p]),
        .inj_taken_o         (inj_taken[p]),
        .byp_valid_i         (wb_byp_valid),
        .byp_r_preg_i        (r_preg),
        .byp_data_i          (ldwb_o.data),
        .kill_mask_i         (flush_i.kill_mask),
        .resolve_mask_i      (flush_i.resolve_mask),
        .flush_all_i         (flush_i.flush_all),
        .tlb_o               (pipe_tlb[p]),
        .dc_o                (pipe_dc[p]),
        .x_lq_we_o           (x_lq_we[p]),
        .x_sq_we_o           (x_sq_we[p]),
        .x_sq_dwe_o          (x_sq_dwe[p]),
        .x_op_o              (x_op[p]),
        .x_vaddr_o           (x_vaddr[p]),
        .x_paddr_o           (x_paddr[p]),
        .x_tlb_wait_o        (x_tlb_wait[p]),
        .x_tlb_ready_o       (x_tlb_ready[p]),
        .x_dirty_wait_o      (x_dirty_wait[p]),
        .x_exc_o             (x_exc[p]),
        .x_uncached_o        (x_uncached[p]),
        .x_raw_o             (x_raw[p]),
        .x_trig_am_o         (x_trig_am[p]),
        .x_trig_dm_o         (x_trig_dm[p]),
        .x_mask_o            (x_mask[p]),
        .x_dep_i             (x_dep[p]),
        .cbo_ok_i            (pipe_cbo_ok[p]),
        .untranslated_i      (untranslated),
        .trig_i              (trig_i),
        .w_search_valid_o    (s_valid[p]),
        .w_search_paddr_o    (s_paddr[p]),
        .w_search_mask_o     (s_mask[p]),
        .w_search_rob_o      (s_rob[p]),
        .w_search_sq_o       (s_sq_idx[p]),
        .w_search_dep_o      (s_dep[p]),
        .w_br_mask_o         (w_br_mask[p]),
        .w_store_valid_o     (w_store_valid[p]),
        .w_store_line_o      (w_store_line[p]),
        .w_verdict_i         (s_verdict[p]),
        .w_fwd_word_i        (s_fwd_word[p]),
        .w_wait_idx_i        (s_wait_idx[p]),
        .w_wait_rob_i        (s_wait_rob[p]),
        .w_wait_cmt_i        (s_wait_cmt[p]),
        .r_lq_upd_o          (r_upd[p]),
        .st_complete_o       (st_complete[p]),
        .wakeup_o            (wakeup_o.bus[p]),
        .spec_wakeup_o       (spec_wakeup_o.bus[p]),
        .spec_cancel_o       (spec_wakeup_o.cancel[p]),
        .wb_valid_o          (ldwb_o.valid[p]),
        .wb_byp_valid_o      (wb_byp_valid[p]),
        .r_preg_o            (r_preg[p]),
        .wb_preg_o           (ldwb_o.preg[p]),
        .wb_data_o           (ldwb_o.data[p]),
        .complete_o          (pipe_complete[p]),
        .ev_tlb_miss_o       (ev_tlb_miss[p]),
        .ev_cancel_miss_o    (ev_cancel_miss[p]),
        .ev_cancel_conflict_o(ev_cancel_conflict[p]),
        .ev_cancel_tlb_o     (ev_cancel_tlb[p]),
        .ev_stlf_o           (ev_stlf[p]),
        .ev_ss_wait_o        (ev_ss_wait[p]),
        .ev_bus_err_o        (ev_bus_err[p]),
        .ev_load_o           (ev_load[p]),
        .ev_store_o          (ev_store[p])
    );
  end

  // The pipes' translation and cache ports, linked to the unit's ports of pipe 0 and 1
  wh_lsu_tlb_link u_tlb_link0 (
      .pipe_i(pipe_tlb[0]),
      .mmu_o (dtlb0_o)
  );

  wh_lsu_tlb_link u_tlb_link1 (
      .pipe_i(pipe_tlb[1]),
      .mmu_o (dtlb1_o)
  );

  wh_lsu_dc_link u_dc_link0 (
      .pipe_i (pipe_dc[0]),
      .cache_o(dc_ld0_o)
  );

  wh_lsu_dc_link u_dc_link1 (
      .pipe_i (pipe_dc[1]),
      .cache_o(dc_ld1_o)
  );

  // An operation from register read takes its branch mask from its queue entry, which this
  // unit keeps current with every broadcast (the micro-op's copy is not used): a store-class
  // operation from its store-queue entry, a load from its load-queue entry.
  always_comb begin
    for (int p = 0; p < P; p++) begin
      in_mask[p] = (agu_i.uop[p].fu == FU_ST) ? sq_br_mask[agu_i.uop[p].sq_idx] :
                                                lq_br_mask[agu_i.uop[p].lq_idx];
    end
  end

  // Pipe 0 takes a head result first, then a store replay, then a load replay; pipe 1 only
  // load replays. The scheduler leaves the pipe free while an injection waits.
  assign inj0_res = res_valid;
  assign inj0_sq  = !res_valid && sq_rp_valid;

  always_comb begin
    inj_valid[0] = res_valid || sq_rp_valid || lq_rp_valid[0];
    inj_err[0]   = inj0_res ? res_err : (!inj0_sq && lq_rp_err[0]);
    if (inj0_res) begin
      inj_op[0]    = res_op;
      inj_vaddr[0] = res_vaddr;
      inj_data[0]  = res_data;
    end else if (inj0_sq) begin
      inj_op[0]    = sq_rp_op;
      inj_vaddr[0] = sq_rp_vaddr;
      inj_data[0]  = '0;
    end else begin
      inj_op[0]    = lq_rp_op[0];
      inj_vaddr[0] = lq_rp_vaddr[0];
      inj_data[0]  = '0;
    end
    inj_valid[1] = lq_rp_valid[1];
    inj_op[1]    = lq_rp_op[1];
    inj_vaddr[1] = lq_rp_vaddr[1];
    inj_data[1]  = '0;
    inj_err[1]   = lq_rp_err[1];
  end

  assign res_taken          = inj_taken[0] && inj0_res;
  assign sq_rp_taken        = inj_taken[0] && inj0_sq;
  assign lq_rp_taken[0]     = inj_taken[0] && !res_valid && !sq_rp_valid;
  assign lq_rp_taken[1]     = inj_taken[1];

  assign agu_i.port_block   = inj_valid;

  assign complete_o.port[0] = pipe_complete[0];
  assign complete_o.port[1] = pipe_complete[1];

  assign tlb_refill         = dtlb0_o.refill || dtlb1_o.refill;

  // ---------------------------------------------------------------------------------------
  // Queues and the store port
  // ---------------------------------------------------------------------------------------
  always_comb begin
    commit_loads  = '0;
    commit_stores = '0;
    for (int i = 0; i < CommitWidth; i++) begin
      commit_loads  = commit_loads + CommitCntBits'(commit_i.valid[i] && commit_i.is_load[i]);
      commit_stores = commit_stores + CommitCntBits'(commit_i.valid[i] && commit_i.is_store[i]);
    end
  end

  wh_lsu_lq u_lq (
      .clk_i           (clk_i),
      .rst_i           (rst_i),
      .alloc_valid_i   (alloc_i.load_valid),
      .alloc_rob_i     (alloc_i.rob_id),
      .alloc_mask_i    (alloc_i.br_mask),
      .tail_o          (alloc_i.lq_tail),
      .free_o          (alloc_i.lq_free),
      .commit_loads_i  (commit_loads),
      .br_kill_i       (flush_i.br_kill),
      .kill_mask_i     (flush_i.kill_mask),
      .resolve_mask_i  (flush_i.resolve_mask),
      .flush_all_i     (flush_i.flush_all),
      .x_we_i          (x_lq_we),
      .x_op_i          (x_op),
      .x_vaddr_i       (x_vaddr),
      .x_paddr_i       (x_paddr),
      .x_uncached_i    (x_uncached),
      .x_tlb_wait_i    (x_tlb_wait),
      .x_tlb_ready_i   (x_tlb_ready),
      .r_upd_i         (r_upd),
      .tlb_refill_i    (tlb_refill),
      .dc_refill_i     (dc_ld0_o.refill_valid),
      .dc_refill_mshr_i(dc_ld0_o.refill_mshr),
      .dc_refill_err_i (dc_ld0_o.refill_err),
      .sq_valid_i      (sq_valid),
      .sq_addr_valid_i (sq_addr_valid),
      .sq_data_valid_i (sq_data_valid),
      .sq_rob_i        (sq_rob),
      .rp_valid_o      (lq_rp_valid),
      .rp_op_o         (lq_rp_op),
      .rp_vaddr_o      (lq_rp_vaddr),
      .rp_err_o        (lq_rp_err),
      .rp_taken_i      (lq_rp_taken),
      .head_id_i       (commit_i.head_id),
      .head_valid_i    (commit_i.head_valid),
      .hd_valid_o      (lq_hd_valid),
      .hd_op_o         (lq_hd_op),
      .hd_vaddr_o      (lq_hd_vaddr),
      .hd_paddr_o      (lq_hd_paddr),
      .hd_uncached_o   (lq_hd_uncached),
      .hd_start_i      (lq_hd_start),
      .hd_done_i       (lq_hd_done),
      .head_o          (lq_head),
      .data_o          (lq_data),
      .fwd_o           (lq_fwd),
      .fwd_rob_o       (lq_fwd_rob),
      .rob_o           (lq_rob),
      .paddr_o         (lq_paddr),
      .mask_o          (lq_mask),
      .kill_o          (lq_kill),
      .br_mask_o       (lq_br_mask)
  );

  wh_lsu_sq u_sq (
      .clk_i            (clk_i),
      .rst_i            (rst_i),
      .alloc_valid_i    (alloc_i.store_valid),
      .alloc_rob_i      (alloc_i.rob_id),
      .alloc_mask_i     (alloc_i.br_mask),
      .tail_o           (alloc_i.sq_tail),
      .free_o           (alloc_i.sq_free),
      .commit_stores_i  (commit_stores),
      .br_kill_i        (flush_i.br_kill),
      .kill_mask_i      (flush_i.kill_mask),
      .resolve_mask_i   (flush_i.resolve_mask),
      .flush_all_i      (flush_i.flush_all),
      .x_we_i           (x_sq_we[0]),
      .x_op_i           (x_op[0]),
      .x_vaddr_i        (x_vaddr[0]),
      .x_paddr_i        (x_paddr[0]),
      .x_tlb_wait_i     (x_tlb_wait[0]),
      .x_tlb_ready_i    (x_tlb_ready[0]),
      .x_dirty_wait_i   (x_dirty_wait[0]),
      .x_exc_i          (x_exc[0]),
      .x_uncached_i     (x_uncached[0]),
      .x_priv_i         (ctrl_i.ld_st_priv != PRIV_U),
      .x_mask_i         (x_mask[0]),
      .d_we_i           (x_sq_dwe[0]),
      .d_idx_i          (x_op[0].sq_idx),
      .d_data_i         (x_raw[0]),
      .x_trig_i         (x_trig_am[0]),
      .d_trig_i         (x_trig_dm[0]),
      .trig_cfg_i       (trig_i),
      .trig_o           (sq_trig),
      .vaddr_o          (sq_vaddr),
      .s_valid_i        (s_valid),
      .s_paddr_i        (s_paddr),
      .s_mask_i         (s_mask),
      .s_rob_i          (s_rob),
      .s_sq_idx_i       (s_sq_idx),
      .s_dep_i          (s_dep),
      .s_verdict_o      (s_verdict),
      .s_fwd_word_o     (s_fwd_word),
      .s_wait_idx_o     (s_wait_idx),
      .s_wait_rob_o     (s_wait_rob),
      .s_wait_cmt_o     (s_wait_cmt),
      .valid_o          (sq_valid),
      .addr_valid_o     (sq_addr_valid),
      .data_valid_o     (sq_data_valid),
      .rob_o            (sq_rob),
      .kill_o           (sq_kill),
      .br_mask_o        (sq_br_mask),
      .tlb_refill_i     (tlb_refill),
      .rp_valid_o       (sq_rp_valid),
      .rp_op_o          (sq_rp_op),
      .rp_vaddr_o       (sq_rp_vaddr),
      .rp_taken_i       (sq_rp_taken),
      .drain_valid_o    (drain_valid),
      .drain_paddr_o    (drain_paddr),
      .drain_size_o     (drain_size),
      .drain_wword_o    (drain_wword),
      .drain_mask_o     (drain_mask),
      .drain_uncached_o (drain_uncached),
      .drain_op_o       (drain_op),
      .drain_priv_o     (drain_priv),
      .drain_done_i     (drain_done),
      .drained_o        (drained),
      .head_id_i        (commit_i.head_id),
      .head_valid_i     (commit_i.head_valid),
      .hd_valid_o       (sq_hd_valid),
      .hd_op_o          (sq_hd_op),
      .hd_vaddr_o       (sq_hd_vaddr),
      .hd_paddr_o       (sq_hd_paddr),
      .hd_wword_o       (sq_hd_wword),
      .hd_mask_o        (sq_hd_mask),
      .hd_uncached_o    (sq_hd_uncached),
      .hd_performed_i   (sq_hd_performed),
      .hd_perf_wword_i  (sq_hd_perf_wword),
      .hd_perf_nowrite_i(sq_hd_perf_nowrite),
      .store_info_o     (store_info_o)
  );

  wh_lsu_head u_head (
      .clk_i           (clk_i),
      .rst_i           (rst_i),
      .flush_all_i     (flush_i.flush_all),
      .fence_i_i       (ctrl_i.fence_i),
      .drain_valid_i   (drain_valid),
      .drain_paddr_i   (drain_paddr),
      .drain_size_i    (drain_size),
      .drain_wword_i   (drain_wword),
      .drain_mask_i    (drain_mask),
      .drain_uncached_i(drain_uncached),
      .drain_op_i      (drain_op),
      .drain_priv_i    (drain_priv),
      .priv_i          (ctrl_i.ld_st_priv != PRIV_U),
      .drain_done_o    (drain_done),
      .drain_taken_o   (drain_taken),
      .drained_i       (drained && (commit_stores == '0)),
      .lq_valid_i      (lq_hd_valid),
      .lq_op_i         (lq_hd_op),
      .lq_vaddr_i      (lq_hd_vaddr),
      .lq_paddr_i      (lq_hd_paddr),
      .lq_uncached_i   (lq_hd_uncached),
      .lq_start_o      (lq_hd_start),
      .lq_done_o       (lq_hd_done),
      .sq_valid_i      (sq_hd_valid),
      .sq_op_i         (sq_hd_op),
      .sq_vaddr_i      (sq_hd_vaddr),
      .sq_paddr_i      (sq_hd_paddr),
      .sq_wword_i      (sq_hd_wword),
      .sq_mask_i       (sq_hd_mask),
      .sq_uncached_i   (sq_hd_uncached),
      .sq_performed_o  (sq_hd_performed),
      .sq_wword_o      (sq_hd_perf_wword),
      .sq_nowrite_o    (sq_hd_perf_nowrite),
      .res_valid_o     (res_valid),
      .res_op_o        (res_op),
      .res_vaddr_o     (res_vaddr),
      .res_data_o      (res_data),
      .res_err_o       (res_err),
      .res_taken_i     (res_taken),
      .dc_st_o         (dc_st_o)
  );

  // ---------------------------------------------------------------------------------------
  // Memory ordering: store-set predictor, violation search and completion port 2
  // ---------------------------------------------------------------------------------------
  wh_lsu_ssp #(
      .ClearPeriodLog(SsClearLog)
  ) u_ssp (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .alloc_load_i   (alloc_i.load_valid),
      .alloc_store_i  (alloc_i.store_valid),
      .alloc_rob_i    (alloc_i.rob_id),
      .alloc_pc_i     (alloc_i.pc),
      .alloc_br_mask_i(alloc_i.br_mask),
      .lq_tail_i      (alloc_i.lq_tail),
      .sq_tail_i      (alloc_i.sq_tail),
      .br_kill_i      (flush_i.br_kill),
      .kill_mask_i    (flush_i.kill_mask),
      .resolve_mask_i (flush_i.resolve_mask),
      .flush_all_i    (flush_i.flush_all),
      .st_addr_we_i   (x_sq_we[0] && !x_tlb_wait[0]),
      .st_addr_idx_i  (x_op[0].sq_idx),
      .dep_lq_idx_i   ({x_op[1].lq_idx, x_op[0].lq_idx}),
      .dep_o          (x_dep),
      .dep_ready_o    (x_dep_ready),
      .train_i        (train),
      .train_lq_i     (train_lq),
      .train_sq_i     (train_sq),
      .trained_o      (trained),
      .clearing_o     (ss_clearing)
  );

  wh_lsu_viol u_viol (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .kill_mask_i    (flush_i.kill_mask),
      .resolve_mask_i (flush_i.resolve_mask),
      .flush_all_i    (flush_i.flush_all),
      .st_valid_i     (w_store_valid[0]),
      .st_cpl_i       (st_complete[0]),
      .st_paddr_i     (s_paddr[0]),
      .st_mask_i      (s_mask[0]),
      .st_line_i      (w_store_line[0]),
      .st_rob_i       (s_rob[0]),
      .st_br_mask_i   (w_br_mask[0]),
      .st_sq_idx_i    (s_sq_idx[0]),
      .st_exc_i       (st_complete[0].exc_valid),
      .lq_head_i      (lq_head),
      .lq_data_i      (lq_data),
      .lq_fwd_i       (lq_fwd),
      .lq_fwd_rob_i   (lq_fwd_rob),
      .lq_rob_i       (lq_rob),
      .lq_paddr_i     (lq_paddr),
      .lq_mask_i      (lq_mask),
      .lq_kill_i      (lq_kill),
      .lq_br_mask_i   (lq_br_mask),
      .sq_valid_i     (sq_valid),
      .sq_rob_i       (sq_rob),
      .sq_kill_i      (sq_kill),
      .sq_br_mask_i   (sq_br_mask),
      .sq_data_valid_i(sq_data_valid),
      .sq_trig_i      (sq_trig),
      .sq_vaddr_i     (sq_vaddr),
      .complete_o     (complete_o.port[2]),
      .viol_o         (viol),
      .train_o        (train),
      .train_lq_o     (train_lq),
      .train_sq_o     (train_sq)
  );

  // ---------------------------------------------------------------------------------------
  // Cache-block operations allowed at the present privilege (CMO specification, "CSR
  // controls"): below M menvcfg must allow it, in U mode senvcfg too. A write of either
  // register holds the instructions after it at rename, so the values are the instruction's.
  // ---------------------------------------------------------------------------------------
  assign cbo_m = (ctrl_i.priv == PRIV_M);
  // Prefetch hints go to the cache only where no translation (and so no walk) is needed
  assign untranslated = (ctrl_i.ld_st_priv == PRIV_M) ||
                        (ctrl_i.satp[SatpModeLsb+:4] == SatpModeBare);
  assign cbo_u = (ctrl_i.priv == PRIV_U);
  assign cbo_ok.clean = cbo_m ||
      (ctrl_i.menvcfg[EnvcfgCbcfe] && (!cbo_u || ctrl_i.senvcfg[EnvcfgCbcfe]));
  assign cbo_ok.zero = cbo_m ||
      (ctrl_i.menvcfg[EnvcfgCbze] && (!cbo_u || ctrl_i.senvcfg[EnvcfgCbze]));
  assign cbo_ok.inval = cbo_m || ((ctrl_i.menvcfg[EnvcfgCbieLo+:2] != CbieIllegal) &&
      (!cbo_u || (ctrl_i.senvcfg[EnvcfgCbieLo+:2] != CbieIllegal)));
  assign cbo_ok.inval_wb = !cbo_m && ((ctrl_i.menvcfg[EnvcfgCbieLo+:2] == CbieFlush) ||
      (cbo_u && (ctrl_i.senvcfg[EnvcfgCbieLo+:2] == CbieFlush)));

  // ---------------------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------------------
  always_comb begin
    perf_o.inc                       = '0;
    perf_o.inc[EV_LOAD]              = 3'(ev_load[0]) + 3'(ev_load[1]);
    perf_o.inc[EV_STORE]             = 3'(ev_store[0]);
    perf_o.inc[EV_STLF]              = 3'(ev_stlf[0]) + 3'(ev_stlf[1]);
    perf_o.inc[EV_DTLB_MISS]         = 3'(ev_tlb_miss[0]) + 3'(ev_tlb_miss[1]);
    perf_o.inc[EV_REPLAY_MISS]       = 3'(ev_cancel_miss[0]) + 3'(ev_cancel_miss[1]);
    perf_o.inc[EV_REPLAY_CONFLICT]   = 3'(ev_cancel_conflict[0]) + 3'(ev_cancel_conflict[1]);
    perf_o.inc[EV_REPLAY_TLB]        = 3'(ev_cancel_tlb[0]) + 3'(ev_cancel_tlb[1]);
    perf_o.inc[EV_ORDER_VIOLATION]   = 3'(viol);
    perf_o.inc[EV_STORESET_WAIT]     = 3'(ev_ss_wait[0]) + 3'(ev_ss_wait[1]);
    perf_o.inc[EV_LQ_FULL]           = 3'(alloc_i.lq_free == '0);
    perf_o.inc[EV_SQ_FULL]           = 3'(alloc_i.sq_free == '0);
    perf_o.inc[EV_STORE_DRAIN_STALL] = 3'(drain_valid && !drain_taken);
    perf_o.inc[EV_BUS_ERROR]         = 3'(ev_bus_err[0]) + 3'(ev_bus_err[1]);
  end

  // Not used by this unit: the translation controls are the MMU's, pipe 1 carries no stores
  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i.satp[SatpModeLsb-1:0], ctrl_i.sum, ctrl_i.mxr,
                           ctrl_i.grouping_off, ctrl_i.sfence_vma,
                           ctrl_i.sfence_use_vaddr, ctrl_i.sfence_vaddr, ctrl_i.sfence_use_asid,
                           ctrl_i.sfence_asid, commit_i.rd_valid, commit_i.rd, commit_i.rd_preg,
                           commit_i.old_preg, commit_i.has_ckpt, commit_i.ckpt,
                           commit_i.ftq_idx, x_sq_we[1], x_sq_dwe[1], st_complete[1], x_raw[1],
                           x_trig_am[1], x_trig_dm[1], w_br_mask[1],
                           x_exc[1], x_mask[1], ev_store[1], w_store_valid[1], w_store_line[1],
                           x_dep_ready,
                           trained, ss_clearing, x_dirty_wait[1]};

endmodule
