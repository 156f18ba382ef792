// MOP detector ("Macro-op Scheduling and Execution" (Kim), sections 6.3.1 to 6.3.5): finds,
// for each candidate head in the decoded stream, the first dependent candidate tail within
// MopScope instructions, filters pairs that could form a dependence cycle or wait on a
// last-arriving operand, and writes the resulting MOP pointers to the table a block at a time.
// Pipeline, off the decode critical path: input register (uops leaving decode); dependence
// stage into the evaluation window (distance to each source's producer); evaluation of up to
// Slots heads a cycle once MopScope-1 younger instructions are present; block assembly; the
// table write is registered (wr_o is valid 3 or more cycles after the head left decode). One
// table write a cycle: a second pass finished in the same cycle waits in a one-entry buffer
// and is written in the next cycle without a new pass; a third, or a second while the buffer
// is full, is not written. `clear_i` (flush, FENCE.I) empties every stage and the buffer.
// `train_i` low stops writes and counts.
module wh_mop_detect
  import wh_cfg_pkg::*;
  import wh_pkg::*;
  import wh_decode_pkg::*;
#(
    parameter int unsigned Slots = DecodeWidth
) (
    input  logic                  clk_i,
    input  logic                  rst_i,
    // Decoded stream, in program order from slot 0, valid bits contiguous
    input  logic      [Slots-1:0] in_valid_i,
    input  uop_t      [Slots-1:0] in_uop_i,
    input  logic                  clear_i,
    input  logic                  train_i,
    // Table write
    output logic                  wr_o,
    output blk_t                  wr_blk_o,
    output mop_ptrs_t             wr_ptrs_o,
    // Refusals of the previous cycle's evaluation
    output logic      [      2:0] ref_cycle_o,
    output logic      [      2:0] ref_lastarr_o,
    output logic      [      2:0] ref_path_o
);

  localparam int unsigned Succ = MopScope - 1;  // successors a head needs
  localparam int unsigned WinSize = Succ + Slots;  // evaluation window records
  localparam int unsigned ShiftW = $clog2(Slots + 1);

  if (Slots > 7 || MopScope != 8 || IqSources < 3) begin : gen_param_check
    $error("wh_mop_detect: needs MopScope 8, at most 7 slots, IqSources >= 3");
  end


  // ---------------------------------------------------------------------------------------
  // Input register
  // ---------------------------------------------------------------------------------------
  logic     [ Slots-1:0] in_vld_q;
  det_rec_t [ Slots-1:0] in_rec_q;
  logic     [ShiftW-1:0] in_cnt;

  always_ff @(posedge clk_i) begin
    if (rst_i || clear_i) begin
      in_vld_q <= '0;
    end else begin
      in_vld_q <= in_valid_i;
    end
  end

  // Classification of the incoming uops; the detector needs only these fields.
  det_rec_t [Slots-1:0] in_rec;
  logic                 unused_uop_bits;

  assign unused_uop_bits = ^in_uop_i;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      fu_e  fu;
      op_e  op;
      logic exc;
      logic cond;
      fu = in_uop_i[s].fu;
      op = in_uop_i[s].op;
      exc = in_uop_i[s].exc_valid;
      cond = (in_uop_i[s].br_kind == BR_COND);
      in_rec[s].blk = blk_t'(in_uop_i[s].pc[BlkLsb+:BlkWidth]);
      in_rec[s].parcel = in_uop_i[s].pc[ParcelLsb+:ParcelIdxWidth];
      in_rec[s].rd = in_uop_i[s].rd;
      in_rec[s].rd_valid = in_uop_i[s].rd_valid;
      in_rec[s].rs1 = in_uop_i[s].rs1;
      in_rec[s].rs1_valid = in_uop_i[s].rs1_valid;
      in_rec[s].rs2 = in_uop_i[s].rs2;
      in_rec[s].rs2_valid = in_uop_i[s].rs2_valid;
      in_rec[s].head_cand = (fu == FU_ALU) && in_uop_i[s].rd_valid && !exc;
      in_rec[s].tail_any = !exc && ((fu == FU_ALU) || (fu == FU_BRU && cond));
      in_rec[s].tail_st = !exc && (fu == FU_ST) && (op == OP_STORE);
      in_rec[s].long_lat = (fu == FU_LD) || (fu == FU_MUL) || (fu == FU_DIV) ||
          (fu == FU_ST && op != OP_STORE);
      in_rec[s].taken = (op == OP_JAL) || (cond && in_uop_i[s].pred_taken);
      in_rec[s].ckpt_br = (fu == FU_BRU) && (op != OP_JAL);
      in_rec[s].brk = in_uop_i[s].serialize || exc;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < Slots; s++) begin
      if (in_valid_i[s]) begin
        in_rec_q[s] <= in_rec[s];
      end
    end
  end

  always_comb begin
    in_cnt = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      in_cnt = in_cnt + ShiftW'(in_vld_q[s]);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Evaluation window: position 0 is the youngest record.
  // ---------------------------------------------------------------------------------------
  logic     [WinSize-1:0] win_vld_q;
  logic     [WinSize-1:0] win_eval_q;
  det_ent_t [WinSize-1:0] win_q;

  // Dependence stage: distance from each new record to the nearest older writer of each
  // source, through the older records of the same input group and then the window.
  det_ent_t [  Slots-1:0] new_ent;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      new_ent[s].rec   = in_rec_q[s];
      new_ent[s].d1    = '0;
      new_ent[s].long1 = 1'b0;
      new_ent[s].d2    = '0;
      new_ent[s].long2 = 1'b0;
      // Farthest first, so the nearest writer is the last assignment.
      for (int gap = int'(Succ); gap >= 1; gap--) begin
        logic  older_wr;  // the older record writes a register
        areg_t older_rd;
        logic  older_long;
        if (gap <= int'(s)) begin
          older_wr   = in_vld_q[int'(s)-gap] && in_rec_q[int'(s)-gap].rd_valid;
          older_rd   = in_rec_q[int'(s)-gap].rd;
          older_long = in_rec_q[int'(s)-gap].long_lat;
        end else begin
          older_wr   = win_vld_q[gap-int'(s)-1] && win_q[gap-int'(s)-1].rec.rd_valid;
          older_rd   = win_q[gap-int'(s)-1].rec.rd;
          older_long = win_q[gap-int'(s)-1].rec.long_lat;
        end
        if (older_wr) begin
          if (in_rec_q[s].rs1_valid && in_rec_q[s].rs1 == older_rd) begin
            new_ent[s].d1    = dist_t'(gap);
            new_ent[s].long1 = older_long;
          end
          if (in_rec_q[s].rs2_valid && in_rec_q[s].rs2 == older_rd) begin
            new_ent[s].d2    = dist_t'(gap);
            new_ent[s].long2 = older_long;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Evaluation of the heads at positions Succ..WinSize-1 not evaluated yet, each independent of
  // the others. A tail of one accepted pair may head another: formation keeps each uop in at
  // most one pair within the group it actually decodes, so the choice between overlapping
  // pairs follows the group boundaries of each pass rather than those of the training pass.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned HeadPos = Succ;  // lowest position with a full scope

  logic [WinSize-1:0]                eval_now;  // evaluated in this cycle
  logic [WinSize-1:0]                hd_found;  // a candidate tail exists
  logic [WinSize-1:0]                hd_path;  // refused: control transfers between
  logic [WinSize-1:0]                hd_cycle;  // refused: possible dependence cycle
  logic [WinSize-1:0]                hd_lastarr;  // refused: last-arriving operand
  logic [WinSize-1:0]                hd_ctrl;  // one taken transfer between
  logic [WinSize-1:0][DistWidth-1:0] hd_k;  // offset of the tail

  always_comb begin
    eval_now   = '0;
    hd_found   = '0;
    hd_path    = '0;
    hd_cycle   = '0;
    hd_lastarr = '0;
    hd_ctrl    = '0;
    hd_k       = '0;
    for (int p = int'(HeadPos); p < int'(WinSize); p++) begin
      logic  brk_seen;
      logic  l1;
      logic  l2;
      logic  link1;
      logic  link2;
      logic  ext;
      dist_t ext_d;
      logic  ext_long;
      logic  head_out;
      logic  taken_one;
      logic  path_bad;
      logic  between_prod;
      int    fk;
      eval_now[p] = win_vld_q[p] && !win_eval_q[p];
      brk_seen    = 1'b0;
      l1          = 1'b0;
      l2          = 1'b0;
      link1       = 1'b0;
      link2       = 1'b0;
      fk          = 0;
      // Nearest candidate tail reading the head's rd (distance k: not overwritten between).
      for (int k = 1; k <= int'(Succ); k++) begin
        l1 = win_q[p-k].rec.rs1_valid && (win_q[p-k].d1 == dist_t'(k));
        l2 = win_q[p-k].rec.rs2_valid && (win_q[p-k].d2 == dist_t'(k));
        if (!hd_found[p] && !brk_seen &&
            ((win_q[p-k].rec.tail_any && (l1 || l2)) || (win_q[p-k].rec.tail_st && l1))) begin
          hd_found[p] = win_q[p].rec.head_cand;
          fk          = k;
          link1       = l1;
          link2       = l2;
        end
        brk_seen = brk_seen || win_q[p-k].rec.brk;
      end
      // The tail's other source, if any.
      ext      = 1'b0;
      ext_d    = '0;
      ext_long = 1'b0;
      if (win_q[p-fk].rec.rs1_valid && !link1) begin
        ext      = 1'b1;
        ext_d    = win_q[p-fk].d1;
        ext_long = win_q[p-fk].long1;
      end
      if (win_q[p-fk].rec.rs2_valid && !link2) begin
        ext      = 1'b1;
        ext_d    = win_q[p-fk].d2;
        ext_long = win_q[p-fk].long2;
      end
      // Readers of the head's result and control transfers between head and tail.
      head_out  = 1'b0;
      taken_one = 1'b0;
      path_bad  = 1'b0;
      for (int m = 1; m < int'(Succ); m++) begin
        if (m < fk) begin
          head_out = head_out ||
              (win_q[p-m].rec.rs1_valid && win_q[p-m].d1 == dist_t'(m)) ||
              (win_q[p-m].rec.rs2_valid && win_q[p-m].d2 == dist_t'(m));
          path_bad = path_bad || (taken_one && win_q[p-m].rec.taken) || win_q[p-m].rec.ckpt_br;
          taken_one = taken_one || win_q[p-m].rec.taken;
        end
      end
      between_prod = ext && (ext_d != '0) && (int'(ext_d) < fk);
      hd_path[p] = path_bad;
      hd_cycle[p] = !path_bad && between_prod && head_out;
      hd_lastarr[p] = !path_bad && !(between_prod && head_out) &&
          (between_prod || (ext && int'(ext_d) > fk && ext_long));
      hd_ctrl[p] = taken_one;
      hd_k[p] = DistWidth'(fk);
    end
  end

  mop_ptr_t [WinSize-1:0] eval_ptr;
  logic     [        2:0] cnt_cycle;
  logic     [        2:0] cnt_lastarr;
  logic     [        2:0] cnt_path;

  always_comb begin
    eval_ptr    = '0;
    cnt_cycle   = '0;
    cnt_lastarr = '0;
    cnt_path    = '0;
    for (int p = int'(HeadPos); p < int'(WinSize); p++) begin
      if (eval_now[p] && hd_found[p]) begin
        cnt_path    = cnt_path + 3'(hd_path[p] && train_i);
        cnt_cycle   = cnt_cycle + 3'(hd_cycle[p] && train_i);
        cnt_lastarr = cnt_lastarr + 3'(hd_lastarr[p] && train_i);
        if (!hd_path[p] && !hd_cycle[p] && !hd_lastarr[p]) begin
          eval_ptr[p].ctrl   = hd_ctrl[p];
          eval_ptr[p].offset = hd_k[p];
        end
      end
    end
  end

  // Window update: evaluation flags, then the shift by the number of new records.
  always_ff @(posedge clk_i) begin
    if (rst_i || clear_i) begin
      win_vld_q  <= '0;
      win_eval_q <= '0;
    end else if (in_cnt != '0) begin
      for (int p = 0; p < int'(WinSize); p++) begin
        if (p < int'(in_cnt)) begin
          win_vld_q[p]  <= 1'b1;
          win_eval_q[p] <= 1'b0;
        end else begin
          win_vld_q[p]  <= win_vld_q[p-int'(in_cnt)];
          win_eval_q[p] <= win_eval_q[p-int'(in_cnt)] || eval_now[p-int'(in_cnt)];
        end
      end
    end else begin
      win_eval_q <= win_eval_q | eval_now;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_cnt != '0) begin
      for (int p = 0; p < int'(WinSize); p++) begin
        if (p < int'(in_cnt)) begin
          win_q[p] <= new_ent[int'(in_cnt)-1-p];
        end else begin
          win_q[p] <= win_q[p-int'(in_cnt)];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Block assembly: one entry per pass through a fetch block. A pass ends when an evaluated
  // record belongs to another block or does not lie after the previous one in the block.
  // ---------------------------------------------------------------------------------------
  logic      cur_vld_q;
  blk_t      cur_blk_q;
  parcel_t   cur_parcel_q;
  mop_ptrs_t cur_ptrs_q;
  logic      cur_vld_d;
  blk_t      cur_blk_d;
  parcel_t   cur_parcel_d;
  mop_ptrs_t cur_ptrs_d;
  logic      emit;  // first pass finished this cycle
  blk_t      emit_blk;
  mop_ptrs_t emit_ptrs;
  logic      emit2;  // second pass finished this cycle
  blk_t      emit2_blk;
  mop_ptrs_t emit2_ptrs;

  always_comb begin
    cur_vld_d    = cur_vld_q;
    cur_blk_d    = cur_blk_q;
    cur_parcel_d = cur_parcel_q;
    cur_ptrs_d   = cur_ptrs_q;
    emit         = 1'b0;
    emit_blk     = cur_blk_q;
    emit_ptrs    = cur_ptrs_q;
    emit2        = 1'b0;
    emit2_blk    = cur_blk_q;
    emit2_ptrs   = cur_ptrs_q;
    for (int p = WinSize - 1; p >= int'(HeadPos); p--) begin
      if (eval_now[p]) begin
        if (!(cur_vld_d && cur_blk_d == win_q[p].rec.blk && win_q[p].rec.parcel > cur_parcel_d))
        begin
          // The first two finished passes of the cycle are kept; a third is not.
          if (cur_vld_d && !emit) begin
            emit      = 1'b1;
            emit_blk  = cur_blk_d;
            emit_ptrs = cur_ptrs_d;
          end else if (cur_vld_d && !emit2) begin
            emit2      = 1'b1;
            emit2_blk  = cur_blk_d;
            emit2_ptrs = cur_ptrs_d;
          end
          cur_ptrs_d = '0;
        end
        cur_vld_d                       = 1'b1;
        cur_blk_d                       = win_q[p].rec.blk;
        cur_parcel_d                    = win_q[p].rec.parcel;
        cur_ptrs_d[win_q[p].rec.parcel] = eval_ptr[p];
      end
    end
  end

  // Write buffer: a cycle's second finished pass waits here; the table takes it in a cycle
  // without a first pass. A second pass is kept when the buffer is empty or drains now.
  logic      buf_vld_q;
  blk_t      buf_blk_q;
  mop_ptrs_t buf_ptrs_q;
  logic      buf_drain;
  logic      buf_fill;

  assign buf_drain = buf_vld_q && !emit;
  assign buf_fill  = emit2 && (!buf_vld_q || buf_drain);

  always_ff @(posedge clk_i) begin
    if (rst_i || clear_i) begin
      cur_vld_q <= 1'b0;
      buf_vld_q <= 1'b0;
      wr_o      <= 1'b0;
    end else begin
      cur_vld_q <= cur_vld_d;
      buf_vld_q <= buf_fill || (buf_vld_q && !buf_drain);
      wr_o      <= (emit || buf_vld_q) && train_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cur_vld_d) begin
      cur_blk_q    <= cur_blk_d;
      cur_parcel_q <= cur_parcel_d;
      cur_ptrs_q   <= cur_ptrs_d;
    end
    if (emit) begin
      wr_blk_o  <= emit_blk;
      wr_ptrs_o <= emit_ptrs;
    end else if (buf_vld_q) begin
      wr_blk_o  <= buf_blk_q;
      wr_ptrs_o <= buf_ptrs_q;
    end
    if (buf_fill) begin
      buf_blk_q  <= emit2_blk;
      buf_ptrs_q <= emit2_ptrs;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ref_cycle_o   <= '0;
      ref_lastarr_o <= '0;
      ref_path_o    <= '0;
    end else begin
      ref_cycle_o   <= clear_i ? '0 : cnt_cycle;
      ref_lastarr_o <= clear_i ? '0 : cnt_lastarr;
      ref_path_o    <= clear_i ? '0 : cnt_path;
    end
  end

endmodule
