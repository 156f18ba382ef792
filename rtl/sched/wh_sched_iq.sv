// Issue-queue entry state: valid bits, source tags with ready bits, per-entry select and
// broadcast fields, the age order, wakeup compare and kills.
// Latency: a tag on any wakeup bus in cycle X sets the matching ready bits at the end of X
// (entries dispatched in X included); req_*_o in X+1 then reflect it. Writes take effect at the
// end of the dispatch cycle; grants free entries at the end of the select cycle.
// Handshakes: slot w writes entry alloc_i[w] when disp_valid_i[w] and disp_ready_i are high and
// the entry is not killed in that cycle. Kills (flush_all, br_kill of heads younger than
// br_rob_id) clear entries in the kill cycle and drop them from req_*_o in that cycle.
module wh_sched_iq
  import wh_cfg_pkg::*;
  import wh_pkg::*;
  import wh_sched_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    // Dispatch from rename
    input logic [DecodeWidth-1:0] disp_valid_i,
    input iq_dispatch_t [DecodeWidth-1:0] disp_entry_i,
    input logic disp_ready_i,
    input iq_vec_t [DecodeWidth-1:0] alloc_i,
    // Wakeup buses of this cycle
    input wakeup_t [WakeupBuses-1:0] wakeup_i,
    // Kills
    input logic br_kill_i,
    input rob_id_t br_rob_id_i,
    input logic flush_all_i,
    // Entries selected this cycle (OR over ports), freed at the end of the cycle
    input iq_vec_t grant_i,
    // Entry state
    output iq_vec_t valid_o,
    output logic [IqEntries-1:0][DecodeWidth-1:0] write_slot_o,  // slot writing each
    output iq_mat_t older_o,  // [i][j]: j is older than i
    output iq_vec_t req_alu_o,
    output iq_vec_t req_bru_o,
    output iq_vec_t req_mdu_o,
    output iq_vec_t req_ld_o,
    output iq_vec_t req_st_o,
    output iq_vec_t st_pair_o,  // pair with a store tail
    output iq_vec_t is_pair_o,
    output iq_vec_t is_div_o,
    output preg_t [IqEntries-1:0] dst_tag_o,
    output bcast_e [IqEntries-1:0] bcast_o,
    output rob_id_t [IqEntries-1:0] rob_id_o
);

  // Ordered pairs of the age matrix: pair (a, b) with a < b is one flop, set when a is older.
  localparam int unsigned Pairs = IqEntries * (IqEntries - 1) / 2;

  function automatic int unsigned pair_idx(int unsigned a, int unsigned b);
    return a * IqEntries - (a * (a + 1)) / 2 + (b - a - 1);
  endfunction

  // Control state
  iq_vec_t                                        valid_q;
  iq_vec_t                                        valid_d;
  // Entry fields (written at dispatch; ready bits also on wakeup)
  logic        [  IqEntries-1:0][  IqSources-1:0] src_rdy_q;
  logic        [  IqEntries-1:0][  IqSources-1:0] src_rdy_d;
  preg_t       [  IqEntries-1:0][  IqSources-1:0] src_tag_q;
  port_class_e [  IqEntries-1:0]                  pclass_q;
  bcast_e      [  IqEntries-1:0]                  bcast_q;
  preg_t       [  IqEntries-1:0]                  dst_tag_q;
  rob_id_t     [  IqEntries-1:0]                  rob_id_q;
  iq_vec_t                                        is_pair_q;
  iq_vec_t                                        st_pair_q;
  iq_vec_t                                        is_div_q;
  logic        [      Pairs-1:0]                  older_pair_q;
  logic        [      Pairs-1:0]                  older_pair_d;

  // Per-slot dispatch values
  logic        [DecodeWidth-1:0]                  disp_we;
  logic        [DecodeWidth-1:0][  IqSources-1:0] disp_rdy;
  // Per-entry write selection
  iq_vec_t                                        we;
  logic        [  IqEntries-1:0][DecodeWidth-1:0] wsel;
  iq_vec_t                                        kill;
  iq_vec_t                                        base_req;

  if (IqSources != 3) begin : gen_src_check
    $error("wh_sched_iq: IqSources must be 3");
  end

  // Wakeup compare: a tag matches when any bus carries it this cycle.
  function automatic logic tag_woken(preg_t tag, wakeup_t [WakeupBuses-1:0] buses);
    logic hit;
    hit = 1'b0;
    for (int unsigned b = 0; b < WakeupBuses; b++) begin
      hit = hit | (buses[b].valid & (buses[b].tag == tag));
    end
    return hit;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Dispatch: a slot writes when valid, the queue is ready and the head survives this cycle's
  // kill. Unused sources are ready; a tag broadcast this cycle readies its source here.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned w = 0; w < DecodeWidth; w++) begin
      disp_we[w] = disp_valid_i[w] & disp_ready_i & ~flush_all_i & ~(
          br_kill_i & rob_younger(disp_entry_i[w].head.rob_id, br_rob_id_i));
      for (int unsigned s = 0; s < IqSources; s++) begin
        disp_rdy[w][s] = ~disp_entry_i[w].src_valid[s] | disp_entry_i[w].src_ready[s] |
            tag_woken(disp_entry_i[w].src_tag[s], wakeup_i);
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < IqEntries; i++) begin
      for (int unsigned w = 0; w < DecodeWidth; w++) begin
        wsel[i][w] = alloc_i[w][i] & disp_we[w];
      end
      we[i] = |wsel[i];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Kills and requests
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < IqEntries; i++) begin
      kill[i] = flush_all_i | (br_kill_i & rob_younger(rob_id_q[i], br_rob_id_i));
      base_req[i] = valid_q[i] & (&src_rdy_q[i]) & ~kill[i];
      req_alu_o[i] = base_req[i] & (pclass_q[i] == PC_ALU);
      req_bru_o[i] = base_req[i] & (pclass_q[i] == PC_BRU);
      req_mdu_o[i] = base_req[i] & (pclass_q[i] == PC_MDU);
      req_ld_o[i] = base_req[i] & (pclass_q[i] == PC_LD);
      req_st_o[i] = base_req[i] & (pclass_q[i] == PC_ST);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Valid bits: set by a write, cleared by a grant or a kill.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < IqEntries; i++) begin
      valid_d[i] = we[i] | (valid_q[i] & ~kill[i] & ~grant_i[i]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Source ready bits: from dispatch, then set by matching wakeups.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < IqEntries; i++) begin
      for (int unsigned s = 0; s < IqSources; s++) begin
        src_rdy_d[i][s] = src_rdy_q[i][s] | tag_woken(src_tag_q[i][s], wakeup_i);
        for (int unsigned w = 0; w < DecodeWidth; w++) begin
          if (wsel[i][w]) begin
            src_rdy_d[i][s] = disp_rdy[w][s];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    src_rdy_q <= src_rdy_d;
  end

  // ---------------------------------------------------------------------------------------
  // Entry fields written at dispatch.
  // ---------------------------------------------------------------------------------------
  for (genvar i = 0; i < IqEntries; i++) begin : gen_entry
    iq_dispatch_t entry_wr;

    always_comb begin
      entry_wr = '0;
      for (int unsigned w = 0; w < DecodeWidth; w++) begin
        entry_wr = entry_wr | ({$bits(iq_dispatch_t) {wsel[i][w]}} & disp_entry_i[w]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (we[i]) begin
        src_tag_q[i] <= entry_wr.src_tag;
        pclass_q[i]  <= port_class_of(entry_wr.is_pair, entry_wr.head.fu);
        bcast_q[i]   <= bcast_of(entry_wr.dst_valid, entry_wr.is_pair, entry_wr.head.fu);
        dst_tag_q[i] <= entry_wr.dst_tag;
        rob_id_q[i]  <= entry_wr.head.rob_id;
        is_pair_q[i] <= entry_wr.is_pair;
        st_pair_q[i] <= entry_wr.is_pair & (entry_wr.tail.fu == FU_ST);
        is_div_q[i]  <= ~entry_wr.is_pair & (entry_wr.head.fu == FU_DIV);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Age order. A written entry is younger than every entry not written with it; of two entries
  // written in one cycle the lower dispatch slot is older.
  // ---------------------------------------------------------------------------------------
  function automatic logic slot_before(logic [DecodeWidth-1:0] a, logic [DecodeWidth-1:0] b);
    logic earlier;
    earlier = 1'b0;
    for (int unsigned w = 0; w < DecodeWidth; w++) begin
      for (int unsigned v = w + 1; v < DecodeWidth; v++) begin
        earlier = earlier | (a[w] & b[v]);
      end
    end
    return earlier;
  endfunction

  for (genvar a = 0; a < IqEntries; a++) begin : gen_age_row
    assign older_o[a][a] = 1'b0;
    for (genvar b = a + 1; b < IqEntries; b++) begin : gen_age_col
      localparam int unsigned K = pair_idx(a, b);
      assign older_o[b][a] = older_pair_q[K];
      assign older_o[a][b] = ~older_pair_q[K];
      always_comb begin
        older_pair_d[K] = older_pair_q[K];
        if (we[a] && we[b]) begin
          older_pair_d[K] = slot_before(wsel[a], wsel[b]);
        end else if (we[a]) begin
          older_pair_d[K] = 1'b0;
        end else if (we[b]) begin
          older_pair_d[K] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    older_pair_q <= older_pair_d;
  end

  assign valid_o      = valid_q;
  assign write_slot_o = wsel;
  assign st_pair_o    = st_pair_q;
  assign is_pair_o    = is_pair_q;
  assign is_div_o     = is_div_q;
  assign dst_tag_o    = dst_tag_q;
  assign bcast_o      = bcast_q;
  assign rob_id_o     = rob_id_q;

endmodule
