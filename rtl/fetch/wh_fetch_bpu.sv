// Branch prediction pipeline: next-PC select (P0) and block prediction (P1) from the BTB,
// gshare counters and return stack; speculative history and stack updates; repair on a
// redirect; training from resolved branches.
// Latency: one block per cycle. The P0 PC reads the BTB and counters; in the next cycle P1
// finds the first taken slot and its target, writes the FTQ prediction and feeds the next P0
// PC in the same cycle. A redirect replaces the P0 PC and discards P1. When the FTQ is full
// the P0 PC waits in a pending register (the P1 prediction is still recorded). The P1 block's
// fall-through PC is offered to fetch from the P1 register, with a late flag that it is the P0
// PC (no taken prediction).
// Training: one write a cycle from wh_fetch_train (branches that retired), into the BTB at the
// end of the cycle and into the counters by read-modify-write.
module wh_fetch_bpu
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_fetch_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    input xlen_t boot_addr_i,
    input logic flush_i,  // commit redirect: nothing predicted, its registered copy follows
    // Redirect and the FTQ entry it names
    input redirect_t redirect_i,
    input logic redirect_inv_i,  // the entry's taken prediction was wrong: drop its way
    input ftq_start_t rr_start_i,
    input ftq_pred_t rr_pred_i,
    input ftq_decode_t rr_dec_i,
    // FTQ allocation (P0) and prediction record (P1)
    output logic alloc_req_o,  // a P0 PC besides a redirect's (P1 or pending)
    output logic s0_direct_o,  // without a redirect, the P0 PC is the pending register
    output xlen_t s0_direct_pc_o,  // the pending PC
    output xlen_t p1_seq_pc_o,  // fall-through block of the P1 block (a register + 16)
    output logic p1_seq_ok_o,  // late: P1 predicts no taken branch, so P0 = that PC
    output ftq_start_t alloc_rec_o,
    input logic alloc_i,
    input ftq_idx_t alloc_idx_i,
    output logic pred_we_o,
    output ftq_idx_t pred_idx_o,
    output ftq_pred_t pred_o,
    // Training writes of retired branches (wh_fetch_train)
    input logic trn_btb_we_i,
    input btb_set_t trn_btb_set_i,
    input btb_way_t trn_btb_way_i,
    input btb_entry_t trn_btb_entry_i,
    input logic trn_bht_we_i,
    input logic [BhtRowWidth-1:0] trn_bht_row_i,
    input slot_t trn_bht_slot_i,
    input logic trn_bht_taken_i
);

  localparam slot_t LastSlot = slot_t'(FetchParcels - 1);

  // run_hash places the taken run above row bit 0.
  if (BhtRowWidth <= RunWidth) begin : gen_run_check
    $error("wh_fetch_bpu: the counter row needs more bits than the taken run");
  end

  // P1 and pending state
  logic                            p1_valid_q;
  xlen_t                           p1_pc_q;
  ftq_idx_t                        p1_idx_q;
  logic                            pend_valid_q;
  xlen_t                           pend_pc_q;
  ghist_t                          ghist_q;
  ghist_t                          ghist_d;
  logic                            pend_prev_br_q;
  run_t                            run_q;
  run_t                            run_d;
  run_t                            run_prev_d;
  run_t                            pend_run_prev_q;
  logic                            prev_br_d;
  logic       [   BhtRowWidth-1:0] bht_row_d;

  // Tables
  logic       [       BtbWays-1:0] btb_match;
  btb_entry_t [       BtbWays-1:0] btb_entry;
  bht_ctr_t   [  FetchParcels-1:0] bht_ctr;
  logic                            bht_ready;
  xlen_t                           ras_top;
  logic                            ras_top_valid;
  ras_ptr_t                        ras_tos_next;
  ras_cnt_t                        ras_cnt_next;
  logic       [BtbTargetWidth-1:0] ras_top_next;
  logic       [BtbTargetWidth-1:0] ras_below_next;

  // P1 prediction
  slot_t                           p1_off;
  logic       [       BtbWays-1:0] way_hit;
  logic       [       BtbWays-1:0] way_taken;
  logic       [  FetchParcels-1:0] hit_slots;
  logic       [  FetchParcels-1:0] taken_slots;
  logic       [  FetchParcels-1:0] range_mask;
  logic                            p1_taken;
  slot_t                           p1_slot;
  btb_way_t                        p1_way;
  br_kind_e                        p1_kind;
  logic       [BtbTargetWidth-1:0] p1_btb_target;
  xlen_t                           p1_base;
  xlen_t                           p1_target;
  xlen_t                           p1_next_pc;
  slot_t                           p1_end;
  ghist_t                          p1_ghist;
  logic                            p1_has_br;
  logic       [   BhtRowWidth-1:0] p1_row;
  logic       [   BhtRowWidth-1:0] p1_run_term;  // from flops, beside the BTB read

  // P0
  logic                            s0_valid;
  xlen_t                           s0_pc;

  // ---------------------------------------------------------------------------------------
  // P1: first taken slot of the block at or after its start offset
  // ---------------------------------------------------------------------------------------
  assign p1_off = p1_pc_q[BlockOffWidth-1:1];

  for (genvar w = 0; w < BtbWays; w++) begin : gen_way_pred
    logic cond_taken;
    assign way_hit[w]   = btb_match[w] && (btb_entry[w].slot >= p1_off);
    assign cond_taken   = bht_ready && bht_ctr[btb_entry[w].slot][1];
    assign way_taken[w] = way_hit[w] && ((btb_entry[w].kind != BR_COND) || cond_taken);
  end

  always_comb begin
    hit_slots   = '0;
    taken_slots = '0;
    for (int w = 0; w < BtbWays; w++) begin
      hit_slots[btb_entry[w].slot] |= way_hit[w];
      taken_slots[btb_entry[w].slot] |= way_taken[w];
    end
  end

  // Lowest taken slot, then the lowest way that predicts it.
  always_comb begin
    p1_slot = LastSlot;
    for (int s = FetchParcels - 1; s >= 0; s--) begin
      if (taken_slots[s]) begin
        p1_slot = slot_t'(s);
      end
    end
  end

  assign p1_taken = |taken_slots;

  always_comb begin
    p1_way        = '0;
    p1_kind       = BR_NONE;
    p1_btb_target = '0;
    for (int w = BtbWays - 1; w >= 0; w--) begin
      if (way_taken[w] && (btb_entry[w].slot == p1_slot)) begin
        p1_way        = btb_way_t'(w);
        p1_kind       = btb_entry[w].kind;
        p1_btb_target = btb_entry[w].target;
      end
    end
  end

  assign p1_base = {p1_pc_q[XLEN-1:BlockOffWidth], {BlockOffWidth{1'b0}}};
  assign p1_target = (((p1_kind == BR_RET) || (p1_kind == BR_CORET)) && ras_top_valid) ?
      ras_top : sext_vaddr(
      {p1_btb_target, 1'b0}
  );
  assign p1_next_pc = p1_taken ? p1_target : p1_base + xlen_t'(FetchBlockBytes);
  assign p1_end = p1_taken ? p1_slot : LastSlot;

  always_comb begin
    for (int s = 0; s < FetchParcels; s++) begin
      range_mask[s] = (slot_t'(s) <= p1_end);
    end
  end

  // One history bit per block that holds a predicted branch in range.
  assign p1_has_br = |(hit_slots & range_mask);
  assign p1_ghist = p1_has_br ? {ghist_q[GhistWidth-2:0], p1_taken} : ghist_q;
  // Counter row of the next block (bht_row of its PC, p1_ghist and p1_has_br, written so that
  // neither p1_has_br nor the shift is on the path): the RAM address bits XOR registered
  // history and the taken-run term of the registered run; the late p1_taken reaches only
  // bit 0, a word select bit that goes to a flop.
  assign p1_run_term = run_hash(run_q);
  assign p1_row = p1_next_pc[BlockOffWidth+:BhtRowWidth] ^ p1_run_term ^
                  {ghist_q[GhistWidth-2:0], p1_taken};

  assign pred_we_o = p1_valid_q && !redirect_i.valid && !flush_i;
  assign pred_idx_o = p1_idx_q;
  always_comb begin
    pred_o           = '0;
    pred_o.taken     = p1_taken;
    pred_o.end_slot  = p1_end;
    pred_o.kind      = p1_kind;
    pred_o.way       = p1_way;
    pred_o.target    = p1_target;
    pred_o.hit_slots = hit_slots & range_mask;
    pred_o.way_match = btb_match;
    for (int w = 0; w < BtbWays; w++) begin
      pred_o.way_slot[w] = btb_entry[w].slot;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Redirect repair: history and stack from the entry, then the redirecting instruction
  // ---------------------------------------------------------------------------------------
  ghist_t                   rep_ghist;
  logic   [BhtRowWidth-1:0] rep_row;
  logic   [BhtRowWidth-1:0] rep_run_term;
  logic                     rep_push;
  logic                     rep_pop;
  xlen_t                    rep_ret_addr;

  assign rep_ghist = (redirect_i.kind != BR_NONE) ?
                     {rr_start_i.ghist[GhistWidth-2:0], redirect_i.taken} : rr_start_i.ghist;
  assign rep_run_term = run_hash(rr_start_i.run);
  assign rep_row = bht_row(
      redirect_i.pc[BlockOffWidth+:BhtRowWidth], rep_ghist, redirect_i.kind != BR_NONE
  ) ^ rep_run_term;
  assign rep_push = redirect_i.taken && ((redirect_i.kind == BR_CALL) ||
                    (redirect_i.kind == BR_CORET)) && rr_dec_i.call_valid;
  assign rep_pop = redirect_i.taken && ((redirect_i.kind == BR_RET) ||
                   (redirect_i.kind == BR_CORET));
  assign rep_ret_addr = {rr_start_i.pc[XLEN-1:BlockOffWidth], {BlockOffWidth{1'b0}}} +
                        xlen_t'({rr_dec_i.call_end, 1'b0}) + xlen_t'(2);

  // ---------------------------------------------------------------------------------------
  // P0: next-PC select
  // ---------------------------------------------------------------------------------------
  always_comb begin
    if (redirect_i.valid) begin
      ghist_d = rep_ghist;
    end else if (p1_valid_q) begin
      ghist_d = p1_ghist;
    end else begin
      ghist_d = ghist_q;
    end
  end

  always_comb begin
    if (redirect_i.valid) begin
      run_d = (redirect_i.kind != BR_NONE) ? run_next(rr_start_i.run, redirect_i.taken) :
          rr_start_i.run;
      run_prev_d = rr_start_i.run;
    end else if (p1_valid_q) begin
      run_d      = p1_has_br ? run_next(run_q, p1_taken) : run_q;
      run_prev_d = run_q;
    end else begin
      run_d      = run_q;
      run_prev_d = pend_run_prev_q;
    end
  end

  always_comb begin
    if (redirect_i.valid) begin
      prev_br_d = (redirect_i.kind != BR_NONE);
    end else if (p1_valid_q) begin
      prev_br_d = p1_has_br;
    end else begin
      prev_br_d = pend_prev_br_q;
    end
  end

  always_comb begin
    if (redirect_i.valid) begin
      bht_row_d = rep_row;
    end else if (p1_valid_q) begin
      bht_row_d = p1_row;
    end else begin
      bht_row_d = bht_row(pend_pc_q[BlockOffWidth+:BhtRowWidth], ghist_q, pend_prev_br_q) ^
          run_hash(pend_run_prev_q);
    end
  end

  assign s0_valid = redirect_i.valid || p1_valid_q || pend_valid_q;
  always_comb begin
    if (redirect_i.valid) begin
      s0_pc = redirect_i.pc;
    end else if (p1_valid_q) begin
      s0_pc = p1_next_pc;
    end else begin
      s0_pc = pend_pc_q;
    end
  end

  assign alloc_req_o           = p1_valid_q || pend_valid_q;
  assign s0_direct_o           = !p1_valid_q;
  // The pending register feeds the I-cache bypass directly, so no path runs from the P1
  // prediction into the ITLB and the I-cache request (the request side takes a redirect PC
  // first).
  assign s0_direct_pc_o        = pend_pc_q;
  // The fall-through block of P1, from the P1 register alone: fetch may request it in this
  // cycle before the prediction is known and keep the response only if p1_seq_ok_o.
  assign p1_seq_pc_o           = p1_base + xlen_t'(FetchBlockBytes);
  assign p1_seq_ok_o           = !p1_taken;
  assign alloc_rec_o.pc        = s0_pc;
  assign alloc_rec_o.ghist     = ghist_d;
  assign alloc_rec_o.prev_br   = prev_br_d;
  assign alloc_rec_o.run       = run_d;
  assign alloc_rec_o.run_prev  = run_prev_d;
  assign alloc_rec_o.ras_tos   = ras_tos_next;
  assign alloc_rec_o.ras_cnt   = ras_cnt_next;
  assign alloc_rec_o.ras_top   = ras_top_next;
  assign alloc_rec_o.ras_below = ras_below_next;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      p1_valid_q   <= 1'b0;
      pend_valid_q <= 1'b1;
      ghist_q      <= '0;
      run_q        <= '0;
    end else if (flush_i) begin
      p1_valid_q   <= 1'b0;
      pend_valid_q <= 1'b0;
    end else begin
      p1_valid_q   <= alloc_i;
      pend_valid_q <= s0_valid && !alloc_i;
      ghist_q      <= ghist_d;
      run_q        <= run_d;
    end
  end

  // The reset PC enters through the pending register, 4-byte aligned (bits 1:0 ignored).
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      pend_pc_q       <= {boot_addr_i[XLEN-1:2], 2'b00};
      pend_prev_br_q  <= 1'b0;
      pend_run_prev_q <= '0;
    end else if (s0_valid && !alloc_i) begin
      pend_pc_q       <= s0_pc;
      pend_prev_br_q  <= prev_br_d;
      pend_run_prev_q <= run_prev_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      p1_pc_q  <= s0_pc;
      p1_idx_q <= alloc_idx_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------------------
  wh_fetch_btb u_btb (
      .clk_i     (clk_i),
      .rst_i     (rst_i),
      .rd_en_i   (alloc_i),
      .rd_pc_i   (s0_pc),
      .match_o   (btb_match),
      .entry_o   (btb_entry),
      .wr_en_i   (trn_btb_we_i),
      .wr_set_i  (trn_btb_set_i),
      .wr_way_i  (trn_btb_way_i),
      .wr_entry_i(trn_btb_entry_i),
      .inv_en_i  (redirect_i.valid && redirect_inv_i && rr_pred_i.taken),
      .inv_set_i (rr_start_i.pc[BlockOffWidth+:BtbSetWidth]),
      .inv_way_i (rr_pred_i.way)
  );

  wh_fetch_bht u_bht (
      .clk_i      (clk_i),
      .rst_i      (rst_i),
      .rd_en_i    (alloc_i),
      .rd_row_i   (bht_row_d),
      .ctr_o      (bht_ctr),
      .ready_o    (bht_ready),
      .upd_en_i   (trn_bht_we_i),
      .upd_row_i  (trn_bht_row_i),
      .upd_slot_i (trn_bht_slot_i),
      .upd_taken_i(trn_bht_taken_i)
  );

  // Return stack hints of the unprivileged specification (JALR, "Return-address stack
  // prediction hints"): a call pushes, a return pops, a coroutine swap pops then pushes.
  logic  p1_push;
  logic  p1_pop;
  xlen_t p1_ret_addr;
  assign p1_ret_addr = p1_base + xlen_t'({p1_slot, 1'b0}) + xlen_t'(2);
  assign p1_push = p1_valid_q && p1_taken && ((p1_kind == BR_CALL) || (p1_kind == BR_CORET));
  assign p1_pop = p1_valid_q && p1_taken && ((p1_kind == BR_RET) || (p1_kind == BR_CORET));

  wh_fetch_ras u_ras (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .push_i        (p1_push),
      .pop_i         (p1_pop),
      .push_addr_i   (p1_ret_addr[VaddrBits-1:1]),
      .repair_i      (redirect_i.valid),
      .repair_tos_i  (rr_start_i.ras_tos),
      .repair_cnt_i  (rr_start_i.ras_cnt),
      .repair_top_i  (rr_start_i.ras_top),
      .repair_below_i(rr_start_i.ras_below),
      .repair_push_i (rep_push),
      .repair_pop_i  (rep_pop),
      .repair_addr_i (rep_ret_addr[VaddrBits-1:1]),
      .top_o         (ras_top),
      .top_valid_o   (ras_top_valid),
      .tos_next_o    (ras_tos_next),
      .cnt_next_o    (ras_cnt_next),
      .top_next_o    (ras_top_next),
      .below_next_o  (ras_below_next)
  );

  logic unused_bpu;
  assign unused_bpu = ^{
    boot_addr_i[1:0],
    p1_pc_q[0],
    p1_ret_addr[XLEN-1:VaddrBits],
    p1_ret_addr[0],
    rep_ret_addr[XLEN-1:VaddrBits],
    rep_ret_addr[0],
    redirect_i.ftq_idx,
    redirect_i.keep_ibuf,
    rr_start_i.prev_br,
    rr_start_i.run_prev,
    rr_pred_i.end_slot,
    rr_pred_i.kind,
    rr_pred_i.target,
    rr_pred_i.hit_slots,
    rr_pred_i.way_match,
    rr_pred_i.way_slot,
    rr_dec_i.start32,
    rr_dec_i.ends,
    rr_dec_i.closed
  };

endmodule
