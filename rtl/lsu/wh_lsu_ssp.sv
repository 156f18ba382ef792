// Store-set memory-dependence predictor (Chrysos and Emer, "Memory Dependence Prediction
// using Store Sets", 1998): a store-set ID table (SSIT) indexed by the instruction address,
// a last-fetched-store table (LFST) per store set, training on ordering violations and a
// periodic clear.
//
// Latency: the SSIT copies are read in the allocation cycle A (one 1R1W RAM per rename slot);
// in A+1 each allocated load records its predicted producer (the last fetched store of its
// set, or a store of its set in an earlier slot of the group) and each store becomes the
// last fetched store of its set. dep_o is read combinationally by load-queue index.
// Training (train_i, one cycle) writes the store's and then the load's SSIT entry in the two
// following cycles; a request during that or during a clear is dropped. Every
// 2^ClearPeriodLog cycles, and after reset, the SSIT is walked, one entry a cycle, and the
// LFST cleared; entries read during a walk are taken as invalid.
// An LFST entry is dropped when its store writes its address (st_addr_we_i) or is killed:
// each entry keeps its store's branch mask current with resolve_mask and is dropped when the
// mask meets kill_mask (one AND-OR), or by flush_all.
module wh_lsu_ssp
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_lsu_pkg::*;
#(
    parameter int unsigned ClearPeriodLog = SsClearPeriodLog
) (
    input  logic                       clk_i,
    input  logic                       rst_i,
    // Allocation by rename (cycle A)
    input  logic     [DecodeWidth-1:0] alloc_load_i,
    input  logic     [DecodeWidth-1:0] alloc_store_i,
    input  rob_id_t  [DecodeWidth-1:0] alloc_rob_i,
    input  xlen_t    [DecodeWidth-1:0] alloc_pc_i,
    input  br_mask_t [DecodeWidth-1:0] alloc_br_mask_i,
    input  lq_idx_t                    lq_tail_i,
    input  sq_idx_t                    sq_tail_i,
    // Kills and branch resolutions (wh_flush_if)
    input  logic                       br_kill_i,
    input  br_mask_t                   kill_mask_i,
    input  br_mask_t                   resolve_mask_i,
    input  logic                       flush_all_i,
    // A store's address written into the store queue
    input  logic                       st_addr_we_i,
    input  sq_idx_t                    st_addr_idx_i,
    // Prediction of the loads in the pipes' address stages
    input  lq_idx_t  [   LsuPipes-1:0] dep_lq_idx_i,
    output ss_dep_t  [   LsuPipes-1:0] dep_o,
    output logic     [   LsuPipes-1:0] dep_ready_o,      // prediction recorded
    // Training on a violation between a load and a store
    input  logic                       train_i,
    input  lq_idx_t                    train_lq_i,
    input  sq_idx_t                    train_sq_i,
    output logic                       trained_o,        // the request was taken
    output logic                       clearing_o
);

  localparam int unsigned W = DecodeWidth;
  localparam int unsigned NL = LqEntries;
  localparam int unsigned NS = SqEntries;

  if (((SsitEntries & (SsitEntries - 1)) != 0) || (SsitEntries < 2) ||
      ((LfstEntries & (LfstEntries - 1)) != 0) || (LfstEntries < 2)) begin : gen_size_check
    $error("wh_lsu_ssp: SsitEntries and LfstEntries must be powers of two of at least 2");
  end
  if ((2 ** ClearPeriodLog) <= (2 * SsitEntries)) begin : gen_period_check
    $error("wh_lsu_ssp: the clear period must exceed twice the SSIT walk");
  end

  typedef logic [SsidBits-1:0] ssid_t;

  typedef enum logic [1:0] {
    TR_IDLE  = 2'd0,
    TR_STORE = 2'd1,  // the store's SSIT entry is written
    TR_LOAD  = 2'd2   // the load's SSIT entry is written
  } train_state_e;

  function automatic logic killed(br_mask_t mask);
    return flush_all_i || br_mask_killed(mask, kill_mask_i);
  endfunction

  function automatic br_mask_t resolved(br_mask_t mask);
    return br_mask_resolve(mask, resolve_mask_i);
  endfunction

  // Instructions are at least 2-byte aligned: PC bits [log2(SsitEntries):1] index the SSIT.
  function automatic ssit_idx_t pc_index(logic [SsitIdxBits:1] pc_bits);
    return pc_bits;
  endfunction

  // a + n within a ring of `size` entries, for n <= size
  function automatic int unsigned ring_add(int unsigned a, int unsigned n, int unsigned size);
    return (a + n >= size) ? (a + n - size) : (a + n);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Cycle A: queue positions of the group's loads and stores, SSIT reads
  // ---------------------------------------------------------------------------------------
  logic        [W-1:0] a_load;
  logic        [W-1:0] a_store;
  lq_idx_t     [W-1:0] a_lq;
  sq_idx_t     [W-1:0] a_sq;
  ssit_entry_t [W-1:0] ssit_rdata;
  logic                ssit_we;
  ssit_idx_t           ssit_waddr;
  ssit_entry_t         ssit_wdata;

  // The queues ignore allocation in a kill cycle; so does the predictor.
  always_comb begin
    int unsigned nl;
    int unsigned ns;
    nl = 0;
    ns = 0;
    for (int j = 0; j < W; j++) begin
      a_load[j]  = alloc_load_i[j] && !br_kill_i && !flush_all_i;
      a_store[j] = alloc_store_i[j] && !br_kill_i && !flush_all_i;
      a_lq[j]    = lq_idx_t'(ring_add(32'(lq_tail_i), nl, NL));
      a_sq[j]    = sq_idx_t'(ring_add(32'(sq_tail_i), ns, NS));
      nl         = nl + 32'(alloc_load_i[j]);
      ns         = ns + 32'(alloc_store_i[j]);
    end
  end

  for (genvar j = 0; j < W; j++) begin : gen_ssit
    wh_ram_2p #(
        .Width($bits(ssit_entry_t)),
        .Depth(SsitEntries)
    ) u_ssit (
        .clk_i  (clk_i),
        .re_i   (a_load[j] || a_store[j]),
        .raddr_i(pc_index(alloc_pc_i[j][SsitIdxBits:1])),
        .rdata_o(ssit_rdata[j]),
        .we_i   (ssit_we),
        .waddr_i(ssit_waddr),
        .wdata_i(ssit_wdata)
    );
  end

  // ---------------------------------------------------------------------------------------
  // Cycle A+1: predictions and LFST updates, in slot order
  // ---------------------------------------------------------------------------------------
  logic [W-1:0] a1_load_q;
  logic [W-1:0] a1_store_q;
  rob_id_t [W-1:0] a1_rob_q;
  br_mask_t [W-1:0] a1_mask_q;
  lq_idx_t [W-1:0] a1_lq_q;
  sq_idx_t [W-1:0] a1_sq_q;
  ssit_idx_t [W-1:0] a1_pc_q;
  logic [W-1:0] a1_live;
  ss_dep_t [W-1:0] a1_dep;
  logic a1_walk_q;  // the SSIT was being cleared when these entries were read
  ssit_entry_t [W-1:0] a1_ss;

  logic [LfstEntries-1:0] lfst_valid_q;
  logic [LfstEntries-1:0] lfst_valid_d;
  sq_idx_t [LfstEntries-1:0] lfst_sq_q;
  rob_id_t [LfstEntries-1:0] lfst_rob_q;
  br_mask_t [LfstEntries-1:0] lfst_mask_q;
  br_mask_t [LfstEntries-1:0] lfst_mask_d;
  logic [LfstEntries-1:0] lfst_we;
  sq_idx_t [LfstEntries-1:0] lfst_wsq;
  rob_id_t [LfstEntries-1:0] lfst_wrob;

  ss_dep_t [NL-1:0] lq_dep_q;
  logic [NL-1:0] lq_ready_q;
  ssit_idx_t [NL-1:0] lq_pc_q;
  ssit_entry_t [NL-1:0] lq_ss_q;
  ssit_idx_t [NS-1:0] sq_pc_q;
  ssit_entry_t [NS-1:0] sq_ss_q;

  logic clear_start;

  always_comb begin
    for (int j = 0; j < W; j++) begin
      a1_ss[j]       = ssit_rdata[j];
      a1_ss[j].valid = ssit_rdata[j].valid && !a1_walk_q;
    end
  end

  always_comb begin
    for (int j = 0; j < W; j++) begin
      a1_live[j] = (a1_load_q[j] || a1_store_q[j]) && !killed(a1_mask_q[j]);
      a1_dep[j]  = '0;
      if (a1_load_q[j] && a1_ss[j].valid) begin
        a1_dep[j].valid = lfst_valid_q[a1_ss[j].id];
        a1_dep[j].idx   = lfst_sq_q[a1_ss[j].id];
        a1_dep[j].rob   = lfst_rob_q[a1_ss[j].id];
        for (int k = 0; k < j; k++) begin
          if (a1_store_q[k] && a1_live[k] && a1_ss[k].valid && (a1_ss[k].id == a1_ss[j].id)) begin
            a1_dep[j].valid = 1'b1;
            a1_dep[j].idx   = a1_sq_q[k];
            a1_dep[j].rob   = a1_rob_q[k];
          end
        end
      end
    end
  end

  // LFST: a store of the group becomes its set's last fetched store (the youngest slot
  // wins); an entry is dropped when its store writes its address or is killed.
  always_comb begin
    ssit_entry_t st_ss;
    st_ss        = sq_ss_q[st_addr_idx_i];
    lfst_valid_d = lfst_valid_q;
    lfst_we      = '0;
    lfst_wsq     = lfst_sq_q;
    lfst_wrob    = lfst_rob_q;
    if (st_addr_we_i && st_ss.valid && (lfst_sq_q[st_ss.id] == st_addr_idx_i)) begin
      lfst_valid_d[st_ss.id] = 1'b0;
    end
    for (int e = 0; e < LfstEntries; e++) begin
      lfst_mask_d[e] = resolved(lfst_mask_q[e]);
      if (br_mask_killed(lfst_mask_q[e], kill_mask_i)) begin
        lfst_valid_d[e] = 1'b0;
      end
    end
    for (int j = 0; j < W; j++) begin
      if (a1_store_q[j] && a1_live[j] && a1_ss[j].valid) begin
        lfst_valid_d[a1_ss[j].id] = 1'b1;
        lfst_we[a1_ss[j].id]      = 1'b1;
        lfst_wsq[a1_ss[j].id]     = a1_sq_q[j];
        lfst_wrob[a1_ss[j].id]    = a1_rob_q[j];
        lfst_mask_d[a1_ss[j].id]  = resolved(a1_mask_q[j]);
      end
    end
    if (flush_all_i || clear_start) begin
      lfst_valid_d = '0;
    end
  end

  for (genvar p = 0; p < LsuPipes; p++) begin : gen_dep_read
    assign dep_o[p]       = lq_dep_q[dep_lq_idx_i[p]];
    assign dep_ready_o[p] = lq_ready_q[dep_lq_idx_i[p]];
  end

  // ---------------------------------------------------------------------------------------
  // Training and clearing: the only SSIT writers (the clear walk first)
  // ---------------------------------------------------------------------------------------
  train_state_e                      tr_state_q;
  train_state_e                      tr_state_d;
  ssit_idx_t                         tr_st_pc_q;
  ssit_idx_t                         tr_ld_pc_q;
  ssid_t                             tr_id_q;
  ssid_t                             tr_id;
  ssid_t                             next_id_q;
  logic                              tr_new;
  logic                              tr_take;
  logic                              walk_q;
  ssit_idx_t                         walk_idx_q;
  logic         [ClearPeriodLog-1:0] clear_cnt_q;

  assign clear_start = (clear_cnt_q == '1);
  assign clearing_o  = walk_q;
  assign tr_take     = train_i && (tr_state_q == TR_IDLE) && !walk_q && !clear_start;
  assign trained_o   = tr_take;

  // The SSIT index takes PC bits [log2(SsitEntries):1] only.
  logic unused_pc;
  always_comb begin
    unused_pc = 1'b0;
    for (int j = 0; j < W; j++) begin
      unused_pc = unused_pc ^ alloc_pc_i[j][0] ^ (^alloc_pc_i[j][$bits(xlen_t)-1:SsitIdxBits+1]);
    end
  end

  // Set merging: a new set when neither has one, else the existing one, else the smaller.
  always_comb begin
    ssit_entry_t ls;
    ssit_entry_t ss;
    ls     = lq_ss_q[train_lq_i];
    ss     = sq_ss_q[train_sq_i];
    tr_new = !ls.valid && !ss.valid;
    if (tr_new) begin
      tr_id = next_id_q;
    end else if (!ss.valid) begin
      tr_id = ls.id;
    end else if (!ls.valid) begin
      tr_id = ss.id;
    end else begin
      tr_id = (ls.id < ss.id) ? ls.id : ss.id;
    end
  end

  always_comb begin
    tr_state_d = tr_state_q;
    unique case (tr_state_q)
      TR_IDLE:  tr_state_d = tr_take ? TR_STORE : TR_IDLE;
      TR_STORE: tr_state_d = TR_LOAD;
      TR_LOAD:  tr_state_d = TR_IDLE;
      default:  tr_state_d = TR_IDLE;
    endcase
    if (walk_q) begin
      tr_state_d = TR_IDLE;
    end
  end

  always_comb begin
    ssit_we    = walk_q || (tr_state_q != TR_IDLE);
    ssit_waddr = walk_q ? walk_idx_q : ((tr_state_q == TR_STORE) ? tr_st_pc_q : tr_ld_pc_q);
    ssit_wdata = '{valid: !walk_q, id: tr_id_q};
  end

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      a1_load_q    <= '0;
      a1_store_q   <= '0;
      lfst_valid_q <= '0;
      lfst_mask_q  <= '0;
      lq_ready_q   <= '0;
      tr_state_q   <= TR_IDLE;
      next_id_q    <= '0;
      walk_q       <= 1'b1;  // the RAM holds no valid contents after reset
      walk_idx_q   <= '0;
      a1_walk_q    <= 1'b1;
      clear_cnt_q  <= '0;
    end else begin
      a1_load_q    <= a_load;
      a1_store_q   <= a_store;
      a1_walk_q    <= walk_q;
      lfst_valid_q <= lfst_valid_d;
      lfst_mask_q  <= lfst_mask_d;
      tr_state_q   <= tr_state_d;
      clear_cnt_q  <= clear_cnt_q + 1'b1;
      if (tr_take && tr_new) begin
        next_id_q <= next_id_q + 1'b1;
      end
      if (clear_start) begin
        walk_q     <= 1'b1;
        walk_idx_q <= '0;
      end else if (walk_q) begin
        walk_q     <= (walk_idx_q != ssit_idx_t'(SsitEntries - 1));
        walk_idx_q <= walk_idx_q + 1'b1;
      end
      // A prediction is recorded in A+1; the checker requires it before the load's search.
      for (int j = 0; j < W; j++) begin
        if (a_load[j]) begin
          lq_ready_q[a_lq[j]] <= 1'b0;
        end
      end
      for (int j = 0; j < W; j++) begin
        if (a1_load_q[j]) begin
          lq_ready_q[a1_lq_q[j]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < W; j++) begin
      if (a_load[j] || a_store[j]) begin
        a1_rob_q[j]  <= alloc_rob_i[j];
        a1_mask_q[j] <= resolved(alloc_br_mask_i[j]);
        a1_lq_q[j]   <= a_lq[j];
        a1_sq_q[j]   <= a_sq[j];
        a1_pc_q[j]   <= pc_index(alloc_pc_i[j][SsitIdxBits:1]);
      end
    end
    for (int e = 0; e < LfstEntries; e++) begin
      if (lfst_we[e]) begin
        lfst_sq_q[e]  <= lfst_wsq[e];
        lfst_rob_q[e] <= lfst_wrob[e];
      end
    end
    for (int j = 0; j < W; j++) begin
      if (a1_load_q[j]) begin
        lq_dep_q[a1_lq_q[j]] <= a1_dep[j];
        lq_pc_q[a1_lq_q[j]]  <= a1_pc_q[j];
        lq_ss_q[a1_lq_q[j]]  <= a1_ss[j];
      end
      if (a1_store_q[j]) begin
        sq_pc_q[a1_sq_q[j]] <= a1_pc_q[j];
        sq_ss_q[a1_sq_q[j]] <= a1_ss[j];
      end
    end
    if (tr_take) begin
      tr_st_pc_q <= sq_pc_q[train_sq_i];
      tr_ld_pc_q <= lq_pc_q[train_lq_i];
      tr_id_q    <= tr_id;
    end
  end

endmodule
