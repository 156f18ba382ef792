// Issue-queue entry state: valid bits, source tags with ready bits, per-entry select and
// broadcast fields, steering, branch masks, the age order, wakeup compare, speculative load
// wakeup, pair attach and kills.
// Latency: a tag on any wakeup bus in cycle X sets the matching ready bits at the end of X
// (entries dispatched in X included); req_*_o in X+1 then reflect it. A speculative load tag
// in X readies sources of non-store entries already held (shadow X+1, X+2); a cancel in X+2
// clears them again and withdraws the entry (squash_o). Writes take effect at the end of the
// dispatch cycle; a grant frees its entry at the end of the select cycle, or, when a source is
// in a load shadow, once no source is (the entry is held meanwhile and requests nothing).
// A plain store issues its address part (source 0) and its data part (source 1) apart: it
// requests when a part not issued yet has its source ready, st_addr_o/st_data_o name the parts
// a grant issues, and the entry is freed with its last part.
// Handshakes: slot w writes entry alloc_i[w] when disp_valid_i[w] and disp_ready_i are high and
// the entry is not killed in that cycle. An entry written with tail_pending requests nothing
// in the next cycle, when attach_valid_i[w] (w its dispatch slot) makes it a pair. Kills
// (flush_all, or a branch mask sharing a bit with kill_mask) clear entries in the kill cycle
// and drop them from req_*_o in that cycle; resolve_mask clears mask bits every cycle.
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
    // Speculative load wakeup (bus in S+2 of the load) and its cancel (S+4), per load pipe
    input wakeup_t [LsuWakeups-1:0] spec_wakeup_i,
    input logic [LsuWakeups-1:0] spec_cancel_i,
    // Attach of a tail to the entry a slot wrote in the previous cycle
    input logic [DecodeWidth-1:0] attach_valid_i,
    input exec_uop_t [DecodeWidth-1:0] attach_tail_i,
    input logic [DecodeWidth-1:0] attach_src_valid_i,
    input preg_t [DecodeWidth-1:0] attach_src_tag_i,
    input logic [DecodeWidth-1:0] attach_src_ready_i,
    // Kills and branch resolution
    input logic br_kill_i,
    input br_mask_t kill_mask_i,
    input br_mask_t resolve_mask_i,
    input logic flush_all_i,
    // Entries selected this cycle (OR over ports), freed at the end of the cycle; per pair
    // port (ALU0, ALU1, BRU), a pair on its bus this cycle and a pair granted on it this cycle
    input iq_vec_t grant_i,
    input logic [PairPorts-1:0] bus_pair_i,
    input logic [PairPorts-1:0] pair_grant_i,
    input logic bru_single_i,  // BRU may take a single ALU operation this cycle
    // Entry state
    output iq_vec_t valid_o,
    output logic [IqEntries-1:0][DecodeWidth-1:0] write_slot_o,  // slot writing each
    output logic [IqEntries-1:0][DecodeWidth-1:0] attach_slot_o,  // slot attaching a tail
    output iq_mat_t older_o,  // [i][j]: j is older than i
    output iq_vec_t req_alu_o,
    output iq_vec_t req_bru_o,
    output iq_vec_t req_mdu_o,
    output iq_vec_t req_ld_o,
    output iq_vec_t req_st_o,
    output iq_vec_t st_pair_o,  // pair with a store tail
    output iq_vec_t st_addr_o,  // a grant issues the entry's store address part
    output iq_vec_t st_data_o,  // a grant issues the entry's store data part
    output iq_vec_t is_pair_o,
    output iq_vec_t is_div_o,
    output iq_vec_t is_csr_o,
    output iq_vec_t steer_p0_o,  // ALU0 or MEM0
    output iq_vec_t steer_p1_o,  // ALU1 or MEM1
    output iq_vec_t steer_bru_o,  // BRU
    output br_mask_t [IqEntries-1:0] br_mask_o,  // head's mask (the entry's), current
    output br_mask_t [IqEntries-1:0] tail_mask_o,  // a pair's tail's mask, current
    output preg_t [IqEntries-1:0] dst_tag_o,
    output bcast_e [IqEntries-1:0] bcast_o,
    output rob_id_t [IqEntries-1:0] rob_id_o,
    // Load shadows: entries with a source readied by pipe n's broadcast of two cycles ago
    // (from registers), and the entries withdrawn by this cycle's cancels
    output iq_vec_t [LsuWakeups-1:0] shadow_dep_o,
    output iq_vec_t squash_o
);

  // Ordered pairs of the age matrix: pair (a, b) with a < b is one flop, set when a is older.
  localparam int unsigned Pairs = IqEntries * (IqEntries - 1) / 2;

  function automatic int unsigned pair_idx(int unsigned a, int unsigned b);
    return a * IqEntries - (a * (a + 1)) / 2 + (b - a - 1);
  endfunction

  // Control state
  iq_vec_t valid_q;
  iq_vec_t valid_d;
  // Entry fields (written at dispatch; ready bits also on wakeup)
  logic [IqEntries-1:0][IqSources-1:0] src_rdy_q;
  logic [IqEntries-1:0][IqSources-1:0] src_rdy_d;
  // Tag arrays unpacked: a simulator keeps one element per entry, not one wide vector.
  preg_t [IqSources-1:0] src_tag_q[IqEntries];
  port_class_e [IqEntries-1:0] pclass_q;
  bcast_e [IqEntries-1:0] bcast_q;
  preg_t dst_tag_q[IqEntries];
  rob_id_t rob_id_q[IqEntries];
  iq_vec_t is_pair_q;
  iq_vec_t st_pair_q;
  iq_vec_t is_div_q;
  iq_vec_t is_csr_q;
  // Split store: the entry is a plain store, and which of its parts have issued
  iq_vec_t split_q;
  iq_vec_t sta_done_q;
  iq_vec_t sta_done_d;
  iq_vec_t std_done_q;
  iq_vec_t std_done_d;
  iq_vec_t sta_rdy;  // address part pending with its source ready
  iq_vec_t std_rdy;  // data part pending with its source ready
  iq_vec_t part_req;  // a split store with a part ready
  iq_vec_t split_free;  // a split store's last part issues
  iq_vec_t held_q;
  iq_vec_t held_d;
  // Head of a pair whose tail arrives in the next cycle: not selectable for one cycle
  iq_vec_t pend_q;
  // Per dispatch slot: the entry written with tail_pending in the previous cycle
  logic [DecodeWidth-1:0] prev_pend_q;
  iq_vec_t [DecodeWidth-1:0] prev_alloc_q;
  logic [DecodeWidth-1:0] attach_we;
  logic [IqEntries-1:0][DecodeWidth-1:0] asel;
  // Steering and branch masks
  steer_e [IqEntries-1:0] steer_q;
  steer_e [IqEntries-1:0] steer_d;
  // A single steered to BRU as the consumer of a pair: it stays on BRU after losing to another
  // single there (the lanes are left to pairs) and moves on only when BRU takes a branch or is
  // blocked
  iq_vec_t bru_stay_q;
  iq_vec_t bru_stay_d;
  br_mask_t [IqEntries-1:0] br_mask_q;
  br_mask_t [IqEntries-1:0] br_mask_d;
  br_mask_t [IqEntries-1:0] tail_mask_q;
  br_mask_t [IqEntries-1:0] tail_mask_d;
  logic [IqEntries-1:0][PortBru:PortAlu0] own_hit;  // own bus b readies a source
  iq_vec_t lost;  // requested on its steered port and was not granted
  // Per source: readied by a speculative broadcast (spec), its load pipe, and whether this is
  // the second shadow cycle (the cancel cycle of that broadcast)
  logic [IqEntries-1:0][IqSources-1:0] spec_q;
  logic [IqEntries-1:0][IqSources-1:0] spec_d;
  logic [IqEntries-1:0][IqSources-1:0] spec_pipe_q;
  logic [IqEntries-1:0][IqSources-1:0] spec_pipe_d;
  logic [IqEntries-1:0][IqSources-1:0] spec_late_q;
  logic [IqEntries-1:0][IqSources-1:0] spec_late_d;
  logic [IqEntries-1:0][IqSources-1:0] src_cancel;
  logic [IqEntries-1:0][IqSources-1:0][LsuWakeups-1:0] spec_hit;
  iq_vec_t spec_any;
  iq_vec_t spec_ok;  // may take speculative wakeups
  logic [Pairs-1:0] older_pair_q;
  logic [Pairs-1:0] older_pair_d;

  // Per-slot dispatch values
  logic [DecodeWidth-1:0] disp_we;
  logic [DecodeWidth-1:0][IqSources-1:0] disp_rdy;
  // Per-entry write selection
  iq_vec_t we;
  logic [IqEntries-1:0][DecodeWidth-1:0] wsel;
  iq_vec_t kill;
  iq_vec_t base_req;

  if (IqSources != 3 || LsuWakeups != 2) begin : gen_src_check
    $error("wh_sched_iq: IqSources must be 3 and LsuWakeups 2");
  end

  // ---------------------------------------------------------------------------------------
  // Dispatch: a slot writes when valid, the queue is ready and the head survives this cycle's
  // kill. Unused sources are ready; a tag broadcast this cycle readies its source here.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned w = 0; w < DecodeWidth; w++) begin
      disp_we[w] = disp_valid_i[w] &
          disp_ready_i & ~flush_all_i & ~br_mask_killed(disp_entry_i[w].head.br_mask, kill_mask_i);
      for (int unsigned s = 0; s < IqSources; s++) begin
        disp_rdy[w][s] = ~disp_entry_i[w].src_valid[s] | disp_entry_i[w].src_ready[s] |
            wakeup_hit(disp_entry_i[w].src_tag[s], wakeup_i);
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
  // Attach: slot w's entry of the previous cycle, written with tail_pending, takes the tail
  // presented at index w. Not in a cycle with a kill or a flush (the tail is younger than any
  // branch killed then, and rename drops it); the entry then stays a single operation.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned w = 0; w < DecodeWidth; w++) begin
      attach_we[w] = attach_valid_i[w] & prev_pend_q[w] & ~br_kill_i & ~flush_all_i;
    end
    for (int unsigned i = 0; i < IqEntries; i++) begin
      for (int unsigned w = 0; w < DecodeWidth; w++) begin
        asel[i][w] = prev_alloc_q[w][i] & attach_we[w];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      prev_pend_q <= '0;
      pend_q      <= '0;
    end else begin
      for (int unsigned w = 0; w < DecodeWidth; w++) begin
        prev_pend_q[w] <= disp_we[w] & disp_entry_i[w].tail_pending & ~disp_entry_i[w].is_pair;
      end
      for (int unsigned i = 0; i < IqEntries; i++) begin
        pend_q[i] <= 1'b0;
        for (int unsigned w = 0; w < DecodeWidth; w++) begin
          if (wsel[i][w]) pend_q[i] <= disp_entry_i[w].tail_pending & ~disp_entry_i[w].is_pair;
        end
      end
    end
  end

  for (genvar w = 0; w < DecodeWidth; w++) begin : gen_prev_alloc
    always_ff @(posedge clk_i) begin
      if (disp_we[w]) begin
        prev_alloc_q[w] <= alloc_i[w];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Kills and requests. A split store requests when a part that has not issued has its source
  // ready (its third source is unused and ready); any other entry when every source is ready.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < IqEntries; i++) begin
      sta_rdy[i]   = split_q[i] & ~sta_done_q[i] & src_rdy_q[i][0];
      std_rdy[i]   = split_q[i] & ~std_done_q[i] & src_rdy_q[i][1];
      part_req[i]  = sta_rdy[i] | std_rdy[i];
      st_addr_o[i] = ~split_q[i] | sta_rdy[i];
      st_data_o[i] = ~split_q[i] | std_rdy[i];
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < IqEntries; i++) begin
      kill[i] = flush_all_i | br_mask_killed(br_mask_q[i], kill_mask_i);
      base_req[i] = valid_q[i] & ~held_q[i] & ~pend_q[i] & ~kill[i] &
          (split_q[i] ? part_req[i] : (&src_rdy_q[i]));
      req_alu_o[i] = base_req[i] & (pclass_q[i] == PC_ALU);
      req_bru_o[i] = base_req[i] & (pclass_q[i] == PC_BRU);
      req_mdu_o[i] = base_req[i] & (pclass_q[i] == PC_MDU);
      req_ld_o[i] = base_req[i] & (pclass_q[i] == PC_LD);
      req_st_o[i] = base_req[i] & (pclass_q[i] == PC_ST);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Load shadows. A source is in a shadow for the two cycles after the speculative broadcast
  // that readied it; in the second (spec_late) a cancel of its pipe withdraws it. The shadow
  // vectors come from registers; only the final AND with the cancel is late in the cycle.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < IqEntries; i++) begin
      spec_any[i] = |spec_q[i];
      for (int unsigned n = 0; n < LsuWakeups; n++) begin
        shadow_dep_o[n][i] = 1'b0;
        for (int unsigned s = 0; s < IqSources; s++) begin
          shadow_dep_o[n][i] = shadow_dep_o[n][i] |
              (spec_q[i][s] & spec_late_q[i][s] & (spec_pipe_q[i][s] == 1'(n)));
        end
      end
      for (int unsigned s = 0; s < IqSources; s++) begin
        src_cancel[i][s] = spec_q[i][s] & spec_late_q[i][s] & spec_cancel_i[spec_pipe_q[i][s]];
      end
      squash_o[i] = valid_q[i] & (|src_cancel[i]);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Valid and held bits. A grant frees the entry unless a source is in a shadow; then the
  // entry is held (requests nothing) until no source is, and returns to waiting on a squash.
  // A split store (never in a shadow: store-class entries take no speculative wakeup) is
  // freed by the grant of its last part. A kill clears both.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < IqEntries; i++) begin
      sta_done_d[i] = we[i] ? 1'b0 : (sta_done_q[i] | (grant_i[i] & sta_rdy[i]));
      std_done_d[i] = we[i] ? 1'b0 : (std_done_q[i] | (grant_i[i] & std_rdy[i]));
      split_free[i] = split_q[i] & (sta_done_q[i] | (grant_i[i] & sta_rdy[i])) &
          (std_done_q[i] | (grant_i[i] & std_rdy[i]));
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < IqEntries; i++) begin
      valid_d[i] = we[i] | (valid_q[i] & ~kill[i] & ~(split_q[i] ? split_free[i] :
          ((grant_i[i] | held_q[i]) & ~spec_any[i])));
      held_d[i]  = ~we[i] & valid_q[i] & ~kill[i] & spec_any[i] & (grant_i[i] | held_q[i]) &
          ~squash_o[i];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      valid_q    <= '0;
      held_q     <= '0;
      sta_done_q <= '0;
      std_done_q <= '0;
    end else begin
      valid_q    <= valid_d;
      held_q     <= held_d;
      sta_done_q <= sta_done_d;
      std_done_q <= std_done_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Source ready bits: from dispatch, then set by matching wakeups.
  // Precedence: dispatch write, then a non-speculative wakeup (the value is certain), then a
  // cancel, then a speculative wakeup. Memory-port operations read their operands in register
  // read (S+4 for a consumer selected in S+3, before the load's data in S+5); the load pipe
  // bypasses the load write-back into a load's base in its address stage, but nothing does so
  // for a store's operands, so store-class entries take no speculative wakeup. An entry
  // dispatched in the broadcast cycle does not take it either and waits for the load's
  // non-speculative broadcast.
  // ---------------------------------------------------------------------------------------
  // An attached tail's source: unused, ready at rename, or broadcast in the attach cycle.
  localparam int unsigned AttachSrc = 2;
  logic [DecodeWidth-1:0] attach_rdy;

  always_comb begin
    for (int unsigned w = 0; w < DecodeWidth; w++) begin
      attach_rdy[w] = ~attach_src_valid_i[w] | attach_src_ready_i[w] |
          wakeup_hit(attach_src_tag_i[w], wakeup_i);
    end
  end

  function automatic logic [LsuWakeups-1:0] spec_hits(preg_t tag, wakeup_t [LsuWakeups-1:0] buses);
    logic [LsuWakeups-1:0] hit;
    for (int unsigned n = 0; n < LsuWakeups; n++) begin
      hit[n] = buses[n].valid & (buses[n].tag == tag);
    end
    return hit;
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < IqEntries; i++) begin
      spec_ok[i] = (pclass_q[i] != PC_ST);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < IqEntries; i++) begin
      for (int unsigned s = 0; s < IqSources; s++) begin
        spec_hit[i][s] = spec_hits(src_tag_q[i][s], spec_wakeup_i) & {LsuWakeups{spec_ok[i]}};
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < IqEntries; i++) begin
      for (int unsigned s = 0; s < IqSources; s++) begin
        src_rdy_d[i][s]   = src_rdy_q[i][s] & ~src_cancel[i][s];
        spec_d[i][s]      = spec_q[i][s] & ~spec_late_q[i][s];
        spec_late_d[i][s] = spec_q[i][s];
        spec_pipe_d[i][s] = spec_pipe_q[i][s];
        if (!src_rdy_q[i][s] && (|spec_hit[i][s])) begin
          src_rdy_d[i][s]   = 1'b1;
          spec_d[i][s]      = 1'b1;
          spec_late_d[i][s] = 1'b0;
          spec_pipe_d[i][s] = spec_hit[i][s][1];
        end
        if (wakeup_hit(src_tag_q[i][s], wakeup_i)) begin
          src_rdy_d[i][s] = 1'b1;
          spec_d[i][s]    = 1'b0;
        end
        for (int unsigned w = 0; w < DecodeWidth; w++) begin
          if (wsel[i][w]) begin
            src_rdy_d[i][s] = disp_rdy[w][s];
            spec_d[i][s]    = 1'b0;
          end
          if (asel[i][w] && s == AttachSrc) begin
            src_rdy_d[i][s] = attach_rdy[w];
            spec_d[i][s]    = 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    src_rdy_q   <= src_rdy_d;
    spec_pipe_q <= spec_pipe_d;
    spec_late_q <= spec_late_d;
  end

  // Shadow marks are control state: a stale mark would hold an entry.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      spec_q <= '0;
    end else begin
      spec_q <= spec_d;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Entry fields written at dispatch.
  // ---------------------------------------------------------------------------------------
  // Per dispatch slot: the entry's select and broadcast fields and flags.
  port_class_e [DecodeWidth-1:0] disp_pclass;
  bcast_e      [DecodeWidth-1:0] disp_bcast;
  logic        [DecodeWidth-1:0] disp_st_pair;
  logic        [DecodeWidth-1:0] disp_div;
  logic        [DecodeWidth-1:0] disp_csr;
  logic        [DecodeWidth-1:0] disp_split;  // a plain store: its parts issue apart

  always_comb begin
    for (int unsigned w = 0; w < DecodeWidth; w++) begin
      disp_pclass[w] = port_class_of(disp_entry_i[w].is_pair, disp_entry_i[w].head.fu);
      disp_bcast[w] =
          bcast_of(disp_entry_i[w].dst_valid, disp_entry_i[w].is_pair, disp_entry_i[w].head.fu);
      disp_st_pair[w] = disp_entry_i[w].is_pair & (disp_entry_i[w].tail.fu == FU_ST);
      disp_div[w] = ~disp_entry_i[w].is_pair & (disp_entry_i[w].head.fu == FU_DIV);
      disp_csr[w] = ~disp_entry_i[w].is_pair & (disp_entry_i[w].head.fu == FU_CSR);
      disp_split[w]   = ~disp_entry_i[w].is_pair & (disp_entry_i[w].head.fu == FU_ST) &
          (disp_entry_i[w].head.op == OP_STORE);
    end
  end

  // Each entry takes the fields of the slot that writes it (wsel[i] is one-hot or zero).
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < IqEntries; i++) begin
      for (int unsigned w = 0; w < DecodeWidth; w++) begin
        if (wsel[i][w]) begin
          src_tag_q[i] <= disp_entry_i[w].src_tag;
          pclass_q[i]  <= disp_pclass[w];
          bcast_q[i]   <= disp_bcast[w];
          dst_tag_q[i] <= disp_entry_i[w].dst_tag;
          rob_id_q[i]  <= disp_entry_i[w].head.rob_id;
          is_pair_q[i] <= disp_entry_i[w].is_pair;
          st_pair_q[i] <= disp_st_pair[w];
          is_div_q[i]  <= disp_div[w];
          is_csr_q[i]  <= disp_csr[w];
          split_q[i]   <= disp_split[w];
        end
        // An attach turns the single head into a pair; the broadcast class (a single-cycle
        // head's, latency 1) and the destination stay.
        if (asel[i][w]) begin
          src_tag_q[i][AttachSrc] <= attach_src_tag_i[w];
          pclass_q[i]             <= PC_ALU;
          is_pair_q[i]            <= 1'b1;
          st_pair_q[i]            <= (attach_tail_i[w].fu == FU_ST);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Steering of ALU-class entries and loads (see wh_sched_pkg). Precedence: a dispatch or
  // attach write, then a wakeup by an own bus (ALU0, ALU1, BRU) of a source not yet ready,
  // then a loss (the entry requested and no port granted it). Reads the grants at the end of
  // the select cycle, into the steering flops only.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < IqEntries; i++) begin
      for (int unsigned b = PortAlu0; b <= PortBru; b++) begin
        own_hit[i][b] = 1'b0;
        for (int unsigned s = 0; s < IqSources; s++) begin
          own_hit[i][b] = own_hit[i][b] | (~src_rdy_q[i][s] & wakeup_i[b].valid &
              (wakeup_i[b].tag == src_tag_q[i][s]));
        end
      end
      lost[i] = (req_alu_o[i] | req_ld_o[i]) & ~grant_i[i];
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < IqEntries; i++) begin
      steer_d[i] = steer_q[i];
      bru_stay_d[i] = bru_stay_q[i];
      if (lost[i] && !(bru_stay_q[i] && steer_q[i] == SP_BRU && bru_single_i)) begin
        steer_d[i] = steer_after_loss(steer_q[i], st_pair_q[i], pclass_q[i]);
        bru_stay_d[i] = 1'b0;
      end
      if (pclass_q[i] == PC_ALU) begin
        for (int b = PortBru; b >= int'(PortAlu0); b--) begin
          if (own_hit[i][b]) begin
            bru_stay_d[i] = ~is_pair_q[i] & (b < int'(AluLanes)) && bus_pair_i[b];
            steer_d[i] = steer_at_wakeup(unsigned'(b), is_pair_q[i], st_pair_q[i], bus_pair_i[b],
                                         pair_grant_i);
          end
        end
      end
      for (int unsigned w = 0; w < DecodeWidth; w++) begin
        if (wsel[i][w]) begin
          steer_d[i] = steer_at_write(w, disp_entry_i[w].is_pair, disp_st_pair[w], disp_pclass[w]);
          bru_stay_d[i] = 1'b0;
        end
        if (asel[i][w]) begin
          steer_d[i] = steer_at_write(w, 1'b1, attach_tail_i[w].fu == FU_ST, PC_ALU);
          bru_stay_d[i] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    steer_q    <= steer_d;
    bru_stay_q <= bru_stay_d;
  end

  // ---------------------------------------------------------------------------------------
  // Branch masks: every cycle without the bits resolved in it, a written entry's included.
  // The entry dies by its head's mask (the tail of a pair is never killed alone: see the unit
  // document); the tail's own mask is kept for its issue.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned i = 0; i < IqEntries; i++) begin
      br_mask_d[i]   = br_mask_resolve(br_mask_q[i], resolve_mask_i);
      tail_mask_d[i] = br_mask_resolve(tail_mask_q[i], resolve_mask_i);
      for (int unsigned w = 0; w < DecodeWidth; w++) begin
        if (wsel[i][w]) begin
          br_mask_d[i]   = br_mask_resolve(disp_entry_i[w].head.br_mask, resolve_mask_i);
          tail_mask_d[i] = br_mask_resolve(disp_entry_i[w].tail.br_mask, resolve_mask_i);
        end
        if (asel[i][w]) begin
          tail_mask_d[i] = br_mask_resolve(attach_tail_i[w].br_mask, resolve_mask_i);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    br_mask_q   <= br_mask_d;
    tail_mask_q <= tail_mask_d;
  end

  always_comb begin
    for (int unsigned i = 0; i < IqEntries; i++) begin
      steer_p0_o[i]  = (steer_q[i] == SP_P0);
      steer_p1_o[i]  = (steer_q[i] == SP_P1);
      steer_bru_o[i] = (steer_q[i] == SP_BRU);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Age order. A written entry is younger than every entry not written with it; of two entries
  // written in one cycle the lower dispatch slot is older.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned SlotWidth = (DecodeWidth > 1) ? $clog2(DecodeWidth) : 1;

  // Dispatch slot of each written entry (wsel[i] is one-hot when we[i] is set).
  logic [IqEntries-1:0][SlotWidth-1:0] wslot;

  always_comb begin
    for (int unsigned i = 0; i < IqEntries; i++) begin
      wslot[i] = '0;
      for (int unsigned w = 0; w < DecodeWidth; w++) begin
        if (wsel[i][w]) wslot[i] = SlotWidth'(w);
      end
    end
  end

  for (genvar a = 0; a < IqEntries; a++) begin : gen_age_row
    assign older_o[a][a] = 1'b0;
    for (genvar b = a + 1; b < IqEntries; b++) begin : gen_age_col
      localparam int unsigned K = pair_idx(a, b);
      assign older_o[b][a] = older_pair_q[K];
      assign older_o[a][b] = ~older_pair_q[K];
    end
  end

  // Only the pairs of a written entry change: a pair of two written entries takes their slot
  // order; otherwise the written entry is the younger. Pair (lo, hi) holds "lo is older".
  always_comb begin
    older_pair_d = older_pair_q;
    for (int unsigned a = 0; a < IqEntries; a++) begin
      if (we[a]) begin
        for (int unsigned b = 0; b < a; b++) begin
          older_pair_d[pair_idx(b, a)] = ~we[b] | (wslot[b] < wslot[a]);
        end
        for (int unsigned b = a + 1; b < IqEntries; b++) begin
          older_pair_d[pair_idx(a, b)] = we[b] & (wslot[a] < wslot[b]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    older_pair_q <= older_pair_d;
  end

  assign valid_o       = valid_q;
  assign write_slot_o  = wsel;
  assign attach_slot_o = asel;
  assign br_mask_o     = br_mask_q;
  assign tail_mask_o   = tail_mask_q;
  assign st_pair_o     = st_pair_q;
  assign is_pair_o     = is_pair_q;
  assign is_div_o      = is_div_q;
  assign is_csr_o      = is_csr_q;
  assign bcast_o       = bcast_q;

  for (genvar i = 0; i < IqEntries; i++) begin : gen_tag_out
    assign dst_tag_o[i] = dst_tag_q[i];
    assign rob_id_o[i]  = rob_id_q[i];
  end

endmodule
