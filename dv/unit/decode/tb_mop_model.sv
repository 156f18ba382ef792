// Reference model of macro-op detection, the MOP pointer table and formation, written from the
// decode unit specification: the detector searches the decoded stream directly (no distance
// encoding), the table is an associative array of whole entries, formation re-checks each
// pointer against the group.
class tb_mop_model;

  typedef struct {
    blk_t blk;
    int   parcel;
    uop_t u;
    bit   claimed;
  } inst_t;

  typedef struct {
    bit                   valid;
    bit [MopTagWidth-1:0] tag;
    mop_ptrs_t            ptrs;
  } entry_t;

  // Detector state since the last clear.
  inst_t stream[$];
  int next_eval;
  bit cur_vld;
  blk_t cur_blk;
  int cur_parcel;
  mop_ptrs_t cur_ptrs;
  // Write buffer: a second entry finished in one cycle, written in a later cycle.
  bit buf_vld;
  blk_t buf_blk;
  mop_ptrs_t buf_ptrs;
  int n_buffered;  // entries written from the buffer (cover point)

  // Table mirror, keyed by index.
  entry_t table_q[int];

  // Refusal totals.
  int n_cycle;
  int n_lastarr;
  int n_path;
  int n_split;
  int n_form_path;
  int n_pairs_formed;
  int n_pairs_trained;
  int n_trained_at[MopScope];  // accepted pairs by offset

  function new();
    clear();
    n_cycle = 0;
    n_lastarr = 0;
    n_path = 0;
    n_split = 0;
    n_form_path = 0;
    n_pairs_formed = 0;
    n_pairs_trained = 0;
    n_buffered = 0;
    n_xgroup = 0;
    foreach (n_trained_at[i]) n_trained_at[i] = 0;
  endfunction

  function void clear();
    stream.delete();
    next_eval = 0;
    cur_vld   = 0;
    buf_vld   = 0;
  endfunction

  static function blk_t blk_of(xlen_t pc);
    return blk_t'(pc[BlkLsb+:BlkWidth]);
  endfunction

  static function bit is_head_cand(uop_t u);
    return u.fu == FU_ALU && u.rd_valid && !u.exc_valid;
  endfunction

  static function bit is_long(uop_t u);
    return u.fu inside {FU_LD, FU_MUL, FU_DIV} || (u.fu == FU_ST && u.op != OP_STORE);
  endfunction

  static function bit is_taken(uop_t u);
    return u.op == OP_JAL || (u.br_kind == BR_COND && u.pred_taken);
  endfunction

  static function bit is_brk(uop_t u);
    return u.serialize || u.exc_valid;
  endfunction

  static function bit writes(uop_t u, areg_t r);
    return u.rd_valid && u.rd == r;
  endfunction

  // Whether `t` may be the tail of head register `r` (operand rules only).
  static function bit tail_reads(uop_t t, areg_t r);
    bit s1;
    bit s2;
    s1 = t.rs1_valid && t.rs1 == r;
    s2 = t.rs2_valid && t.rs2 == r;
    if (t.exc_valid) return 0;
    if (t.fu == FU_ALU || (t.fu == FU_BRU && t.br_kind == BR_COND)) return s1 || s2;
    if (t.fu == FU_ST && t.op == OP_STORE) return s1;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Detector: evaluate head h of the stream. Returns the pointer (offset 0: none).
  // ---------------------------------------------------------------------------------------
  function mop_ptr_t eval_head(int h, bit train);
    mop_ptr_t ptr;
    uop_t     hu;
    int       t;
    ptr = '0;
    hu  = stream[h].u;
    if (!is_head_cand(hu)) return ptr;
    t = -1;
    for (int k = 1; k < MopScope; k++) begin
      bit blocked;
      bit clob;
      blocked = 0;
      clob    = 0;
      for (int m = h + 1; m < h + k; m++) begin
        if (is_brk(stream[m].u)) blocked = 1;
        if (writes(stream[m].u, hu.rd)) clob = 1;
      end
      if (blocked || clob) break;
      if (tail_reads(stream[h+k].u, hu.rd)) begin
        t = h + k;
        break;
      end
    end
    if (t < 0) return ptr;
    begin
      uop_t tu;
      int   n_taken;
      bit   ckpt;
      bit   head_out;
      bit   ext_between;
      bit   ext_long;
      tu       = stream[t].u;
      n_taken  = 0;
      ckpt     = 0;
      head_out = 0;
      for (int m = h + 1; m < t; m++) begin
        uop_t mu;
        mu = stream[m].u;
        if (is_taken(mu)) n_taken++;
        if (mu.fu == FU_BRU && mu.op != OP_JAL) ckpt = 1;
        if ((mu.rs1_valid && mu.rs1 == hu.rd) || (mu.rs2_valid && mu.rs2 == hu.rd)) head_out = 1;
      end
      ext_between = 0;
      ext_long    = 0;
      for (int src = 0; src < 2; src++) begin
        bit    v;
        areg_t r;
        v = src ? tu.rs2_valid : tu.rs1_valid;
        r = src ? tu.rs2 : tu.rs1;
        if (v && r != hu.rd) begin
          // Nearest older writer within the scope of the tail.
          for (int m = t - 1; m >= 0 && m >= t - int'(MopScope) + 1; m--) begin
            if (writes(stream[m].u, r)) begin
              if (m > h) ext_between = 1;
              else if (is_long(stream[m].u)) ext_long = 1;
              break;
            end
          end
        end
      end
      if (ckpt || n_taken > 1) begin
        if (train) n_path++;
      end else if (ext_between && head_out) begin
        if (train) n_cycle++;
      end else if (ext_between || ext_long) begin
        if (train) n_lastarr++;
      end else begin
        ptr.ctrl   = (n_taken == 1);
        ptr.offset = MopOffsetWidth'(t - h);
        if (train) n_pairs_trained++;
        if (train) n_trained_at[t-h]++;
      end
    end
    return ptr;
  endfunction

  // One cycle of the detector's write stage: `arrived` when a group reaches the evaluation
  // stage this cycle. Returns 1 and the entry when a table write results (written in the next
  // cycle): the first entry finished this cycle, else the buffered one. A second entry
  // finished this cycle goes into the buffer when it is empty or drains now; a third is lost.
  function bit write_stage(bit arrived, uop_t us[$], bit train, output blk_t wblk,
                           output mop_ptrs_t wptrs);
    bit        first;
    bit        second;
    blk_t      blk2;
    mop_ptrs_t ptrs2;
    bit        drain;
    first  = 0;
    second = 0;
    if (arrived) first = arrive(us, train, wblk, wptrs, second, blk2, ptrs2);
    if (!first && buf_vld) begin
      wblk  = buf_blk;
      wptrs = buf_ptrs;
    end
    drain = buf_vld && !first;
    if (second && (!buf_vld || drain)) begin
      buf_vld  = 1;
      buf_blk  = blk2;
      buf_ptrs = ptrs2;
    end else if (drain) begin
      buf_vld = 0;
    end
    if (drain && train) n_buffered++;
    return (first || drain) && train;
  endfunction

  // A group arrives at the detector's evaluation stage. Returns 1 and the first entry finished
  // (a pass through a block ended), with the second one in emitted2/wblk2/wptrs2.
  function bit arrive(uop_t us[$], bit train, output blk_t wblk, output mop_ptrs_t wptrs,
                      output bit emitted2, output blk_t wblk2, output mop_ptrs_t wptrs2);
    bit emitted;
    emitted  = 0;
    emitted2 = 0;
    wblk     = '0;
    wptrs    = '0;
    wblk2    = '0;
    wptrs2   = '0;
    foreach (us[i]) begin
      inst_t e;
      e.blk     = blk_of(us[i].pc);
      e.parcel  = int'(us[i].pc[3:1]);
      e.u       = us[i];
      e.claimed = 0;
      stream.push_back(e);
    end
    while (next_eval + int'(MopScope) - 1 < stream.size()) begin
      mop_ptr_t p;
      int       h;
      h = next_eval;
      p = eval_head(h, train);
      if (!(cur_vld && cur_blk == stream[h].blk && stream[h].parcel > cur_parcel)) begin
        if (cur_vld && !emitted) begin
          emitted = 1;
          wblk    = cur_blk;
          wptrs   = cur_ptrs;
        end else if (cur_vld && !emitted2) begin
          emitted2 = 1;
          wblk2    = cur_blk;
          wptrs2   = cur_ptrs;
        end
        cur_ptrs = '0;
      end
      cur_vld    = 1;
      cur_blk    = stream[h].blk;
      cur_parcel = stream[h].parcel;
      cur_ptrs[stream[h].parcel] = p;
      next_eval++;
    end
    // Records older than the scope of every future tail are no longer needed.
    while (next_eval > int'(MopScope) + 2) begin
      void'(stream.pop_front());
      next_eval--;
    end
    return emitted;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Table mirror
  // ---------------------------------------------------------------------------------------
  static function int key_of(blk_t b);
    return int'(b.idx);
  endfunction

  function void table_write(blk_t b, mop_ptrs_t ptrs);
    entry_t e;
    e.valid = 1;
    e.tag = b.tag;
    e.ptrs = ptrs;
    table_q[key_of(b)] = e;
  endfunction

  function void table_invalidate();
    table_q.delete();
  endfunction

  // Entry of block b if present and tagged b.
  function bit table_read(blk_t b, output mop_ptrs_t ptrs);
    ptrs = '0;
    if (!table_q.exists(key_of(b))) return 0;
    if (!table_q[key_of(b)].valid || table_q[key_of(b)].tag != b.tag) return 0;
    ptrs = table_q[key_of(b)].ptrs;
    return 1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Formation. A pair is checked on the instruction stream: the head, the instructions between
  // it and the tail in program order, and the tail.
  // ---------------------------------------------------------------------------------------
  typedef struct {
    uop_t     head;
    mop_ptr_t ptr;
    int       tpos;        // slot of the tail in the next group
    uop_t     between[$];  // instructions after the head in its own group
  } pend_t;

  pend_t pend_q[$];  // heads of the last group that left, whose tail is in the next group
  int n_xgroup;  // pairs formed with a pending head

  function void pend_clear();
    pend_q.delete();
  endfunction

  // Path and pairing rules of the pair (hu, tu) with the instructions between.
  static function void check_pair(uop_t hu, uop_t tu, mop_ptr_t ptr, uop_t between[$],
                                  output bit path_bad, output bit ok);
    int n_taken;
    bit ckpt;
    n_taken = 0;
    ckpt    = 0;
    ok      = tail_reads(tu, hu.rd);
    foreach (between[i]) begin
      uop_t mu;
      mu = between[i];
      if (is_taken(mu)) n_taken++;
      if (mu.fu == FU_BRU && mu.op != OP_JAL) ckpt = 1;
      if (is_brk(mu)) ok = 0;
      if (writes(mu, hu.rd)) ok = 0;
      if (tu.rs1_valid && tu.rs1 != hu.rd && writes(mu, tu.rs1)) ok = 0;
      if (tu.rs2_valid && tu.rs2 != hu.rd && writes(mu, tu.rs2)) ok = 0;
    end
    path_bad = ckpt || n_taken > 1 || (n_taken == 1) != ptr.ctrl;
  endfunction

  // Formation of one group that leaves decode: n_vis slots visible, n of them kept after the
  // redirect drop, `redir` when a decode redirect was found. First the pending heads of the
  // previous group find their tails here; then the pairs inside the group, oldest head first.
  // Returns in cut the slot from which the group stays in decode (-1: none): the oldest head
  // other than slot 0 whose tail lies beyond the visible slots, whose offset fits a group, and
  // that no formed pair spans. A head that leaves with its tail past the slots that leave is
  // pending when no redirect is sent and the tail is within the next group's slots; else it
  // is refused as split. Refusals are counted only for heads that leave.
  function void form(input uop_t us_in[DecodeWidth], input int n, input int n_vis,
                     input mop_ptr_t ptrs[DecodeWidth], input bit grouping_off, input bit redir,
                     output uop_t us[DecodeWidth], output int n_split_g, output int n_path_g,
                     output int cut);
    bit    claimed                                                    [DecodeWidth];
    bit    split                                                      [DecodeWidth];
    bit    path                                                       [DecodeWidth];
    int    reach;  // last slot claimed by a pending head, -1 for none
    int    n_leave;
    bit    redir_sent;
    pend_t next_q                                                     [          $];
    us = us_in;
    n_split_g = 0;
    n_path_g = 0;
    cut = -1;
    reach = -1;
    for (int i = 0; i < DecodeWidth; i++) begin
      claimed[i] = 0;
      split[i] = 0;
      path[i] = 0;
      us[i].mop_head = 0;
      us[i].mop_offset = 0;
      us[i].mop_tail = 0;
    end
    if (grouping_off) begin
      pend_q.delete();
      return;
    end
    foreach (pend_q[i]) begin
      int   r;
      uop_t between  [$];
      bit   path_bad;
      bit   ok;
      r = pend_q[i].tpos;
      if (r >= n) begin
        n_split_g++;
        continue;
      end
      between = pend_q[i].between;
      for (int m = 0; m < r; m++) between.push_back(us[m]);
      check_pair(pend_q[i].head, us[r], pend_q[i].ptr, between, path_bad, ok);
      if (path_bad) begin
        n_path_g++;
      end else if (ok && !claimed[r]) begin
        us[r].mop_tail = 1;
        claimed[r] = 1;
        if (r > reach) reach = r;
        n_xgroup++;
      end
    end
    for (int h = 0; h < n; h++) begin
      int   t;
      uop_t between  [$];
      bit   path_bad;
      bit   ok;
      if (ptrs[h].offset == 0 || claimed[h] || !is_head_cand(us[h])) continue;
      t = h + int'(ptrs[h].offset);
      if (t >= n) begin
        split[h] = 1;
        continue;
      end
      for (int m = h + 1; m < t; m++) between.push_back(us[m]);
      check_pair(us[h], us[t], ptrs[h], between, path_bad, ok);
      if (path_bad) begin
        path[h] = 1;
        continue;
      end
      if (ok && !claimed[t]) begin
        us[h].mop_head   = 1;
        us[h].mop_offset = MopOffsetWidth'(t - h);
        us[t].mop_tail   = 1;
        claimed[t]       = 1;
      end
    end
    // Cut: a split head whose tail is not visible (not one dropped by a redirect).
    for (int h = 1; h < n && cut < 0; h++) begin
      bit spanned;
      int t;
      t = h + int'(ptrs[h].offset);
      if (!split[h] || t < n_vis || int'(ptrs[h].offset) >= DecodeWidth) continue;
      spanned = (reach >= h);
      for (int p = 0; p < h; p++) begin
        if (us[p].mop_head && p + int'(us[p].mop_offset) >= h) spanned = 1;
      end
      if (!spanned) cut = h;
    end
    n_leave    = (cut >= 0) ? cut : n;
    redir_sent = redir && cut < 0;
    for (int h = 0; h < n; h++) begin
      int t;
      t = h + int'(ptrs[h].offset);
      if (h >= n_leave) begin
        us[h].mop_head   = 0;
        us[h].mop_offset = 0;
        us[h].mop_tail   = 0;
      end else if (split[h] && t >= n_vis && !redir_sent && t - n_leave < DecodeWidth) begin
        pend_t e;
        e.head = us[h];
        e.ptr  = ptrs[h];
        e.tpos = t - n_leave;
        for (int m = h + 1; m < n_leave; m++) e.between.push_back(us[m]);
        next_q.push_back(e);
        us[h].mop_head   = 1;
        us[h].mop_offset = ptrs[h].offset;
      end else begin
        n_split_g += int'(split[h]);
        n_path_g += int'(path[h]);
      end
    end
    pend_q = next_q;
  endfunction

endclass
