// Memory-ordering violation search and the store completion port (complete_o[2]).
// A store leaves pipe 0's W stage (st_*, in t+1 after its address was written in t).
// V1 (t+2): every load-queue entry is compared with it (younger, data already obtained, same
// 8-byte word with intersecting bytes, or for a cache-block operation the same line; not
// forwarded from a younger store; a load that forwarded from a committed store shows no
// forwarding, since that store is older than all in flight and its ROB identifier may lie
// outside the ROB's window); the match vector is registered. V2 (t+3): the oldest match in
// ring order from the load-queue head. V3 (t+4): the completion register drives
// complete_o[2]: the violating load's report (refetch) if one was found, else the store's
// completion, else one owed completion. A store that lost the port to a report, or whose
// data is not in the queue yet, owes its completion (one bit per entry, fault kept with it)
// and sends it in a later free cycle once its data is known: no store completes before the
// report of a violation it caused, nor before its data. A store whose trigger chains fire
// (sq_trig_i) completes with the breakpoint, before a fault of its address; an AMO, SC or
// device store (completed at the head) comes here only for that. An owed completion keeps
// the store's flush_after. Kills: each stage keeps the branch mask of what it holds (the
// store's, or the reported load's) current with resolve_mask and drops it when the mask
// meets kill_mask; owed completions follow the store-queue entry's kill (sq_kill_i).
module wh_lsu_viol
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_lsu_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_i,
    input  br_mask_t                       kill_mask_i,
    input  br_mask_t                       resolve_mask_i,
    input  logic                           flush_all_i,
    // Store in pipe 0's W stage
    input  logic                           st_valid_i,       // a store passes W
    input  complete_t                      st_cpl_i,         // its completion, if it has one
    input  paddr_t                         st_paddr_i,
    input  logic      [          7:0]      st_mask_i,
    input  logic                           st_line_i,  // a cache-block operation: whole line
    input  rob_id_t                        st_rob_i,
    input  br_mask_t                       st_br_mask_i,
    input  sq_idx_t                        st_sq_idx_i,
    input  logic                           st_exc_i,         // no memory write: no search
    // Load queue
    input  lq_idx_t                        lq_head_i,
    input  logic      [LqEntries-1:0]      lq_data_i,        // value obtained
    input  logic      [LqEntries-1:0]      lq_fwd_i,         // ... from a store
    input  rob_id_t   [LqEntries-1:0]      lq_fwd_rob_i,
    input  rob_id_t   [LqEntries-1:0]      lq_rob_i,
    input  paddr_t    [LqEntries-1:0]      lq_paddr_i,
    input  logic      [LqEntries-1:0][7:0] lq_mask_i,
    input  logic      [LqEntries-1:0]      lq_kill_i,
    input  br_mask_t  [LqEntries-1:0]      lq_br_mask_i,
    // Store queue (for owed completions)
    input  logic      [SqEntries-1:0]      sq_valid_i,
    input  rob_id_t   [SqEntries-1:0]      sq_rob_i,
    input  logic      [SqEntries-1:0]      sq_kill_i,
    input  br_mask_t  [SqEntries-1:0]      sq_br_mask_i,
    input  logic      [SqEntries-1:0]      sq_data_valid_i,
    input  trig_hit_t [SqEntries-1:0]      sq_trig_i,
    input  xlen_t     [SqEntries-1:0]      sq_vaddr_i,
    // Results
    output complete_t                      complete_o,
    output logic                           viol_o,           // a report leaves (event)
    output logic                           train_o,          // train the predictor
    output lq_idx_t                        train_lq_o,
    output sq_idx_t                        train_sq_o
);

  localparam int unsigned N = LqEntries;

  function automatic logic killed(br_mask_t mask);
    return flush_all_i || br_mask_killed(mask, kill_mask_i);
  endfunction

  function automatic br_mask_t resolved(br_mask_t mask);
    return br_mask_resolve(mask, resolve_mask_i);
  endfunction

  // ---------------------------------------------------------------------------------------
  // V1: compare with every load-queue entry
  // ---------------------------------------------------------------------------------------
  logic                       v1_valid_q;
  complete_t                  v1_cpl_q;
  logic      [PAddrWidth-1:3] v1_paddr_q;  // the 8-byte word
  logic      [           7:0] v1_mask_q;
  logic                       v1_line_q;  // every byte of the line
  rob_id_t                    v1_rob_q;
  br_mask_t                   v1_bm_q;
  sq_idx_t                    v1_sq_q;
  logic                       v1_search_q;
  logic                       v1_live;
  logic      [         N-1:0] v1_match;

  assign v1_live = v1_valid_q && !killed(v1_bm_q);

  // The byte offset within the word is in the mask.
  logic [2:0] unused_st_offset;
  assign unused_st_offset = st_paddr_i[2:0];

  always_comb begin
    for (int i = 0; i < N; i++) begin
      v1_match[i] = v1_search_q && lq_data_i[i] && !lq_kill_i[i] &&
          rob_younger(lq_rob_i[i], v1_rob_q) &&
          (lq_paddr_i[i][PAddrWidth-1:LsuLineBits] == v1_paddr_q[PAddrWidth-1:LsuLineBits]) &&
          (v1_line_q ||
           ((lq_paddr_i[i][LsuLineBits-1:LsuWordBits] == v1_paddr_q[LsuLineBits-1:LsuWordBits]) &&
            (|(lq_mask_i[i] & v1_mask_q)))) &&
          !(lq_fwd_i[i] && rob_younger(lq_fwd_rob_i[i], v1_rob_q));
    end
  end

  // ---------------------------------------------------------------------------------------
  // V2: oldest match, in ring order from the load-queue head
  // ---------------------------------------------------------------------------------------
  logic              v2_valid_q;
  complete_t         v2_cpl_q;
  br_mask_t          v2_bm_q;
  sq_idx_t           v2_sq_q;
  logic      [N-1:0] v2_match_q;
  logic              v2_live;
  logic      [N-1:0] v2_match;
  logic              v2_found;
  lq_idx_t           v2_pick;
  rob_id_t           v2_load_rob;

  assign v2_live  = v2_valid_q && !killed(v2_bm_q);
  assign v2_match = v2_match_q & ~lq_kill_i;

  always_comb begin
    v2_found = 1'b0;
    v2_pick  = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (v2_match[i] && (lq_idx_t'(i) < lq_head_i)) begin
        v2_found = 1'b1;
        v2_pick  = lq_idx_t'(i);
      end
    end
    for (int i = N - 1; i >= 0; i--) begin
      if (v2_match[i] && (lq_idx_t'(i) >= lq_head_i)) begin
        v2_found = 1'b1;
        v2_pick  = lq_idx_t'(i);
      end
    end
  end

  assign v2_load_rob = lq_rob_i[v2_pick];

  // ---------------------------------------------------------------------------------------
  // V3: the completion register of port 2
  // ---------------------------------------------------------------------------------------
  logic       [SqEntries-1:0] owed_q;
  logic       [SqEntries-1:0] owed_d;
  logic       [SqEntries-1:0] owed_head_q;  // owed only if its triggers fire (head store)
  logic       [SqEntries-1:0] owed_head_d;
  logic       [SqEntries-1:0] owed_ready;
  logic       [SqEntries-1:0] owed_exc_q;  // ... with the fault of its address
  exc_cause_e [SqEntries-1:0] owed_cause_q;
  logic       [SqEntries-1:0] owed_after_q;  // ... with flush_after
  logic                       owed_any;
  sq_idx_t                    owed_idx;
  logic                       send_viol;
  logic                       send_st;
  logic                       send_owed;
  complete_t                  cpl_q;
  complete_t                  cpl_d;
  br_mask_t                   cpl_bm_q;  // branch mask of the operation cpl_q names
  br_mask_t                   cpl_bm_d;

  always_comb begin
    owed_any = 1'b0;
    owed_idx = '0;
    for (int i = SqEntries - 1; i >= 0; i--) begin
      owed_ready[i] = owed_q[i] && sq_valid_i[i] && sq_data_valid_i[i] &&
                      (!owed_head_q[i] || sq_trig_i[i].fire);
      if (owed_ready[i] && !sq_kill_i[i]) begin
        owed_any = 1'b1;
        owed_idx = sq_idx_t'(i);
      end
    end
  end

  // Every store waits for its data: its data triggers come before a fault of its address. A
  // store completed at the head (no completion from W, no fault) needs this port only when its
  // triggers fire.
  logic      v2_head;
  logic      v2_wants;
  logic      v2_ready;
  trig_hit_t v2_trig;
  trig_hit_t owed_trig;

  assign v2_head   = !v2_cpl_q.valid;
  assign v2_trig   = sq_trig_i[v2_sq_q];
  assign v2_ready  = sq_data_valid_i[v2_sq_q];
  assign v2_wants  = !v2_head || !sq_data_valid_i[v2_sq_q] || v2_trig.fire;
  assign owed_trig = sq_trig_i[owed_idx];

  assign send_viol = v2_live && v2_found;
  assign send_st   = v2_live && v2_wants && !send_viol && v2_ready;
  assign send_owed = owed_any && !send_viol && !send_st;

  function automatic complete_t trig_exc(complete_t c, trig_hit_t t, xlen_t vaddr);
    complete_t r;
    r = c;
    if (t.fire) begin
      r.exc_valid = 1'b1;
      r.exc_cause = trig_cause(t.debug);
      r.exc_tval  = vaddr;
    end
    return r;
  endfunction

  always_comb begin
    cpl_d    = '0;
    cpl_bm_d = '0;
    if (send_viol) begin
      cpl_bm_d = lq_br_mask_i[v2_pick];
      cpl_d.valid   = 1'b1;
      cpl_d.rob_id  = v2_load_rob;
      cpl_d.refetch = 1'b1;
    end else if (send_st) begin
      cpl_bm_d    = v2_bm_q;
      cpl_d       = trig_exc(v2_cpl_q, v2_trig, v2_cpl_q.exc_tval);
      cpl_d.valid = 1'b1;
    end else if (send_owed) begin
      cpl_bm_d          = sq_br_mask_i[owed_idx];
      cpl_d.valid       = 1'b1;
      cpl_d.rob_id      = sq_rob_i[owed_idx];
      cpl_d.exc_valid   = owed_exc_q[owed_idx];
      cpl_d.exc_cause   = owed_cause_q[owed_idx];
      cpl_d.flush_after = owed_after_q[owed_idx];
      cpl_d.exc_tval    = sq_vaddr_i[owed_idx];
      cpl_d             = trig_exc(cpl_d, owed_trig, sq_vaddr_i[owed_idx]);
    end
  end

  // A freed entry owes nothing; a store that lost the port to a report owes its completion.
  // A head store whose data came without a firing trigger owes nothing: the head completes
  // it (its data is known before it can be performed there).
  always_comb begin
    owed_d      = owed_q & sq_valid_i;
    owed_head_d = owed_head_q;
    for (int i = 0; i < SqEntries; i++) begin
      if (owed_head_q[i] && sq_data_valid_i[i] && !sq_trig_i[i].fire) begin
        owed_d[i] = 1'b0;
      end
    end
    if (send_owed) begin
      owed_d[owed_idx] = 1'b0;
    end
    if (v2_live && v2_wants && !send_st) begin
      owed_d[v2_sq_q]      = 1'b1;
      owed_head_d[v2_sq_q] = v2_head;
    end
    if (flush_all_i) begin
      owed_d = '0;
    end
  end

  assign complete_o = '{
          valid: cpl_q.valid && !killed(cpl_bm_q),
          rob_id: cpl_q.rob_id,
          exc_valid: cpl_q.exc_valid,
          exc_cause: cpl_q.exc_cause,
          exc_tval: cpl_q.exc_tval,
          refetch: cpl_q.refetch,
          flush_after: cpl_q.flush_after
      };
  assign viol_o = complete_o.valid && cpl_q.refetch;
  assign train_o = send_viol;
  assign train_lq_o = v2_pick;
  assign train_sq_o = v2_sq_q;

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      v1_valid_q  <= 1'b0;
      v2_valid_q  <= 1'b0;
      owed_q      <= '0;
      owed_head_q <= '0;
      owed_exc_q  <= '0;
      cpl_q       <= '0;
    end else begin
      v1_valid_q  <= st_valid_i && !killed(st_br_mask_i);
      v2_valid_q  <= v1_live;
      owed_q      <= owed_d;
      owed_head_q <= owed_head_d;
      if (v2_live && v2_wants && !send_st) begin
        owed_exc_q[v2_sq_q] <= v2_cpl_q.exc_valid;
      end
      cpl_q <= cpl_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cpl_d.valid) begin
      cpl_bm_q <= resolved(cpl_bm_d);
    end
  end

  always_ff @(posedge clk_i) begin
    if (st_valid_i) begin
      v1_cpl_q    <= st_cpl_i;
      v1_paddr_q  <= st_paddr_i[PAddrWidth-1:3];
      v1_mask_q   <= st_mask_i;
      v1_line_q   <= st_line_i;
      v1_rob_q    <= st_rob_i;
      v1_bm_q     <= resolved(st_br_mask_i);
      v1_sq_q     <= st_sq_idx_i;
      v1_search_q <= !st_exc_i;
    end
    if (v2_live && v2_wants && !send_st) begin
      owed_cause_q[v2_sq_q] <= v2_cpl_q.exc_cause;
      owed_after_q[v2_sq_q] <= v2_cpl_q.flush_after;
    end
    if (v1_valid_q) begin
      v2_cpl_q   <= v1_cpl_q;
      v2_bm_q    <= resolved(v1_bm_q);
      v2_sq_q    <= v1_sq_q;
      v2_match_q <= v1_match;
    end
  end

endmodule
