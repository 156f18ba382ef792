// RN2 group register of rename: the slots of the group in RN2 not yet taken, at positions 0
// and up, with RN1's classification and source lookups. Loads the RN1 group when load_i
// (RN2 empty or taking its last slots); after a partial take of n_take_i slots the rest move
// down, so the slots always start at 0. Sources kept current each cycle:
//   map:   register, tag and ready bit from RN1; the ready bit gathers every later wakeup of
//          the tag and retirement of the register or tag;
//   prev:  produced by slot idx of the previous cycle's take (RN1's bypass, or a producer of
//          this group taken in an earlier run): register and tag from prev_* (the registers
//          and pair tags of the previous take), ready from wakeups since;
//   group: produced by slot idx of this group, taken in the same run (wh_rename_group).
// A partial take turns prev sources into map sources and group sources whose producer it
// took into prev sources. Kills and flush_all empty the register. Latency: loads at the end
// of the cycle; ext_* outputs are combinational from the register and this cycle's wakeups.
module wh_rename_hold
  import wh_pkg::*;
  import wh_cfg_pkg::*;
#(
    localparam int unsigned NumWakeups = NumWakeupBuses,
    parameter  int unsigned ClassBits  = 5,
    localparam int unsigned SlotWidth  = (DecodeWidth > 1) ? $clog2(DecodeWidth) : 1,
    localparam int unsigned CntWidth   = $clog2(DecodeWidth + 1)
) (
    input  logic                                                    clk_i,
    input  logic                                                    rst_i,
    // Control
    input  logic                                                    load_i,
    input  logic                                                    take_i,
    input  logic    [   CntWidth-1:0]                               n_take_i,
    input  logic                                                    drop_i,
    // RN1 results
    input  logic    [DecodeWidth-1:0]                               in_valid_i,
    input  uop_t    [DecodeWidth-1:0]                               in_uop_i,
    input  logic    [DecodeWidth-1:0][ClassBits-1:0]                in_class_i,
    input  logic    [DecodeWidth-1:0][          1:0]                in_src_iq_i,
    input  logic    [DecodeWidth-1:0][          1:0]                in_src_grp_i,
    input  logic    [DecodeWidth-1:0][          1:0]                in_src_prev_i,
    input  logic    [DecodeWidth-1:0][          1:0][SlotWidth-1:0] in_src_idx_i,
    input  preg_t   [DecodeWidth-1:0][          1:0]                in_src_preg_i,
    input  preg_t   [DecodeWidth-1:0][          1:0]                in_src_tag_i,
    input  logic    [DecodeWidth-1:0][          1:0]                in_src_ready_i,
    input  logic    [DecodeWidth-1:0]                               in_old_grp_i,
    input  logic    [DecodeWidth-1:0]                               in_old_prev_i,
    input  logic    [DecodeWidth-1:0][SlotWidth-1:0]                in_old_idx_i,
    input  preg_t   [DecodeWidth-1:0]                               in_old_preg_i,
    // This cycle's take: registers and pair tags of the slots taken
    input  preg_t   [DecodeWidth-1:0]                               take_rd_preg_i,
    input  preg_t   [DecodeWidth-1:0]                               take_tag_i,
    // Sets of ready bits
    input  wakeup_t [ NumWakeups-1:0]                               wakeup_i,
    input  logic    [CommitWidth-1:0]                               commit_valid_i,
    input  preg_t   [CommitWidth-1:0]                               commit_preg_i,
    // Slots
    output logic    [DecodeWidth-1:0]                               valid_o,
    output uop_t    [DecodeWidth-1:0]                               uop_o,
    output logic    [DecodeWidth-1:0][ClassBits-1:0]                class_o,
    output logic    [DecodeWidth-1:0][          1:0]                src_iq_o,
    output logic    [DecodeWidth-1:0][          1:0]                src_grp_o,
    output logic    [DecodeWidth-1:0][          1:0][SlotWidth-1:0] src_idx_o,
    output preg_t   [DecodeWidth-1:0][          1:0]                ext_preg_o,
    output preg_t   [DecodeWidth-1:0][          1:0]                ext_tag_o,
    output logic    [DecodeWidth-1:0][          1:0]                ext_ready_o,
    output logic    [DecodeWidth-1:0]                               old_grp_o,
    output logic    [DecodeWidth-1:0][SlotWidth-1:0]                old_idx_o,
    output preg_t   [DecodeWidth-1:0]                               old_ext_o
);

  // Slot state. Valid bits are control state (reset); the rest is datapath with enables.
  logic  [DecodeWidth-1:0]                               valid_q;
  uop_t  [DecodeWidth-1:0]                               uop_q;
  logic  [DecodeWidth-1:0][ClassBits-1:0]                class_q;
  logic  [DecodeWidth-1:0][          1:0]                src_iq_q;
  logic  [DecodeWidth-1:0][          1:0]                src_grp_q;
  logic  [DecodeWidth-1:0][          1:0]                src_prev_q;
  logic  [DecodeWidth-1:0][          1:0][SlotWidth-1:0] src_idx_q;
  preg_t [DecodeWidth-1:0][          1:0]                src_preg_q;
  preg_t [DecodeWidth-1:0][          1:0]                src_tag_q;
  logic  [DecodeWidth-1:0][          1:0]                src_ready_q;
  logic  [DecodeWidth-1:0]                               old_grp_q;
  logic  [DecodeWidth-1:0]                               old_prev_q;
  logic  [DecodeWidth-1:0][SlotWidth-1:0]                old_idx_q;
  preg_t [DecodeWidth-1:0]                               old_preg_q;
  // Registers and pair tags of the previous cycle's take, by its slot.
  preg_t [DecodeWidth-1:0]                               prev_preg_q;
  preg_t [DecodeWidth-1:0]                               prev_tag_q;

  function automatic logic retired_now(preg_t p);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < CommitWidth; k++) begin
      hit |= commit_valid_i[k] && (commit_preg_i[k] == p);
    end
    return hit;
  endfunction

  // Ready bits for the next cycle: what the ready table will hold for the register or its tag.
  logic [DecodeWidth-1:0][1:0] ready_next;

  assign valid_o   = valid_q;
  assign uop_o     = uop_q;
  assign class_o   = class_q;
  assign src_iq_o  = src_iq_q;
  assign src_grp_o = src_grp_q;
  assign src_idx_o = src_idx_q;
  assign old_grp_o = old_grp_q;
  assign old_idx_o = old_idx_q;

  // Present register, tag and ready bit of every source not produced in this run.
  for (genvar j = 0; j < DecodeWidth; j++) begin : gen_ext
    for (genvar s = 0; s < 2; s++) begin : gen_operand
      always_comb begin
        if (src_prev_q[j][s]) begin
          ext_preg_o[j][s] = prev_preg_q[src_idx_q[j][s]];
          ext_tag_o[j][s]  = prev_tag_q[src_idx_q[j][s]];
        end else begin
          ext_preg_o[j][s] = src_preg_q[j][s];
          ext_tag_o[j][s]  = src_tag_q[j][s];
        end
        // Ready at dispatch: set before this cycle, or the tag is on a wakeup bus now.
        ext_ready_o[j][s] = src_ready_q[j][s] || wakeup_hit(ext_tag_o[j][s], wakeup_i);
        // A source produced in this group gathers nothing until its producer is taken.
        ready_next[j][s] = !src_grp_q[j][s] &&
            (ext_ready_o[j][s] || wakeup_hit(ext_preg_o[j][s], wakeup_i) ||
             retired_now(ext_preg_o[j][s]) || retired_now(ext_tag_o[j][s]));
      end
    end
    assign old_ext_o[j] = old_prev_q[j] ? prev_preg_q[old_idx_q[j]] : old_preg_q[j];
  end

  // Next state of the slots: load, move down after a partial take, or hold.
  logic  [DecodeWidth-1:0]                               valid_d;
  uop_t  [DecodeWidth-1:0]                               uop_d;
  logic  [DecodeWidth-1:0][ClassBits-1:0]                class_d;
  logic  [DecodeWidth-1:0][          1:0]                src_iq_d;
  logic  [DecodeWidth-1:0][          1:0]                src_grp_d;
  logic  [DecodeWidth-1:0][          1:0]                src_prev_d;
  logic  [DecodeWidth-1:0][          1:0][SlotWidth-1:0] src_idx_d;
  preg_t [DecodeWidth-1:0][          1:0]                src_preg_d;
  preg_t [DecodeWidth-1:0][          1:0]                src_tag_d;
  logic  [DecodeWidth-1:0][          1:0]                src_ready_d;
  logic  [DecodeWidth-1:0]                               old_grp_d;
  logic  [DecodeWidth-1:0]                               old_prev_d;
  logic  [DecodeWidth-1:0][SlotWidth-1:0]                old_idx_d;
  preg_t [DecodeWidth-1:0]                               old_preg_d;

  always_comb begin
    int unsigned k;
    k           = 0;
    valid_d     = valid_q;
    uop_d       = uop_q;
    class_d     = class_q;
    src_iq_d    = src_iq_q;
    src_grp_d   = src_grp_q;
    src_prev_d  = src_prev_q;
    src_idx_d   = src_idx_q;
    src_preg_d  = src_preg_q;
    src_tag_d   = src_tag_q;
    src_ready_d = ready_next;
    old_grp_d   = old_grp_q;
    old_prev_d  = old_prev_q;
    old_idx_d   = old_idx_q;
    old_preg_d  = old_preg_q;
    if (drop_i) begin
      valid_d = '0;
    end else if (load_i) begin
      valid_d     = in_valid_i;
      uop_d       = in_uop_i;
      class_d     = in_class_i;
      src_iq_d    = in_src_iq_i;
      src_grp_d   = in_src_grp_i;
      src_prev_d  = in_src_prev_i;
      src_idx_d   = in_src_idx_i;
      src_preg_d  = in_src_preg_i;
      src_tag_d   = in_src_tag_i;
      src_ready_d = in_src_ready_i;
      old_grp_d   = in_old_grp_i;
      old_prev_d  = in_old_prev_i;
      old_idx_d   = in_old_idx_i;
      old_preg_d  = in_old_preg_i;
    end else if (take_i) begin
      for (int j = 0; j < DecodeWidth; j++) begin
        k = j + int'(n_take_i);
        valid_d[j] = 1'b0;
        if (k < DecodeWidth) begin
          valid_d[j]   = valid_q[k];
          uop_d[j]     = uop_q[k];
          class_d[j]   = class_q[k];
          src_iq_d[j]  = src_iq_q[k];
          old_idx_d[j] = old_idx_q[k];
          for (int s = 0; s < 2; s++) begin
            // A prev source becomes a map source before prev_* is overwritten.
            src_preg_d[j][s]  = ext_preg_o[k][s];
            src_tag_d[j][s]   = ext_tag_o[k][s];
            src_ready_d[j][s] = ready_next[k][s];
            src_prev_d[j][s]  = 1'b0;
            src_grp_d[j][s]   = src_grp_q[k][s];
            src_idx_d[j][s]   = src_idx_q[k][s];
            if (src_grp_q[k][s]) begin
              if (int'(src_idx_q[k][s]) < int'(n_take_i)) begin
                // Its producer was taken now: read from prev_* from the next cycle on.
                src_grp_d[j][s]   = 1'b0;
                src_prev_d[j][s]  = 1'b1;
                src_ready_d[j][s] = 1'b0;
              end else begin
                src_idx_d[j][s] = SlotWidth'(int'(src_idx_q[k][s]) - int'(n_take_i));
              end
            end
          end
          old_preg_d[j] = old_ext_o[k];
          old_prev_d[j] = 1'b0;
          old_grp_d[j]  = old_grp_q[k];
          if (old_grp_q[k]) begin
            if (int'(old_idx_q[k]) < int'(n_take_i)) begin
              old_grp_d[j]  = 1'b0;
              old_prev_d[j] = 1'b1;
            end else begin
              old_idx_d[j] = SlotWidth'(int'(old_idx_q[k]) - int'(n_take_i));
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i || (valid_q != '0)) begin
      uop_q       <= uop_d;
      class_q     <= class_d;
      src_iq_q    <= src_iq_d;
      src_grp_q   <= src_grp_d;
      src_prev_q  <= src_prev_d;
      src_idx_q   <= src_idx_d;
      src_preg_q  <= src_preg_d;
      src_tag_q   <= src_tag_d;
      src_ready_q <= src_ready_d;
      old_grp_q   <= old_grp_d;
      old_prev_q  <= old_prev_d;
      old_idx_q   <= old_idx_d;
      old_preg_q  <= old_preg_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      prev_preg_q <= take_rd_preg_i;
      prev_tag_q  <= take_tag_i;
    end
  end

endmodule
