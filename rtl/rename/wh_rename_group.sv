// Rename stage RN2 (combinational) for the run taken this cycle (slots 0..DecodeWidth-1 of the
// RN2 register, cand_i a prefix): new registers, previous mappings, source registers and wake
// tags (a source produced in the run reads its producer's new register and tag: a 4:1 mux),
// macro-op pair formation and the dependence conversion of formed pairs.
// A pair (head h, tail t = h + mop_offset) is formed when both are candidates, the tail is
// marked, both need the issue queue, no checkpointed branch lies strictly between them and
// the pair has at most IqSources distinct external sources. Its tag is the tail's register
// when the tail writes rd, else the head's; the head's own wake tag is the pair tag, so every
// later reader of the head's register waits on the pair's broadcast.
// Sources produced outside the run come in resolved (ext_*, from wh_rename_hold) with their
// ready bits, this cycle's wakeups included. No state, no latency.
module wh_rename_group
  import wh_pkg::*;
  import wh_cfg_pkg::*;
#(
    localparam int unsigned SlotWidth = (DecodeWidth > 1) ? $clog2(DecodeWidth) : 1,
    localparam int unsigned CntWidth  = $clog2(DecodeWidth + 1)
) (
    // Run to rename and RN1's classification
    input  logic  [DecodeWidth-1:0]                               cand_i,
    input  uop_t  [DecodeWidth-1:0]                               uop_i,
    input  logic  [DecodeWidth-1:0]                               need_iq_i,
    input  logic  [DecodeWidth-1:0]                               alloc_rd_i,
    input  logic  [DecodeWidth-1:0]                               need_ckpt_i,
    // Sources: produced in the run (grp, slot idx) or resolved outside it (ext)
    input  logic  [DecodeWidth-1:0][          1:0]                src_iq_i,
    input  logic  [DecodeWidth-1:0][          1:0]                src_grp_i,
    input  logic  [DecodeWidth-1:0][          1:0][SlotWidth-1:0] src_idx_i,
    input  preg_t [DecodeWidth-1:0][          1:0]                ext_preg_i,
    input  preg_t [DecodeWidth-1:0][          1:0]                ext_tag_i,
    input  logic  [DecodeWidth-1:0][          1:0]                ext_ready_i,
    input  logic  [DecodeWidth-1:0]                               old_grp_i,
    input  logic  [DecodeWidth-1:0][SlotWidth-1:0]                old_idx_i,
    input  preg_t [DecodeWidth-1:0]                               old_ext_i,
    // Free registers at the free-list head
    input  preg_t [DecodeWidth-1:0]                               free_preg_i,
    // Tails of pairs across groups (wh_rename_attach): their wake tag is the head's register
    input  logic  [DecodeWidth-1:0]                               tail_here_i,
    input  preg_t [DecodeWidth-1:0]                               tail_tag_i,
    // Registers
    output logic  [DecodeWidth-1:0][ CntWidth-1:0]                alloc_pos_o,
    output preg_t [DecodeWidth-1:0]                               rd_preg_o,
    output preg_t [DecodeWidth-1:0]                               old_preg_o,
    output preg_t [DecodeWidth-1:0]                               own_tag_o,
    output preg_t [DecodeWidth-1:0][          1:0]                rs_preg_o,
    output logic  [DecodeWidth-1:0][          1:0]                src_valid_o,
    output preg_t [DecodeWidth-1:0][          1:0]                src_tag_o,
    output logic  [DecodeWidth-1:0][          1:0]                src_ready_o,
    // Pairs
    output logic  [DecodeWidth-1:0]                               pair_head_o,
    output logic  [DecodeWidth-1:0][SlotWidth-1:0]                pair_tail_idx_o,
    output logic  [DecodeWidth-1:0]                               pair_tail_o,
    output logic  [DecodeWidth-1:0][          1:0]                from_head_o,
    output logic  [DecodeWidth-1:0][IqSources-1:0]                pair_src_valid_o,
    output preg_t [DecodeWidth-1:0][IqSources-1:0]                pair_src_tag_o,
    output logic  [DecodeWidth-1:0][IqSources-1:0]                pair_src_ready_o
);

  localparam int unsigned PairCands = 4;  // head rs1, head rs2, tail rs1, tail rs2

  areg_t [DecodeWidth-1:0][1:0] rs_areg;
  logic  [DecodeWidth-1:0]      pair_cand;
  preg_t [DecodeWidth-1:0]      pair_tag;

  for (genvar j = 0; j < DecodeWidth; j++) begin : gen_areg
    assign rs_areg[j][0] = uop_i[j].rs1;
    assign rs_areg[j][1] = uop_i[j].rs2;
  end

  always_comb begin
    logic [CntWidth-1:0] pos;
    pos = '0;
    for (int j = 0; j < DecodeWidth; j++) begin
      alloc_pos_o[j] = pos;
      rd_preg_o[j]   = free_preg_i[pos[SlotWidth-1:0]];
      if (cand_i[j] && alloc_rd_i[j]) begin
        pos = pos + 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------------------------
  // Pair formation
  // ------------------------------------------------------------------------------------
  // Distinct external sources of a candidate pair: a tail source read from the head is
  // internal; a tail source equal to a head source (same register, same producer) counts
  // once. Two sources of the run that name the same register without a producer in the run
  // read the same value.
  function automatic logic same_source(int unsigned a, int unsigned sa, int unsigned b,
                                       int unsigned sb);
    return src_iq_i[a][sa] && src_iq_i[b][sb] && (rs_areg[a][sa] == rs_areg[b][sb]) &&
           (src_grp_i[a][sa] == src_grp_i[b][sb]) &&
           (!src_grp_i[a][sa] || (src_idx_i[a][sa] == src_idx_i[b][sb]));
  endfunction

  logic [DecodeWidth-1:0][PairCands-1:0] pcand_valid;
  logic [DecodeWidth-1:0][SlotWidth-1:0] tail_idx;

  always_comb begin
    for (int h = 0; h < DecodeWidth; h++) begin
      int unsigned t;
      logic        t_in_range;
      logic        branch_between;
      int unsigned nsrc;
      t          = h + int'(uop_i[h].mop_offset);
      t_in_range = (uop_i[h].mop_offset != '0) && (t < DecodeWidth);
      if (!t_in_range) begin
        t = h;
      end
      tail_idx[h]    = SlotWidth'(t);
      branch_between = 1'b0;
      for (int m = 0; m < DecodeWidth; m++) begin
        if ((m > h) && (m < t) && need_ckpt_i[m]) begin
          branch_between = 1'b1;
        end
      end
      pcand_valid[h][0] = src_iq_i[h][0];
      pcand_valid[h][1] = src_iq_i[h][1] && !same_source(h, 1, h, 0);
      pcand_valid[h][2] = src_iq_i[t][0] &&
                          !(src_grp_i[t][0] && (int'(src_idx_i[t][0]) == h)) &&
                          !same_source(t, 0, h, 0) && !same_source(t, 0, h, 1);
      pcand_valid[h][3] = src_iq_i[t][1] &&
                          !(src_grp_i[t][1] && (int'(src_idx_i[t][1]) == h)) &&
                          !same_source(t, 1, h, 0) && !same_source(t, 1, h, 1) &&
          !same_source(t, 1, t, 0);
      nsrc = 0;
      for (int c = 0; c < PairCands; c++) begin
        nsrc += int'(pcand_valid[h][c]);
      end
      pair_cand[h] = cand_i[h] && uop_i[h].mop_head && t_in_range && cand_i[t] &&
                     uop_i[t].mop_tail && !tail_here_i[t] && need_iq_i[h] && need_iq_i[t] &&
                     !branch_between &&
                     (nsrc <= IqSources);
    end
  end

  assign pair_head_o     = pair_cand;
  assign pair_tail_idx_o = tail_idx;

  always_comb begin
    for (int t = 0; t < DecodeWidth; t++) begin
      pair_tail_o[t] = 1'b0;
      from_head_o[t] = '0;
      for (int h = 0; h < t; h++) begin
        if (pair_cand[h] && (int'(tail_idx[h]) == t)) begin
          pair_tail_o[t] = 1'b1;
          for (int s = 0; s < 2; s++) begin
            from_head_o[t][s] = src_iq_i[t][s] && src_grp_i[t][s] && (int'(src_idx_i[t][s]) == h);
          end
        end
      end
    end
  end

  for (genvar h = 0; h < DecodeWidth; h++) begin : gen_pair_tag
    assign pair_tag[h] = alloc_rd_i[tail_idx[h]] ? rd_preg_o[tail_idx[h]] : rd_preg_o[h];
    assign own_tag_o[h] = tail_here_i[h] ? tail_tag_i[h] :
                          (pair_cand[h] ? pair_tag[h] : rd_preg_o[h]);
  end

  // ------------------------------------------------------------------------------------
  // Source registers, wake tags and ready bits
  // ------------------------------------------------------------------------------------
  for (genvar j = 0; j < DecodeWidth; j++) begin : gen_src
    for (genvar s = 0; s < 2; s++) begin : gen_operand
      always_comb begin
        src_valid_o[j][s] = src_iq_i[j][s];
        if (src_grp_i[j][s]) begin
          rs_preg_o[j][s]   = rd_preg_o[src_idx_i[j][s]];
          src_tag_o[j][s]   = own_tag_o[src_idx_i[j][s]];
          src_ready_o[j][s] = 1'b0;
        end else begin
          rs_preg_o[j][s]   = ext_preg_i[j][s];
          src_tag_o[j][s]   = ext_tag_i[j][s];
          src_ready_o[j][s] = ext_ready_i[j][s];
        end
        if (!src_iq_i[j][s]) begin
          rs_preg_o[j][s]   = '0;
          src_tag_o[j][s]   = '0;
          src_ready_o[j][s] = 1'b1;
        end
      end
    end
    assign old_preg_o[j] = old_grp_i[j] ? rd_preg_o[old_idx_i[j]] : old_ext_i[j];
  end

  // External sources of each candidate pair, compacted into IqSources entries in the order
  // head rs1, head rs2, tail rs1, tail rs2.
  always_comb begin
    for (int h = 0; h < DecodeWidth; h++) begin
      int unsigned n;
      int unsigned sl;
      int unsigned so;
      n = 0;
      pair_src_valid_o[h] = '0;
      pair_src_tag_o[h] = '0;
      pair_src_ready_o[h] = '0;
      for (int c = 0; c < PairCands; c++) begin
        sl = (c < 2) ? h : int'(tail_idx[h]);
        so = c & 1;
        if (pcand_valid[h][c] && (n < IqSources)) begin
          pair_src_valid_o[h][n] = 1'b1;
          pair_src_tag_o[h][n]   = src_tag_o[sl][so];
          pair_src_ready_o[h][n] = src_ready_o[sl][so];
          n++;
        end
      end
    end
  end

endmodule
