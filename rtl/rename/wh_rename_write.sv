// Rename stage RN2 (combinational): the records rename writes at the end of the cycle for the
// run it takes. The renamed uop of every slot (exec_uop_t: registers, ROB, queue indices,
// checkpoint and branch mask), the issue-queue entry of every slot that executes (a pair in
// its head's slot with the compacted external sources; no entry for a pair's tail or an
// attached tail), and the ROB record of every taken slot. SFENCE.VMA carries the registers of
// rs1 and rs2 in rd_preg and old_preg of its ROB record, for commit. No state, no latency.
module wh_rename_write
  import wh_pkg::*;
  import wh_cfg_pkg::*;
#(
    localparam int unsigned SlotWidth = (DecodeWidth > 1) ? $clog2(DecodeWidth) : 1,
    localparam int unsigned CntWidth  = $clog2(DecodeWidth + 1)
) (
    // Run and classification
    input  logic         [DecodeWidth-1:0]                take_i,
    input  uop_t         [DecodeWidth-1:0]                uop_i,
    input  logic         [DecodeWidth-1:0]                need_iq_i,
    input  logic         [DecodeWidth-1:0]                alloc_rd_i,
    input  logic         [DecodeWidth-1:0]                is_load_i,
    input  logic         [DecodeWidth-1:0]                is_store_i,
    input  logic         [DecodeWidth-1:0]                need_ckpt_i,
    input  logic         [DecodeWidth-1:0]                csr_serial_i,
    // Registers and sources
    input  preg_t        [DecodeWidth-1:0]                rd_preg_i,
    input  preg_t        [DecodeWidth-1:0]                old_preg_i,
    input  preg_t        [DecodeWidth-1:0]                own_tag_i,
    input  logic         [DecodeWidth-1:0][          1:0] src_valid_i,
    input  preg_t        [DecodeWidth-1:0][          1:0] rs_preg_i,
    input  preg_t        [DecodeWidth-1:0][          1:0] src_tag_i,
    input  logic         [DecodeWidth-1:0][          1:0] src_ready_i,
    input  preg_t        [DecodeWidth-1:0][          1:0] look_preg_i,
    // Pairs
    input  logic         [DecodeWidth-1:0]                pair_head_i,
    input  logic         [DecodeWidth-1:0][SlotWidth-1:0] pair_tail_idx_i,
    input  logic         [DecodeWidth-1:0]                pair_tail_i,
    input  logic         [DecodeWidth-1:0][          1:0] from_head_i,
    input  logic         [DecodeWidth-1:0][IqSources-1:0] pair_src_valid_i,
    input  preg_t        [DecodeWidth-1:0][IqSources-1:0] pair_src_tag_i,
    input  logic         [DecodeWidth-1:0][IqSources-1:0] pair_src_ready_i,
    input  logic         [DecodeWidth-1:0]                tail_pending_i,
    input  logic         [DecodeWidth-1:0]                tail_here_i,
    input  logic         [DecodeWidth-1:0][          1:0] tail_from_head_i,
    input  logic         [DecodeWidth-1:0]                attached_i,
    // Identifiers, queue positions, checkpoints and masks
    input  rob_id_t      [DecodeWidth-1:0]                rob_id_i,
    input  lq_idx_t                                       lq_tail_i,
    input  sq_idx_t                                       sq_tail_i,
    input  logic         [DecodeWidth-1:0][ CntWidth-1:0] load_pos_i,
    input  logic         [DecodeWidth-1:0][ CntWidth-1:0] store_pos_i,
    input  ckpt_t        [DecodeWidth-1:0]                ckpt_idx_i,
    input  br_mask_t     [DecodeWidth-1:0]                br_mask_i,
    // Records
    output exec_uop_t    [DecodeWidth-1:0]                eu_o,
    output logic         [DecodeWidth-1:0]                iq_valid_o,
    output iq_dispatch_t [DecodeWidth-1:0]                iq_entry_o,
    output logic         [DecodeWidth-1:0]                rob_valid_o,
    output rob_alloc_t   [DecodeWidth-1:0]                rob_entry_o
);

  function automatic sq_idx_t sq_idx_add(sq_idx_t idx, int unsigned off);
    int unsigned sum;
    sum = int'(idx) + off;
    return (sum >= SqEntries) ? SqIdxWidth'(sum - SqEntries) : SqIdxWidth'(sum);
  endfunction

  function automatic lq_idx_t lq_idx_add(lq_idx_t idx, int unsigned off);
    int unsigned sum;
    sum = int'(idx) + off;
    return (sum >= LqEntries) ? LqIdxWidth'(sum - LqEntries) : LqIdxWidth'(sum);
  endfunction

  always_comb begin
    for (int j = 0; j < DecodeWidth; j++) begin
      eu_o[j].pc         = uop_i[j].pc;
      eu_o[j].is_rvc     = uop_i[j].is_rvc;
      eu_o[j].fu         = uop_i[j].fu;
      eu_o[j].op         = uop_i[j].op;
      eu_o[j].is_word    = uop_i[j].is_word;
      eu_o[j].mem_size   = uop_i[j].mem_size;
      eu_o[j].mem_signed = uop_i[j].mem_signed;
      eu_o[j].aq         = uop_i[j].aq;
      eu_o[j].rl         = uop_i[j].rl;
      eu_o[j].src1_pc    = uop_i[j].src1_pc;
      eu_o[j].src2_imm   = uop_i[j].src2_imm;
      eu_o[j].imm        = uop_i[j].imm;
      // CSR immediate forms: decode leaves the uimm in the rs1 field; execute takes it from
      // imm[16:12], above the CSR address in imm[11:0].
      if ((uop_i[j].fu == FU_CSR) && uop_i[j].src2_imm) begin
        eu_o[j].imm[16:12] = uop_i[j].rs1;
      end
      eu_o[j].rs1_valid     = src_valid_i[j][0];
      eu_o[j].rs2_valid     = src_valid_i[j][1];
      eu_o[j].rs1_preg      = rs_preg_i[j][0];
      eu_o[j].rs2_preg      = rs_preg_i[j][1];
      eu_o[j].rs1_from_head = from_head_i[j][0] || (tail_here_i[j] && tail_from_head_i[j][0]);
      eu_o[j].rs2_from_head = from_head_i[j][1] || (tail_here_i[j] && tail_from_head_i[j][1]);
      eu_o[j].rd_valid      = alloc_rd_i[j];
      eu_o[j].rd_preg       = alloc_rd_i[j] ? rd_preg_i[j] : '0;
      eu_o[j].rob_id        = rob_id_i[j];
      eu_o[j].lq_idx        = lq_idx_add(lq_tail_i, int'(load_pos_i[j]));
      eu_o[j].sq_idx        = sq_idx_add(sq_tail_i, int'(store_pos_i[j]));
      eu_o[j].ckpt          = ckpt_idx_i[j];
      eu_o[j].has_ckpt      = need_ckpt_i[j];
      eu_o[j].br_mask       = br_mask_i[j];
      eu_o[j].br_kind       = uop_i[j].br_kind;
      eu_o[j].pred_taken    = uop_i[j].pred_taken;
      eu_o[j].pred_target   = uop_i[j].pred_target;
      eu_o[j].ftq_idx       = uop_i[j].ftq_idx;
    end
  end

  // Issue queue: an entry per op that executes, in its own slot; a pair in its head's slot.
  always_comb begin
    for (int j = 0; j < DecodeWidth; j++) begin
      iq_valid_o[j]              = take_i[j] && need_iq_i[j] && !pair_tail_i[j] && !attached_i[j];
      iq_entry_o[j].is_pair      = pair_head_i[j];
      iq_entry_o[j].tail_pending = tail_pending_i[j];
      iq_entry_o[j].head         = eu_o[j];
      iq_entry_o[j].tail         = eu_o[pair_tail_idx_i[j]];
      iq_entry_o[j].src_valid    = '0;
      iq_entry_o[j].src_tag      = '0;
      iq_entry_o[j].src_ready    = '0;
      if (pair_head_i[j]) begin
        iq_entry_o[j].src_valid = pair_src_valid_i[j];
        iq_entry_o[j].src_tag   = pair_src_tag_i[j];
        iq_entry_o[j].src_ready = pair_src_ready_i[j];
        iq_entry_o[j].dst_valid = alloc_rd_i[j] || alloc_rd_i[pair_tail_idx_i[j]];
      end else begin
        for (int s = 0; s < 2; s++) begin
          iq_entry_o[j].src_valid[s] = src_valid_i[j][s];
          iq_entry_o[j].src_tag[s]   = src_tag_i[j][s];
          iq_entry_o[j].src_ready[s] = src_ready_i[j][s];
        end
        iq_entry_o[j].dst_valid = alloc_rd_i[j];
      end
      iq_entry_o[j].dst_tag = own_tag_i[j];
    end
  end

  // ROB: every taken instruction, contiguous from slot 0.
  always_comb begin
    for (int j = 0; j < DecodeWidth; j++) begin
      rob_valid_o[j]          = take_i[j];
      rob_entry_o[j].pc       = uop_i[j].pc;
      rob_entry_o[j].instr    = uop_i[j].instr;
      rob_entry_o[j].is_rvc   = uop_i[j].is_rvc;
      rob_entry_o[j].fu       = uop_i[j].fu;
      rob_entry_o[j].op       = uop_i[j].op;
      rob_entry_o[j].rd_valid = alloc_rd_i[j];
      rob_entry_o[j].rd       = uop_i[j].rd;
      rob_entry_o[j].rd_preg  = rd_preg_i[j];
      rob_entry_o[j].old_preg = old_preg_i[j];
      // SFENCE.VMA has no rd: its rs1 and rs2 registers travel in these fields so that
      // commit can read the address and ASID filters.
      if ((uop_i[j].fu == FU_SYS) && (uop_i[j].op == OP_SFENCE_VMA)) begin
        rob_entry_o[j].rd_preg  = look_preg_i[j][0];
        rob_entry_o[j].old_preg = look_preg_i[j][1];
      end
      rob_entry_o[j].exc_valid = uop_i[j].exc_valid;
      rob_entry_o[j].exc_cause = uop_i[j].exc_cause;
      rob_entry_o[j].exc_upper = uop_i[j].exc_upper;
      rob_entry_o[j].has_ckpt  = need_ckpt_i[j];
      rob_entry_o[j].ckpt      = ckpt_idx_i[j];
      rob_entry_o[j].ftq_idx   = uop_i[j].ftq_idx;
      rob_entry_o[j].is_load   = is_load_i[j];
      rob_entry_o[j].is_store  = is_store_i[j];
      // A head dispatched with tail_pending is recorded as a head, its tail only if attached.
      rob_entry_o[j].mop_head  = pair_head_i[j] || tail_pending_i[j];
      rob_entry_o[j].mop_tail  = pair_tail_i[j] || attached_i[j];
      rob_entry_o[j].br_taken  = uop_i[j].pred_taken;
      rob_entry_o[j].serialize = csr_serial_i[j];
    end
  end

endmodule
