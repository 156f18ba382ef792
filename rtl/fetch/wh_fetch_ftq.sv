// Fetch target queue: FtqEntries fetch blocks between the predictor and the I-cache, kept
// until commit passes them, with head (oldest live), prediction (next to allocate) and fetch
// (next to request) pointers.
// Timing: an entry is allocated and its start record written in P0 (alloc_o); its prediction
// is written in P1; the aligner ORs in its pre-decode. A redirect from entry X keeps X and
// moves both the prediction and fetch pointers to X+1 in the same cycle, so the allocation of
// that cycle is X+1 (X is taken as the head if it names no live entry). A commit redirect
// (flush_i) holds the pointers and allocates nothing; its registered copy redirects in the
// next cycle. Without a redirect, if_bypass_o says the fetch pointer is the entry allocated
// this cycle from the pending PC, if_guess_o that it is allocated from this cycle's P1
// prediction (fetch may request its guessed fall-through PC, wh_fetch_ifu); if_pc_o is the
// registered PC of a stored entry at the fetch pointer. Commit moves the head to the entry
// of its youngest retiring instruction. Reads are combinational.
module wh_fetch_ftq
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_fetch_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_i,
    input  logic                          flush_i,          // commit redirect: hold
    // Allocation (P0)
    input  logic                          alloc_req_i,      // a P0 PC besides a redirect's
    input  ftq_start_t                    alloc_rec_i,
    input  logic                          bypass_ok_i,
    output logic                          alloc_o,
    output ftq_idx_t                      alloc_idx_o,
    // Prediction write (P1)
    input  logic                          pred_we_i,
    input  ftq_idx_t                      pred_idx_i,
    input  ftq_pred_t                     pred_i,
    // Pre-decode write (aligner)
    input  logic                          dec_we_i,
    input  ftq_idx_t                      dec_idx_i,
    input  ftq_decode_t                   dec_i,
    // Redirect
    input  logic                          redirect_i,
    input  ftq_idx_t                      redirect_idx_i,
    input  logic                          redirect_head_i,  // restart after the head
    input  logic                          redirect_ok_i,    // the redirect's block fits
    // Commit
    input  logic        [CommitWidth-1:0] commit_valid_i,
    input  ftq_idx_t    [CommitWidth-1:0] commit_idx_i,
    input  logic                          last_valid_i,     // an instruction has retired
    input  ftq_idx_t                      last_idx_i,       // entry of the last one retired
    input  ord_t                          last_ord_i,       // its ordinal in the entry
    // Fetch side
    // Without a redirect (which the request side takes first), from registered state:
    output logic                          if_valid_o,       // stored entry at the fetch pointer
    output logic                          if_bypass_o,      // fetch pointer is this allocation
    output logic                          if_guess_o,       // same, PC from this cycle's P1
    output ftq_idx_t                      if_idx_o,         // entry requested (redirect too)
    output xlen_t                         if_pc_o,          // PC of the stored entry (a flop)
    input  logic                          if_adv_i,         // entry at the fetch pointer requested
    // Read ports: aligner, redirect repair, training
    input  ftq_idx_t                      ra_idx_i,
    output ftq_start_t                    ra_start_o,
    output ftq_pred_t                     ra_pred_o,
    input  ftq_idx_t                      rr_idx_i,
    output ftq_start_t                    rr_start_o,
    output ftq_pred_t                     rr_pred_o,
    output ftq_decode_t                   rr_dec_o,
    input  ftq_idx_t                      ru_idx_i,
    output ftq_start_t                    ru_start_o,
    output ftq_pred_t                     ru_pred_o,
    output ftq_decode_t                   ru_dec_o,
    output ftq_ptr_t                      ru_ptr_o,
    // Pointers for the training records and the full flag
    output ftq_ptr_t                      head_o,           // oldest live entry
    output ftq_ptr_t                      head_next_o,      // after this cycle's commit
    output ftq_ptr_t                      bp_o,             // next entry to allocate
    output ftq_ptr_t                      redir_ptr_o,      // first entry a redirect discards
    output logic                          full_o,           // every entry live
    output ftq_idx_t                      last_idx_o        // youngest entry
);

  ftq_start_t                  start_q     [FtqEntries];
  ftq_pred_t                   pred_q      [FtqEntries];
  ftq_decode_t                 dec_q       [FtqEntries];

  ftq_ptr_t                    head_q;
  ftq_ptr_t                    bp_q;
  ftq_ptr_t                    if_q;
  ftq_ptr_t                    redir_ptr;
  logic        [FtqIdxWidth:0] live_count;
  logic                        redir_live;
  ftq_idx_t                    redir_dist;
  ftq_ptr_t                    bp_eff;
  ftq_ptr_t                    if_eff;
  ftq_ptr_t                    head_d;
  ftq_ptr_t                    commit_head;
  logic        [FtqIdxWidth:0] count;

  localparam int unsigned PredAhead = (FtqEntries > 8) ? 8 : FtqEntries;

  logic  [FtqIdxWidth:0] ahead;
  logic                  alloc_nr;  // allocation without a redirect
  xlen_t                 if_pc_q;

  if ((FtqEntries & (FtqEntries - 1)) != 0 || FtqEntries < 4) begin : gen_size_check
    $error("wh_fetch_ftq: FtqEntries must be a power of two, at least 4");
  end

  // A live index X lies in [head, bp): its wrap bit follows from the head's.
  function automatic ftq_ptr_t live_ptr(ftq_ptr_t head, ftq_idx_t idx);
    ftq_ptr_t p;
    p.idx  = idx;
    p.wrap = head.wrap ^ (idx < head.idx);
    return p;
  endfunction

  // A redirect names a live entry. A commit redirect taken with an empty ROB carries a stale
  // index, which may even fall in the live range; redirect_head_i marks it, and it restarts
  // after the head, the entry of the last retired instruction, which is where such a redirect
  // belongs. The commit broadcast of the retirements decided with the flush arrives in the
  // cycle of its redirect, so that head counts this cycle's retirements (commit_head). An
  // index outside the live range is treated the same way.
  always_comb begin
    commit_head = head_q;
    for (int i = 0; i < CommitWidth; i++) begin
      if (commit_valid_i[i]) begin
        commit_head = live_ptr(head_q, commit_idx_i[i]);
      end
    end
  end

  assign live_count = bp_q - head_q;
  assign redir_dist = redirect_idx_i - head_q.idx;  // entries from the head, modulo FtqEntries
  assign redir_live = {1'b0, redir_dist} < live_count;
  assign redir_ptr = ftq_ptr_inc(
      (redir_live && !redirect_head_i) ? live_ptr(head_q, redirect_idx_i) : commit_head
  );
  assign bp_eff = redirect_i ? redir_ptr : bp_q;
  assign if_eff = redirect_i ? redir_ptr : if_q;
  // Prediction runs at most PredAhead blocks ahead of fetch: the FTQ is sized for the blocks
  // between fetch and commit (the window), while a predictor far ahead would only run
  // further down wrong paths, whose calls and returns overwrite return stack entries that
  // the top-entry checkpoint cannot restore.
  // Without a redirect the counts come from the registered pointers. A redirect discards the
  // entries after the one it names and allocates the next, which fails only when the FTQ is
  // full and it names the youngest entry: redirect_ok_i, found by the unit top per source
  // from registered state (full_o, last_idx_o), so the request of a redirect cycle
  // depends on no pointer arithmetic.
  assign count = bp_q - head_q;
  assign ahead = bp_q - if_q;
  assign alloc_nr = alloc_req_i && (count != (FtqIdxWidth + 1)'(FtqEntries)) &&
                    (ahead < (FtqIdxWidth + 1)'(PredAhead));
  assign alloc_o = !flush_i && (redirect_i ? redirect_ok_i : alloc_nr);
  assign alloc_idx_o = bp_eff.idx;
  assign if_valid_o = (if_q != bp_q);
  assign if_bypass_o = (if_q == bp_q) && alloc_nr && bypass_ok_i;
  assign if_guess_o = (if_q == bp_q) && alloc_nr && !bypass_ok_i;
  assign if_idx_o = if_eff.idx;
  assign if_pc_o = if_pc_q;

  // PC of the entry at the fetch pointer, registered: the entry allocated in this cycle (its
  // P0 PC), the next stored entry when the fetch pointer advances, else unchanged. After a
  // redirect whose block was requested, the fetch pointer equals the prediction pointer and
  // the value is not used.
  ftq_idx_t if_next_idx;
  xlen_t    if_pc_adv;
  xlen_t    if_pc_hold;
  assign if_next_idx = if_q.idx + 1'b1;
  assign if_pc_adv   = (ftq_ptr_inc(if_eff) == bp_eff) ? alloc_rec_i.pc : start_q[if_next_idx].pc;
  assign if_pc_hold  = (if_eff == bp_eff) ? alloc_rec_i.pc : if_pc_q;

  always_ff @(posedge clk_i) begin
    if (if_adv_i || alloc_o) begin
      if_pc_q <= if_adv_i ? if_pc_adv : if_pc_hold;
    end
  end

  // Head: the youngest retiring instruction's entry; every older entry is free. The head entry
  // is freed too once the aligner has closed it and its last delivered instruction retired
  // (its ordinal is one less than the number of instructions delivered). An entry cut short
  // by a redirect never counts as done and is freed when a later entry's instruction retires.
  // The check runs on the last retirement's registered entry and ordinal, a cycle after it.
  logic head_done;
  assign head_done = last_valid_i && (last_idx_i == head_q.idx) && (head_q != bp_q) &&
                     dec_q[head_q.idx].closed &&
                     (ord_t'($countones(
      dec_q[head_q.idx].ends
  )) == last_ord_i + 1'b1);

  always_comb begin
    head_d = (commit_valid_i != '0) ? commit_head : head_done ? ftq_ptr_inc(head_q) : head_q;
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      head_q <= '0;
      bp_q   <= '0;
      if_q   <= '0;
    end else if (flush_i) begin
      // The registered commit redirect moves both pointers in the next cycle.
      head_q <= head_d;
    end else begin
      head_q <= head_d;
      bp_q   <= alloc_o ? ftq_ptr_inc(bp_eff) : bp_eff;
      if_q   <= if_adv_i ? ftq_ptr_inc(if_eff) : if_eff;
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (alloc_o) begin
      start_q[alloc_idx_o] <= alloc_rec_i;
    end
    if (pred_we_i) begin
      pred_q[pred_idx_i] <= pred_i;
    end
  end

  // The pre-decode record starts empty at allocation and collects the instructions delivered.
  always_ff @(posedge clk_i) begin
    if (alloc_o) begin
      dec_q[alloc_idx_o] <= '0;
    end
    if (dec_we_i && !(alloc_o && (alloc_idx_o == dec_idx_i))) begin
      dec_q[dec_idx_i].start32 <= dec_q[dec_idx_i].start32 | dec_i.start32;
      dec_q[dec_idx_i].ends    <= dec_q[dec_idx_i].ends | dec_i.ends;
      dec_q[dec_idx_i].closed  <= dec_q[dec_idx_i].closed | dec_i.closed;
      if (!dec_q[dec_idx_i].call_valid) begin
        dec_q[dec_idx_i].call_valid <= dec_i.call_valid;
        dec_q[dec_idx_i].call_end   <= dec_i.call_end;
      end
    end
  end

  assign ra_start_o = start_q[ra_idx_i];
  assign ra_pred_o  = pred_q[ra_idx_i];
  // A redirect that restarts after the head repairs history and return stack from the head's
  // record (the block of the last retirement, or the one after it), not from a stale index.
  ftq_idx_t rr_idx;
  assign rr_idx      = (redir_live && !redirect_head_i) ? rr_idx_i : head_q.idx;
  assign rr_start_o  = start_q[rr_idx];
  assign rr_pred_o   = pred_q[rr_idx];
  assign rr_dec_o    = dec_q[rr_idx];
  assign ru_start_o  = start_q[ru_idx_i];
  assign ru_pred_o   = pred_q[ru_idx_i];
  assign ru_dec_o    = dec_q[ru_idx_i];
  assign ru_ptr_o    = live_ptr(head_q, ru_idx_i);

  assign head_o      = head_q;
  assign head_next_o = head_d;
  assign bp_o        = bp_q;
  assign redir_ptr_o = redir_ptr;
  assign full_o      = (count == (FtqIdxWidth + 1)'(FtqEntries));
  assign last_idx_o  = bp_q.idx - 1'b1;

endmodule
