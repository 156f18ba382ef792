// MOP heads pending across decode groups: a head whose pointer reaches past the slots of its
// group into the next group that leaves decode leaves marked mop_head (its offset counts
// instructions); this module remembers it for that one group and there finds whether its tail
// forms the pair: the pointer's slot is a valid slot, the predicted path between (both groups)
// matches the pointer's control bit, and the pairing rules hold on the instructions between.
// Latency: the pending heads and the fields of the slots of their group are registered at the
// end of the D1 cycle in which the group leaves (fire_i); claim_o and the refusals are
// combinational in the D1 cycle of the next group that leaves and are used only when it leaves.
// A kill (clear_i), a decode redirect sent with the group (redir_i) and grouping_off drop the
// pending heads; a group that leaves replaces them with its own.
// Tail checks are made from flops (the previous group's fields) and this group's decoded
// uops, in parallel with the in-group pair checks; only claim_o feeds the in-group selection.
module wh_mop_pend
  import wh_cfg_pkg::*;
  import wh_pkg::*;
#(
    parameter int unsigned Slots = DecodeWidth
) (
    input  logic                 clk_i,
    input  logic                 rst_i,
    input  logic                 clear_i,
    // Group of this cycle (D1), as fetch delivered it
    input  logic     [Slots-1:0] valid_i,
    input  logic     [Slots-1:0] keep_i,          // slots left after a decode redirect
    input  uop_t     [Slots-1:0] uop_i,
    input  mop_ptr_t [Slots-1:0] ptr_i,
    input  logic                 grouping_off_i,
    // Tails of the previous group's pending heads in this group
    output logic     [Slots-1:0] claim_o,         // slot is the tail of a pending head
    output logic     [Slots-1:0] reach_o,         // slot at or before a claimed kept tail
    // Outcome of the group
    input  logic                 fire_i,          // the group leaves D1
    input  logic     [Slots-1:0] leave_i,         // slots that leave (a prefix)
    input  logic                 redir_i,         // a decode redirect leaves with it
    input  logic     [Slots-1:0] beyond_i,        // head whose tail is past the valid slots
    output logic     [Slots-1:0] pend_o,          // heads of this group left pending
    output logic     [Slots-1:0] res_split_o,     // pending head refused: tail not here
    output logic     [Slots-1:0] res_path_o       // pending head refused: path differs
);

  // Stream index of a tail counted from slot 0 of the head's group: up to Slots-1 plus the
  // largest offset.
  localparam int unsigned EndWidth = $clog2(Slots + MopScope);
  localparam int unsigned CntWidth = $clog2(Slots + 1);

  typedef logic [EndWidth-1:0] end_t;
  typedef logic [CntWidth-1:0] cnt_t;

  if (Slots < 2) begin : gen_param_check
    $error("wh_mop_pend: Slots must be at least 2");
  end

  // Slot fields the pair checks use, of this group and (registered) of the previous one.
  typedef struct packed {
    areg_t rd;
    logic  rd_valid;
    logic  taken;     // taken control transfer on the predicted path
    logic  ckpt_br;   // conditional branch or JALR: no pair across it
    logic  brk;       // serialising or excepting: no pair across it
  } between_t;

  between_t [Slots-1:0] cur;
  logic     [Slots-1:0] tail_any;
  logic     [Slots-1:0] tail_st;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      cur[s].rd = uop_i[s].rd;
      cur[s].rd_valid = uop_i[s].rd_valid;
      cur[s].taken    = (uop_i[s].op == OP_JAL) ||
                        (uop_i[s].br_kind == BR_COND && uop_i[s].pred_taken);
      cur[s].ckpt_br = (uop_i[s].fu == FU_BRU) && (uop_i[s].op != OP_JAL);
      cur[s].brk = uop_i[s].serialize || uop_i[s].exc_valid;
      tail_any[s]     = !uop_i[s].exc_valid && ((uop_i[s].fu == FU_ALU) ||
                        (uop_i[s].fu == FU_BRU && uop_i[s].br_kind == BR_COND));
      tail_st[s] = !uop_i[s].exc_valid && (uop_i[s].fu == FU_ST) && (uop_i[s].op == OP_STORE);
    end
  end

  // Registered pending heads (indexed by their slot in the previous group) and the fields of
  // that group's slots that left (zero for the slots that did not).
  logic     [Slots-1:0]            pend_q;
  end_t     [Slots-1:0]            pend_end_q;
  areg_t    [Slots-1:0]            pend_rd_q;
  logic     [Slots-1:0]            pend_ctrl_q;
  between_t [Slots-1:0]            prev_q;
  cnt_t                            prev_cnt_q;

  // ---------------------------------------------------------------------------------------
  // Tail checks of the pending heads against this group
  // ---------------------------------------------------------------------------------------
  logic     [Slots-1:0][Slots-1:0] at;  // pending head p names slot t of this group
  logic     [Slots-1:0][Slots-1:0] pair_ok;
  logic     [Slots-1:0][Slots-1:0] path_ok;

  always_comb begin
    for (int unsigned p = 0; p < Slots; p++) begin
      end_t tpos;
      tpos = pend_end_q[p] - end_t'(prev_cnt_q);
      for (int unsigned t = 0; t < Slots; t++) begin
        logic  link1;
        logic  link2;
        logic  ext1;
        logic  ext2;
        logic  clobber;
        logic  stop;
        logic  ckpt;
        logic  one_taken;
        logic  two_taken;
        areg_t hrd;
        at[p][t]  = pend_q[p] && (tpos == end_t'(t));
        hrd       = pend_rd_q[p];
        link1     = uop_i[t].rs1_valid && (uop_i[t].rs1 == hrd);
        link2     = uop_i[t].rs2_valid && (uop_i[t].rs2 == hrd);
        ext1      = uop_i[t].rs1_valid && !link1;
        ext2      = uop_i[t].rs2_valid && !link2;
        clobber   = 1'b0;
        stop      = 1'b0;
        ckpt      = 1'b0;
        one_taken = 1'b0;
        two_taken = 1'b0;
        // Between, in program order: the previous group's slots after the head, then this
        // group's slots before the tail.
        for (int unsigned m = 0; m < 2 * Slots; m++) begin
          between_t b;
          logic     in_range;
          if (m < Slots) begin
            b        = prev_q[m];
            in_range = m > p;
          end else begin
            b        = cur[m-Slots];
            in_range = (m - Slots) < t;
          end
          if (in_range) begin
            clobber = clobber || (b.rd_valid && ((b.rd == hrd) ||
                      (ext1 && b.rd == uop_i[t].rs1) || (ext2 && b.rd == uop_i[t].rs2)));
            stop = stop || b.brk;
            ckpt = ckpt || b.ckpt_br;
            two_taken = two_taken || (one_taken && b.taken);
            one_taken = one_taken || b.taken;
          end
        end
        pair_ok[p][t] = !clobber && !stop &&
                        ((tail_any[t] && (link1 || link2)) || (tail_st[t] && link1));
        path_ok[p][t] = !ckpt && !two_taken && (one_taken == pend_ctrl_q[p]);
      end
    end
  end

  // Results. Two pending heads cannot both pass the checks for one tail (the younger lies
  // between the older and the tail and writes the older's rd or the tail's other source).
  always_comb begin
    claim_o     = '0;
    reach_o     = '0;
    res_split_o = '0;
    res_path_o  = '0;
    for (int unsigned p = 0; p < Slots; p++) begin
      logic here;
      logic path_bad;
      here     = 1'b0;
      path_bad = 1'b0;
      for (int unsigned t = 0; t < Slots; t++) begin
        if (at[p][t] && valid_i[t]) begin
          here     = here || keep_i[t];
          path_bad = path_bad || !path_ok[p][t];
          if (path_ok[p][t] && pair_ok[p][t] && !grouping_off_i) begin
            claim_o[t] = 1'b1;
            for (int unsigned m = 0; m <= t; m++) begin
              reach_o[m] = reach_o[m] || keep_i[t];
            end
          end
        end
      end
      res_split_o[p] = pend_q[p] && !here && !grouping_off_i;
      res_path_o[p]  = pend_q[p] && here && path_bad && !grouping_off_i;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Heads of this group left pending: the tail is past the slots that leave, within the next
  // group (fewer than Slots instructions after the last slot that leaves).
  // ---------------------------------------------------------------------------------------
  cnt_t             leave_cnt;
  end_t [Slots-1:0] head_end;

  always_comb begin
    leave_cnt = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      leave_cnt = leave_cnt + cnt_t'(leave_i[s]);
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      head_end[s] = end_t'(s) + end_t'(ptr_i[s].offset);
      pend_o[s] = leave_i[s] && beyond_i[s] && !redir_i && !grouping_off_i &&
                  (head_end[s] < end_t'(leave_cnt) + end_t'(Slots));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || clear_i) begin
      pend_q <= '0;
    end else if (fire_i) begin
      pend_q <= pend_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire_i) begin
      prev_cnt_q <= leave_cnt;
      for (int unsigned s = 0; s < Slots; s++) begin
        pend_end_q[s]  <= head_end[s];
        pend_rd_q[s]   <= uop_i[s].rd;
        pend_ctrl_q[s] <= ptr_i[s].ctrl;
        prev_q[s]      <= leave_i[s] ? cur[s] : '0;
      end
    end
  end

endmodule
