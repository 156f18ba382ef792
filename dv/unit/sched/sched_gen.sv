// Dispatch generator of the scheduler bench: plays rename. It draws random dependence graphs of
// single ops and pairs (or one dependence chain), allocates tags, ROB identifiers and branch
// checkpoints, gives every op the mask of the older unresolved branches, sets the source ready
// bits the way rename's busy table does, and dispatches heads whose tails it attaches (or not)
// in the next cycle.
class sched_gen;
  sched_model m;
  int mode;  // MODE_* below
  int unsigned remaining;  // entries still to dispatch in this phase
  int unsigned disp_pct = 70;
  sched_op chain[$];  // chain ops in program order (chain modes)

  localparam int ModeRandom = 0;
  localparam int ModeChainAlu = 1;
  localparam int ModeChainPair = 2;
  localparam int ModeChainsAlu = 3;  // `chains` interleaved chains of single ALU ops
  // `chains` interleaved chains (one per dispatch slot) that alternate a pair formed across
  // rename groups (heads pending in one group, tails attached in the next) and a single op
  localparam int ModeChainsMix = 4;
  localparam int ModeChainsPair = 5;  // `chains` interleaved chains of pairs
  bit mix_singles;  // ModeChainsMix: the next group is the chains' single ops
  int unsigned chains = 1;
  // Pending heads written in the last cycle, per dispatch slot, and the producers older than
  // each (sources its tail may take)
  sched_op pend_prev[DecodeWidth];
  preg_t pend_pool[DecodeWidth][$];
  bit no_ckpt;  // ops built now take no checkpoint (between a head and its tail)
  preg_t pool_before[$];
  // This cycle's attach, per slot, as driven
  bit att_valid[DecodeWidth];
  exec_uop_t att_tail[DecodeWidth];
  bit att_src_valid[DecodeWidth];
  preg_t att_src_tag[DecodeWidth];
  bit att_src_ready[DecodeWidth];
  int unsigned pending_pct = 0;  // percent of single ALU ops dispatched as pending heads

  function new(sched_model m);
    this.m = m;
  endfunction

  function void start(int mode, int unsigned n, int unsigned nchains = 1);
    this.mode = mode;
    remaining = n;
    chains = nchains;
    chain.delete();
    mix_singles = 0;
    m.pool_drop_all();
    m.pool_size = (mode == ModeRandom) ? 6 : nchains;
  endfunction

  function op_e rand_op(fu_e fu);
    unique case (fu)
      FU_ALU:  return op_e'($urandom_range(int'(OP_ADD), int'(OP_AUIPC)));
      FU_BRU:  return op_e'($urandom_range(int'(OP_BEQ), int'(OP_JALR)));
      FU_MUL:  return op_e'($urandom_range(int'(OP_MUL), int'(OP_MULHU)));
      FU_DIV:  return op_e'($urandom_range(int'(OP_DIV), int'(OP_REMU)));
      FU_LD:   return OP_LOAD;
      FU_ST:   return op_e'($urandom_range(int'(OP_STORE), int'(OP_AMOMAXU)));
      FU_CSR:  return op_e'($urandom_range(int'(OP_CSRRW), int'(OP_CSRRC)));
      default: return OP_FENCE;
    endcase
  endfunction

  // A renamed micro-op with random payload fields.
  function exec_uop_t rand_uop(fu_e fu, rob_id_t rob_id);
    exec_uop_t u;
    u             = '0;
    u.pc          = {$urandom, $urandom} & ~64'h1;
    u.is_rvc      = 1'($urandom);
    u.fu          = fu;
    u.op          = rand_op(fu);
    u.is_word     = 1'($urandom);
    u.mem_size    = mem_size_e'($urandom);
    u.imm         = $urandom;
    u.src2_imm    = 1'($urandom);
    u.rob_id      = rob_id;
    u.lq_idx      = lq_idx_t'($urandom);
    u.sq_idx      = sq_idx_t'($urandom);
    u.ckpt        = ckpt_t'($urandom);
    u.pred_target = {$urandom, $urandom};
    u.ftq_idx     = ftq_idx_t'($urandom);
    return u;
  endfunction

  function preg_t pick_source();
    if (m.pool.size() > 0 && ($urandom % 100) < 75) begin
      // Prefer recent producers: dependence chains.
      int unsigned k = $urandom % m.pool.size();
      int unsigned j = $urandom % m.pool.size();
      return m.pool[(k>j)?k : j];
    end
    return preg_t'($urandom % ArchTags);
  endfunction

  function void set_sources(sched_op op, int unsigned n);
    bit same_cycle = 1'($urandom);
    for (int s = 0; s < IqSources; s++) begin
      op.ent.src_valid[s] = (s < n);
      op.ent.src_tag[s] = (s < n) ? pick_source() : preg_t'($urandom);
      op.ent.src_ready[s] = (s < n) ? m.tag_ready_at_dispatch(op.ent.src_tag[s], same_cycle) :
          1'($urandom);
    end
    op.ent.head.rs1_valid = op.ent.src_valid[0];
    op.ent.head.rs1_preg  = op.ent.src_tag[0];
    op.ent.head.rs2_valid = op.ent.src_valid[1];
    op.ent.head.rs2_preg  = op.ent.src_tag[1];
  endfunction

  // Builds one entry of the given kind at ROB identifier rob (a pair spans rob..rob+span).
  function sched_op build(int kind, rob_id_t rob, int unsigned span);
    sched_op op = new(m.next_uid++);
    fu_e fu;
    int unsigned nsrc;
    bit dst;
    op.ent = '0;
    unique case (kind)
      0: begin
        fu   = FU_ALU;
        nsrc = $urandom % 3;
        dst  = ($urandom % 10) != 0;
      end
      1: begin
        fu   = FU_BRU;
        nsrc = 1 + $urandom % 2;
        dst  = ($urandom % 10) < 3;
      end
      2: begin
        fu   = FU_MUL;
        nsrc = 2;
        dst  = 1;
      end
      3: begin
        fu   = FU_DIV;
        nsrc = 2;
        dst  = 1;
      end
      4: begin
        fu   = FU_CSR;
        nsrc = 1;
        dst  = 1;
      end
      5: begin
        fu   = FU_LD;
        nsrc = 1;
        dst  = 1;
      end
      6: begin
        fu   = FU_ST;
        nsrc = 2;
        dst  = ($urandom % 10) == 0;
      end
      default: begin
        fu   = FU_ALU;
        nsrc = 1 + $urandom % 3;
        dst  = 1;
      end  // pair
    endcase
    op.ent.is_pair = (kind == 7);
    op.ent.head = rand_uop(fu, rob);
    // Most store-class entries are plain stores, which issue address and data apart.
    if (fu == FU_ST && ($urandom % 3) != 0) op.ent.head.op = OP_STORE;
    op.split = (kind != 7) && (fu == FU_ST) && (op.ent.head.op == OP_STORE);
    op.last_rob_id = rob;
    if (op.ent.is_pair) begin
      fu_e tail_fu;
      int unsigned tail_kind = $urandom % 4;
      unique case (tail_kind)
        0: tail_fu = FU_BRU;
        1: tail_fu = FU_ST;
        default: tail_fu = FU_ALU;
      endcase
      op.last_rob_id = rob_inc(rob, span);
      op.ent.tail = rand_uop(tail_fu, op.last_rob_id);
      if (tail_fu == FU_BRU) op.ent.tail.op = op_e'($urandom_range(int'(OP_BEQ), int'(OP_BGEU)));
      if (tail_fu == FU_ST) op.ent.tail.op = OP_STORE;
      op.ent.tail.rs1_from_head = 1'b1;
      op.st_pair = (tail_fu == FU_ST);
    end else begin
      op.ent.tail = rand_uop(FU_ALU, rob);  // not used by the scheduler; must not matter
    end
    set_sources(op, nsrc);
    op.ent.dst_valid = dst;
    // Branch mask: the checkpoints of older unresolved branches; a branch (or a pair whose
    // tail is a branch) then takes a free checkpoint of its own.
    op.ent.head.br_mask = m.owned_mask();
    op.ent.tail.br_mask = op.ent.head.br_mask;
    if (!no_ckpt && (fu == FU_BRU || (op.ent.is_pair && op.ent.tail.fu == FU_BRU)) && m.alloc_ckpt(
            op
        ) >= 0) begin
      if (op.ent.is_pair) begin
        op.ent.tail.has_ckpt = 1'b1;
        op.ent.tail.ckpt = ckpt_t'(op.ckpt);
      end else begin
        op.ent.head.has_ckpt = 1'b1;
        op.ent.head.ckpt = ckpt_t'(op.ckpt);
      end
      op.br_rob_id = op.last_rob_id;
    end
    pool_before = m.pool;
    if (dst) begin
      op.ent.dst_tag = m.alloc_tag();
      op.ent.head.rd_valid = 1'b1;
      op.ent.head.rd_preg = op.ent.dst_tag;
    end
    // Port class and broadcast kind from the specification.
    op.is_div = (fu == FU_DIV) && !op.ent.is_pair;
    if (op.ent.is_pair) begin
      op.pclass = CLS_ALU;
      op.bcast  = BC_L1;
    end else begin
      unique case (fu)
        FU_ALU: begin
          op.pclass = CLS_ALU;
          op.bcast  = dst ? BC_L1 : BC_NONE;
        end
        FU_BRU: begin
          op.pclass = CLS_BRU;
          op.bcast  = dst ? BC_L1 : BC_NONE;
        end
        FU_MUL: begin
          op.pclass = CLS_MDU;
          op.bcast  = BC_L3;
        end
        FU_DIV: begin
          op.pclass = CLS_MDU;
          op.bcast  = BC_DIV;
        end
        FU_CSR: begin
          op.pclass = CLS_MDU;
          op.bcast  = BC_CSR;
        end
        FU_LD: begin
          op.pclass = CLS_LD;
          op.bcast  = BC_MEM;
        end
        default: begin
          op.pclass = CLS_ST;
          op.bcast  = dst ? BC_MEM : BC_NONE;
        end
      endcase
    end
    return op;
  endfunction

  function int rand_kind();
    int unsigned r = $urandom % 100;
    if (r < 32) return 0;  // ALU
    if (r < 42) return 1;  // BRU
    if (r < 50) return 2;  // MUL
    if (r < 53) return 3;  // DIV
    if (r < 54) return 4;  // CSR
    if (r < 68) return 5;  // load
    if (r < 76) return 6;  // store
    return 7;  // pair
  endfunction

  // The entries presented on the dispatch slots this cycle (empty slots are null).
  function void next_group(bit ready, output sched_op slots[DecodeWidth]);
    int unsigned n;
    foreach (slots[w]) slots[w] = null;
    if (!ready || remaining == 0) return;
    if (m.window() + 3 * DecodeWidth + 2 >= RobEntries) return;
    if (($urandom % 100) >= disp_pct) return;
    n = (mode == ModeChainsAlu || mode == ModeChainsMix || mode == ModeChainsPair) ? DecodeWidth :
        1 + $urandom % DecodeWidth;
    no_ckpt = 0;
    // The group after the pending heads is their tails: no entry of its own.
    if (mode == ModeChainsMix) begin
      foreach (pend_prev[w]) if (pend_prev[w] != null) return;
    end
    for (int unsigned w = 0; w < n && remaining > 0; w++) begin
      sched_op op;
      int kind;
      if (m.free_tags.size() < 2) break;
      kind = (mode == ModeChainAlu || mode == ModeChainsAlu || mode == ModeChainsMix) ? 0 :
          (mode == ModeChainPair || mode == ModeChainsPair) ? 7 : rand_kind();
      if (mode != ModeRandom) begin
        op = build(kind, m.next_rob, 1);
        // One source: the previous op of the chain (`chains` ops earlier in program order).
        op.ent.src_valid = 3'b001;
        op.ent.src_tag[0] = (m.pool.size() >= chains) ? m.pool[m.pool.size()-chains] : preg_t'(0);
        op.ent.src_ready[0] = m.tag_ready_at_dispatch(op.ent.src_tag[0], 1'b1);
        op.ent.head.rs1_preg = op.ent.src_tag[0];
        if (!op.ent.dst_valid) begin
          op.ent.dst_valid = 1'b1;
          op.ent.dst_tag = m.alloc_tag();
          op.bcast = BC_L1;
        end
        if (mode == ModeChainsMix && !mix_singles) begin
          op.ent.tail_pending = 1'b1;
          op.tail_pending = 1'b1;
          pend_pool[w].delete();
        end
        chain.push_back(op);
        m.next_rob = rob_inc(m.next_rob, op.ent.is_pair ? 2 : 1);
      end else if (kind == 7 && w + 1 < n && remaining >= 2 && ($urandom % 4) == 0) begin
        // Pair with one instruction between head and tail, in the next slot.
        sched_op mid;
        rob_id_t head_rob = m.next_rob;
        // The tail is younger than the op between: neither takes a checkpoint.
        no_ckpt = 1;
        op = build(7, head_rob, 2);
        mid = build(0, rob_inc(head_rob, 1), 1);
        no_ckpt = 0;
        mid.slot = w + 1;
        op.slot = w;
        slots[w] = op;
        w++;
        remaining--;
        op = mid;
        m.next_rob = rob_inc(head_rob, 3);
        if (slots[w-1].ent.dst_valid) m.pool_push(slots[w-1].ent.dst_tag);
      end else begin
        op = build(kind, m.next_rob, 1);
        m.next_rob = rob_inc(m.next_rob, op.ent.is_pair ? 2 : 1);
        // A head whose tail comes with the next group: the ops after it in this group are
        // older than the tail and take no checkpoint.
        if (kind == 0 && op.ent.dst_valid && ($urandom % 100) < pending_pct) begin
          op.ent.tail_pending = 1'b1;
          op.tail_pending = 1'b1;
          pend_pool[w] = pool_before;
          no_ckpt = 1;
        end
      end
      op.slot = w;
      if (op.ent.dst_valid) m.pool_push(op.ent.dst_tag);
      slots[w] = op;
      remaining--;
    end
    if (mode == ModeChainsMix) mix_singles = !mix_singles;
  endfunction

  // This cycle's attaches: for each head written with tail_pending in the last cycle, most of
  // the time a tail (an ALU op or a store) with at most one source older than the head; it is
  // presented whatever the cycle's kills, and taken only without one. Its ROB identifier comes
  // first in this cycle's group.
  function void make_attaches(bit br_kill, bit flush_all);
    foreach (att_valid[w]) begin
      att_valid[w] = 0;
      att_tail[w] = rand_uop(FU_ALU, m.next_rob);
      att_src_valid[w] = 1'($urandom);
      att_src_tag[w] = preg_t'($urandom);
      att_src_ready[w] = 1'($urandom);
      if (pend_prev[w] == null) continue;
      if (mode != ModeChainsMix && ($urandom % 4) == 0) begin
        if (!br_kill && !flush_all) m.pend_single++;
        continue;
      end
      att_valid[w] = 1;
      att_tail[w] =
          rand_uop((mode != ModeChainsMix && ($urandom % 3) == 0) ? FU_ST : FU_ALU, m.next_rob);
      if (att_tail[w].fu == FU_ST) att_tail[w].op = OP_STORE;
      att_tail[w].rs1_from_head = 1'b1;
      att_tail[w].br_mask = m.owned_mask();
      att_src_valid[w] = (mode != ModeChainsMix) && ($urandom % 100) < 60;
      att_src_tag[w] = preg_t'($urandom % ArchTags);
      if (att_src_valid[w] && pend_pool[w].size() > 0) begin
        preg_t t = pend_pool[w][$urandom%pend_pool[w].size()];
        if (m.tag_used[t] && t != pend_prev[w].ent.dst_tag) att_src_tag[w] = t;
      end
      att_src_ready[w] = att_src_valid[w] ? m.tag_ready_at_dispatch(att_src_tag[w], 1'($urandom)) :
          1'($urandom);
      att_tail[w].rs2_valid = att_src_valid[w];
      att_tail[w].rs2_preg = att_src_tag[w];
      m.next_rob = rob_inc(m.next_rob, 1);
    end
  endfunction
endclass
