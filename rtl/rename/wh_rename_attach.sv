// Macro-op pairs across rename groups. In cycle C, RN2 takes the last slots of its group and
// RN1 passes the next group on; a head of the run whose MOP pointer reaches past its group is
// dispatched with tail_pending (its own register as the pair's tag) when its tail, in RN1's
// group, is marked, needs the issue queue, is neither a head nor the target of a head of its
// own group, reads the head's result (so nothing between them redefines the head's
// register) and no checkpointed branch lies between them. In C+1 that group is in RN2: when
// the run taken includes the tail, the tail is written into the head's entry (attach_* at
// the head's dispatch slot of C) instead of an entry of its own, its other source becomes
// source 2 of the entry, and its destination's wake tag is the head's register (the tag the
// entry broadcasts). Otherwise the head issues as a single op and the tail is renamed
// alone. A kill or flush_all in C or C+1 drops the pending head. Latency: one cycle of state.
module wh_rename_attach
  import wh_pkg::*;
  import wh_cfg_pkg::*;
#(
    localparam int unsigned SlotWidth = (DecodeWidth > 1) ? $clog2(DecodeWidth) : 1,
    localparam int unsigned CntWidth  = $clog2(DecodeWidth + 1)
) (
    input  logic                                            clk_i,
    input  logic                                            rst_i,
    // RN2 run of cycle C (the heads)
    input  logic      [DecodeWidth-1:0]                     cand_i,
    input  uop_t      [DecodeWidth-1:0]                     uop_i,
    input  logic      [DecodeWidth-1:0]                     need_iq_i,
    input  logic      [DecodeWidth-1:0]                     alloc_rd_i,
    input  logic      [DecodeWidth-1:0]                     need_ckpt_i,
    input  logic      [DecodeWidth-1:0]                     pair_head_i,
    input  logic      [DecodeWidth-1:0]                     pair_tail_i,
    input  logic      [   CntWidth-1:0]                     n_take_i,
    input  logic                                            group_done_i,
    input  logic                                            rn2_load_i,
    input  logic                                            fire_i,
    input  preg_t     [DecodeWidth-1:0]                     rd_preg_i,
    input  logic                                            drop_i,
    // RN1 group of cycle C (the tails)
    input  logic      [DecodeWidth-1:0]                     rn1_valid_i,
    input  uop_t      [DecodeWidth-1:0]                     rn1_uop_i,
    input  logic      [DecodeWidth-1:0]                     rn1_need_iq_i,
    input  logic      [DecodeWidth-1:0]                     rn1_need_ckpt_i,
    input  logic      [DecodeWidth-1:0][1:0]                rn1_src_iq_i,
    input  logic      [DecodeWidth-1:0][1:0]                rn1_src_prev_i,
    input  logic      [DecodeWidth-1:0][1:0][SlotWidth-1:0] rn1_src_idx_i,
    // Head side, cycle C
    output logic      [DecodeWidth-1:0]                     tail_pending_o,
    // Tail side, cycle C+1
    output logic      [DecodeWidth-1:0]                     tail_here_o,
    output preg_t     [DecodeWidth-1:0]                     tail_tag_o,
    output logic      [DecodeWidth-1:0][1:0]                tail_from_head_o,
    output logic      [DecodeWidth-1:0]                     attach_o,
    // Attach writes, cycle C+1
    input  exec_uop_t [DecodeWidth-1:0]                     eu_i,
    input  logic      [DecodeWidth-1:0][1:0]                src_valid_i,
    input  preg_t     [DecodeWidth-1:0][1:0]                src_tag_i,
    input  logic      [DecodeWidth-1:0][1:0]                src_ready_i,
    output logic      [DecodeWidth-1:0]                     attach_valid_o,
    output exec_uop_t [DecodeWidth-1:0]                     attach_tail_o,
    output logic      [DecodeWidth-1:0]                     attach_src_valid_o,
    output preg_t     [DecodeWidth-1:0]                     attach_src_tag_o,
    output logic      [DecodeWidth-1:0]                     attach_src_ready_o
);

  // ------------------------------------------------------------------------------------
  // Cycle C: heads whose tail is in RN1's group
  // ------------------------------------------------------------------------------------
  logic [DecodeWidth-1:0]                pend;
  logic [DecodeWidth-1:0][SlotWidth-1:0] pend_tail;
  logic [DecodeWidth-1:0][          1:0] pend_fh;

  always_comb begin
    for (int h = 0; h < DecodeWidth; h++) begin
      int unsigned       t;
      int unsigned       tn;
      logic              ok;
      logic        [1:0] fh;
      t = h + int'(uop_i[h].mop_offset);
      tn = 0;
      ok           = cand_i[h] && uop_i[h].mop_head && need_iq_i[h] && alloc_rd_i[h] &&
                     !pair_head_i[h] && !pair_tail_i[h] && group_done_i && rn2_load_i &&
                     (t >= int'(n_take_i));
      if (ok) begin
        tn = t - int'(n_take_i);
      end
      if (tn >= DecodeWidth) begin
        ok = 1'b0;
        tn = 0;
      end
      // Checkpointed branches between: the rest of the run, then RN1's slots before the tail.
      for (int m = 0; m < DecodeWidth; m++) begin
        if ((m > h) && cand_i[m] && need_ckpt_i[m]) begin
          ok = 1'b0;
        end
        if ((m < int'(tn)) && rn1_need_ckpt_i[m]) begin
          ok = 1'b0;
        end
      end
      // A head of RN1's group that points at the same slot pairs with it there instead.
      for (int m = 0; m < DecodeWidth; m++) begin
        if ((m < int'(tn)) && rn1_valid_i[m] && rn1_uop_i[m].mop_head &&
            ((m + int'(rn1_uop_i[m].mop_offset)) == int'(tn))) begin
          ok = 1'b0;
        end
      end
      for (int s = 0; s < 2; s++) begin
        fh[s] = rn1_src_iq_i[tn][s] && rn1_src_prev_i[tn][s] && (int'(rn1_src_idx_i[tn][s]) == h);
      end
      ok = ok && rn1_valid_i[tn] && rn1_uop_i[tn].mop_tail && !rn1_uop_i[tn].mop_head &&
           rn1_need_iq_i[tn] && (fh != 2'b00);
      pend[h] = ok;
      pend_tail[h] = SlotWidth'(tn);
      pend_fh[h] = fh;
    end
  end

  assign tail_pending_o = pend;

  // ------------------------------------------------------------------------------------
  // State for C+1, per head slot of C (each tail is marked for one head)
  // ------------------------------------------------------------------------------------
  logic  [DecodeWidth-1:0]                pend_q;
  logic  [DecodeWidth-1:0][SlotWidth-1:0] pend_tail_q;
  logic  [DecodeWidth-1:0][          1:0] pend_fh_q;
  preg_t [DecodeWidth-1:0]                pend_tag_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      pend_q <= '0;
    end else begin
      pend_q <= pend & {DecodeWidth{fire_i && !drop_i}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire_i) begin
      pend_tail_q <= pend_tail;
      pend_fh_q   <= pend_fh;
      pend_tag_q  <= rd_preg_i;
    end
  end

  // ------------------------------------------------------------------------------------
  // Cycle C+1: the tails, when the run takes them
  // ------------------------------------------------------------------------------------
  logic [DecodeWidth-1:0] attach_now;
  logic [DecodeWidth-1:0] other_sel;  // the source of the tail not read from the head
  logic [DecodeWidth-1:0] other_valid;

  always_comb begin
    for (int j = 0; j < DecodeWidth; j++) begin
      tail_here_o[j]      = 1'b0;
      tail_tag_o[j]       = '0;
      tail_from_head_o[j] = '0;
      for (int w = 0; w < DecodeWidth; w++) begin
        if (pend_q[w] && (pend_tail_q[w] == SlotWidth'(j))) begin
          tail_here_o[j]      = 1'b1;
          tail_tag_o[j]       = pend_tag_q[w];
          tail_from_head_o[j] = pend_fh_q[w];
        end
      end
    end
  end

  always_comb begin
    for (int w = 0; w < DecodeWidth; w++) begin
      attach_now[w] = pend_q[w] && fire_i && !drop_i && cand_i[pend_tail_q[w]];
      other_sel[w] = pend_fh_q[w][0];
      other_valid[w] = !(pend_fh_q[w][0] && pend_fh_q[w][1]) &&
                       src_valid_i[pend_tail_q[w]][other_sel[w]];
      attach_valid_o[w] = attach_now[w];
      attach_tail_o[w] = eu_i[pend_tail_q[w]];
      attach_src_valid_o[w] = other_valid[w];
      attach_src_tag_o[w] = other_valid[w] ? src_tag_i[pend_tail_q[w]][other_sel[w]] : '0;
      attach_src_ready_o[w] = !other_valid[w] || src_ready_i[pend_tail_q[w]][other_sel[w]];
    end
  end

  always_comb begin
    for (int j = 0; j < DecodeWidth; j++) begin
      attach_o[j] = 1'b0;
      for (int w = 0; w < DecodeWidth; w++) begin
        if (attach_now[w] && (pend_tail_q[w] == SlotWidth'(j))) begin
          attach_o[j] = 1'b1;
        end
      end
    end
  end

endmodule
