// Fetch aligner and fetch buffer (F3). Cuts up to AlignWidth instructions a cycle from the
// head block of the block queue, from its start offset (or a lower half saved from the
// previous block) to its end slot, marks the instruction at a taken slot with the
// prediction, records a pre-decode of what it delivered in the FTQ, and writes the fetch
// buffer, whose first FetchWidth entries are offered to decode (wh_fetch_if).
// Timing (stage F3): a block at the queue head is cut in the cycle it is there, if the buffer
// has room for AlignWidth more; its instructions are offered to decode from the fetch
// buffer's flops in the next cycle (D1), so no cut logic lies in front of decode. Decode takes
// the offered group when ready. A redirect empties the buffer and drops the offered group,
// except the self-redirect, which keeps it; a commit redirect (flush_i) empties everything.
// A taken slot inside a 32-bit instruction (stale BTB entry) stops the aligner and raises a
// self-redirect to that instruction in the next cycle.
// After a fault slot nothing is delivered until a redirect.
module wh_fetch_align
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_fetch_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_i,
    input  logic                                flush_i,        // commit redirect
    input  redirect_t                           redirect_i,
    // Block queue head and its FTQ entry
    input  logic                                bq_valid_i,
    input  logic             [           127:0] bq_data_i,
    input  logic                                bq_fault_i,
    input  exc_cause_e                          bq_cause_i,
    input  ftq_idx_t                            bq_idx_i,
    input  logic                                bq_mop_hit_i,   // the MOP table held the block
    input  mop_ptr_t         [FetchParcels-1:0] bq_mop_ptrs_i,  // its pointer per parcel
    output logic                                bq_pop_o,
    input  ftq_start_t                          ra_start_i,
    input  ftq_pred_t                           ra_pred_i,
    // Pre-decode record
    output logic                                dec_we_o,
    output ftq_idx_t                            dec_idx_o,
    output ftq_decode_t                         dec_o,
    // Self-redirect
    output logic                                self_valid_o,
    output xlen_t                               self_pc_o,
    output ftq_idx_t                            self_idx_o,
    // Decode
           wh_fetch_if.fetch                    fetch_o,
    output logic                                bubble_o
);

  localparam int unsigned WinSize = FetchParcels + 1;  // saved half + the block's parcels
  localparam int unsigned PosWidth = $clog2(WinSize + 1);
  localparam int unsigned IbufPtrWidth = $clog2(IbufEntries);

  typedef logic [PosWidth-1:0] pos_t;
  typedef logic [IbufPtrWidth:0] ibuf_cnt_t;

  // Aligner state
  logic fresh_q;  // the head block has not been started
  pos_t pos_q;  // next window index of a started block
  logic half_valid_q;
  logic [15:0] half_q;
  xlen_t half_pc_q;
  mop_ptr_t half_mop_q;  // MOP pointer of the saved half's parcel (the instruction starts there)
  logic stopped_q;
  logic self_q;
  xlen_t self_pc_q;
  ftq_idx_t self_idx_q;

  // Fetch buffer
  fetch_slot_t ibuf_q[IbufEntries];
  logic [IbufPtrWidth-1:0] ibuf_rd_q;
  logic [IbufPtrWidth-1:0] ibuf_wr_q;
  ibuf_cnt_t ibuf_cnt_q;

  // Cut of this cycle
  logic [WinSize-1:0][15:0] win;
  mop_ptr_t [WinSize-1:0] win_mop;  // MOP pointer of each window parcel, 0 without a hit
  xlen_t base;
  pos_t first;
  pos_t last;
  logic adv;
  logic flush_all;
  fetch_slot_t [AlignWidth-1:0] cut_slot;
  logic [AlignWidth-1:0] cut_valid;
  pos_t [AlignWidth-1:0] cut_st;
  logic [AlignWidth-1:0] cut_is32;
  pos_t end_st;
  logic end_is32;
  logic end_valid;
  logic [WinSize-1:0] par_is32;  // the parcel's low bits mark a 32-bit encoding
  logic [WinSize-1:0] is_start;  // the parcel starts an instruction inside [first, last]
  logic block_done;
  logic straddle;
  logic bad_slot;
  ibuf_cnt_t push_n;
  ibuf_cnt_t pop_n;
  ibuf_cnt_t wr_n;  // slots written into the buffer

  function automatic logic [15:0] win_at(logic [WinSize-1:0][15:0] w, pos_t k);
    return (k < pos_t'(WinSize)) ? w[k] : 16'h0;
  endfunction

  // Window index to PC: index 0 is the saved half, index k the block's parcel k-1.
  function automatic xlen_t win_pc(xlen_t blk, xlen_t hpc, pos_t k);
    return (k == '0) ? hpc : blk + xlen_t'({k - 1'b1, 1'b0});
  endfunction

  // Calls as decode classifies them: JAL or JALR writing ra or t0, or C.JALR.
  function automatic logic is_call(logic [15:0] instr, logic is32);
    logic link;
    link = (instr[11:7] == 5'd1) || (instr[11:7] == 5'd5);
    if (is32) begin
      return ((instr[6:0] == OPC_JAL) || (instr[6:0] == OPC_JALR)) && link;
    end
    return (instr[15:12] == 4'b1001) && (instr[11:7] != '0) && (instr[6:2] == '0) &&
           (instr[1:0] == 2'b10);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Window and cut
  // ---------------------------------------------------------------------------------------
  always_comb begin
    win[0]     = half_q;
    win_mop[0] = half_mop_q;
    for (int k = 0; k < FetchParcels; k++) begin
      win[k+1]     = bq_data_i[16*k+:16];
      win_mop[k+1] = bq_mop_hit_i ? bq_mop_ptrs_i[k] : '0;
    end
  end

  function automatic mop_ptr_t win_mop_at(mop_ptr_t [WinSize-1:0] w, pos_t k);
    return (k < pos_t'(WinSize)) ? w[k] : '0;
  endfunction

  assign base = {ra_start_i.pc[XLEN-1:BlockOffWidth], {BlockOffWidth{1'b0}}};
  assign first = !fresh_q ? pos_q : (half_valid_q ? '0 :
                 pos_t'(ra_start_i.pc[BlockOffWidth-1:1]) + 1'b1);
  assign last = pos_t'(ra_pred_i.end_slot) + 1'b1;

  // Instruction starts in the window, found in parallel: a parcel in [first, last] starts an
  // instruction when it is `first` or the previous instruction ends just before it. The
  // starts are then packed into up to AlignWidth slots in order; the first start not packed
  // (cap reached, or a 32-bit start at the last parcel) is where the block goes on.
  for (genvar k = 0; k < WinSize; k++) begin : gen_start
    logic prev_end;
    logic in_range;
    assign par_is32[k] = (win[k][1:0] == 2'b11);
    if (k >= 2) begin : gen_prev2
      assign prev_end = (is_start[k-1] && !par_is32[k-1]) || (is_start[k-2] && par_is32[k-2]);
      assign in_range = (first <= pos_t'(k)) && (pos_t'(k) <= last);
    end else if (k == 1) begin : gen_prev1
      assign prev_end = is_start[0] && !par_is32[0];
      assign in_range = (first <= pos_t'(k)) && (pos_t'(k) <= last);
    end else begin : gen_prev0
      assign prev_end = 1'b0;
      assign in_range = (first == '0);  // last is at least 1
    end
    assign is_start[k] = in_range && ((pos_t'(k) == first) || prev_end);
  end

  always_comb begin
    int unsigned c;
    cut_valid = '0;
    cut_st    = '0;
    cut_is32  = '0;
    end_st    = '0;
    end_valid = 1'b0;
    end_is32  = 1'b0;
    c         = 0;
    for (int k = 0; k < WinSize; k++) begin
      if (is_start[k]) begin
        if ((c < AlignWidth) && (!par_is32[k] || (pos_t'(k) < last)) && !end_valid) begin
          cut_valid[c] = 1'b1;
          cut_st[c]    = pos_t'(k);
          cut_is32[c]  = par_is32[k];
        end else if (!end_valid) begin
          end_valid = 1'b1;
          end_st    = pos_t'(k);
          end_is32  = par_is32[k];
        end
        c++;
      end
    end
  end

  // The block ends when the cut passes its last parcel; a 32-bit start at the last parcel
  // either continues in the next block (fall-through) or contradicts the taken slot.
  assign block_done = !end_valid;
  assign straddle   = end_valid && (end_st == last) && end_is32 && !ra_pred_i.taken;
  assign bad_slot   = end_valid && (end_st == last) && end_is32 && ra_pred_i.taken;

  always_comb begin
    for (int i = 0; i < AlignWidth; i++) begin
      pos_t e;
      e = cut_st[i] + pos_t'(cut_is32[i]);
      cut_slot[i].pc = win_pc(base, half_pc_q, cut_st[i]);
      cut_slot[i].instr = cut_is32[i] ?
          {win_at(win, cut_st[i] + 1'b1), win_at(win, cut_st[i])} : {16'h0, win_at(win, cut_st[i])};
      cut_slot[i].is_rvc = !cut_is32[i];
      cut_slot[i].exc_valid = 1'b0;
      cut_slot[i].exc_cause = EXC_INSTR_ACCESS;
      cut_slot[i].exc_upper = 1'b0;
      cut_slot[i].ftq_idx = bq_idx_i;
      cut_slot[i].mop_ptr = win_mop_at(win_mop, cut_st[i]);
      if ((e == last) && ra_pred_i.taken) begin
        cut_slot[i].pred_kind   = ra_pred_i.kind;
        cut_slot[i].pred_taken  = 1'b1;
        cut_slot[i].pred_target = ra_pred_i.target;
      end else begin
        cut_slot[i].pred_kind   = ra_pred_i.hit_slots[slot_t'(e-1'b1)] ? BR_COND : BR_NONE;
        cut_slot[i].pred_taken  = 1'b0;
        cut_slot[i].pred_target = '0;
      end
      // A fault block gives one slot at the next instruction's PC. With a lower half saved
      // from the previous block, the fault is on the upper half of a 32-bit instruction
      // (the privileged specification's trap value is then the address of that half).
      if (bq_fault_i) begin
        cut_slot[i].pc          = half_valid_q ? half_pc_q : ra_start_i.pc;
        cut_slot[i].instr       = '0;
        cut_slot[i].is_rvc      = 1'b0;
        cut_slot[i].exc_valid   = 1'b1;
        cut_slot[i].exc_cause   = bq_cause_i;
        cut_slot[i].exc_upper   = half_valid_q;
        cut_slot[i].pred_kind   = BR_NONE;
        cut_slot[i].pred_taken  = 1'b0;
        cut_slot[i].pred_target = '0;
        cut_slot[i].mop_ptr     = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Advance
  // ---------------------------------------------------------------------------------------
  assign flush_all = redirect_i.valid && !redirect_i.keep_ibuf;
  assign adv = bq_valid_i && !stopped_q && !redirect_i.valid && !flush_i &&
               ((ibuf_cnt_t'(IbufEntries) - ibuf_cnt_q) >= ibuf_cnt_t'(AlignWidth));
  assign bq_pop_o = adv && (bq_fault_i || block_done || straddle);

  always_comb begin
    push_n = 0;
    if (adv) begin
      if (bq_fault_i) begin
        push_n = 1;
      end else begin
        for (int i = 0; i < AlignWidth; i++) begin
          push_n += ibuf_cnt_t'(cut_valid[i]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      fresh_q      <= 1'b1;
      pos_q        <= '0;
      half_valid_q <= 1'b0;
      stopped_q    <= 1'b0;
      self_q       <= 1'b0;
    end else begin
      self_q <= 1'b0;
      if (redirect_i.valid || flush_i) begin
        fresh_q      <= 1'b1;
        half_valid_q <= 1'b0;
        stopped_q    <= 1'b0;
      end else if (adv) begin
        if (bq_fault_i) begin
          fresh_q      <= 1'b1;
          half_valid_q <= 1'b0;
          stopped_q    <= 1'b1;
        end else begin
          fresh_q      <= bq_pop_o;
          pos_q        <= end_st;
          half_valid_q <= straddle;
          if (bad_slot) begin
            stopped_q <= 1'b1;
            self_q    <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && straddle) begin
      half_q     <= win[WinSize-1];
      half_pc_q  <= base + xlen_t'(FetchBlockBytes) - xlen_t'(2);
      half_mop_q <= win_mop[WinSize-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (adv && bad_slot) begin
      self_pc_q  <= win_pc(base, half_pc_q, end_st);
      self_idx_q <= bq_idx_i;
    end
  end

  assign self_valid_o = self_q;
  assign self_pc_o    = self_pc_q;
  assign self_idx_o   = self_idx_q;

  // Pre-decode of the delivered instructions: 32-bit starts inside this block, the end parcel
  // of each instruction (which numbers the entry's instructions for training), first call.
  always_comb begin
    dec_o        = '0;
    // Popped without a fault: no instruction of this entry is delivered after this cycle.
    dec_o.closed = bq_pop_o;
    for (int i = AlignWidth - 1; i >= 0; i--) begin
      if (cut_valid[i] && cut_is32[i] && (cut_st[i] != '0)) begin
        dec_o.start32[slot_t'(cut_st[i]-1'b1)] = 1'b1;
      end
      if (cut_valid[i]) begin
        dec_o.ends[slot_t'(cut_st[i]+pos_t'(cut_is32[i])-1'b1)] = 1'b1;
      end
      if (cut_valid[i] && is_call(cut_slot[i].instr[15:0], cut_is32[i])) begin
        dec_o.call_valid = 1'b1;
        dec_o.call_end   = slot_t'(cut_st[i] + pos_t'(cut_is32[i]) - 1'b1);
      end
    end
  end
  assign dec_we_o  = adv && !bq_fault_i;
  assign dec_idx_o = bq_idx_i;

  // ---------------------------------------------------------------------------------------
  // Fetch buffer
  // ---------------------------------------------------------------------------------------
  always_comb begin
    pop_n = 0;
    if (fetch_o.ready && !flush_all) begin
      pop_n = (ibuf_cnt_q > ibuf_cnt_t'(FetchWidth)) ? ibuf_cnt_t'(FetchWidth) : ibuf_cnt_q;
    end
  end

  assign wr_n = push_n;

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < AlignWidth; i++) begin
      if (ibuf_cnt_t'(i) < wr_n) begin
        ibuf_q[ibuf_wr_q+IbufPtrWidth'(i)] <= cut_slot[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i || flush_i || flush_all) begin
      ibuf_rd_q  <= '0;
      ibuf_wr_q  <= '0;
      ibuf_cnt_q <= '0;
    end else begin
      ibuf_rd_q  <= ibuf_rd_q + pop_n[IbufPtrWidth-1:0];
      ibuf_wr_q  <= ibuf_wr_q + wr_n[IbufPtrWidth-1:0];
      ibuf_cnt_q <= ibuf_cnt_q + wr_n - pop_n;
    end
  end

  always_comb begin
    for (int i = 0; i < FetchWidth; i++) begin
      fetch_o.valid[i] = (ibuf_cnt_t'(i) < ibuf_cnt_q);
      fetch_o.slot[i]  = ibuf_q[ibuf_rd_q+IbufPtrWidth'(i)];
    end
  end

  assign bubble_o = fetch_o.ready && !fetch_o.valid[0];

  logic unused_align;
  assign unused_align = ^{
    redirect_i.pc,
    redirect_i.ftq_idx,
    redirect_i.taken,
    redirect_i.kind,
    ra_start_i.ghist,
    ra_start_i.prev_br,
    ra_start_i.run,
    ra_start_i.run_prev,
    ra_start_i.ras_tos,
    ra_start_i.ras_cnt,
    ra_start_i.ras_top,
    ra_start_i.ras_below,
    ra_pred_i.way,
    ra_pred_i.way_match,
    ra_pred_i.way_slot
  };

endmodule
