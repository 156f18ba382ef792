// MOP formation check of one decode group ("Macro-op Scheduling and Execution" (Kim), section
// 6.4.1): for each slot, oldest first, with a pointer from the MOP table, marks the pair
// (head, head + offset) when the tail is a valid slot of the same group, the predicted path
// between matches the pointer's control bit, and the pair still satisfies the pairing rules
// (the table may be stale). A uop is in at most one pair.
// Combinational, no handshake; the caller registers the result with the group. Refusals are
// reported per slot: split (tail outside the group) and path (control bit mismatch).
// Group cut: cut_o marks the oldest head (not slot 0) refused as split because its tail lies
// beyond the valid slots, whose offset fits a group, and over which no formed pair reaches; the
// caller sends only the slots older than it and decodes the head again at slot 0. beyond_o marks
// every head whose tail lies beyond the valid slots (the caller may leave it pending for the
// next group); pend_claim_i are the tails of the previous group's pending heads, which are
// neither heads here nor cut off.
// Timing: the check runs on the group as fetch delivered it (valid_i, uops before decode's
// prediction corrections); keep_i, the slots left after a decode redirect, arrives late and only
// gates the results: a pair whose tail is dropped becomes a split refusal.
module wh_mop_form
  import wh_cfg_pkg::*;
  import wh_pkg::*;
#(
    parameter int unsigned Slots = DecodeWidth
) (
    input  logic     [Slots-1:0]                     valid_i,
    input  logic     [Slots-1:0]                     keep_i,
    input  uop_t     [Slots-1:0]                     uop_i,
    input  mop_ptr_t [Slots-1:0]                     ptr_i,
    input  logic                                     grouping_off_i,
    input  logic     [Slots-1:0]                     pend_claim_i,
    input  logic     [Slots-1:0]                     pend_reach_i,
    output logic     [Slots-1:0]                     mop_head_o,
    output logic     [Slots-1:0][MopOffsetWidth-1:0] mop_offset_o,
    output logic     [Slots-1:0]                     mop_tail_o,
    output logic     [Slots-1:0]                     refuse_split_o,
    output logic     [Slots-1:0]                     refuse_path_o,
    output logic     [Slots-1:0]                     beyond_o,
    output logic     [Slots-1:0]                     cut_o
);

  // Per-slot classification.
  logic [Slots-1:0] head_cand;
  logic [Slots-1:0] tail_any;
  logic [Slots-1:0] tail_st;
  logic [Slots-1:0] taken;
  logic [Slots-1:0] ckpt_br;  // conditional branch or JALR: no pair across it
  logic [Slots-1:0] brk;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      head_cand[s] = (uop_i[s].fu == FU_ALU) && uop_i[s].rd_valid && !uop_i[s].exc_valid;
      tail_any[s]  = !uop_i[s].exc_valid && ((uop_i[s].fu == FU_ALU) ||
                     (uop_i[s].fu == FU_BRU && uop_i[s].br_kind == BR_COND));
      tail_st[s] = !uop_i[s].exc_valid && (uop_i[s].fu == FU_ST) && (uop_i[s].op == OP_STORE);
      taken[s] = (uop_i[s].op == OP_JAL) || (uop_i[s].br_kind == BR_COND && uop_i[s].pred_taken);
      ckpt_br[s] = (uop_i[s].fu == FU_BRU) && (uop_i[s].op != OP_JAL);
      brk[s] = uop_i[s].serialize || uop_i[s].exc_valid;
    end
  end

  // Pair checks for every head slot h and tail slot t > h in the group.
  logic [Slots-1:0][Slots-1:0] pair_ok;  // pairing rules hold
  logic [Slots-1:0][Slots-1:0] path_ok;  // predicted path matches the control bit

  always_comb begin
    for (int unsigned h = 0; h < Slots; h++) begin
      for (int unsigned t = 0; t < Slots; t++) begin
        logic  link1;
        logic  link2;
        logic  ext1;
        logic  ext2;
        logic  clobber;
        logic  stop;
        logic  path_bad;
        logic  one_taken;
        areg_t hrd;
        hrd       = uop_i[h].rd;
        link1     = uop_i[t].rs1_valid && (uop_i[t].rs1 == hrd);
        link2     = uop_i[t].rs2_valid && (uop_i[t].rs2 == hrd);
        ext1      = uop_i[t].rs1_valid && !link1;
        ext2      = uop_i[t].rs2_valid && !link2;
        clobber   = 1'b0;
        stop      = 1'b0;
        path_bad  = 1'b0;
        one_taken = 1'b0;
        for (int unsigned m = h + 1; m < t; m++) begin
          clobber = clobber || (uop_i[m].rd_valid && ((uop_i[m].rd == hrd) ||
                    (ext1 && uop_i[m].rd == uop_i[t].rs1) ||
                    (ext2 && uop_i[m].rd == uop_i[t].rs2)));
          stop = stop || brk[m];
          path_bad = path_bad || (one_taken && taken[m]) || ckpt_br[m];
          one_taken = one_taken || taken[m];
        end
        pair_ok[h][t] = (t > h) && head_cand[h] && !clobber && !stop &&
                        ((tail_any[t] && (link1 || link2)) || (tail_st[t] && link1));
        path_ok[h][t] = !path_bad && (one_taken == ptr_i[h].ctrl);
      end
    end
  end

  // Serial selection, oldest head first. A tail of an older pair is not a head. A tail cannot
  // be claimed twice: a second head between the first head and the tail would write the tail's
  // other source or the first head's rd, which pair_ok rejects for the first pair.
  // reach: slots up to which a formed pair extends (bit s set when a pair with its head below s
  // has its tail at s or beyond); a cut there would separate that pair.
  always_comb begin
    logic [Slots-1:0] claimed;
    logic [Slots-1:0] reach;
    logic             cut_found;
    claimed        = pend_claim_i;
    reach          = pend_reach_i;
    cut_found      = 1'b0;
    mop_head_o     = '0;
    mop_offset_o   = '0;
    mop_tail_o     = '0;
    refuse_split_o = '0;
    refuse_path_o  = '0;
    beyond_o       = '0;
    cut_o          = '0;
    for (int unsigned h = 0; h < Slots; h++) begin
      int unsigned t;
      t = h + int'(ptr_i[h].offset);
      if (valid_i[h] && keep_i[h] && !grouping_off_i && ptr_i[h].offset != '0 && !claimed[h] &&
          head_cand[h]) begin
        if (t >= Slots || !valid_i[t]) begin
          refuse_split_o[h] = 1'b1;
          beyond_o[h]       = 1'b1;
          // The head and its tail fit one group when the head leads it.
          if (h != 0 && int'(ptr_i[h].offset) < Slots && !reach[h] && !cut_found) begin
            cut_o[h]  = 1'b1;
            cut_found = 1'b1;
          end
        end else if (!keep_i[t]) begin
          // Tail dropped by a decode redirect. The claim below cannot matter: every slot it
          // could affect is dropped too.
          refuse_split_o[h] = 1'b1;
          claimed[t]        = claimed[t] || (path_ok[h][t] && pair_ok[h][t]);
        end else if (!path_ok[h][t]) begin
          refuse_path_o[h] = 1'b1;
        end else if (pair_ok[h][t]) begin
          mop_head_o[h]   = 1'b1;
          mop_offset_o[h] = ptr_i[h].offset;
          claimed[t]      = 1'b1;
          // Slots covered by the pair (after the head, up to the tail): a static loop, so
          // that synthesis unrolls it over the slots rather than over the run-time offset.
          for (int unsigned m = 0; m < Slots; m++) begin
            if (m > h && m <= t) begin
              reach[m] = 1'b1;
            end
          end
        end
      end
    end
    mop_tail_o = claimed & keep_i;
  end

endmodule
