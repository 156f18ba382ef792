// Branch prediction pipeline: next-PC select (P0) and block prediction (P1) from the BTB,
// gshare counters and return stack; speculative history and stack updates; repair on a
// redirect; training from resolved branches.
// Latency: one block per cycle. The P0 PC reads the BTB and counters; in the next cycle P1
// finds the first taken slot and its target, writes the FTQ prediction and feeds the next P0
// PC in the same cycle. A redirect replaces the P0 PC and discards P1. When the FTQ is full
// the P0 PC waits in a pending register (the P1 prediction is still recorded). The P1 block's
// fall-through PC is offered to fetch from the P1 register, with a late flag that it is the P0
// PC (no taken prediction).
// Training: one update a cycle, written into the BTB and counters at the end of the cycle.
module wh_fetch_bpu
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_fetch_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_i,
    input  xlen_t       boot_addr_i,
    // Redirect and the FTQ entry it names
    input  redirect_t   redirect_i,
    input  logic        redirect_inv_i,    // the entry's taken prediction was wrong: drop its way
    input  ftq_start_t  rr_start_i,
    input  ftq_pred_t   rr_pred_i,
    input  ftq_decode_t rr_dec_i,
    // FTQ allocation (P0) and prediction record (P1)
    output logic        alloc_req_o,
    output logic        s0_direct_o,       // the P0 PC comes from a register, not from P1
    output xlen_t       s0_direct_pc_o,    // that PC (valid with s0_direct_o)
    output xlen_t       p1_seq_pc_o,       // fall-through block of the P1 block (a register + 16)
    output logic        p1_seq_ok_o,       // late: P1 predicts no taken branch, so P0 = that PC
    output ftq_start_t  alloc_rec_o,
    input  logic        alloc_i,
    input  ftq_idx_t    alloc_idx_i,
    output logic        pred_we_o,
    output ftq_idx_t    pred_idx_o,
    output ftq_pred_t   pred_o,
    // Training from the branch unit and the FTQ entry it names
    input  logic        upd_valid_i,
    input  xlen_t       upd_pc_i,
    input  br_kind_e    upd_kind_i,
    input  logic        upd_taken_i,
    input  xlen_t       upd_target_i,
    input  logic        upd_mispredict_i,
    input  ftq_start_t  ru_start_i,
    input  ftq_pred_t   ru_pred_i,
    input  ftq_decode_t ru_dec_i
);

  localparam slot_t LastSlot = slot_t'(FetchParcels - 1);

  // P1 and pending state
  logic                            p1_valid_q;
  xlen_t                           p1_pc_q;
  ftq_idx_t                        p1_idx_q;
  logic                            pend_valid_q;
  xlen_t                           pend_pc_q;
  ghist_t                          ghist_q;
  ghist_t                          ghist_d;
  logic       [   BtbWayWidth-1:0] rr_q;  // BTB allocation pointer

  // Tables
  logic       [       BtbWays-1:0] btb_match;
  btb_entry_t [       BtbWays-1:0] btb_entry;
  bht_ctr_t   [  FetchParcels-1:0] bht_ctr;
  logic                            bht_ready;
  xlen_t                           ras_top;
  logic                            ras_top_valid;
  ras_ptr_t                        ras_tos_next;
  ras_ptr_t                        ras_alloc_next;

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
  assign p1_target = ((p1_kind == BR_RET) && ras_top_valid) ? ras_top : sext_vaddr(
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
  assign p1_ghist   = |(hit_slots & range_mask) ? {ghist_q[GhistWidth-2:0], p1_taken} : ghist_q;

  assign pred_we_o  = p1_valid_q && !redirect_i.valid;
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
    pred_o.ctr       = bht_ctr;
    for (int w = 0; w < BtbWays; w++) begin
      pred_o.way_slot[w] = btb_entry[w].slot;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Redirect repair: history and stack from the entry, then the redirecting instruction
  // ---------------------------------------------------------------------------------------
  ghist_t rep_ghist;
  logic   rep_push;
  logic   rep_pop;
  xlen_t  rep_ret_addr;

  assign rep_ghist = (redirect_i.kind != BR_NONE) ?
                     {rr_start_i.ghist[GhistWidth-2:0], redirect_i.taken} : rr_start_i.ghist;
  assign rep_push = redirect_i.taken && (redirect_i.kind == BR_CALL) && rr_dec_i.call_valid;
  assign rep_pop = redirect_i.taken && (redirect_i.kind == BR_RET);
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

  assign alloc_req_o           = s0_valid;
  assign s0_direct_o           = redirect_i.valid || !p1_valid_q;
  // A separate select for the I-cache bypass, so no path runs from the P1 prediction into
  // the ITLB and the I-cache request.
  assign s0_direct_pc_o        = redirect_i.valid ? redirect_i.pc : pend_pc_q;
  // The fall-through block of P1, from the P1 register alone: fetch may request it in this
  // cycle before the prediction is known and keep the response only if p1_seq_ok_o.
  assign p1_seq_pc_o           = p1_base + xlen_t'(FetchBlockBytes);
  assign p1_seq_ok_o           = !p1_taken;
  assign alloc_rec_o.pc        = s0_pc;
  assign alloc_rec_o.ghist     = ghist_d;
  assign alloc_rec_o.ras_tos   = ras_tos_next;
  assign alloc_rec_o.ras_alloc = ras_alloc_next;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      p1_valid_q   <= 1'b0;
      pend_valid_q <= 1'b1;
      ghist_q      <= '0;
    end else begin
      p1_valid_q   <= alloc_i;
      pend_valid_q <= s0_valid && !alloc_i;
      ghist_q      <= ghist_d;
    end
  end

  // The reset PC enters through the pending register.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      pend_pc_q <= boot_addr_i;
    end else if (s0_valid && !alloc_i) begin
      pend_pc_q <= s0_pc;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      p1_pc_q  <= s0_pc;
      p1_idx_q <= alloc_idx_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Training
  // ---------------------------------------------------------------------------------------
  slot_t                    upd_parcel;
  slot_t                    upd_slot;
  logic                     upd_same_block;
  logic       [BtbWays-1:0] upd_same;
  btb_way_t                 upd_same_way;
  btb_way_t                 upd_victim;
  logic                     btb_we;
  btb_entry_t               btb_wentry;
  logic                     bht_we;
  bht_ctr_t                 upd_ctr;
  bht_ctr_t                 new_ctr;

  // The branch is recorded at its end slot: its start parcel plus one for a 32-bit
  // instruction, or slot 0 when it started in the previous block.
  assign upd_parcel     = upd_pc_i[BlockOffWidth-1:1];
  assign upd_same_block = (upd_pc_i[XLEN-1:BlockOffWidth] == ru_start_i.pc[XLEN-1:BlockOffWidth]);
  assign upd_slot       = upd_same_block ? upd_parcel + slot_t'(ru_dec_i.start32[upd_parcel]) : '0;

  for (genvar w = 0; w < BtbWays; w++) begin : gen_upd_match
    assign upd_same[w] = ru_pred_i.way_match[w] && (ru_pred_i.way_slot[w] == upd_slot);
  end

  always_comb begin
    upd_same_way = '0;
    for (int w = BtbWays - 1; w >= 0; w--) begin
      if (upd_same[w]) begin
        upd_same_way = btb_way_t'(w);
      end
    end
  end

  // Victim: the first way from the allocation pointer on that holds no branch of this block.
  always_comb begin
    upd_victim = rr_q;
    for (int k = BtbWays - 1; k >= 0; k--) begin
      if (!ru_pred_i.way_match[rr_q+btb_way_t'(k)]) begin
        upd_victim = rr_q + btb_way_t'(k);
      end
    end
  end

  assign btb_we = upd_valid_i && upd_taken_i && (!(|upd_same) || upd_mispredict_i);
  assign btb_wentry.tag    = ru_start_i.pc[VaddrBits-1-:BtbTagWidth];
  assign btb_wentry.kind   = upd_kind_i;
  assign btb_wentry.slot   = upd_slot;
  assign btb_wentry.target = upd_target_i[VaddrBits-1:1];

  assign upd_ctr = ru_pred_i.ctr[upd_slot];
  always_comb begin
    new_ctr = upd_ctr;
    if (upd_taken_i && (upd_ctr != 2'b11)) begin
      new_ctr = upd_ctr + 1'b1;
    end else if (!upd_taken_i && (upd_ctr != 2'b00)) begin
      new_ctr = upd_ctr - 1'b1;
    end
  end
  assign bht_we = upd_valid_i && (upd_kind_i == BR_COND);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rr_q <= '0;
    end else if (btb_we && !(|upd_same)) begin
      rr_q <= rr_q + 1'b1;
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
      .wr_en_i   (btb_we),
      .wr_set_i  (ru_start_i.pc[BlockOffWidth+:BtbSetWidth]),
      .wr_way_i  ((|upd_same) ? upd_same_way : upd_victim),
      .wr_entry_i(btb_wentry),
      .inv_en_i  (redirect_i.valid && redirect_inv_i && rr_pred_i.taken),
      .inv_set_i (rr_start_i.pc[BlockOffWidth+:BtbSetWidth]),
      .inv_way_i (rr_pred_i.way)
  );

  wh_fetch_bht u_bht (
      .clk_i    (clk_i),
      .rst_i    (rst_i),
      .rd_en_i  (alloc_i),
      .rd_row_i (s0_pc[BlockOffWidth+:BhtRowWidth] ^ ghist_d),
      .ctr_o    (bht_ctr),
      .ready_o  (bht_ready),
      .wr_en_i  (bht_we),
      .wr_row_i (ru_start_i.pc[BlockOffWidth+:BhtRowWidth] ^ ru_start_i.ghist),
      .wr_slot_i(upd_slot),
      .wr_ctr_i (new_ctr)
  );

  wh_fetch_ras u_ras (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .push_i        (p1_valid_q && p1_taken && (p1_kind == BR_CALL)),
      .pop_i         (p1_valid_q && p1_taken && (p1_kind == BR_RET)),
      .push_addr_i   (p1_base + xlen_t'({p1_slot, 1'b0}) + xlen_t'(2)),
      .repair_i      (redirect_i.valid),
      .repair_tos_i  (rr_start_i.ras_tos),
      .repair_alloc_i(rr_start_i.ras_alloc),
      .repair_push_i (rep_push),
      .repair_pop_i  (rep_pop),
      .repair_addr_i (rep_ret_addr),
      .top_o         (ras_top),
      .top_valid_o   (ras_top_valid),
      .tos_next_o    (ras_tos_next),
      .alloc_next_o  (ras_alloc_next)
  );

  logic unused_bpu;
  assign unused_bpu = ^{
    p1_pc_q[0],
    redirect_i.ftq_idx,
    redirect_i.keep_ibuf,
    upd_pc_i[0],
    upd_target_i[0],
    upd_target_i[XLEN-1:VaddrBits],
    ru_pred_i.taken,
    ru_pred_i.end_slot,
    ru_pred_i.kind,
    ru_pred_i.way,
    ru_pred_i.target,
    ru_pred_i.hit_slots,
    ru_start_i.ras_tos,
    ru_start_i.ras_alloc,
    ru_dec_i.call_valid,
    ru_dec_i.call_end,
    rr_pred_i.end_slot,
    rr_pred_i.kind,
    rr_pred_i.target,
    rr_pred_i.hit_slots,
    rr_pred_i.way_match,
    rr_pred_i.way_slot,
    rr_pred_i.ctr,
    rr_dec_i.start32
  };

endmodule
