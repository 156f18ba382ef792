// Reference model and scoreboard of the scheduler, written from its specification: the timing
// of the wakeup/select loop, the port rules, the broadcast latencies and the kills. It also
// plays the execution units that broadcast for themselves (divider, CSR port, load pipes, with
// the speculative load wakeup of S+2 and its cancel in S+4 on a miss) and keeps the
// physical-register tags the way rename would.
//
// Speculative wakeup, from the specification: a load selected in S on pipe n broadcasts its tag
// speculatively in S+2 (sb) and, on a miss, cancels in sb+2. A source of a non-store entry
// already in the queue in sb (dispatched before sb) is then ready for select in sb+1 and sb+2
// only; later only the load's non-speculative broadcast readies it. An entry selected while a
// source relies on that is held; if a load it relies on misses, the select is squashed (not
// issued, no broadcast) and the entry waits again from the cycle after the cancel; otherwise
// it is freed at the end of sb+3 (the last of its loads).
//
// Store address and data issue, from the specification: a plain store (not a pair) requests
// MEM0 when its address part (source 0) or its data part (source 1) has not issued and has its
// source ready; a select issues every such part (issue st_addr, st_data), and the entry is
// freed with its last part. Every other MEM0 operation shows both flags set.
//
// Select, from the specification: each port takes the oldest request of its own vector in one
// pass. ALU-class entries and loads carry a steering (ALU0/MEM0, ALU1/MEM1, BRU): set at
// dispatch from the slot (single ALU ops slot mod 3, pairs and loads slot mod 2, store-tail
// pairs ALU0), set to the producer's port when an own broadcast of ALU0, ALU1 or BRU readies a
// source that was not ready (a single woken by a pair on a lane: BRU; a pair woken by a single
// on BRU: ALU0; a pair whose port took a pair in that cycle: the other lane, ALU0 for BRU; a
// store-tail pair: ALU0), and moved to the next port of the class (ALU0, ALU1, BRU) after a
// cycle in which the entry requested and was not granted. ALU0 takes the oldest ALU-class
// request steered to it, and those steered to ALU1 when ALU1 is blocked; ALU1 likewise. BRU
// takes the oldest branch, with none the oldest single ALU op steered to BRU, with neither the
// oldest pair steered to BRU. A pair selected on ALU0, ALU1 or BRU blocks that port in the
// next cycle. MEM0 takes the oldest store or load steered to it (and MEM1's loads when MEM1
// is blocked), MEM1 the oldest load steered to it (and MEM0's when MEM0 is blocked).
//
// Branch masks, from the architecture's branch-mask rules: every operation carries the bits of
// the checkpoints of older unresolved branches; a kill removes every operation whose current
// mask shares a bit with kill_mask; resolve_mask clears bits in every held mask, the issued
// operation's included. A head dispatched with tail_pending is not selectable in the next
// cycle, when an attach (not in a kill or flush cycle) makes it a pair with a third source.
class sched_model;
  longint cycle;
  int unsigned errors;
  string first_error;

  // Entries held by the queue (dispatched, neither selected nor killed), oldest first.
  sched_op iq[$];
  // Every op in flight in program order, for the ROB window and kills.
  sched_op rob_q[$];
  sched_op by_uid[int unsigned];
  // Ops selected in the previous cycle (register-read stage now) and in this cycle.
  sched_op rr_cur[NumPorts];
  sched_op rr_next[NumPorts];
  bit rr_cur_sq[NumPorts];  // the register-read op is squashed by a load cancel
  bit rr_next_sq[NumPorts];
  bit [1:0] rr_cur_parts[NumPorts];  // store parts of the op ({data, address})
  bit [1:0] rr_next_parts[NumPorts];
  // Port blocks the scheduler derives from its own selects.
  bit pair_prev[3];
  bit st_pair_prev1;
  bit st_pair_prev2;
  bit div_prev;
  // ROB head of this cycle (set by the bench before select): CSR ops are selected only there,
  // and not two cycles after a multiply was selected (their write-backs would meet).
  bit head_valid;
  rob_id_t head_id;
  bit mul_prev1;
  bit mul_prev2;
  bit csr_wait;  // a CSR op at the head was ready and held back last cycle: no other MDU op
  // Divider busy: div_busy driven from two cycles after the divide's select (the scheduler
  // blocks divides in the cycle after it by itself) until its result broadcast; it holds back
  // divides only.
  longint div_busy_from = -1;
  longint div_busy_until = -1;
  int unsigned div_uid;

  // Broadcasts expected from the scheduler, and those the bench drives as execution units.
  bcast_rec_t own_bc[$];
  bcast_rec_t ext_bc[$];
  // Speculative broadcasts of the load pipes: driven in `cycle` (S+2) unless the load is killed
  // by then, cancelled two cycles later on a miss or a kill.
  typedef struct {
    longint      cycle;
    int          pipe;
    preg_t       tag;
    int unsigned uid;
    bit          miss;
    bit          driven;
  } spec_rec_t;
  spec_rec_t spec_bc[$];
  sched_op spec_ops[int unsigned];
  longint tag_spec[PhysRegs];  // cycle of the tag's speculative broadcast
  bit tag_spec_miss[PhysRegs];
  int unsigned spec_issued;
  int unsigned squashed;
  int unsigned squashed_pairs;

  // Tags: cycle of the producer's broadcast (Pending until then), consumers not yet selected,
  // still eligible as a source for new ops, producer finished (broadcast or killed).
  longint tag_bcast[PhysRegs];
  int tag_refs[PhysRegs];
  bit tag_live[PhysRegs];
  bit tag_used[PhysRegs];
  bit tag_done[PhysRegs];
  preg_t free_tags[$];
  preg_t pool[$];  // recent producers, sources of new ops
  int unsigned pool_size = 6;

  rob_id_t next_rob;
  int unsigned next_uid;
  // Statistics
  int unsigned issued;
  int unsigned dispatched;
  int unsigned killed_ops;
  int unsigned kills;
  int unsigned flushes;
  int unsigned last_issue_cycle;
  int unsigned bru_alu_selects;  // single ALU ops selected on the BRU port
  // Mispredict recovery, from the specification of EV_MISP_RECOVERY: counting from a br_kill
  // cycle until the register-read cycle of the first issued op younger than the branch (that
  // cycle not counted); a later br_kill takes over, flush_all ends it.
  bit recov;
  rob_id_t recov_rob_id;
  int unsigned recov_cycles;
  int unsigned recov_ends;
  int unsigned mul_during_div;  // MDU ops other than divides selected while the divider is busy
  int unsigned csr_at_head;  // CSR ops selected at the ROB head
  int unsigned csr_held_mul;  // cycles a CSR op at the head was held back by a multiply
  int unsigned split_apart;  // plain stores whose two parts issued in different cycles
  int unsigned split_whole;  // ... in one select
  // Checkpoints: the op owning each (null when free), own broadcasts of this cycle
  sched_op ckpt_owner[BranchCkpts];
  wakeup_t bus_now[OwnBuses];
  int unsigned attached;  // tails attached
  int unsigned attach_dropped;  // attach presented in a kill or flush cycle (not taken)
  int unsigned pend_single;  // pending heads left single
  int unsigned mask_kills_multi;  // kills with more than one bit in kill_mask
  int unsigned resolved_bits;  // checkpoints resolved
  // Random blocking of the ports by the units (percent per cycle)
  int unsigned block_pct = 0;
  int unsigned miss_pct = 20;

  function new();
    reset();
  endfunction

  function void reset();
    iq.delete();
    rob_q.delete();
    by_uid.delete();
    own_bc.delete();
    ext_bc.delete();
    spec_bc.delete();
    spec_ops.delete();
    free_tags.delete();
    pool.delete();
    foreach (rr_cur[p]) begin
      rr_cur[p] = null;
      rr_next[p] = null;
      rr_cur_sq[p] = 0;
      rr_next_sq[p] = 0;
      rr_cur_parts[p] = 2'b11;
      rr_next_parts[p] = 2'b11;
    end
    pair_prev      = '{0, 0, 0};
    recov          = 0;
    st_pair_prev1  = 0;
    st_pair_prev2  = 0;
    div_prev       = 0;
    head_valid     = 0;
    head_id        = '0;
    mul_prev1      = 0;
    mul_prev2      = 0;
    csr_wait       = 0;
    div_busy_until = -1;
    for (int t = 0; t < PhysRegs; t++) begin
      tag_refs[t]  = 0;
      tag_live[t]  = 0;
      tag_done[t]  = 1;
      tag_used[t]  = (t < ArchTags);
      tag_bcast[t] = -1000;
      tag_spec[t]  = -1000;
      if (t >= ArchTags) free_tags.push_back(preg_t'(t));
    end
    next_rob = '0;
    foreach (ckpt_owner[k]) ckpt_owner[k] = null;
    foreach (bus_now[b]) bus_now[b] = '0;
  endfunction

  function void error(string msg);
    errors++;
    if (errors == 1) first_error = $sformatf("cycle %0d: %s", cycle, msg);
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  function bit mask_hits(br_mask_t mask, br_mask_t kill_mask, bit flush_all);
    return flush_all || ((mask & kill_mask) != '0);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Checkpoints (played as rename does): owned bits, allocation, kills and resolution.
  // ---------------------------------------------------------------------------------------
  function br_mask_t owned_mask();
    br_mask_t mk = '0;
    foreach (ckpt_owner[k]) if (ckpt_owner[k] != null) mk[k] = 1'b1;
    return mk;
  endfunction

  function int alloc_ckpt(sched_op op);
    int free[$];
    foreach (ckpt_owner[k]) if (ckpt_owner[k] == null) free.push_back(k);
    if (free.size() == 0) return -1;
    op.ckpt = free[$urandom_range(0, free.size()-1)];
    ckpt_owner[op.ckpt] = op;
    return op.ckpt;
  endfunction

  function void release_ckpt(sched_op op);
    if (op.ckpt >= 0 && ckpt_owner[op.ckpt] == op) ckpt_owner[op.ckpt] = null;
  endfunction

  // A mispredict: one or two unresolved owners in flight; br_rob_id is the older one's.
  function bit pick_kill(output br_mask_t kill_mask, output rob_id_t br_rob_id);
    sched_op cand[$];
    sched_op a;
    kill_mask = '0;
    br_rob_id = '0;
    foreach (ckpt_owner[k]) begin
      if (ckpt_owner[k] != null && !ckpt_owner[k].killed && !ckpt_owner[k].resolved &&
          ckpt_owner[k].disp_cycle >= 0) begin
        cand.push_back(ckpt_owner[k]);
      end
    end
    if (cand.size() == 0) return 0;
    a = cand[$urandom_range(0, cand.size()-1)];
    kill_mask[a.ckpt] = 1'b1;
    br_rob_id = a.br_rob_id;
    if (cand.size() > 1 && ($urandom % 4) == 0) begin
      sched_op b = cand[$urandom_range(0, cand.size()-1)];
      kill_mask[b.ckpt] = 1'b1;
      if (rob_younger(br_rob_id, b.br_rob_id)) br_rob_id = b.br_rob_id;
    end
    return 1;
  endfunction

  // Branches resolved as predicted this cycle: owners selected before, not killed now.
  function br_mask_t pick_resolves(br_mask_t kill_mask, bit flush_all);
    br_mask_t mk = '0;
    if (flush_all) return mk;
    foreach (ckpt_owner[k]) begin
      sched_op o = ckpt_owner[k];
      if (o == null || o.killed || o.resolved || kill_mask[k]) continue;
      if ((o.cur_mask & kill_mask) != '0) continue;
      if (o.sel_cycle >= 0 && o.sel_cycle < cycle && ($urandom % 4) == 0) mk[k] = 1'b1;
    end
    return mk;
  endfunction

  // End of a cycle's masks: resolved bits leave every mask, their checkpoints become free.
  function void apply_resolve(br_mask_t resolve_mask);
    foreach (rob_q[i]) begin
      rob_q[i].cur_mask &= ~resolve_mask;
      rob_q[i].cur_tmask &= ~resolve_mask;
    end
    foreach (rr_next[p]) begin
      if (rr_next[p] != null) begin
        rr_next[p].cur_mask &= ~resolve_mask;
        rr_next[p].cur_tmask &= ~resolve_mask;
      end
    end
    foreach (ckpt_owner[k]) begin
      if (resolve_mask[k] && ckpt_owner[k] != null) begin
        ckpt_owner[k].resolved = 1;
        ckpt_owner[k] = null;
        resolved_bits++;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Steering, from the specification (see the header).
  // ---------------------------------------------------------------------------------------
  function int steer_at_write(int slot, bit is_pair, bit st_pair, int pclass);
    if (pclass == CLS_ALU && !is_pair) return slot % 3;
    if ((pclass == CLS_ALU && !st_pair) || pclass == CLS_LD) return slot % 2;
    return 0;
  endfunction

  // bus_pair: the producer on bus b is a pair; port_pair: a pair was selected on the port
  // (ALU0, ALU1, BRU) in this cycle.
  function int steer_at_wakeup(int b, bit is_pair, bit st_pair, bit bus_pair, bit port_pair[3]);
    int port = (b == 2 && !bus_pair) ? 0 : b;
    if (st_pair) return 0;
    if (!is_pair) return (b != 2 && bus_pair) ? 2 : b;
    if (port_pair[port]) return (port == 0) ? 1 : 0;
    return port;
  endfunction

  function int steer_after_loss(int cur, bit st_pair, int pclass);
    if (pclass == CLS_ALU && st_pair) return 0;
    if (pclass == CLS_ALU) return (cur + 1) % 3;
    return (cur == 0) ? 1 : 0;
  endfunction

  // An own broadcast of ALU0, ALU1 or BRU this cycle that readies a source not ready before.
  function void wakeup_steer();
    bit port_pair[3];
    bit bus_pair [3];
    for (int k = 0; k < 3; k++) begin
      port_pair[k] = (rr_next[k] != null) && rr_next[k].ent.is_pair;
      bus_pair[k]  = (rr_cur[k] != null) && rr_cur[k].ent.is_pair;
    end
    foreach (iq[i]) begin
      sched_op op = iq[i];
      if (op.pclass != CLS_ALU || op.disp_cycle >= cycle) continue;
      for (int b = 2; b >= 0; b--) begin
        if (!bus_now[b].valid) continue;
        for (int s = 0; s < IqSources; s++) begin
          if (op.ent.src_valid[s] && !op.ent.src_ready[s] && op.src_wr_cycle[s] < cycle &&
              op.ent.src_tag[s] == bus_now[b].tag && tag_bcast[bus_now[b].tag] == cycle) begin
            op.steer = steer_at_wakeup(b, op.ent.is_pair, op.st_pair, bus_pair[b], port_pair);
            op.bru_stay = !op.ent.is_pair && b < 2 && bus_pair[b];
          end
        end
      end
    end
  endfunction

  // Attach in this cycle of a tail to a head dispatched with tail_pending in the last one.
  function void attach(sched_op op, exec_uop_t tail, bit src_valid, preg_t src_tag, bit src_ready,
                       int slot);
    op.ent.is_pair = 1'b1;
    op.ent.tail = tail;
    op.ent.src_valid[2] = src_valid;
    op.ent.src_tag[2] = src_tag;
    op.ent.src_ready[2] = src_ready;
    op.src_wr_cycle[2] = cycle;
    if (src_valid) tag_refs[src_tag]++;
    op.pclass = CLS_ALU;
    op.st_pair = (tail.fu == FU_ST);
    op.bcast = op.ent.dst_valid ? BC_L1 : BC_NONE;
    op.steer = steer_at_write(slot, 1'b1, op.st_pair, CLS_ALU);
    op.bru_stay = 0;
    op.last_rob_id = tail.rob_id;
    op.cur_tmask = tail.br_mask;
    op.attach_cycle = cycle;
    attached++;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Tags
  // ---------------------------------------------------------------------------------------
  function bit can_alloc();
    return free_tags.size() > 0;
  endfunction

  function preg_t alloc_tag();
    preg_t t = free_tags.pop_front();
    tag_used[t]  = 1;
    tag_done[t]  = 0;
    tag_live[t]  = 0;
    tag_refs[t]  = 0;
    tag_bcast[t] = Pending;
    tag_spec[t]  = -1000;
    return t;
  endfunction

  function void pool_push(preg_t t);
    pool.push_back(t);
    tag_live[t] = 1;
    if (pool.size() > pool_size) begin
      preg_t old = pool.pop_front();
      tag_live[old] = 0;
    end
  endfunction

  function void pool_drop_all();
    foreach (pool[i]) tag_live[pool[i]] = 0;
    pool.delete();
  endfunction

  // Ready for a consumer dispatched now: broadcast in an earlier cycle, or (optionally, as the
  // busy table's same-cycle bypass does) in this one.
  function bit tag_ready_at_dispatch(preg_t t, bit same_cycle);
    if (tag_bcast[t] == Pending) return 0;
    return (tag_bcast[t] < cycle) || (same_cycle && tag_bcast[t] == cycle);
  endfunction

  function void free_finished_tags();
    for (int t = ArchTags; t < PhysRegs; t++) begin
      if (tag_used[t] && tag_done[t] && !tag_live[t] && tag_refs[t] == 0) begin
        tag_used[t] = 0;
        free_tags.push_back(preg_t'(t));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Execution units of the bench: the external broadcasts of this cycle.
  // ---------------------------------------------------------------------------------------
  function void ext_wakeups(output wakeup_t exec_bus, output wakeup_t [1:0] lsu_bus);
    exec_bus = '0;
    lsu_bus  = '0;
    for (int i = ext_bc.size() - 1; i >= 0; i--) begin
      if (ext_bc[i].cycle == cycle) begin
        if (ext_bc[i].bus == 0) begin
          exec_bus = '{valid: 1'b1, tag: ext_bc[i].tag};
        end else begin
          lsu_bus[ext_bc[i].bus-1] = '{valid: 1'b1, tag: ext_bc[i].tag};
        end
        tag_bcast[ext_bc[i].tag] = cycle;
        tag_done[ext_bc[i].tag]  = 1;
        ext_bc.delete(i);
      end
    end
  endfunction

  function bit ext_bus_free(int bus, longint c);
    foreach (ext_bc[i]) if (ext_bc[i].bus == bus && ext_bc[i].cycle == c) return 0;
    return 1;
  endfunction

  function longint schedule_ext(int bus, longint c, sched_op op);
    while (!ext_bus_free(bus, c)) c++;
    ext_bc.push_back('{cycle: c, bus: bus, tag: op.ent.dst_tag, uid: op.uid});
    if (bus == 0 && op.is_div) div_busy_until = c;
    return c;
  endfunction

  // Speculative load buses and cancels of this cycle.
  function void spec_wakeups(output wakeup_t [1:0] spec_bus, output logic [1:0] cancel);
    spec_bus = '0;
    cancel   = '0;
    for (int i = spec_bc.size() - 1; i >= 0; i--) begin
      sched_op op = spec_ops[spec_bc[i].uid];
      if (spec_bc[i].cycle == cycle) begin
        if (!op.killed) begin
          spec_bus[spec_bc[i].pipe] = '{valid: 1'b1, tag: spec_bc[i].tag};
          tag_spec[spec_bc[i].tag] = cycle;
          tag_spec_miss[spec_bc[i].tag] = spec_bc[i].miss;
          spec_bc[i].driven = 1;
        end else begin
          spec_ops.delete(spec_bc[i].uid);
          spec_bc.delete(i);
        end
      end else if (spec_bc[i].cycle + 2 == cycle) begin
        cancel[spec_bc[i].pipe] = spec_bc[i].miss || op.killed;
        spec_ops.delete(spec_bc[i].uid);
        spec_bc.delete(i);
      end
    end
  endfunction

  // A source that relies on a speculative broadcast at select cycle c: not ready by a
  // non-speculative broadcast, and inside the shadow of its load's speculative one.
  function bit spec_source(sched_op op, int s, longint c);
    preg_t  t = op.ent.src_tag[s];
    longint b = tag_bcast[t];
    longint sb = tag_spec[t];
    if (!op.ent.src_valid[s] || op.ent.src_ready[s]) return 0;
    if (b != Pending && b < c) return 0;
    if (op.pclass == CLS_ST) return 0;
    return (sb > -1000) && (op.src_wr_cycle[s] < sb) && (sb < c) && (c <= sb + 2);
  endfunction

  // Port blocks requested by the units this cycle (random), and the divider's busy signal.
  function logic [NumPorts-1:0] unit_port_block();
    logic [NumPorts-1:0] blk = '0;
    for (int p = 0; p < NumPorts; p++) begin
      if (block_pct != 0 && ($urandom % 100) < block_pct) blk[p] = 1'b1;
    end
    return blk;
  endfunction

  // The value driven at the start of the cycle: a kill in this cycle does not lower it (the
  // divider's state is a register), so select uses this value, not one after the kill.
  bit div_busy_cur;

  function bit div_busy_now();
    div_busy_cur = cycle >= div_busy_from && cycle <= div_busy_until;
    return div_busy_cur;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Checks of this cycle's outputs, before the kills of this cycle are applied to the model.
  // ---------------------------------------------------------------------------------------
  function void check_outputs(logic [NumPorts-1:0] iss_valid, exec_uop_t iss_uop[NumPorts],
                              logic [2:0] iss_pair, exec_uop_t iss_tail[3], logic iss_st_addr,
                              logic iss_st_data, wakeup_t own_bus[OwnBuses], bit br_kill,
                              rob_id_t br_rob_id, br_mask_t kill_mask, br_mask_t resolve_mask,
                              bit flush_all, int unsigned ev_issued, int unsigned ev_full,
                              int unsigned ev_replay, int unsigned ev_recov, bit ready);
    int unsigned n_rr = 0;
    int unsigned n_sq = 0;
    bit recov_end = 0;
    bit recov_active = br_kill || recov;
    wakeup_t exp_bus[OwnBuses];
    // Register-read stage: the ops selected last cycle, unless killed now.
    for (int p = 0; p < NumPorts; p++) begin
      sched_op op = rr_cur[p];
      bit exp_valid = (op != null) && !rr_cur_sq[p] && !mask_hits(
          op.cur_mask, kill_mask, flush_all
      );
      exec_uop_t exp_head;
      exec_uop_t exp_tail;
      if (op != null) begin
        exp_head = op.ent.head;
        exp_head.br_mask = op.cur_mask & ~resolve_mask;
        exp_tail = op.ent.tail;
        exp_tail.br_mask = op.cur_tmask & ~resolve_mask;
      end
      if (op != null) n_rr++;
      if (op != null && rr_cur_sq[p]) n_sq++;
      if (iss_valid[p] !== exp_valid) begin
        error($sformatf(
              "port %0d issue valid %0b, expected %0b (%s)",
              p,
              iss_valid[p],
              exp_valid,
              (op != null) ? op.describe() : "none selected"
              ));
      end else if (exp_valid) begin
        if (iss_uop[p] !== exp_head) begin
          error($sformatf(
                "port %0d payload differs for %s (got rob %0d)",
                p,
                op.describe(),
                iss_uop[p].rob_id.idx
                ));
        end
        if (p == PortMem0 && {iss_st_data, iss_st_addr} !== rr_cur_parts[p]) begin
          error($sformatf(
                "MEM0 store parts %0b%0b, expected %0b for %s",
                iss_st_data,
                iss_st_addr,
                rr_cur_parts[p],
                op.describe()
                ));
        end
        if (p < 3) begin
          if (iss_pair[p] !== op.ent.is_pair) begin
            error($sformatf("port %0d is_pair %0b for %s", p, iss_pair[p], op.describe()));
          end else if (op.ent.is_pair && iss_tail[p] !== exp_tail) begin
            error($sformatf("port %0d tail payload differs for %s", p, op.describe()));
          end
        end
      end
      if (exp_valid && recov && !br_kill && rob_younger(op.ent.head.rob_id, recov_rob_id)) begin
        recov_end = 1;
      end
      if (iss_valid[p] === 1'b1 && op != null) begin
        issued++;
        op.n_issued++;
        if (op.split) begin
          if ((rr_cur_parts[p][0] && op.sta_issued) || (rr_cur_parts[p][1] && op.std_issued)) begin
            error($sformatf("%s issued a store part twice", op.describe()));
          end
          op.sta_issued |= rr_cur_parts[p][0];
          op.std_issued |= rr_cur_parts[p][1];
        end else if (op.n_issued > 1) begin
          error($sformatf("%s issued %0d times", op.describe(), op.n_issued));
        end
      end
    end
    if (ev_replay != n_sq) error($sformatf("EV_SCHED_REPLAY %0d, expected %0d", ev_replay, n_sq));
    if (ev_issued != n_rr) error($sformatf("EV_ISSUED %0d, expected %0d", ev_issued, n_rr));
    if (ev_full != 32'(!ready)) error($sformatf("EV_IQ_FULL %0d with ready %0b", ev_full, ready));
    if (ev_recov != 32'(recov_active && !recov_end && !flush_all)) begin
      error($sformatf(
            "EV_MISP_RECOVERY %0d, expected %0b", ev_recov, recov_active && !recov_end && !flush_all
            ));
    end
    if (recov_active && !recov_end && !flush_all) recov_cycles++;
    if (recov_end) recov_ends++;
    recov = recov_active && !recov_end && !flush_all;
    if (br_kill) recov_rob_id = br_rob_id;
    // The scheduler's own broadcasts of this cycle.
    foreach (exp_bus[b]) exp_bus[b] = '0;
    for (int i = own_bc.size() - 1; i >= 0; i--) begin
      if (own_bc[i].cycle == cycle) begin
        exp_bus[own_bc[i].bus]   = '{valid: 1'b1, tag: own_bc[i].tag};
        tag_bcast[own_bc[i].tag] = cycle;
        tag_done[own_bc[i].tag]  = 1;
        own_bc.delete(i);
      end
    end
    foreach (exp_bus[b]) bus_now[b] = exp_bus[b];
    for (int b = 0; b < OwnBuses; b++) begin
      if (own_bus[b].valid !== exp_bus[b].valid ||
          (exp_bus[b].valid && own_bus[b].tag !== exp_bus[b].tag)) begin
        error($sformatf(
              "wakeup bus %0d: %0b/%0d, expected %0b/%0d",
              b,
              own_bus[b].valid,
              own_bus[b].tag,
              exp_bus[b].valid,
              exp_bus[b].tag
              ));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Kills of this cycle.
  // ---------------------------------------------------------------------------------------
  function void kill_op(sched_op op);
    op.killed = 1;
    killed_ops++;
    if (op.sel_cycle < 0) begin
      for (int s = 0; s < IqSources; s++) begin
        if (op.ent.src_valid[s] && !part_issued(op, s)) tag_refs[op.ent.src_tag[s]]--;
      end
    end
    if (op.ent.dst_valid) begin
      tag_done[op.ent.dst_tag] = 1;
      tag_live[op.ent.dst_tag] = 0;
    end
    if (op.is_div && op.uid == div_uid) div_busy_until = -1;
    release_ckpt(op);
  endfunction

  function void apply_kill(bit br_kill, rob_id_t br_rob_id, br_mask_t kill_mask, bit flush_all);
    if (!br_kill && !flush_all) return;
    if (flush_all) flushes++;
    else kills++;
    if (!flush_all && $countones(kill_mask) > 1) mask_kills_multi++;
    foreach (rob_q[i]) begin
      bit by_mask = mask_hits(rob_q[i].cur_mask, kill_mask, flush_all);
      // The bench's own consistency: the masks name exactly the ops younger than the branch.
      if (!flush_all && !rob_q[i].killed && by_mask != rob_younger(
              rob_q[i].ent.head.rob_id, br_rob_id
          )) begin
        error($sformatf("bench: mask kill %0b differs from age for %s", by_mask, rob_q[i].describe()
              ));
      end
      if (!rob_q[i].killed && by_mask) begin
        kill_op(rob_q[i]);
      end
    end
    // The mispredicted branches' own checkpoints are free again.
    foreach (ckpt_owner[k]) if (kill_mask[k]) ckpt_owner[k] = null;
    if (flush_all) foreach (ckpt_owner[k]) ckpt_owner[k] = null;
    for (int i = iq.size() - 1; i >= 0; i--) if (iq[i].killed) iq.delete(i);
    // Broadcasts after this cycle of killed ops do not happen.
    for (int i = own_bc.size() - 1; i >= 0; i--) begin
      if (own_bc[i].cycle > cycle && by_uid[own_bc[i].uid].killed) own_bc.delete(i);
    end
    for (int i = ext_bc.size() - 1; i >= 0; i--) begin
      if (ext_bc[i].cycle > cycle && by_uid[ext_bc[i].uid].killed) ext_bc.delete(i);
    end
    for (int i = pool.size() - 1; i >= 0; i--) begin
      if (!tag_live[pool[i]]) pool.delete(i);
    end
    // Rename restarts after the youngest surviving instruction.
    if (!flush_all) next_rob = rob_inc(br_rob_id, 1);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Select of this cycle, from the ready state at the end of the previous cycle.
  // ---------------------------------------------------------------------------------------
  // A split store's source s has been consumed by its issued part.
  function bit part_issued(sched_op op, int s);
    return op.split && ((s == 0 && op.sta_done) || (s == 1 && op.std_done));
  endfunction

  function bit src_ready_now(sched_op op, int s);
    if (op.ent.src_valid[s] && !op.ent.src_ready[s]) begin
      longint b = tag_bcast[op.ent.src_tag[s]];
      if ((b == Pending || b >= cycle) && !spec_source(op, s, cycle)) return 0;
    end
    return 1;
  endfunction

  // Parts a split store would issue if selected now ({data, address}).
  function bit [1:0] ready_parts(sched_op op);
    return {!op.std_done && src_ready_now(op, 1), !op.sta_done && src_ready_now(op, 0)};
  endfunction

  function bit op_ready(sched_op op);
    if (op.disp_cycle >= cycle) return 0;
    if (op.tail_pending && cycle == op.disp_cycle + 1) return 0;  // waits for its attach
    if (op.sel_cycle >= 0 || op.held_until >= cycle) return 0;  // held in a load shadow
    if (op.split) return ready_parts(op) != 2'b00;
    for (int s = 0; s < IqSources; s++) begin
      if (!src_ready_now(op, s)) return 0;
    end
    return 1;
  endfunction

  function bit is_csr_op(sched_op op);
    return !op.ent.is_pair && op.ent.head.fu == FU_CSR;
  endfunction

  // A CSR op held in the queue, or null (the bench makes it the ROB head).
  function sched_op any_csr();
    sched_op c[$];
    foreach (iq[i]) if (is_csr_op(iq[i])) c.push_back(iq[i]);
    return (c.size() == 0) ? null : c[$urandom_range(0, c.size()-1)];
  endfunction

  function bit selected_now(sched_op op);
    foreach (rr_next[p]) if (rr_next[p] == op) return 1;
    return 0;
  endfunction

  // Oldest candidate of a class, excluding one op.
  function sched_op oldest_of(sched_op cand[$], sched_op exclude);
    sched_op best = null;
    foreach (cand[i]) begin
      if (cand[i] == exclude) continue;
      if (best == null || rob_younger(best.ent.head.rob_id, cand[i].ent.head.rob_id)) begin
        best = cand[i];
      end
    end
    return best;
  endfunction

  function void select(logic [NumPorts-1:0] unit_block);
    sched_op alu[$];
    sched_op bru[$];
    sched_op mdu[$];
    sched_op ld[$];
    sched_op st[$];
    sched_op req[NumPorts][$];
    bit csr_head_req = 0;
    logic [NumPorts-1:0] blk = unit_block;
    blk[0] |= pair_prev[0];
    blk[1] |= pair_prev[1];
    blk[2] |= pair_prev[2];
    blk[PortMem0] |= st_pair_prev2;
    foreach (rr_next[p]) begin
      rr_next[p]       = null;
      rr_next_sq[p]    = 0;
      rr_next_parts[p] = 2'b11;
    end
    foreach (iq[i]) begin
      if (!op_ready(iq[i])) continue;
      case (iq[i].pclass)
        CLS_ALU: alu.push_back(iq[i]);
        CLS_BRU: bru.push_back(iq[i]);
        CLS_MDU: begin
          // Divides wait for the divider; multiplies do not; CSR ops wait for the ROB head.
          if (is_csr_op(iq[i])) begin
            if (head_valid && iq[i].ent.head.rob_id == head_id) begin
              csr_head_req = 1;
              if (!mul_prev2) mdu.push_back(iq[i]);
            end
          end else if (!csr_wait && !(iq[i].is_div && (div_prev || div_busy_cur))) begin
            mdu.push_back(iq[i]);
          end
        end
        CLS_LD:  ld.push_back(iq[i]);
        default: st.push_back(iq[i]);
      endcase
    end
    // Per-port request vectors from the steering and the blocks; one oldest pick per port.
    foreach (alu[i]) begin
      if (alu[i].steer == 0 || (alu[i].steer == 1 && blk[1])) req[0].push_back(alu[i]);
      if (alu[i].steer == 1 || (alu[i].steer == 0 && blk[0])) req[1].push_back(alu[i]);
      if (alu[i].steer == 2 && !alu[i].ent.is_pair) req[2].push_back(alu[i]);
    end
    if (req[2].size() == 0) begin
      foreach (alu[i]) begin
        if (alu[i].steer == 2 && alu[i].ent.is_pair && !alu[i].st_pair) req[2].push_back(alu[i]);
      end
    end
    if (bru.size() > 0) req[2] = bru;
    req[PortMdu]  = mdu;
    req[PortMem0] = st;
    foreach (ld[i]) begin
      if (ld[i].steer == 0 || (ld[i].steer == 1 && blk[PortMem1])) req[PortMem0].push_back(ld[i]);
      if (ld[i].steer == 1 || (ld[i].steer == 0 && blk[PortMem0])) req[PortMem1].push_back(ld[i]);
    end
    for (int p = 0; p < NumPorts; p++) begin
      if (!blk[p]) rr_next[p] = oldest_of(req[p], null);
    end
    // Requesting ALU-class entries and loads that no port took move to the next port; a
    // pair's consumer steered to BRU stays there when BRU took a single.
    foreach (alu[i]) begin
      if (!selected_now(alu[i])) begin
        if (alu[i].bru_stay && alu[i].steer == 2 && !blk[2] && bru.size() == 0) continue;
        alu[i].bru_stay = 0;
        alu[i].steer = steer_after_loss(alu[i].steer, alu[i].st_pair, CLS_ALU);
      end
    end
    foreach (ld[i]) begin
      if (!selected_now(ld[i])) ld[i].steer = steer_after_loss(ld[i].steer, 0, CLS_LD);
    end
    // Record the selects and what they cause.
    st_pair_prev2 = st_pair_prev1;
    st_pair_prev1 = 0;
    div_prev = 0;
    csr_wait = csr_head_req && mul_prev2;
    if (csr_wait) csr_held_mul++;
    if (rr_next[PortMdu] != null && is_csr_op(rr_next[PortMdu])) csr_at_head++;
    mul_prev2 = mul_prev1;
    mul_prev1 = (rr_next[PortMdu] != null) && !rr_next[PortMdu].is_div &&
        !is_csr_op(rr_next[PortMdu]);
    for (int p = 0; p < NumPorts; p++) begin
      sched_op op = rr_next[p];
      if (p < 3) pair_prev[p] = (op != null) && op.ent.is_pair;
      if (op == null) continue;
      last_issue_cycle = 32'(cycle);
      if (p == 2 && op.pclass == CLS_ALU) bru_alu_selects++;
      if (p == PortMdu && !op.is_div && div_busy_cur) mul_during_div++;
      if (op.st_pair) st_pair_prev1 = 1;
      if (op.is_div) div_prev = 1;
      begin
        // Load shadow: hold the entry; a load that misses squashes the select.
        longint squash_at = Pending;
        longint last_sb = -1;
        for (int s = 0; s < IqSources; s++) begin
          if (spec_source(op, s, cycle)) begin
            longint sb = tag_spec[op.ent.src_tag[s]];
            if (tag_spec_miss[op.ent.src_tag[s]]) begin
              if (sb + 2 < squash_at) squash_at = sb + 2;
            end else if (cycle + 2 < sb + 3) begin
              error($sformatf("%s executes before its load's data", op.describe()));
            end
            if (sb > last_sb) last_sb = sb;
          end
        end
        if (squash_at != Pending) begin
          rr_next_sq[p] = 1;
          op.held_until = squash_at;
          squashed++;
          if (op.ent.is_pair) squashed_pairs++;
          continue;
        end
        if (last_sb >= 0) begin
          op.free_cycle = last_sb + 3;
          spec_issued++;
        end
      end
      if (op.split) begin
        // The parts whose sources are ready issue; the entry stays until both have.
        bit [1:0] parts = ready_parts(op);
        rr_next_parts[p] = parts;
        if (parts[0] && op.ent.src_valid[0]) tag_refs[op.ent.src_tag[0]]--;
        if (parts[1] && op.ent.src_valid[1]) tag_refs[op.ent.src_tag[1]]--;
        if (parts == 2'b11) split_whole++;
        else if (op.sta_done || op.std_done) split_apart++;
        op.sta_done |= parts[0];
        op.std_done |= parts[1];
        if (!(op.sta_done && op.std_done)) continue;
      end else begin
        for (int s = 0; s < IqSources; s++) begin
          if (op.ent.src_valid[s]) tag_refs[op.ent.src_tag[s]]--;
        end
      end
      op.sel_cycle = cycle;
      op.sel_port  = p;
      if (op.free_cycle < 0) begin
        for (int i = iq.size() - 1; i >= 0; i--) if (iq[i] == op) iq.delete(i);
      end
      if (op.is_div) div_uid = op.uid;
      case (op.bcast)
        BC_L1: own_bc.push_back('{cycle: cycle + 1, bus: p, tag: op.ent.dst_tag, uid: op.uid});
        BC_L3:
        own_bc.push_back('{cycle: cycle + 3, bus: PortMdu, tag: op.ent.dst_tag, uid: op.uid});
        BC_DIV: begin
          div_busy_from = cycle + 2;
          void'(schedule_ext(0, cycle + 3 + longint'($urandom_range(0, 15)), op));
        end
        BC_CSR: void'(schedule_ext(0, cycle + 2, op));
        BC_MEM: begin
          longint lat = 4;
          longint at;
          if (($urandom % 100) < miss_pct) lat += 1 + longint'($urandom_range(0, 23));
          at = schedule_ext(p - PortMem0 + 1, cycle + lat, op);
          // A hit is a non-speculative broadcast in S+4; anything later was a cancel.
          spec_bc.push_back('{cycle: cycle + 2, pipe: p - PortMem0, tag: op.ent.dst_tag,
                            uid: op.uid, miss: (at != cycle + 4), driven: 0});
          spec_ops[op.uid] = op;
        end
        default: ;
      endcase
      if (op.bcast == BC_NONE && op.ent.dst_valid) tag_done[op.ent.dst_tag] = 1;
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Dispatch of this cycle: the entries the scheduler writes.
  // ---------------------------------------------------------------------------------------
  function void dispatch(sched_op op, bit written);
    if (!written) begin
      release_ckpt(op);
      if (op.ent.dst_valid) begin
        tag_done[op.ent.dst_tag] = 1;
        tag_live[op.ent.dst_tag] = 0;
        for (int i = pool.size() - 1; i >= 0; i--) if (pool[i] == op.ent.dst_tag) pool.delete(i);
      end
      return;
    end
    op.disp_cycle = cycle;
    dispatched++;
    op.cur_mask = op.ent.head.br_mask;
    op.cur_tmask = op.ent.tail.br_mask;
    op.steer = steer_at_write(op.slot, op.ent.is_pair, op.st_pair, op.pclass);
    op.bru_stay = 0;
    foreach (op.src_wr_cycle[s]) op.src_wr_cycle[s] = cycle;
    for (int s = 0; s < IqSources; s++) begin
      if (op.ent.src_valid[s]) tag_refs[op.ent.src_tag[s]]++;
    end
    iq.push_back(op);
    rob_q.push_back(op);
    by_uid[op.uid] = op;
  endfunction

  // End of cycle: the register-read stage advances, finished ops leave the ROB window.
  function void end_cycle();
    foreach (rr_cur[p]) begin
      rr_cur[p]       = rr_next[p];
      rr_cur_sq[p]    = rr_next_sq[p];
      rr_cur_parts[p] = rr_next_parts[p];
    end
    for (int i = iq.size() - 1; i >= 0; i--) begin
      if (iq[i].sel_cycle >= 0 && iq[i].free_cycle <= cycle) iq.delete(i);
    end
    while (rob_q.size() > 0) begin
      sched_op op = rob_q[0];
      // A branch leaves the window only once resolved (it cannot retire before).
      bit unresolved = (op.ckpt >= 0) && (ckpt_owner[op.ckpt] == op);
      bit done = op.killed || (op.sel_cycle >= 0 && !unresolved &&
                               (!op.ent.dst_valid || tag_done[op.ent.dst_tag]));
      if (!done) break;
      void'(rob_q.pop_front());
      by_uid.delete(op.uid);
    end
    free_finished_tags();
    cycle++;
  endfunction

  function int unsigned window();
    if (rob_q.size() == 0) return 0;
    return rob_dist(rob_q[0].ent.head.rob_id, next_rob);
  endfunction

  function bit idle();
    return iq.size() == 0 && rob_q.size() == 0 && own_bc.size() == 0 && ext_bc.size() == 0 &&
        spec_bc.size() == 0;
  endfunction
endclass
