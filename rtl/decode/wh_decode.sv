// Decode unit: stage D1 between fetch and rename, with the MOP formation check of the group,
// the group cut, the MOP pointer table (looked up by fetch) and, off the critical path, the
// MOP detector that trains the table.
// Latency: one stage. The D1 group is the held slots followed by the fetch group being taken
// (wh_decode_hold); the slots that leave are written into the decode_o register, which holds
// them until decode_o.ready (valid/ready on the whole group). A cut (a head whose tail falls
// beyond the group) sends only the slots before the head and holds the rest; a head whose tail
// is in the next group leaves pending (wh_mop_pend), its tail marked there. fetch_i.ready is
// high when that register is empty or being taken, no decode redirect is being sent and fewer
// than a group of slots are held.
// Redirect: decided in D1 for the oldest slot that needs it (younger slots are dropped), sent
// when that slot leaves: registered, and a one-cycle pulse on redirect_o in the next cycle; the
// fetch group of that cycle is not taken. br_kill or flush_all clears the register, the held
// slots, the pending redirect and heads and the detector; the fetch group then is not taken.
// MOP table: served to fetch (mop_lookup_i: request in t, response in t+1), which carries each
// slot's pointer in fetch_slot_t.mop_ptr; trained by the detector; ctrl_i.fence_i invalidates
// it, ctrl_i.grouping_off stops pairing and training. Events are registered except
// EV_DECODE_REDIRECT, counted with the pulse.
module wh_decode
  import wh_cfg_pkg::*;
  import wh_pkg::*;
  import wh_decode_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_i,
          wh_fetch_if.decode         fetch_i,       // group from fetch
          wh_decode_if.decode        decode_o,      // decoded group to rename
          wh_redirect_if.source      redirect_o,    // decode correction of a fetch prediction
          wh_flush_if.sink           flush_i,       // br_kill or flush_all: drop everything held
          wh_mop_lookup_if.mop_table mop_lookup_i,  // fetch's MOP pointer table lookups
          wh_ctrl_if.sink            ctrl_i,        // grouping_off, fence_i (MOP table invalidate)
          wh_perf_if.source          perf_o         // redirect and MOP refusal events
);

  localparam int unsigned Slots = DecodeWidth;

  if (FetchWidth != DecodeWidth) begin : gen_param_check
    $error("wh_decode: FetchWidth must equal DecodeWidth");
  end

  logic kill;
  assign kill = flush_i.br_kill || flush_i.flush_all;

  // The D1 group: held slots first, then the fetch group being taken (wh_decode_hold).
  logic        [Slots-1:0] grp_valid;
  fetch_slot_t [Slots-1:0] grp_slot;
  mop_ptr_t    [Slots-1:0] grp_ptr;

  // ---------------------------------------------------------------------------------------
  // Expansion and decode of each slot
  // ---------------------------------------------------------------------------------------
  uop_t        [Slots-1:0] dec_uop;  // decoded, before redirect correction and pairing
  xlen_t       [Slots-1:0] fall_pc;  // address of the next sequential instruction
  xlen_t       [Slots-1:0] jal_target;
  logic        [Slots-1:0] is_jal;  // JAL or C.J
  logic        [Slots-1:0] is_ctrl;  // branch or jump opcode (reserved RVC encodings excluded)
  logic        [Slots-1:0] jal_pred_ok;  // fetch predicted the JAL taken to its target

  // A J-type offset spans JalLoBits bits: the target's low bits come from a short add, and the
  // high bits equal the pc's unless the add carries across; the prediction check uses both
  // parts without waiting for the full add. A target in another 2^JalLoBits-byte region
  // counts as unpredicted (a redundant redirect), and a prediction wrong only in its high bits
  // that still matches the pc's is left to the branch unit, which checks every JAL target.
  localparam int unsigned JalLoBits = 21;

  // Offset of a JAL or C.J taken straight from the raw bits, in parallel with decode.
  function automatic logic [31:0] jal_offset(logic [31:2] raw, logic rvc);
    logic [31:0] off;
    if (rvc) begin
      off = {{21{raw[12]}}, raw[8], raw[10:9], raw[6], raw[7], raw[2], raw[11], raw[5:3], 1'b0};
    end else begin
      off = {{12{raw[31]}}, raw[19:12], raw[20], raw[30:21], 1'b0};
    end
    return off;
  endfunction

  for (genvar s = 0; s < Slots; s++) begin : gen_slot
    fetch_slot_t        fs;
    logic        [31:0] expanded;
    logic               rvc_illegal;
    logic        [31:0] word;
    uop_t               base;
    logic               base_illegal;

    assign fs = grp_slot[s];
    assign grp_ptr[s] = fs.mop_ptr;

    // The BTB's kind is not needed: decode classifies the instruction itself.
    logic unused_pred_kind;
    assign unused_pred_kind = ^fs.pred_kind;

    wh_rvc_expand i_rvc_expand (
        .instr_i  (fs.instr[15:0]),
        .instr_o  (expanded),
        .illegal_o(rvc_illegal)
    );

    assign word = fs.is_rvc ? expanded : fs.instr;

    wh_instr_decode i_instr_decode (
        .instr_i  (word),
        .uop_o    (base),
        .illegal_o(base_illegal)
    );

    // An instruction that cannot execute (fetch fault, reserved RVC encoding) leaves as an
    // exception with no operands; the fetch cause takes precedence.
    logic exc_any;
    assign exc_any = fs.exc_valid || base_illegal || (fs.is_rvc && rvc_illegal);

    always_comb begin
      if (exc_any) begin
        dec_uop[s]           = '0;
        dec_uop[s].fu        = FU_SYS;
        dec_uop[s].op        = OP_FENCE;
        dec_uop[s].exc_valid = 1'b1;
        dec_uop[s].exc_cause = fs.exc_valid ? fs.exc_cause : EXC_ILLEGAL_INSTR;
        // A fetch fault on the second half of a 32-bit instruction (trap value pc + 2).
        dec_uop[s].exc_upper = fs.exc_valid && fs.exc_upper;
      end else begin
        dec_uop[s] = base;
      end
      dec_uop[s].pc          = fs.pc;
      dec_uop[s].instr       = fs.is_rvc ? {16'b0, fs.instr[15:0]} : fs.instr;
      dec_uop[s].is_rvc      = fs.is_rvc;
      dec_uop[s].pred_taken  = fs.pred_taken;
      dec_uop[s].pred_target = fs.pred_target;
      dec_uop[s].ftq_idx     = fs.ftq_idx;
    end

    // Control transfers from the opcode bits, ahead of the full decode.
    logic                 word_ok;
    logic [         31:0] jal_off;
    logic [JalLoBits-1:1] jal_lo;  // bit 0 of an offset is zero: no carry from it

    assign word_ok = !fs.exc_valid && !(fs.is_rvc && rvc_illegal);
    assign is_ctrl[s] = word_ok && ((word[6:0] == OPC_BRANCH) || (word[6:0] == OPC_JAL) ||
                                    (word[6:0] == OPC_JALR));
    assign is_jal[s] = word_ok && (word[6:0] == OPC_JAL);

    assign fall_pc[s] = fs.pc + (fs.is_rvc ? xlen_t'(2) : xlen_t'(4));
    assign jal_off = jal_offset(fs.instr[31:2], fs.is_rvc);
    assign jal_target[s] = fs.pc + sext32(jal_off);
    assign jal_lo = fs.pc[JalLoBits-1:1] + jal_off[JalLoBits-1:1];
    assign jal_pred_ok[s] = fs.pred_taken &&
        (fs.pred_target[JalLoBits-1:1] == jal_lo) &&
        (fs.pred_target[XLEN-1:JalLoBits] == fs.pc[XLEN-1:JalLoBits]);
  end

  // ---------------------------------------------------------------------------------------
  // Decode redirect: the oldest slot that needs one; younger slots are dropped.
  // ---------------------------------------------------------------------------------------
  logic     [Slots-1:0] need_ft;  // predicted taken on a non-control instruction
  logic     [Slots-1:0] need_jal;  // JAL not predicted taken to its target
  logic     [Slots-1:0] keep;
  logic                 redir;
  xlen_t                redir_pc;
  logic                 redir_taken;
  br_kind_e             redir_kind;
  ftq_idx_t             redir_ftq;
  uop_t     [Slots-1:0] fix_uop;  // decoded with the prediction as corrected by decode

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      need_ft[s]  = grp_valid[s] && !grp_slot[s].exc_valid && grp_slot[s].pred_taken && !is_ctrl[s];
      need_jal[s] = grp_valid[s] && is_jal[s] && !jal_pred_ok[s];
    end
  end

  always_comb begin
    keep        = grp_valid;
    redir       = 1'b0;
    redir_pc    = fall_pc[0];
    redir_taken = 1'b0;
    redir_kind  = BR_NONE;
    redir_ftq   = grp_slot[0].ftq_idx;
    fix_uop     = dec_uop;
    for (int unsigned s = 0; s < Slots; s++) begin
      if (redir) begin
        keep[s] = 1'b0;
      end else if (need_ft[s] || need_jal[s]) begin
        redir                  = 1'b1;
        redir_pc               = need_jal[s] ? jal_target[s] : fall_pc[s];
        redir_taken            = need_jal[s];
        redir_kind             = dec_uop[s].br_kind;
        redir_ftq              = grp_slot[s].ftq_idx;
        fix_uop[s].pred_taken  = need_jal[s];
        fix_uop[s].pred_target = need_jal[s] ? jal_target[s] : grp_slot[s].pred_target;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Handshakes and kills
  // ---------------------------------------------------------------------------------------
  logic [Slots-1:0] out_valid_q;
  uop_t [Slots-1:0] out_uop_q;
  logic             redir_q;
  logic             out_fire;
  logic             adv;  // the output register can take a group
  logic             hold_full;
  logic             fetch_take;
  logic             in_fire;  // the D1 group leaves into the output register
  logic [Slots-1:0] cut;  // from mop_form: the slot from which the group stays in D1
  logic [Slots-1:0] leave;  // slots older than the cut
  logic             redir_send;  // a decode redirect leaves with the group

  assign out_fire      = (out_valid_q != '0) && decode_o.ready;
  assign adv           = ((out_valid_q == '0) || decode_o.ready) && !redir_q && !rst_i;
  assign fetch_i.ready = adv && !hold_full;
  assign fetch_take    = fetch_i.valid[0] && fetch_i.ready && !kill;
  assign in_fire       = adv && grp_valid[0] && !kill;

  // A cut slot is kept (it precedes any decode redirect slot), so a redirect of the group is
  // sent only when no cut is made; otherwise its slot is decoded again in the next cycle.
  always_comb begin
    logic stay;
    stay = 1'b0;
    for (int unsigned s = 0; s < Slots; s++) begin
      stay     = stay || cut[s];
      leave[s] = !stay;
    end
  end

  assign redir_send = redir && (cut == '0);

  // ---------------------------------------------------------------------------------------
  // MOP pointer table: looked up by fetch, trained by the detector
  // ---------------------------------------------------------------------------------------
  logic      det_wr;
  blk_t      det_wr_blk;
  mop_ptrs_t det_wr_ptrs;

  wh_mop_table i_mop_table (
      .clk_i    (clk_i),
      .rst_i    (rst_i),
      .req_i    (mop_lookup_i.req),
      .blk_pc_i (mop_lookup_i.blk_pc),
      .hit_o    (mop_lookup_i.hit),
      .ptrs_o   (mop_lookup_i.ptrs),
      .wr_i     (det_wr),
      .wr_blk_i (det_wr_blk),
      .wr_ptrs_i(det_wr_ptrs),
      .inval_i  (ctrl_i.fence_i)
  );

  // ---------------------------------------------------------------------------------------
  // Held slots and the D1 group
  // ---------------------------------------------------------------------------------------
  wh_decode_hold #(
      .Slots(Slots)
  ) i_hold (
      .clk_i        (clk_i),
      .rst_i        (rst_i),
      .clear_i      (kill),
      .fetch_valid_i(fetch_i.valid),
      .fetch_slot_i (fetch_i.slot),
      .fetch_take_i (fetch_take),
      .grp_valid_o  (grp_valid),
      .grp_slot_o   (grp_slot),
      .fire_i       (in_fire),
      .cut_i        (cut),
      .drop_i       (redir_send),
      .full_o       (hold_full)
  );

  // ---------------------------------------------------------------------------------------
  // Formation check of the group
  // ---------------------------------------------------------------------------------------
  logic [Slots-1:0]                     mop_head;
  logic [Slots-1:0][MopOffsetWidth-1:0] mop_offset;
  logic [Slots-1:0]                     mop_tail;
  logic [Slots-1:0]                     refuse_split;
  logic [Slots-1:0]                     refuse_path;
  logic [Slots-1:0]                     beyond;
  logic [Slots-1:0]                     pend_claim;
  logic [Slots-1:0]                     pend_reach;
  logic [Slots-1:0]                     pend_head;
  logic [Slots-1:0]                     res_split;
  logic [Slots-1:0]                     res_path;
  logic [Slots-1:0]                     leave_slot;

  assign leave_slot = grp_valid & keep & leave;

  wh_mop_form #(
      .Slots(Slots)
  ) i_mop_form (
      .valid_i       (grp_valid),
      .keep_i        (keep),
      .uop_i         (dec_uop),
      .ptr_i         (grp_ptr),
      .grouping_off_i(ctrl_i.grouping_off),
      .pend_claim_i  (pend_claim),
      .pend_reach_i  (pend_reach),
      .mop_head_o    (mop_head),
      .mop_offset_o  (mop_offset),
      .mop_tail_o    (mop_tail),
      .refuse_split_o(refuse_split),
      .refuse_path_o (refuse_path),
      .beyond_o      (beyond),
      .cut_o         (cut)
  );

  // Heads whose tail is in the next group that leaves decode.
  wh_mop_pend #(
      .Slots(Slots)
  ) i_mop_pend (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .clear_i       (kill),
      .valid_i       (grp_valid),
      .keep_i        (keep),
      .uop_i         (dec_uop),
      .ptr_i         (grp_ptr),
      .grouping_off_i(ctrl_i.grouping_off),
      .claim_o       (pend_claim),
      .reach_o       (pend_reach),
      .fire_i        (in_fire),
      .leave_i       (leave_slot),
      .redir_i       (redir_send),
      .beyond_i      (beyond),
      .pend_o        (pend_head),
      .res_split_o   (res_split),
      .res_path_o    (res_path)
  );

  // ---------------------------------------------------------------------------------------
  // Output register and redirect register
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (rst_i || kill) begin
      out_valid_q <= '0;
    end else if (in_fire) begin
      out_valid_q <= keep & leave;
    end else if (decode_o.ready) begin
      out_valid_q <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire) begin
      for (int unsigned s = 0; s < Slots; s++) begin
        out_uop_q[s]            <= fix_uop[s];
        out_uop_q[s].mop_head   <= mop_head[s] || pend_head[s];
        out_uop_q[s].mop_offset <= pend_head[s] ? grp_ptr[s].offset : mop_offset[s];
        out_uop_q[s].mop_tail   <= mop_tail[s];
      end
    end
  end

  assign decode_o.valid = out_valid_q;
  assign decode_o.uop   = out_uop_q;

  xlen_t    redir_pc_q;
  logic     redir_taken_q;
  br_kind_e redir_kind_q;
  ftq_idx_t redir_ftq_q;

  always_ff @(posedge clk_i) begin
    if (rst_i || kill) begin
      redir_q <= 1'b0;
    end else begin
      redir_q <= in_fire && redir_send;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_fire && redir_send) begin
      redir_pc_q    <= redir_pc;
      redir_taken_q <= redir_taken;
      redir_kind_q  <= redir_kind;
      redir_ftq_q   <= redir_ftq;
    end
  end

  assign redirect_o.valid   = redir_q && !kill;
  assign redirect_o.pc      = redir_pc_q;
  assign redirect_o.ftq_idx = redir_ftq_q;
  assign redirect_o.taken   = redir_taken_q;
  assign redirect_o.kind    = redir_kind_q;

  // ---------------------------------------------------------------------------------------
  // MOP detector, fed by the groups rename takes
  // ---------------------------------------------------------------------------------------
  logic [Slots-1:0] det_in_valid;
  logic [      2:0] det_ref_cycle;
  logic [      2:0] det_ref_lastarr;
  logic [      2:0] det_ref_path;

  assign det_in_valid = (out_fire && !kill) ? out_valid_q : '0;

  wh_mop_detect #(
      .Slots(Slots)
  ) i_mop_detect (
      .clk_i        (clk_i),
      .rst_i        (rst_i),
      .in_valid_i   (det_in_valid),
      .in_uop_i     (out_uop_q),
      .clear_i      (kill || ctrl_i.fence_i),
      .train_i      (!ctrl_i.grouping_off),
      .wr_o         (det_wr),
      .wr_blk_o     (det_wr_blk),
      .wr_ptrs_o    (det_wr_ptrs),
      .ref_cycle_o  (det_ref_cycle),
      .ref_lastarr_o(det_ref_lastarr),
      .ref_path_o   (det_ref_path)
  );

  // ---------------------------------------------------------------------------------------
  // Performance events
  // ---------------------------------------------------------------------------------------
  // Formation refusals of a cycle: the heads of the group that leaves (split, path) and the
  // pending heads of the previous group that this group refuses (split, path).
  localparam int unsigned RefCntWidth = $clog2(2 * Slots + 1);
  localparam int unsigned CarryWidth = 4;
  localparam int unsigned SumWidth = CarryWidth + 2;

  typedef logic [RefCntWidth-1:0] ref_cnt_t;
  typedef logic [CarryWidth-1:0] carry_t;
  typedef logic [SumWidth-1:0] sum_t;

  ref_cnt_t split_cnt_q;
  ref_cnt_t path_cnt_q;
  ref_cnt_t split_cnt_d;
  ref_cnt_t path_cnt_d;

  always_comb begin
    split_cnt_d = '0;
    path_cnt_d  = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      split_cnt_d = split_cnt_d + ref_cnt_t'(refuse_split[s] && leave[s] && !pend_head[s]);
      split_cnt_d = split_cnt_d + ref_cnt_t'(res_split[s]);
      path_cnt_d  = path_cnt_d + ref_cnt_t'(refuse_path[s] && leave[s]);
      path_cnt_d  = path_cnt_d + ref_cnt_t'(res_path[s]);
    end
    if (!in_fire) begin
      split_cnt_d = '0;
      path_cnt_d  = '0;
    end
  end

  // EV_MOP_REFUSED and EV_MOP_REF_SPLIT can exceed the 3-bit increment in one cycle; the
  // excess is carried into later cycles (saturating, far beyond what a program sustains).
  function automatic logic [2:0] inc_part(sum_t total);
    return (total > sum_t'(7)) ? 3'd7 : total[2:0];
  endfunction

  function automatic carry_t carry_part(sum_t total);
    sum_t rest;
    rest = total - sum_t'(inc_part(total));
    return (rest > sum_t'({CarryWidth{1'b1}})) ? '1 : carry_t'(rest);
  endfunction

  carry_t       refused_carry_q;
  carry_t       split_carry_q;
  sum_t         refused_total;
  sum_t         split_total;
  logic   [2:0] refused_out;
  logic   [2:0] split_out;

  always_comb begin
    refused_total = sum_t'(refused_carry_q) + sum_t'(split_cnt_q) + sum_t'(path_cnt_q) +
                    sum_t'(det_ref_cycle) + sum_t'(det_ref_lastarr) + sum_t'(det_ref_path);
    split_total = sum_t'(split_carry_q) + sum_t'(split_cnt_q);
    refused_out = inc_part(refused_total);
    split_out = inc_part(split_total);
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      split_cnt_q     <= '0;
      path_cnt_q      <= '0;
      refused_carry_q <= '0;
      split_carry_q   <= '0;
    end else begin
      split_cnt_q     <= split_cnt_d;
      path_cnt_q      <= path_cnt_d;
      refused_carry_q <= carry_part(refused_total);
      split_carry_q   <= carry_part(split_total);
    end
  end

  always_comb begin
    perf_o.inc                     = '0;
    perf_o.inc[EV_DECODE_REDIRECT] = {2'b0, redirect_o.valid};
    perf_o.inc[EV_MOP_REFUSED]     = refused_out;
    perf_o.inc[EV_MOP_REF_CYCLE]   = det_ref_cycle;
    perf_o.inc[EV_MOP_REF_LASTARR] = det_ref_lastarr;
    perf_o.inc[EV_MOP_REF_SPLIT]   = split_out;
  end

endmodule
