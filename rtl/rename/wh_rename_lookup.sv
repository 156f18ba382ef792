// Rename stage RN1 (combinational): classifies the decode group's uops, finds the producer of
// each source and of each destination's previous mapping, and reads the map for the rest.
// A source's producer is the latest earlier slot of the same group that writes the register
// (src_grp_o, src_idx_o its slot), else the latest slot of the group in RN2 that is still to
// be taken (src_prev_o, src_idx_o its RN2 slot): RN1 passes its group to RN2 only in the cycle
// RN2 takes its last slots, whose writes reach the map at the end of that cycle, so they are
// bypassed. Otherwise src_preg_o is the map entry, src_tag_o its wake tag (the register
// itself once it is ready) and src_ready_o the ready bit of the register or its tag, this
// cycle's wakeups and retirements included. SFENCE.VMA looks up the registers named by its
// rs1 and rs2 fields, for commit. Conditional branches, JALR and every JAL not predicted
// taken to its own target take a checkpoint. No state; the RN2 register takes the outputs.
module wh_rename_lookup
  import wh_pkg::*;
  import wh_cfg_pkg::*;
#(
    localparam int unsigned NumWakeups = NumWakeupBuses,
    localparam int unsigned SlotWidth  = (DecodeWidth > 1) ? $clog2(DecodeWidth) : 1
) (
    // Decode group
    input  logic    [DecodeWidth-1:0]                               valid_i,
    input  uop_t    [DecodeWidth-1:0]                               uop_i,
    // Rename state
    input  preg_t   [           31:0]                               spec_map_i,
    input  logic    [   PhysRegs-1:0]                               ready_i,
    input  preg_t   [   PhysRegs-1:0]                               wake_tag_i,
    input  wakeup_t [ NumWakeups-1:0]                               wakeup_i,
    input  logic    [CommitWidth-1:0]                               commit_valid_i,
    input  preg_t   [CommitWidth-1:0]                               commit_preg_i,
    // Slots of the group in RN2 still to be taken, with their destinations
    input  logic    [DecodeWidth-1:0]                               rn2_valid_i,
    input  logic    [DecodeWidth-1:0]                               rn2_alloc_i,
    input  areg_t   [DecodeWidth-1:0]                               rn2_rd_i,
    // Classification
    output logic    [DecodeWidth-1:0]                               need_iq_o,
    output logic    [DecodeWidth-1:0]                               alloc_rd_o,
    output logic    [DecodeWidth-1:0]                               is_load_o,
    output logic    [DecodeWidth-1:0]                               is_store_o,
    output logic    [DecodeWidth-1:0]                               need_ckpt_o,
    // Sources (issue-queue sources when src_iq_o; SFENCE.VMA lookups otherwise)
    output logic    [DecodeWidth-1:0][          1:0]                src_iq_o,
    output logic    [DecodeWidth-1:0][          1:0]                src_grp_o,
    output logic    [DecodeWidth-1:0][          1:0]                src_prev_o,
    output logic    [DecodeWidth-1:0][          1:0][SlotWidth-1:0] src_idx_o,
    output preg_t   [DecodeWidth-1:0][          1:0]                src_preg_o,
    output preg_t   [DecodeWidth-1:0][          1:0]                src_tag_o,
    output logic    [DecodeWidth-1:0][          1:0]                src_ready_o,
    // Previous mapping of each destination
    output logic    [DecodeWidth-1:0]                               old_grp_o,
    output logic    [DecodeWidth-1:0]                               old_prev_o,
    output logic    [DecodeWidth-1:0][SlotWidth-1:0]                old_idx_o,
    output preg_t   [DecodeWidth-1:0]                               old_preg_o
);

  areg_t [DecodeWidth-1:0][1:0] look_areg;
  logic  [DecodeWidth-1:0][1:0] look_valid;
  logic  [DecodeWidth-1:0]      jal_pred_ok;
  logic  [DecodeWidth-1:0]      is_sfence;

  // A JAL cannot mispredict in execute when fetch (or decode's correction) predicted it taken
  // to pc + imm. The sum is compared without a carry chain: a + b == s exactly when
  // a ^ b ^ s == ((a & b) | ((a | b) & ~s)) << 1 (the carries that s implies).
  function automatic logic sum_equals(xlen_t a, xlen_t b, xlen_t s);
    xlen_t            carry_in;
    logic  [XLEN-2:0] carry_out;  // the carry out of the top bit plays no part
    carry_in  = a ^ b ^ s;
    carry_out = (a[XLEN-2:0] & b[XLEN-2:0]) | ((a[XLEN-2:0] | b[XLEN-2:0]) & ~s[XLEN-2:0]);
    return carry_in == {carry_out, 1'b0};
  endfunction

  function automatic logic set_now(preg_t p);
    logic hit;
    hit = wakeup_hit(p, wakeup_i);
    for (int k = 0; k < CommitWidth; k++) begin
      hit |= commit_valid_i[k] && (commit_preg_i[k] == p);
    end
    return hit;
  endfunction

  for (genvar j = 0; j < DecodeWidth; j++) begin : gen_class
    assign jal_pred_ok[j] = uop_i[j].pred_taken && sum_equals(
        uop_i[j].pc, sext32(uop_i[j].imm), uop_i[j].pred_target
    );
    assign is_sfence[j] = (uop_i[j].fu == FU_SYS) && (uop_i[j].op == OP_SFENCE_VMA);
    assign need_iq_o[j] = !uop_i[j].exc_valid && (uop_i[j].fu != FU_SYS);
    assign alloc_rd_o[j] = need_iq_o[j] && uop_i[j].rd_valid && (uop_i[j].rd != '0);
    assign is_load_o[j] = need_iq_o[j] && (uop_i[j].fu == FU_LD);
    assign is_store_o[j] = need_iq_o[j] && (uop_i[j].fu == FU_ST);
    assign need_ckpt_o[j] = need_iq_o[j] && (uop_i[j].fu == FU_BRU) &&
                            !((uop_i[j].op == OP_JAL) && jal_pred_ok[j]);
    assign src_iq_o[j][0] = uop_i[j].rs1_valid && need_iq_o[j];
    assign src_iq_o[j][1] = uop_i[j].rs2_valid && need_iq_o[j];
    assign look_areg[j][0] = is_sfence[j] ? uop_i[j].instr[19:15] : uop_i[j].rs1;
    assign look_areg[j][1] = is_sfence[j] ? uop_i[j].instr[24:20] : uop_i[j].rs2;
    assign look_valid[j][0] = src_iq_o[j][0] || is_sfence[j];
    assign look_valid[j][1] = src_iq_o[j][1] || is_sfence[j];
  end

  // Producers: the latest earlier slot of this group, else the latest RN2 slot to be taken.
  always_comb begin
    for (int j = 0; j < DecodeWidth; j++) begin
      old_grp_o[j]  = 1'b0;
      old_prev_o[j] = 1'b0;
      old_idx_o[j]  = '0;
      for (int s = 0; s < 2; s++) begin
        src_grp_o[j][s]  = 1'b0;
        src_prev_o[j][s] = 1'b0;
        src_idx_o[j][s]  = '0;
      end
      for (int i = 0; i < DecodeWidth; i++) begin
        if (rn2_valid_i[i] && rn2_alloc_i[i]) begin
          for (int s = 0; s < 2; s++) begin
            if (rn2_rd_i[i] == look_areg[j][s]) begin
              src_prev_o[j][s] = 1'b1;
              src_idx_o[j][s]  = SlotWidth'(i);
            end
          end
          if (rn2_rd_i[i] == uop_i[j].rd) begin
            old_prev_o[j] = 1'b1;
            old_idx_o[j]  = SlotWidth'(i);
          end
        end
      end
      for (int i = 0; i < j; i++) begin
        if (valid_i[i] && alloc_rd_o[i]) begin
          for (int s = 0; s < 2; s++) begin
            if (uop_i[i].rd == look_areg[j][s]) begin
              src_grp_o[j][s]  = 1'b1;
              src_prev_o[j][s] = 1'b0;
              src_idx_o[j][s]  = SlotWidth'(i);
            end
          end
          if (uop_i[i].rd == uop_i[j].rd) begin
            old_grp_o[j]  = 1'b1;
            old_prev_o[j] = 1'b0;
            old_idx_o[j]  = SlotWidth'(i);
          end
        end
      end
      // x0 is never renamed: its lookups read physical register 0.
      for (int s = 0; s < 2; s++) begin
        if (!look_valid[j][s] || (look_areg[j][s] == '0)) begin
          src_grp_o[j][s]  = 1'b0;
          src_prev_o[j][s] = 1'b0;
        end
      end
    end
  end

  for (genvar j = 0; j < DecodeWidth; j++) begin : gen_src
    for (genvar s = 0; s < 2; s++) begin : gen_operand
      preg_t map_preg;
      preg_t map_tag;
      logic  map_reg_ready;
      assign map_preg = spec_map_i[look_areg[j][s]];
      assign map_tag = wake_tag_i[map_preg];
      assign map_reg_ready = ready_i[map_preg] || set_now(map_preg);
      // A register that is ready needs no tag: waiting on its own number avoids an alias with
      // a pair tag whose register was freed and allocated again.
      assign src_preg_o[j][s] = look_valid[j][s] ? map_preg : '0;
      assign src_tag_o[j][s] = !look_valid[j][s] ? '0 : (map_reg_ready ? map_preg : map_tag);
      // A source produced in this group or by the RN2 take is not ready.
      assign src_ready_o[j][s] = !look_valid[j][s] || (!src_grp_o[j][s] && !src_prev_o[j][s] &&
                                 (map_reg_ready || ready_i[map_tag] || set_now(
          map_tag
      )));
    end
    assign old_preg_o[j] = spec_map_i[uop_i[j].rd];
  end

endmodule
