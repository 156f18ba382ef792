// Store queue: one entry per store, AMO, SC and cache-block operation (CBO), allocated in
// program order by rename, committed in order (the commit pointer advances by the count of
// stores the broadcast retires), drained in order through the store port, and freed when the
// cache has taken the store (an AMO/SC performed at the ROB head: at commit). Each entry
// keeps its branch mask current with resolve_mask; a kill (AND-OR with kill_mask) frees the
// uncommitted entries it names, committed ones hold no bit and always drain. Operations
// performed at the ROB head compare the registered identifier at the commit pointer
// (cmt_rob_q) with the registered head of wh_commit_if and carry an empty branch mask.
// Pipe 0 writes an entry's address half (x_*, with the store's privilege) and data half
// (d_*) in its address stage, together or apart, in either order. Two search ports (one per
// pipe) find for a load the youngest older store that overlaps it (a CBO: any load of its
// line) or is its predicted producer (s_dep_i) without an address, and return an
// sq_verdict_e with the forwarding word (s_wait_cmt_o: the store found has committed, so its
// age is not compared). A store whose DTLB lookup missed is offered for replay (rp_*) after
// a walk; one answered dirty_wait once it is the oldest uncommitted store and was the ROB
// head in the previous cycle; an entry that commits in a flush cycle stays. drain_*: the
// oldest committed store or CBO; hd_*: the oldest uncommitted AMO, SC or device store at the
// ROB head with nothing committed ahead (a bus error is precise), skipping a firing entry;
// store_info_o: the oldest uncommitted store; trig_o: the trigger chains of each entry.
module wh_lsu_sq
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_lsu_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    // Allocation from rename
    input logic [DecodeWidth-1:0] alloc_valid_i,
    input rob_id_t [DecodeWidth-1:0] alloc_rob_i,
    input br_mask_t [DecodeWidth-1:0] alloc_mask_i,
    output sq_idx_t tail_o,
    output logic [SqIdxWidth:0] free_o,
    // Commit and kills
    input logic [$clog2(CommitWidth+1)-1:0] commit_stores_i,
    input logic br_kill_i,
    input br_mask_t kill_mask_i,
    input br_mask_t resolve_mask_i,
    input logic flush_all_i,
    // Address-stage write from pipe 0
    input logic x_we_i,
    input lsu_op_t x_op_i,
    input xlen_t x_vaddr_i,
    input paddr_t x_paddr_i,
    input logic x_tlb_wait_i,
    input logic x_tlb_ready_i,
    input logic x_dirty_wait_i,  // the store waits for the ROB head (D clear)
    input logic x_exc_i,
    input logic x_uncached_i,
    input logic x_priv_i,  // executed in M or S mode
    input logic [7:0] x_mask_i,
    // Data-half write from pipe 0 (store data as rs2 holds it)
    input logic d_we_i,
    input sq_idx_t d_idx_i,
    input logic [63:0] d_data_i,
    // Trigger matches of the two halves, and the triggers' chains
    input trig_vec_t x_trig_i,
    input trig_vec_t d_trig_i,
    input trig_set_t trig_cfg_i,
    output trig_hit_t [SqEntries-1:0] trig_o,
    output xlen_t [SqEntries-1:0] vaddr_o,
    // Searches for loads
    input logic [LsuPipes-1:0] s_valid_i,
    input paddr_t [LsuPipes-1:0] s_paddr_i,
    input logic [LsuPipes-1:0][7:0] s_mask_i,
    input rob_id_t [LsuPipes-1:0] s_rob_i,
    input sq_idx_t [LsuPipes-1:0] s_sq_idx_i,  // the load's store-queue position
    input ss_dep_t [LsuPipes-1:0] s_dep_i,  // the load's predicted producer
    output sq_verdict_e [LsuPipes-1:0] s_verdict_o,
    output logic [LsuPipes-1:0][63:0] s_fwd_word_o,
    output sq_idx_t [LsuPipes-1:0] s_wait_idx_o,
    output rob_id_t [LsuPipes-1:0] s_wait_rob_o,
    output logic [LsuPipes-1:0] s_wait_cmt_o,  // ... that store is committed
    // Entry state for the load queue's wait conditions
    output logic [SqEntries-1:0] valid_o,
    output logic [SqEntries-1:0] addr_valid_o,
    output logic [SqEntries-1:0] data_valid_o,
    output rob_id_t [SqEntries-1:0] rob_o,
    output logic [SqEntries-1:0] kill_o,
    output br_mask_t [SqEntries-1:0] br_mask_o,
    // Replay of a store after a DTLB miss (pipe 0)
    input logic tlb_refill_i,
    output logic rp_valid_o,
    output lsu_op_t rp_op_o,
    output xlen_t rp_vaddr_o,
    input logic rp_taken_i,
    // Drain of committed stores
    output logic drain_valid_o,
    output paddr_t drain_paddr_o,
    output mem_size_e drain_size_o,
    output logic [63:0] drain_wword_o,
    output logic [7:0] drain_mask_o,
    output logic drain_uncached_o,
    output op_e drain_op_o,  // OP_STORE or a cache-block operation
    output logic drain_priv_o,  // executed in M or S mode (AxPROT[0])
    input logic drain_done_i,
    output logic drained_o,  // no committed store is waiting
    // AMO or SC at the ROB head
    input rob_id_t head_id_i,
    input logic head_valid_i,
    output logic hd_valid_o,
    output lsu_op_t hd_op_o,
    output xlen_t hd_vaddr_o,
    output paddr_t hd_paddr_o,
    output logic [63:0] hd_wword_o,
    output logic [7:0] hd_mask_o,
    output logic hd_uncached_o,
    input logic hd_performed_i,
    input logic [63:0] hd_perf_wword_i,  // AMO: the value written
    input logic hd_perf_nowrite_i,  // SC failed
    // Commit trace
    wh_store_info_if.lsu store_info_o
);

  localparam int unsigned N = SqEntries;

  typedef struct packed {
    rob_id_t     rob_id;
    lsu_op_t     op;
    xlen_t       vaddr;
    paddr_t      paddr;
    logic        uncached;
    logic        priv;      // executed in M or S mode
    logic [63:0] data;      // as rs2 held it (an AMO: the value it wrote, likewise)
    logic [7:0]  mask;
  } sq_entry_t;

  logic      [       N-1:0] valid_q;
  logic      [       N-1:0] addr_valid_q;  // address known (or the store faulted)
  logic      [       N-1:0] data_valid_q;  // data known
  logic      [       N-1:0] exc_q;
  logic      [       N-1:0] committed_q;
  logic      [       N-1:0] performed_q;
  logic      [       N-1:0] nowrite_q;  // performed SC that failed
  logic      [       N-1:0] tlb_wait_q;
  logic      [       N-1:0] tlb_ready_q;
  logic      [       N-1:0] dirty_wait_q;  // waits for the ROB head, then replays
  logic                     head_store_q;  // the oldest uncommitted entry was the ROB head
  sq_idx_t                  head_store_idx_q;
  trig_vec_t [       N-1:0] trig_q;
  sq_idx_t                  head_q;
  sq_idx_t                  head_d;
  sq_idx_t                  cmt_q;
  sq_idx_t                  cmt_d;
  sq_idx_t                  tail_q;
  sq_idx_t                  tail_d;
  logic      [SqIdxWidth:0] count_q;
  logic      [SqIdxWidth:0] count_d;
  logic      [       N-1:0] kill;
  logic      [       N-1:0] alloc_hit;
  rob_id_t   [       N-1:0] alloc_rob;
  br_mask_t  [       N-1:0] alloc_mask;
  br_mask_t  [       N-1:0] mask_q;  // unresolved older branches of each entry
  br_mask_t  [       N-1:0] mask_d;
  rob_id_t                  cmt_rob_q;  // ROB identifier of the entry at cmt_q
  rob_id_t                  cmt_rob_d;
  logic                     cmt_is_head;  // ... which is the ROB head
  logic      [       N-1:0] commit_set;
  logic                     head_free;
  logic      [       N-1:0] rp_ready;

  // Store data in its byte lanes of the 8-byte word.
  function automatic logic [63:0] lanes(logic [63:0] data, logic [2:0] offset);
    return data << {offset, 3'b000};
  endfunction

  function automatic sq_idx_t sq_add(sq_idx_t a, logic [SqIdxWidth:0] n);
    logic [SqIdxWidth+1:0] s;
    s = {2'b00, a} + {1'b0, n};
    if (s >= (SqIdxWidth + 2)'(N)) begin
      s = s - (SqIdxWidth + 2)'(N);
    end
    return sq_idx_t'(s);
  endfunction

  // Entry payload, unpacked: a simulator keeps one element per entry, not one wide vector.
  sq_entry_t ent_q[N];

  always_comb begin
    for (int i = 0; i < N; i++) begin
      kill[i] = valid_q[i] && ((flush_all_i && !committed_q[i] && !commit_set[i]) ||
                               br_mask_killed(mask_q[i], kill_mask_i));
    end
  end

  // Branch masks: an allocated entry takes its slot's mask, every entry drops the bits
  // resolved in this cycle (the allocated one included).
  always_comb begin
    for (int i = 0; i < N; i++) begin
      mask_d[i] = br_mask_resolve(alloc_hit[i] ? alloc_mask[i] : mask_q[i], resolve_mask_i);
    end
  end

  // The head leaves once the cache has taken it, or at once when it was performed at the
  // ROB head already.
  assign head_free = drain_done_i ||
                     (valid_q[head_q] && committed_q[head_q] && performed_q[head_q]);

  // Commit marks the oldest uncommitted entries; allocation takes the next free ones.
  // Allocation in a kill cycle is dropped (rename allocates nothing then).
  assign head_d = head_free ? sq_add(head_q, (SqIdxWidth + 1)'(1)) : head_q;
  assign cmt_d = sq_add(cmt_q, (SqIdxWidth + 1)'(commit_stores_i));

  wh_lsu_ring #(
      .Entries(N)
  ) u_ring (
      .alloc_valid_i (alloc_valid_i),
      .alloc_rob_i   (alloc_rob_i),
      .alloc_mask_i  (alloc_mask_i),
      .block_i       (br_kill_i || flush_all_i),
      .tail_i        (tail_q),
      .alloc_hit_o   (alloc_hit),
      .alloc_rob_o   (alloc_rob),
      .alloc_mask_o  (alloc_mask),
      .release_base_i(cmt_q),
      .release_cnt_i ((SqIdxWidth + 1)'(commit_stores_i)),
      .release_o     (commit_set),
      .kill_i        (kill),
      .free_cnt_i    ((SqIdxWidth + 1)'(head_free)),
      .count_i       (count_q),
      .count_o       (count_d),
      .tail_o        (tail_d)
  );

  assign tail_o       = tail_q;
  assign free_o       = (SqIdxWidth + 1)'(N) - count_q;
  assign valid_o      = valid_q;
  assign addr_valid_o = addr_valid_q;
  assign data_valid_o = data_valid_q;
  assign kill_o       = kill;
  assign br_mask_o    = mask_q;

  // The identifier of the entry at the commit pointer, for the head compare: that of the
  // entry cmt_d names, taken from its allocation when it is allocated in this cycle.
  assign cmt_rob_d    = alloc_hit[cmt_d] ? alloc_rob[cmt_d] : ent_q[cmt_d].rob_id;
  assign cmt_is_head  = head_valid_i && (cmt_rob_q == head_id_i);
  always_comb begin
    for (int i = 0; i < N; i++) begin
      rob_o[i]   = ent_q[i].rob_id;
      vaddr_o[i] = ent_q[i].vaddr;
      trig_o[i]  = trig_chain(trig_cfg_i, trig_q[i]);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Searches. Older entries are the committed ones and those older than the load by ROB
  // age; the youngest of them that matters (an overlap, or the predicted producer without
  // an address) is found below the load's position first, then from the top of the array
  // (circular order).
  // ---------------------------------------------------------------------------------------
  for (genvar p = 0; p < LsuPipes; p++) begin : gen_search
    logic    [N-1:0] unknown;
    logic    [N-1:0] overlap;
    logic    [N-1:0] relevant;
    logic            found;
    sq_idx_t         y;

    always_comb begin
      for (int i = 0; i < N; i++) begin
        logic older;
        older = valid_q[i] && (committed_q[i] || rob_younger(s_rob_i[p], ent_q[i].rob_id));
        unknown[i] = older && !addr_valid_q[i] && s_dep_i[p].valid &&
                     (s_dep_i[p].idx == sq_idx_t'(i)) && (s_dep_i[p].rob == ent_q[i].rob_id);
        // A cache-block operation overlaps every load of its line
        overlap[i]  = older && addr_valid_q[i] && !exc_q[i] &&
                      (ent_q[i].paddr[PAddrWidth-1:LsuLineBits] ==
                       s_paddr_i[p][PAddrWidth-1:LsuLineBits]) &&
                      (op_is_cbo(ent_q[i].op.op) ||
            ((ent_q[i].paddr[LsuLineBits-1:LsuWordBits] ==
              s_paddr_i[p][LsuLineBits-1:LsuWordBits]) && |(ent_q[i].mask & s_mask_i[p])));
        relevant[i] = unknown[i] || overlap[i];
      end
    end

    always_comb begin
      found = 1'b0;
      y     = '0;
      for (int i = 0; i < N; i++) begin
        if (relevant[i] && (sq_idx_t'(i) >= s_sq_idx_i[p])) begin
          found = 1'b1;
          y     = sq_idx_t'(i);
        end
      end
      for (int i = 0; i < N; i++) begin
        if (relevant[i] && (sq_idx_t'(i) < s_sq_idx_i[p])) begin
          found = 1'b1;
          y     = sq_idx_t'(i);
        end
      end
    end

    always_comb begin
      s_verdict_o[p]  = SQV_NONE;
      s_fwd_word_o[p] = lanes(ent_q[y].data, ent_q[y].vaddr[2:0]);
      s_wait_idx_o[p] = y;
      s_wait_rob_o[p] = ent_q[y].rob_id;
      s_wait_cmt_o[p] = committed_q[y];
      if (found && s_valid_i[p]) begin
        if (unknown[y]) begin
          s_verdict_o[p] = SQV_ADDR;
        end else if ((ent_q[y].op.op == OP_STORE) && ((s_mask_i[p] & ~ent_q[y].mask) == '0)) begin
          s_verdict_o[p] = data_valid_q[y] ? SQV_FWD : SQV_DATA;
        end else begin
          s_verdict_o[p] = SQV_DRAIN;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Replay after a DTLB miss: the lowest entry whose walk has finished. The replay carries
  // the address half only; the data half stays as written.
  // ---------------------------------------------------------------------------------------
  br_mask_t rp_mask;

  always_comb begin
    rp_valid_o = 1'b0;
    rp_op_o    = ent_q[0].op;
    rp_vaddr_o = ent_q[0].vaddr;
    rp_mask    = mask_q[0];
    for (int i = N - 1; i >= 0; i--) begin
      rp_ready[i] = valid_q[i] && tlb_wait_q[i] && !kill[i] &&
                    (dirty_wait_q[i] ? (head_store_q && (head_store_idx_q == sq_idx_t'(i))) :
                                       tlb_ready_q[i]);
      if (rp_ready[i]) begin
        rp_valid_o = 1'b1;
        rp_op_o    = ent_q[i].op;
        rp_vaddr_o = ent_q[i].vaddr;
        rp_mask    = mask_q[i];
      end
    end
    rp_op_o.kind    = LK_REPLAY_STORE;
    rp_op_o.br_mask = rp_mask;
  end

  // ---------------------------------------------------------------------------------------
  // Drain, head operation, commit trace
  // ---------------------------------------------------------------------------------------
  assign drain_valid_o = valid_q[head_q] && committed_q[head_q] && !performed_q[head_q];
  assign drain_paddr_o = ent_q[head_q].paddr;
  assign drain_size_o = ent_q[head_q].op.size;
  assign drain_wword_o = lanes(ent_q[head_q].data, ent_q[head_q].vaddr[2:0]);
  assign drain_mask_o = ent_q[head_q].mask;
  assign drain_uncached_o = ent_q[head_q].uncached;
  assign drain_op_o = op_is_cbo(ent_q[head_q].op.op) ? ent_q[head_q].op.op : OP_STORE;
  assign drain_priv_o = ent_q[head_q].priv;
  assign drained_o = (head_q == cmt_q) && !(valid_q[head_q] && committed_q[head_q]);

  // A cache-block operation always drains after commit, also through an NC or IO page
  logic hd_cbo;
  assign hd_cbo = op_is_cbo(ent_q[cmt_q].op.op);
  assign hd_valid_o    = drained_o && valid_q[cmt_q] && addr_valid_q[cmt_q] &&
                         data_valid_q[cmt_q] && !exc_q[cmt_q] && !trig_o[cmt_q].fire &&
                         ((ent_q[cmt_q].op.op != OP_STORE) || ent_q[cmt_q].uncached) && !hd_cbo &&
                         !performed_q[cmt_q] && cmt_is_head && !kill[cmt_q];
  always_comb begin
    hd_op_o         = ent_q[cmt_q].op;
    hd_op_o.br_mask = '0;
  end
  assign hd_vaddr_o = ent_q[cmt_q].vaddr;
  assign hd_paddr_o = ent_q[cmt_q].paddr;
  assign hd_wword_o = lanes(ent_q[cmt_q].data, ent_q[cmt_q].vaddr[2:0]);
  assign hd_mask_o = ent_q[cmt_q].mask;
  assign hd_uncached_o = ent_q[cmt_q].uncached;

  // An AMO shows the value it wrote; a failed SC wrote nothing and a cache-block operation
  // is no store of a value: neither shows a store.
  assign store_info_o.valid = valid_q[cmt_q] && !committed_q[cmt_q] && addr_valid_q[cmt_q] &&
                              data_valid_q[cmt_q] && !nowrite_q[cmt_q] &&
                              !op_is_cbo(
      ent_q[cmt_q].op.op
  );
  assign store_info_o.rob_id = ent_q[cmt_q].rob_id;
  assign store_info_o.vaddr = ent_q[cmt_q].vaddr;
  assign store_info_o.data = ent_q[cmt_q].data;
  assign store_info_o.size = ent_q[cmt_q].op.size;

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  // The halves add their match bits; a replay of the address half repeats its own.
  trig_vec_t [N-1:0] trig_add;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      trig_add[i] = ((x_we_i && (x_op_i.sq_idx == sq_idx_t'(i))) ? x_trig_i : '0) |
                    ((d_we_i && (d_idx_i == sq_idx_t'(i))) ? d_trig_i : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      valid_q      <= '0;
      addr_valid_q <= '0;
      data_valid_q <= '0;
      exc_q        <= '0;
      committed_q  <= '0;
      performed_q  <= '0;
      nowrite_q    <= '0;
      tlb_wait_q   <= '0;
      tlb_ready_q  <= '0;
      dirty_wait_q <= '0;
      head_store_q <= 1'b0;
      trig_q       <= '0;
      mask_q       <= '0;
      head_q       <= '0;
      cmt_q        <= '0;
      tail_q       <= '0;
      count_q      <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (tlb_refill_i) begin
          tlb_ready_q[i] <= 1'b1;
        end
        if (rp_taken_i && rp_ready[i] && (rp_op_o.sq_idx == sq_idx_t'(i))) begin
          tlb_wait_q[i]   <= 1'b0;
          dirty_wait_q[i] <= 1'b0;
        end
        if (x_we_i && (x_op_i.sq_idx == sq_idx_t'(i))) begin
          addr_valid_q[i] <= !x_tlb_wait_i;
          exc_q[i]        <= x_exc_i;
          tlb_wait_q[i]   <= x_tlb_wait_i;
          tlb_ready_q[i]  <= x_tlb_ready_i;
          dirty_wait_q[i] <= x_dirty_wait_i;
        end
        trig_q[i] <= trig_q[i] | trig_add[i];
        if (d_we_i && (d_idx_i == sq_idx_t'(i))) begin
          data_valid_q[i] <= 1'b1;
        end
        if (commit_set[i]) begin
          committed_q[i] <= 1'b1;
        end
        if (hd_performed_i && (sq_idx_t'(i) == cmt_q)) begin
          performed_q[i] <= 1'b1;
          nowrite_q[i]   <= hd_perf_nowrite_i;
        end
        if (kill[i] || (head_free && (sq_idx_t'(i) == head_q))) begin
          valid_q[i] <= 1'b0;
        end
        if (alloc_hit[i]) begin
          valid_q[i]      <= 1'b1;
          addr_valid_q[i] <= 1'b0;
          data_valid_q[i] <= 1'b0;
          exc_q[i]        <= 1'b0;
          committed_q[i]  <= 1'b0;
          performed_q[i]  <= 1'b0;
          nowrite_q[i]    <= 1'b0;
          tlb_wait_q[i]   <= 1'b0;
          dirty_wait_q[i] <= 1'b0;
          trig_q[i]       <= '0;
        end
      end
      head_store_q <= valid_q[cmt_q] && !committed_q[cmt_q] && !kill[cmt_q] && cmt_is_head;
      mask_q <= mask_d;
      head_q <= head_d;
      cmt_q <= cmt_d;
      tail_q <= tail_d;
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_q[cmt_q]) begin
      head_store_idx_q <= cmt_q;
    end
    if (alloc_hit[cmt_d] || (commit_stores_i != '0)) begin
      cmt_rob_q <= cmt_rob_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < N; i++) begin
      if (alloc_hit[i]) begin
        ent_q[i].rob_id <= alloc_rob[i];
      end
      if (x_we_i && (x_op_i.sq_idx == sq_idx_t'(i))) begin
        ent_q[i].op       <= x_op_i;
        ent_q[i].vaddr    <= x_vaddr_i;
        ent_q[i].paddr    <= x_paddr_i;
        ent_q[i].uncached <= x_uncached_i;
        ent_q[i].priv     <= x_priv_i;
        ent_q[i].mask     <= x_mask_i;
      end
      if (d_we_i && (d_idx_i == sq_idx_t'(i))) begin
        ent_q[i].data <= d_data_i;
      end
      if (hd_performed_i && (sq_idx_t'(i) == cmt_q) && op_is_amo(ent_q[i].op.op)) begin
        ent_q[i].data <= hd_perf_wword_i >> {ent_q[i].vaddr[2:0], 3'b000};
      end
    end
  end

endmodule
