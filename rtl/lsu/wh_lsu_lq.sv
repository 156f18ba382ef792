// Load queue: one entry per load (and LR) in flight, allocated in program order by rename,
// freed in order at commit (by the count of loads retired); younger entries are freed by a
// kill (the tail moves back). Each entry takes its branch mask at allocation and keeps it
// current with resolve_mask; a kill is the AND-OR of that mask with kill_mask, or flush_all.
//
// Each entry records what a replay needs (virtual and physical address, size, destination)
// and its state (wh_lsu_pkg::lq_state_e). The pipes write an entry in their address stage
// (x_*) and give its outcome in their response stage (r_upd_i). Waiting entries become ready
// to replay when their DTLB walk, MSHR refill or older store resolves; a ready entry is
// offered to its pipe (rp_*) and leaves the ready state when the pipe takes it. The oldest
// entry, once it is the ROB head and waits for the head, is offered to wh_lsu_head (hd_*):
// the ROB identifier of the oldest entry is kept in a register (hd_rob_q), compared with the
// registered head identifier of wh_commit_if alone. An operation at the ROB head has no
// older branch in flight, so hd_op_o carries an empty branch mask.
// For the ordering check (wh_lsu_viol) each entry shows whether its load has obtained its
// value (from the cache, or forwarded from the store that fwd_rob_o names when that store had
// not committed: a committed store's identifier may be older than the ROB's window) and its
// address; a load whose refill failed (dc_refill_err_i) replays with rp_err_o to an access
// fault.
module wh_lsu_lq
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_lsu_pkg::*;
#(
    localparam int unsigned N = LqEntries
) (
    input  logic                                        clk_i,
    input  logic                                        rst_i,
    // Allocation from rename
    input  logic       [          DecodeWidth-1:0]      alloc_valid_i,
    input  rob_id_t    [          DecodeWidth-1:0]      alloc_rob_i,
    input  br_mask_t   [          DecodeWidth-1:0]      alloc_mask_i,
    output lq_idx_t                                     tail_o,
    output logic       [             LqIdxWidth:0]      free_o,
    // Commit and kills
    input  logic       [$clog2(CommitWidth+1)-1:0]      commit_loads_i,
    input  logic                                        br_kill_i,
    input  br_mask_t                                    kill_mask_i,
    input  br_mask_t                                    resolve_mask_i,
    input  logic                                        flush_all_i,
    // Address-stage writes from the pipes
    input  logic       [             LsuPipes-1:0]      x_we_i,
    input  lsu_op_t    [             LsuPipes-1:0]      x_op_i,
    input  xlen_t      [             LsuPipes-1:0]      x_vaddr_i,
    input  paddr_t     [             LsuPipes-1:0]      x_paddr_i,
    input  logic       [             LsuPipes-1:0]      x_uncached_i,
    input  logic       [             LsuPipes-1:0]      x_tlb_wait_i,
    input  logic       [             LsuPipes-1:0]      x_tlb_ready_i,
    // Response-stage outcomes
    input  lq_update_t [             LsuPipes-1:0]      r_upd_i,
    // Wake conditions
    input  logic                                        tlb_refill_i,
    input  logic                                        dc_refill_i,
    input  lsu_mshr_t                                   dc_refill_mshr_i,
    input  logic                                        dc_refill_err_i,
    input  logic       [            SqEntries-1:0]      sq_valid_i,
    input  logic       [            SqEntries-1:0]      sq_addr_valid_i,
    input  logic       [            SqEntries-1:0]      sq_data_valid_i,
    input  rob_id_t    [            SqEntries-1:0]      sq_rob_i,
    // Replays
    output logic       [             LsuPipes-1:0]      rp_valid_o,
    output lsu_op_t    [             LsuPipes-1:0]      rp_op_o,
    output xlen_t      [             LsuPipes-1:0]      rp_vaddr_o,
    output logic       [             LsuPipes-1:0]      rp_err_o,
    input  logic       [             LsuPipes-1:0]      rp_taken_i,
    // Operation at the ROB head (device load, LR)
    input  rob_id_t                                     head_id_i,
    input  logic                                        head_valid_i,
    output logic                                        hd_valid_o,
    output lsu_op_t                                     hd_op_o,
    output xlen_t                                       hd_vaddr_o,
    output paddr_t                                      hd_paddr_o,
    output logic                                        hd_uncached_o,
    input  logic                                        hd_start_i,
    input  logic                                        hd_done_i,
    // Ordering check
    output lq_idx_t                                     head_o,
    output logic       [                    N-1:0]      data_o,
    output logic       [                    N-1:0]      fwd_o,
    output rob_id_t    [                    N-1:0]      fwd_rob_o,
    output rob_id_t    [                    N-1:0]      rob_o,
    output paddr_t     [                    N-1:0]      paddr_o,
    output logic       [                    N-1:0][7:0] mask_o,
    output logic       [                    N-1:0]      kill_o,
    output br_mask_t   [                    N-1:0]      br_mask_o
);

  typedef struct packed {
    rob_id_t   rob_id;
    lsu_op_t   op;
    logic      pipe;
    xlen_t     vaddr;
    paddr_t    paddr;
    logic      uncached;
    lsu_mshr_t mshr;
    sq_idx_t   wait_idx;
    rob_id_t   wait_rob;
    logic      wait_drain;
    logic      wait_data;
    rob_id_t   fwd_rob;
  } lq_entry_t;

  lq_state_e [       N-1:0]        state_q;
  lq_state_e [       N-1:0]        state_d;
  logic      [       N-1:0]        data_q;  // value obtained (speculatively)
  logic      [       N-1:0]        fwd_q;  // ... forwarded from an uncommitted store
  logic      [       N-1:0]        err_q;  // refill failed: the replay faults
  lq_idx_t                         head_q;
  lq_idx_t                         head_d;
  lq_idx_t                         tail_q;
  lq_idx_t                         tail_d;
  logic      [LqIdxWidth:0]        count_q;
  logic      [LqIdxWidth:0]        count_d;
  logic      [       N-1:0]        valid;
  logic      [       N-1:0]        kill;
  logic      [       N-1:0]        commit_free;
  logic      [       N-1:0]        kill_br;  // freed by a branch kill
  logic      [LqIdxWidth:0]        ring_count;
  lq_idx_t                         ring_tail;
  logic      [       N-1:0]        alloc_hit;
  rob_id_t   [       N-1:0]        alloc_rob;
  br_mask_t  [       N-1:0]        alloc_mask;
  br_mask_t  [       N-1:0]        mask_q;  // unresolved older branches of each entry
  br_mask_t  [       N-1:0]        mask_d;
  rob_id_t                         hd_rob_q;  // ROB identifier of the entry at head_q
  rob_id_t                         hd_rob_d;
  logic      [       N-1:0]        st_resolved;
  logic      [LsuPipes-1:0][N-1:0] ready;

  function automatic lq_idx_t lq_add(lq_idx_t a, logic [LqIdxWidth:0] n);
    logic [LqIdxWidth+1:0] s;
    s = {2'b00, a} + {1'b0, n};
    if (s >= (LqIdxWidth + 2)'(N)) begin
      s = s - (LqIdxWidth + 2)'(N);
    end
    return lq_idx_t'(s);
  endfunction

  // Entry payload, unpacked: a simulator keeps one element per entry, not one wide vector.
  lq_entry_t ent_q[N];

  always_comb begin
    for (int i = 0; i < N; i++) begin
      valid[i] = (state_q[i] != LQ_FREE);
      kill[i]  = valid[i] && (flush_all_i || br_mask_killed(mask_q[i], kill_mask_i));
    end
  end

  // Commit frees the oldest entries; allocation takes the next free ones. Allocation in a
  // kill cycle is dropped (rename allocates nothing then).
  assign head_d = lq_add(head_q, (LqIdxWidth + 1)'(commit_loads_i));
  always_comb begin
    for (int i = 0; i < N; i++) begin
      kill_br[i] = valid[i] && br_mask_killed(mask_q[i], kill_mask_i);
    end
  end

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
      .release_base_i(head_q),
      .release_cnt_i ((LqIdxWidth + 1)'(commit_loads_i)),
      .release_o     (commit_free),
      .kill_i        (kill_br),
      .free_cnt_i    ((LqIdxWidth + 1)'(commit_loads_i)),
      .count_i       (count_q),
      .count_o       (ring_count),
      .tail_o        (ring_tail)
  );

  // flush_all frees every entry: those that commit in its cycle and the killed ones
  assign count_d = flush_all_i ? '0 : ring_count;
  assign tail_d  = flush_all_i ? head_d : ring_tail;

  assign tail_o  = tail_q;
  assign free_o  = (LqIdxWidth + 1)'(N) - count_q;

  // Branch masks: an allocated entry takes its slot's mask, every entry drops the bits
  // resolved in this cycle (the allocated one included).
  always_comb begin
    for (int i = 0; i < N; i++) begin
      mask_d[i] = br_mask_resolve(alloc_hit[i] ? alloc_mask[i] : mask_q[i], resolve_mask_i);
    end
  end

  // The identifier of the oldest entry, for the head compare: that of the entry head_d names,
  // taken from its allocation when it is allocated in this cycle.
  assign hd_rob_d = alloc_hit[head_d] ? alloc_rob[head_d] : ent_q[head_d].rob_id;

  // Older-store condition of a waiting entry: the store is gone, or has its address (when the
  // load waited for the address) or its data (when it waited for the data), or the index now
  // holds a different store.
  always_comb begin
    for (int i = 0; i < N; i++) begin
      logic    sv;
      logic    sa;
      logic    sd;
      rob_id_t sr;
      sv = sq_valid_i[ent_q[i].wait_idx];
      sa = sq_addr_valid_i[ent_q[i].wait_idx];
      sd = sq_data_valid_i[ent_q[i].wait_idx];
      sr = sq_rob_i[ent_q[i].wait_idx];
      st_resolved[i] = !sv || (sr != ent_q[i].wait_rob) ||
          (!ent_q[i].wait_drain && (ent_q[i].wait_data ? sd : sa));
    end
  end

  // Next state per entry
  always_comb begin
    state_d = state_q;
    for (int i = 0; i < N; i++) begin
      unique case (state_q[i])
        LQ_WAIT_TLB: state_d[i] = tlb_refill_i ? LQ_RETRY : LQ_WAIT_TLB;
        LQ_WAIT_FILL: begin
          if (dc_refill_i && (dc_refill_mshr_i == ent_q[i].mshr)) begin
            state_d[i] = LQ_RETRY;
          end
        end
        LQ_WAIT_ST: state_d[i] = st_resolved[i] ? LQ_RETRY : LQ_WAIT_ST;
        LQ_RETRY: begin
          if (rp_taken_i[ent_q[i].pipe] && ready[ent_q[i].pipe][i] &&
              (rp_op_o[ent_q[i].pipe].lq_idx == lq_idx_t'(i))) begin
            state_d[i] = LQ_INFLIGHT;
          end
        end
        default: ;
      endcase
      if (hd_start_i && (lq_idx_t'(i) == head_q)) begin
        state_d[i] = LQ_HEAD;
      end
      if (hd_done_i && (lq_idx_t'(i) == head_q)) begin
        state_d[i] = LQ_DONE;
      end
      for (int p = 0; p < LsuPipes; p++) begin
        if (x_we_i[p] && (x_op_i[p].lq_idx == lq_idx_t'(i))) begin
          state_d[i] = !x_tlb_wait_i[p] ? LQ_INFLIGHT : (x_tlb_ready_i[p] ? LQ_RETRY : LQ_WAIT_TLB);
        end
        if (r_upd_i[p].valid && (r_upd_i[p].idx == lq_idx_t'(i))) begin
          state_d[i] = r_upd_i[p].state;
        end
      end
      if (commit_free[i] || kill[i]) begin
        state_d[i] = LQ_FREE;
      end
      if (alloc_hit[i]) begin
        state_d[i] = LQ_ALLOC;
      end
    end
  end

  // Replay offers: the oldest ready entry of each pipe, in ring order from the head (the
  // entries from the head to the top of the array first, then those below the head), so a
  // load that keeps being refused cannot hold back an older one.
  always_comb begin
    for (int p = 0; p < LsuPipes; p++) begin
      logic    found;
      lq_idx_t pick;
      found = 1'b0;
      pick  = '0;
      for (int i = 0; i < N; i++) begin
        ready[p][i] = (state_q[i] == LQ_RETRY) && (ent_q[i].pipe == 1'(p)) && !kill[i];
      end
      for (int i = N - 1; i >= 0; i--) begin
        if (ready[p][i] && (lq_idx_t'(i) < head_q)) begin
          found = 1'b1;
          pick  = lq_idx_t'(i);
        end
      end
      for (int i = N - 1; i >= 0; i--) begin
        if (ready[p][i] && (lq_idx_t'(i) >= head_q)) begin
          found = 1'b1;
          pick  = lq_idx_t'(i);
        end
      end
      rp_valid_o[p]      = found;
      rp_op_o[p]         = ent_q[pick].op;
      rp_vaddr_o[p]      = ent_q[pick].vaddr;
      rp_err_o[p]        = err_q[pick];
      rp_op_o[p].kind    = LK_REPLAY_LOAD;
      rp_op_o[p].br_mask = mask_q[pick];
    end
  end

  // Head operation: the oldest load, when it is the ROB head and waits for it
  assign hd_valid_o    = (state_q[head_q] == LQ_WAIT_HEAD) && head_valid_i &&
                         (hd_rob_q == head_id_i) && !kill[head_q];
  always_comb begin
    hd_op_o         = ent_q[head_q].op;
    hd_op_o.br_mask = '0;
  end
  assign hd_vaddr_o = ent_q[head_q].vaddr;
  assign hd_paddr_o = ent_q[head_q].paddr;
  assign hd_uncached_o = ent_q[head_q].uncached;

  // Ordering-check view
  assign head_o = head_q;
  assign data_o = data_q & valid;
  assign fwd_o = fwd_q;
  assign kill_o = kill;
  assign br_mask_o = mask_q;
  always_comb begin
    for (int i = 0; i < N; i++) begin
      fwd_rob_o[i] = ent_q[i].fwd_rob;
      rob_o[i]     = ent_q[i].rob_id;
      paddr_o[i]   = ent_q[i].paddr;
      mask_o[i]    = byte_mask(ent_q[i].op.size, ent_q[i].paddr[2:0]);
    end
  end

  // Control state
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      state_q <= {N{LQ_FREE}};
      mask_q  <= '0;
      data_q  <= '0;
      fwd_q   <= '0;
      err_q   <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      state_q <= state_d;
      mask_q  <= mask_d;
      head_q  <= head_d;
      tail_q  <= tail_d;
      count_q <= count_d;
      for (int i = 0; i < N; i++) begin
        // A failed refill of the entry's MSHR, seen while waiting or in the response cycle
        if ((state_q[i] == LQ_WAIT_FILL) && dc_refill_i && dc_refill_err_i &&
            (dc_refill_mshr_i == ent_q[i].mshr)) begin
          err_q[i] <= 1'b1;
        end
        for (int p = 0; p < LsuPipes; p++) begin
          if (r_upd_i[p].valid && (r_upd_i[p].idx == lq_idx_t'(i))) begin
            data_q[i] <= r_upd_i[p].data;
            fwd_q[i]  <= r_upd_i[p].fwd;
            if (r_upd_i[p].bus_err) begin
              err_q[i] <= 1'b1;
            end
          end
        end
        if (alloc_hit[i]) begin
          data_q[i] <= 1'b0;
          fwd_q[i]  <= 1'b0;
          err_q[i]  <= 1'b0;
        end
      end
    end
  end

  // Entry payload
  always_ff @(posedge clk_i) begin
    if (alloc_hit[head_d] || (commit_loads_i != '0)) begin
      hd_rob_q <= hd_rob_d;
    end
    for (int i = 0; i < N; i++) begin
      if (alloc_hit[i]) begin
        ent_q[i].rob_id <= alloc_rob[i];
      end
      for (int p = 0; p < LsuPipes; p++) begin
        if (x_we_i[p] && (x_op_i[p].lq_idx == lq_idx_t'(i))) begin
          ent_q[i].op       <= x_op_i[p];
          ent_q[i].pipe     <= 1'(p);
          ent_q[i].vaddr    <= x_vaddr_i[p];
          ent_q[i].paddr    <= x_paddr_i[p];
          ent_q[i].uncached <= x_uncached_i[p];
        end
        if (r_upd_i[p].valid && (r_upd_i[p].idx == lq_idx_t'(i))) begin
          ent_q[i].mshr       <= r_upd_i[p].mshr;
          ent_q[i].wait_idx   <= r_upd_i[p].wait_idx;
          ent_q[i].wait_rob   <= r_upd_i[p].wait_rob;
          ent_q[i].wait_drain <= r_upd_i[p].wait_drain;
          ent_q[i].wait_data  <= r_upd_i[p].wait_data;
          ent_q[i].fwd_rob    <= r_upd_i[p].wait_rob;
        end
      end
    end
  end

endmodule
