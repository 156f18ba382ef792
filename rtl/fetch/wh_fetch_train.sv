// Predictor training at retirement: a resolution from the branch unit (bp_update) is held in
// one of TrainRecs records until the branch itself retires, then written into the BTB and the
// direction counters; a resolution on a wrong path never trains.
// A record names its branch by FTQ entry and ordinal, the number of instructions the aligner
// delivered in that entry before it (from the entry's pre-decode). Commit names each retiring
// instruction's entry; the ordinal follows from the order of retirement (0 for the first in a
// new entry). A record is confirmed when its instruction retires, and dropped when its entry
// is freed first (its instruction was killed) or when a redirect discards its entry (a
// younger one than the entry the redirect names). One confirmed record a cycle trains, lowest
// record first.
// Latency: a record that arrives in cycle T can be confirmed in T (its branch retiring in the
// same cycle) and trained in T+1; the counter write lands one cycle later (read-modify-write
// in wh_fetch_bht). An update that finds every record in use is dropped.
module wh_fetch_train
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_fetch_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_i,
    // Resolution from the branch unit and the FTQ entry it names
    input  logic                          upd_valid_i,
    input  xlen_t                         upd_pc_i,
    input  br_kind_e                      upd_kind_i,
    input  logic                          upd_taken_i,
    input  xlen_t                         upd_target_i,
    input  logic                          upd_mispredict_i,
    input  ftq_ptr_t                      upd_ptr_i,
    input  ftq_start_t                    ru_start_i,
    input  ftq_pred_t                     ru_pred_i,
    input  ftq_decode_t                   ru_dec_i,
    output logic                          upd_pred_here_o,   // predicted taken at its slot
    // FTQ pointers: head now and after this cycle's commit, first entry a redirect discards
    input  ftq_ptr_t                      head_i,
    input  ftq_ptr_t                      head_next_i,
    input  ftq_ptr_t                      bp_i,              // next entry to allocate
    input  logic                          redirect_i,
    input  ftq_ptr_t                      redir_ptr_i,
    input  logic                          commit_flush_i,    // commit redirect
    // Retirement
    input  logic        [CommitWidth-1:0] commit_valid_i,
    input  ftq_idx_t    [CommitWidth-1:0] commit_idx_i,
    // Training writes
    output logic                          btb_we_o,
    output btb_set_t                      btb_set_o,
    output btb_way_t                      btb_way_o,
    output btb_entry_t                    btb_entry_o,
    output logic                          bht_we_o,
    output logic        [BhtRowWidth-1:0] bht_row_o,
    output slot_t                         bht_slot_o,
    output logic                          bht_taken_o,
    // Last retired instruction (for the FTQ head)
    output logic                          last_valid_o,
    output ftq_idx_t                      last_idx_o,
    output ord_t                          last_ord_o
);

  typedef logic [FtqIdxWidth:0] ftq_dist_t;

  typedef enum logic [1:0] {
    REC_FREE,
    REC_PENDING,
    REC_CONFIRMED
  } rec_state_e;

  rec_state_e [TrainRecs-1:0] state_q;
  rec_state_e [TrainRecs-1:0] state_d;
  train_rec_t rec_q[TrainRecs];
  ftq_idx_t last_idx_q;
  ord_t last_ord_q;
  logic new_entry_q;  // the next retirement starts a new entry
  logic last_valid_q;  // last_idx_q and last_ord_q hold a retirement
  logic [BtbWayWidth-1:0] rr_q;  // BTB allocation pointer

  ord_t [CommitWidth-1:0] commit_ord;
  train_rec_t new_rec;
  logic [TrainRecs-1:0] free_vec;
  logic [TrainRecs-1:0] free_oh;
  logic free_any;
  logic [TrainRecWidth-1:0] free_idx;
  logic [TrainRecs-1:0] conf_vec;
  logic [TrainRecs-1:0] conf_oh;
  logic conf_any;
  logic [TrainRecWidth-1:0] conf_idx;
  logic alloc;
  train_rec_t tr;

  function automatic ftq_dist_t ftq_age(ftq_ptr_t p, ftq_ptr_t head);
    return ftq_dist_t'(p - head);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Ordinal of each retiring instruction in its entry
  // ---------------------------------------------------------------------------------------
  always_comb begin
    ftq_idx_t prev_idx;
    ord_t     prev_ord;
    logic     prev_valid;
    prev_idx   = last_idx_q;
    prev_ord   = last_ord_q;
    prev_valid = !new_entry_q;
    for (int i = 0; i < CommitWidth; i++) begin
      commit_ord[i] = (prev_valid && (commit_idx_i[i] == prev_idx)) ? prev_ord + 1'b1 : '0;
      if (commit_valid_i[i]) begin
        prev_idx   = commit_idx_i[i];
        prev_ord   = commit_ord[i];
        prev_valid = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      last_valid_q <= 1'b0;
    end else if (|commit_valid_i) begin
      last_valid_q <= 1'b1;
    end
  end

  assign last_valid_o = last_valid_q;
  assign last_idx_o   = last_idx_q;
  assign last_ord_o   = last_ord_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      new_entry_q <= 1'b1;
    end else if (commit_flush_i) begin
      new_entry_q <= 1'b1;
    end else if (|commit_valid_i) begin
      new_entry_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < CommitWidth; i++) begin
      if (commit_valid_i[i]) begin
        last_idx_q <= commit_idx_i[i];
        last_ord_q <= commit_ord[i];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // New record from the resolution
  // ---------------------------------------------------------------------------------------
  slot_t                    upd_parcel;
  slot_t                    upd_slot;
  logic                     upd_same_block;
  logic  [     BtbWays-1:0] upd_same;
  logic  [FetchParcels-1:0] before_mask;

  // The branch is recorded at its end slot: its start parcel plus one for a 32-bit
  // instruction, or slot 0 when it started in the previous block.
  assign upd_parcel      = upd_pc_i[BlockOffWidth-1:1];
  assign upd_same_block  = (upd_pc_i[XLEN-1:BlockOffWidth] == ru_start_i.pc[XLEN-1:BlockOffWidth]);
  assign upd_slot        = upd_same_block ? upd_parcel + slot_t'(ru_dec_i.start32[upd_parcel]) : '0;
  assign upd_pred_here_o = ru_pred_i.taken && (ru_pred_i.end_slot == upd_slot);

  for (genvar w = 0; w < BtbWays; w++) begin : gen_upd_match
    assign upd_same[w] = ru_pred_i.way_match[w] && (ru_pred_i.way_slot[w] == upd_slot);
  end

  always_comb begin
    for (int s = 0; s < FetchParcels; s++) begin
      before_mask[s] = (slot_t'(s) < upd_slot);
    end
  end

  always_comb begin
    new_rec = '0;
    new_rec.ptr = upd_ptr_i;
    new_rec.ord = ord_t'($countones(ru_dec_i.ends & before_mask));
    new_rec.btb_we = upd_taken_i && (!(|upd_same) || upd_mispredict_i);
    new_rec.set = ru_start_i.pc[BlockOffWidth+:BtbSetWidth];
    new_rec.same = |upd_same;
    new_rec.way_match = ru_pred_i.way_match;
    new_rec.entry.tag = btb_tag(ru_start_i.pc);
    new_rec.entry.kind = upd_kind_i;
    new_rec.entry.slot = upd_slot;
    new_rec.entry.target = upd_target_i[VaddrBits-1:1];
    new_rec.bht_we = (upd_kind_i == BR_COND);
    new_rec.row = bht_row(ru_start_i.pc[BlockOffWidth+:BhtRowWidth], ru_start_i.ghist,
                          ru_start_i.prev_br) ^ run_hash(ru_start_i.run_prev);
    new_rec.taken = upd_taken_i;
    for (int w = BtbWays - 1; w >= 0; w--) begin
      if (upd_same[w]) begin
        new_rec.same_way = btb_way_t'(w);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Record states
  // ---------------------------------------------------------------------------------------
  // Confirmed by its own retirement in this cycle.
  function automatic logic retires(ftq_idx_t entry, ord_t ord, logic [CommitWidth-1:0] valid,
                                   ftq_idx_t [CommitWidth-1:0] idx, ord_t [CommitWidth-1:0] cord);
    logic r;
    r = 1'b0;
    for (int i = 0; i < CommitWidth; i++) begin
      r |= valid[i] && (idx[i] == entry) && (cord[i] == ord);
    end
    return r;
  endfunction

  // Its entry is freed by this cycle's commit, or discarded by this cycle's redirect.
  function automatic logic discarded(ftq_ptr_t ptr, ftq_ptr_t head, ftq_ptr_t head_next,
                                     logic redir, ftq_ptr_t redir_ptr);
    return (ftq_age(ptr, head) < ftq_age(head_next, head)) ||
        (redir && (ftq_age(ptr, head) >= ftq_age(redir_ptr, head)));
  endfunction

  always_comb begin
    for (int r = 0; r < TrainRecs; r++) begin
      free_vec[r] = (state_q[r] == REC_FREE);
      conf_vec[r] = (state_q[r] == REC_CONFIRMED);
    end
  end

  wh_prio_enc #(
      .N(TrainRecs)
  ) u_free_enc (
      .req_i   (free_vec),
      .onehot_o(free_oh),
      .idx_o   (free_idx),
      .valid_o (free_any)
  );

  wh_prio_enc #(
      .N(TrainRecs)
  ) u_conf_enc (
      .req_i   (conf_vec),
      .onehot_o(conf_oh),
      .idx_o   (conf_idx),
      .valid_o (conf_any)
  );

  assign alloc = upd_valid_i && free_any && (ftq_age(
      upd_ptr_i, head_i
  ) < ftq_age(
      bp_i, head_i
  )) && !discarded(
      upd_ptr_i, head_i, head_next_i, redirect_i, redir_ptr_i
  );

  always_comb begin
    state_d = state_q;
    for (int r = 0; r < TrainRecs; r++) begin
      if (state_q[r] == REC_PENDING) begin
        if (retires(rec_q[r].ptr.idx, rec_q[r].ord, commit_valid_i, commit_idx_i, commit_ord)) begin
          state_d[r] = REC_CONFIRMED;
        end else if (discarded(rec_q[r].ptr, head_i, head_next_i, redirect_i, redir_ptr_i)) begin
          state_d[r] = REC_FREE;
        end
      end
    end
    if (conf_any) begin
      state_d[conf_idx] = REC_FREE;
    end
    if (alloc) begin
      state_d[free_idx] = retires(new_rec.ptr.idx, new_rec.ord, commit_valid_i, commit_idx_i,
                                  commit_ord) ? REC_CONFIRMED : REC_PENDING;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      state_q <= {TrainRecs{REC_FREE}};
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      rec_q[free_idx] <= new_rec;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Training of the confirmed record
  // ---------------------------------------------------------------------------------------
  btb_way_t victim;

  assign tr = rec_q[conf_idx];

  // Victim: the first way from the allocation pointer on that holds no branch of this block.
  always_comb begin
    victim = rr_q;
    for (int k = BtbWays - 1; k >= 0; k--) begin
      if (!tr.way_match[rr_q+btb_way_t'(k)]) begin
        victim = rr_q + btb_way_t'(k);
      end
    end
  end

  assign btb_we_o    = conf_any && tr.btb_we;
  assign btb_set_o   = tr.set;
  assign btb_way_o   = tr.same ? tr.same_way : victim;
  assign btb_entry_o = tr.entry;
  assign bht_we_o    = conf_any && tr.bht_we;
  assign bht_row_o   = tr.row;
  assign bht_slot_o  = tr.entry.slot;
  assign bht_taken_o = tr.taken;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rr_q <= '0;
    end else if (btb_we_o && !tr.same) begin
      rr_q <= rr_q + 1'b1;
    end
  end

  logic unused_train;
  assign unused_train = ^{
    upd_pc_i[0],
    upd_target_i[0],
    upd_target_i[XLEN-1:VaddrBits],
    ru_start_i.ras_tos,
    ru_start_i.ras_cnt,
    ru_start_i.ras_top,
    ru_start_i.ras_below,
    ru_start_i.run,
    ru_pred_i.kind,
    ru_pred_i.way,
    ru_pred_i.target,
    ru_pred_i.hit_slots,
    ru_dec_i.call_valid,
    ru_dec_i.call_end,
    ru_dec_i.closed,
    free_oh,
    conf_oh,
    tr.ptr,
    tr.ord
  };

endmodule
