// Fetch unit: decoupled branch prediction (wh_fetch_bpu) into the fetch target queue
// (wh_fetch_ftq), I-cache requests in FTQ order (wh_fetch_ifu), and the aligner with the fetch
// buffer (wh_fetch_align) feeding decode.
// Latency: a redirect in cycle X requests its block from the I-cache in X (response X+2); its
// instructions are offered to decode from X+4; the next block (its fall-through, guessed before
// the prediction) is requested in X+1. Prediction makes one block per cycle.
// Redirects: commit > branch > decode > self-redirect (a stale BTB slot found by the
// aligner), one per cycle; each kills the I-cache requests in flight and restarts prediction
// from the named FTQ entry. A commit redirect (trap, xRET, serialising instruction, refetch)
// sends its first ITLB and I-cache request in the cycle after the redirect, when the CSR file
// already holds the new privilege and satp; other redirects request in their own cycle.
// Training: one bp_update a cycle is held until its branch retires (wh_fetch_train); commit_i
// frees FTQ entries older than the youngest retiring instruction's.
module wh_fetch
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_fetch_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_i,
    input wh_pkg::xlen_t         boot_addr_i,        // reset PC
          wh_fetch_if.fetch      fetch_o,            // to decode
          wh_icache_if.fetch     icache_o,           // block requests
          wh_tlb_if.req          itlb_o,             // block address translation
          wh_redirect_if.fetch   br_redirect_i,      // branch mispredict (execute)
          wh_redirect_if.fetch   dec_redirect_i,     // decode correction
          wh_redirect_if.fetch   commit_redirect_i,  // trap, xRET, serialise (highest priority)
          wh_bp_update_if.fetch  bp_update_i,        // predictor training
          wh_commit_if.sink      commit_i,           // frees FTQ entries
          wh_mop_lookup_if.fetch mop_o,              // MOP pointer table lookup (F1, F2)
          wh_perf_if.source      perf_o              // fetch bubbles, FTQ full, mispredict kinds
);

  redirect_t                      redirect;
  logic                           redirect_inv;
  logic                           self_valid;
  xlen_t                          self_pc;
  ftq_idx_t                       self_idx;

  // FTQ connections
  logic                           alloc_req;
  logic                           s0_direct;
  xlen_t                          s0_direct_pc;
  xlen_t                          p1_seq_pc;
  logic                           p1_seq_ok;
  ftq_start_t                     alloc_rec;
  logic                           alloc;
  ftq_idx_t                       alloc_idx;
  logic                           pred_we;
  ftq_idx_t                       pred_idx;
  ftq_pred_t                      pred;
  logic                           dec_we;
  ftq_idx_t                       dec_idx;
  ftq_decode_t                    dec;
  logic                           if_valid;
  logic                           if_bypass;
  logic                           if_guess;
  ftq_idx_t                       if_idx;
  xlen_t                          if_pc;
  logic                           if_adv;
  ftq_start_t                     ra_start;
  ftq_pred_t                      ra_pred;
  ftq_start_t                     rr_start;
  ftq_pred_t                      rr_pred;
  ftq_decode_t                    rr_dec;
  ftq_start_t                     ru_start;
  ftq_pred_t                      ru_pred;
  ftq_decode_t                    ru_dec;
  ftq_ptr_t                       ru_ptr;
  ftq_ptr_t                       ftq_head;
  ftq_ptr_t                       ftq_head_next;
  ftq_ptr_t                       ftq_bp;
  ftq_ptr_t                       redir_ptr;
  logic                           ftq_full;

  // Training writes
  logic                           trn_btb_we;
  btb_set_t                       trn_btb_set;
  btb_way_t                       trn_btb_way;
  btb_entry_t                     trn_btb_entry;
  logic                           trn_bht_we;
  logic        [ BhtRowWidth-1:0] trn_bht_row;
  slot_t                          trn_bht_slot;
  logic                           trn_bht_taken;
  logic                           upd_pred_here;
  logic                           last_valid;
  ftq_idx_t                       last_idx;
  ord_t                           last_ord;

  // Block queue head
  logic                           bq_valid;
  logic        [           127:0] bq_data;
  logic                           bq_fault;
  exc_cause_e                     bq_cause;
  ftq_idx_t                       bq_idx;
  logic                           bq_mop_hit;
  mop_ptr_t    [FetchParcels-1:0] bq_mop_ptrs;
  logic                           bq_pop;
  logic                           bubble;

  // ---------------------------------------------------------------------------------------
  // Redirect priority
  // ---------------------------------------------------------------------------------------
  function automatic redirect_t to_redirect(xlen_t pc, ftq_idx_t idx, logic taken, br_kind_e kind,
                                            logic keep_ibuf);
    redirect_t r;
    r.valid     = 1'b1;
    r.pc        = pc;
    r.ftq_idx   = idx;
    r.taken     = taken;
    r.kind      = kind;
    r.keep_ibuf = keep_ibuf;
    return r;
  endfunction

  always_comb begin
    redirect     = '0;
    redirect_inv = 1'b0;
    if (commit_redirect_i.valid) begin
      redirect = to_redirect(
        commit_redirect_i.pc,
        commit_redirect_i.ftq_idx,
        commit_redirect_i.taken,
        commit_redirect_i.kind,
        1'b0
      );
    end else if (br_redirect_i.valid) begin
      redirect = to_redirect(br_redirect_i.pc, br_redirect_i.ftq_idx, br_redirect_i.taken,
                             br_redirect_i.kind, 1'b0);
    end else if (dec_redirect_i.valid) begin
      redirect = to_redirect(dec_redirect_i.pc, dec_redirect_i.ftq_idx, dec_redirect_i.taken,
                             dec_redirect_i.kind, 1'b0);
      // A taken prediction on a non-branch: the predicting BTB way is wrong.
      redirect_inv = (dec_redirect_i.kind == BR_NONE);
    end else if (self_valid) begin
      redirect     = to_redirect(self_pc, self_idx, 1'b0, BR_NONE, 1'b1);
      redirect_inv = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Units
  // ---------------------------------------------------------------------------------------
  wh_fetch_bpu u_bpu (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .boot_addr_i    (boot_addr_i),
      .redirect_i     (redirect),
      .redirect_inv_i (redirect_inv),
      .rr_start_i     (rr_start),
      .rr_pred_i      (rr_pred),
      .rr_dec_i       (rr_dec),
      .alloc_req_o    (alloc_req),
      .s0_direct_o    (s0_direct),
      .s0_direct_pc_o (s0_direct_pc),
      .p1_seq_pc_o    (p1_seq_pc),
      .p1_seq_ok_o    (p1_seq_ok),
      .alloc_rec_o    (alloc_rec),
      .alloc_i        (alloc),
      .alloc_idx_i    (alloc_idx),
      .pred_we_o      (pred_we),
      .pred_idx_o     (pred_idx),
      .pred_o         (pred),
      .trn_btb_we_i   (trn_btb_we),
      .trn_btb_set_i  (trn_btb_set),
      .trn_btb_way_i  (trn_btb_way),
      .trn_btb_entry_i(trn_btb_entry),
      .trn_bht_we_i   (trn_bht_we),
      .trn_bht_row_i  (trn_bht_row),
      .trn_bht_slot_i (trn_bht_slot),
      .trn_bht_taken_i(trn_bht_taken)
  );

  wh_fetch_ftq u_ftq (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .alloc_req_i    (alloc_req),
      .bypass_ok_i    (s0_direct),
      .alloc_rec_i    (alloc_rec),
      .alloc_o        (alloc),
      .alloc_idx_o    (alloc_idx),
      .pred_we_i      (pred_we),
      .pred_idx_i     (pred_idx),
      .pred_i         (pred),
      .dec_we_i       (dec_we),
      .dec_idx_i      (dec_idx),
      .dec_i          (dec),
      .redirect_i     (redirect.valid),
      .redirect_idx_i (redirect.ftq_idx),
      .redirect_head_i(commit_redirect_i.valid && !commit_i.head_valid),
      .commit_valid_i (commit_i.valid),
      .commit_idx_i   (commit_i.ftq_idx),
      .last_valid_i   (last_valid),
      .last_idx_i     (last_idx),
      .last_ord_i     (last_ord),
      .if_valid_o     (if_valid),
      .if_bypass_o    (if_bypass),
      .if_guess_o     (if_guess),
      .if_idx_o       (if_idx),
      .if_pc_o        (if_pc),
      .if_adv_i       (if_adv),
      .ra_idx_i       (bq_idx),
      .ra_start_o     (ra_start),
      .ra_pred_o      (ra_pred),
      .rr_idx_i       (redirect.ftq_idx),
      .rr_start_o     (rr_start),
      .rr_pred_o      (rr_pred),
      .rr_dec_o       (rr_dec),
      .ru_idx_i       (bp_update_i.ftq_idx),
      .ru_start_o     (ru_start),
      .ru_pred_o      (ru_pred),
      .ru_dec_o       (ru_dec),
      .ru_ptr_o       (ru_ptr),
      .head_o         (ftq_head),
      .head_next_o    (ftq_head_next),
      .bp_o           (ftq_bp),
      .redir_ptr_o    (redir_ptr),
      .full_o         (ftq_full)
  );

  wh_fetch_train u_train (
      .clk_i           (clk_i),
      .rst_i           (rst_i),
      .upd_valid_i     (bp_update_i.valid),
      .upd_pc_i        (bp_update_i.pc),
      .upd_kind_i      (bp_update_i.kind),
      .upd_taken_i     (bp_update_i.taken),
      .upd_target_i    (bp_update_i.target),
      .upd_mispredict_i(bp_update_i.mispredict),
      .upd_ptr_i       (ru_ptr),
      .ru_start_i      (ru_start),
      .ru_pred_i       (ru_pred),
      .ru_dec_i        (ru_dec),
      .upd_pred_here_o (upd_pred_here),
      .head_i          (ftq_head),
      .head_next_i     (ftq_head_next),
      .bp_i            (ftq_bp),
      .redirect_i      (redirect.valid),
      .redir_ptr_i     (redir_ptr),
      .commit_flush_i  (commit_redirect_i.valid),
      .commit_valid_i  (commit_i.valid),
      .commit_idx_i    (commit_i.ftq_idx),
      .btb_we_o        (trn_btb_we),
      .btb_set_o       (trn_btb_set),
      .btb_way_o       (trn_btb_way),
      .btb_entry_o     (trn_btb_entry),
      .bht_we_o        (trn_bht_we),
      .bht_row_o       (trn_bht_row),
      .bht_slot_o      (trn_bht_slot),
      .bht_taken_o     (trn_bht_taken),
      .last_valid_o    (last_valid),
      .last_idx_o      (last_idx),
      .last_ord_o      (last_ord)
  );

  wh_fetch_ifu u_ifu (
      .clk_i        (clk_i),
      .rst_i        (rst_i),
      .redirect_i   (redirect.valid),
      .req_hold_i   (commit_redirect_i.valid),
      .if_valid_i   (if_valid),
      .if_bypass_i  (if_bypass),
      .if_guess_i   (if_guess),
      .seq_pc_i     (p1_seq_pc),
      .guess_ok_i   (p1_seq_ok),
      .if_idx_i     (if_idx),
      .if_pc_i      (if_pc),
      .s0_pc_i      (s0_direct_pc),
      .if_adv_o     (if_adv),
      .itlb_o       (itlb_o),
      .icache_o     (icache_o),
      .mop_o        (mop_o),
      .bq_valid_o   (bq_valid),
      .bq_data_o    (bq_data),
      .bq_fault_o   (bq_fault),
      .bq_cause_o   (bq_cause),
      .bq_idx_o     (bq_idx),
      .bq_mop_hit_o (bq_mop_hit),
      .bq_mop_ptrs_o(bq_mop_ptrs),
      .bq_pop_i     (bq_pop)
  );

  wh_fetch_align u_align (
      .clk_i        (clk_i),
      .rst_i        (rst_i),
      .redirect_i   (redirect),
      .bq_valid_i   (bq_valid),
      .bq_data_i    (bq_data),
      .bq_fault_i   (bq_fault),
      .bq_cause_i   (bq_cause),
      .bq_idx_i     (bq_idx),
      .bq_mop_hit_i (bq_mop_hit),
      .bq_mop_ptrs_i(bq_mop_ptrs),
      .bq_pop_o     (bq_pop),
      .ra_start_i   (ra_start),
      .ra_pred_i    (ra_pred),
      .dec_we_o     (dec_we),
      .dec_idx_o    (dec_idx),
      .dec_o        (dec),
      .self_valid_o (self_valid),
      .self_pc_o    (self_pc),
      .self_idx_o   (self_idx),
      .fetch_o      (fetch_o),
      .bubble_o     (bubble)
  );

  // ---------------------------------------------------------------------------------------
  // Performance events
  // ---------------------------------------------------------------------------------------
  // Mispredicts of the branch unit by kind. Its predictor update in the redirect cycle is the
  // mispredicted branch itself, which says whether fetch predicted it taken at its slot: a
  // conditional branch predicted taken and taken was wrong in its target only.
  logic misp;
  logic misp_upd;
  logic misp_return;
  logic misp_dir;

  assign misp = br_redirect_i.valid && !commit_redirect_i.valid;
  assign misp_upd = bp_update_i.valid && bp_update_i.mispredict &&
                    (bp_update_i.ftq_idx == br_redirect_i.ftq_idx);
  assign misp_return = (br_redirect_i.kind == BR_RET) || (br_redirect_i.kind == BR_CORET);
  assign misp_dir = (br_redirect_i.kind == BR_COND) &&
                    !(br_redirect_i.taken && misp_upd && upd_pred_here);

  always_comb begin
    perf_o.inc                    = '0;
    perf_o.inc[EV_FETCH_BUBBLE]   = 3'(bubble);
    perf_o.inc[EV_FTQ_FULL]       = 3'(ftq_full);
    perf_o.inc[EV_BR_MISP_DIR]    = 3'(misp && misp_dir);
    perf_o.inc[EV_BR_MISP_RETURN] = 3'(misp && misp_return);
    perf_o.inc[EV_BR_MISP_TARGET] = 3'(misp && !misp_dir && !misp_return);
  end

  logic unused_fetch;
  assign unused_fetch = ^{commit_i.rd_valid, commit_i.rd, commit_i.rd_preg,
                          commit_i.old_preg, commit_i.has_ckpt, commit_i.ckpt, commit_i.is_load,
                          commit_i.is_store, commit_i.head_id};

endmodule
