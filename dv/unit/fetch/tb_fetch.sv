// Fetch unit bench: wh_fetch against a random structured program. A simple I-cache model
// (in-order answers from T+2, random extra latency, random faults, kill) and an identity ITLB
// with random misses sit behind it; the bench plays decode, execute and commit: it checks
// every correct-path instruction (PC, bits, length) against the reference model, redirects
// on every misprediction after a random delay (branch or decode redirect, plus random commit
// refetches and fault recoveries), sends one bp_update per cycle and commits in order.
// Like the branch unit, it also resolves branches on the wrong path before the redirect, with
// a target no program holds; the predictor must train only on branches that retire.
// At the end it checks training (loop, always-taken, jump and return misprediction rates in
// the second half), the alignment cases seen, and the redirect-to-decode latency.
// Directed programs (plusargs): +loop_only (history), +stream (bandwidth), +leaf_calls (many
// leaf calls two deep: every return predicted), +coroutine (coroutine swaps: every return
// predicted), +long_loop (a long loop in flight many times over: one miss per exit), +conflict
// (more branches in one BTB set than it has ways).
// MOP pointer lookup: a table model answers each lookup the cycle after it (from the block
// address: some blocks are never held, some always, some miss at random as after an
// invalidation), and every correct-path slot must carry the pointer of the parcel it starts
// at (0 without a hit); each lookup must come the cycle after its block's I-cache request.
module tb_fetch;
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import tb_fetch_pkg::*;

  localparam int unsigned Seed = 32'h2f6e_19a5;
  localparam int unsigned TargetInstrs = 80000;
  localparam int unsigned Watchdog = 2000;
  // Wrong-path resolutions jump here: no program code lies in this range.
  localparam longint unsigned WrongTarget = 64'hC000_0000;
  // Trips of the +long_loop program: the loop branch reaches a history of all ones (one row)
  // three iterations before its exit, so those iterations and the exit are in flight together.
  localparam int unsigned LongTrips = wh_fetch_pkg::GhistWidth + 3;
  // Program size: its branches fit the configuration's BTB, so training can be judged.
`ifdef WH_CONFIG_BRINGUP_MIN
  localparam int unsigned Leaves = 3;
  localparam int unsigned Mids = 2;
  localparam int unsigned MainSegments = 16;
`else
  localparam int unsigned Leaves = 6;
  localparam int unsigned Mids = 4;
  localparam int unsigned MainSegments = 60;
`endif

  typedef enum int {
    R_BR,
    R_DEC,
    R_COM
  } redir_src_e;

  typedef struct {
    bit              valid;
    redir_src_e      src;
    longint unsigned pc;
    ftq_idx_t        ftq_idx;
    bit              taken;
    br_kind_e        kind;
    longint unsigned due;
  } redir_t;

  typedef struct {
    longint unsigned pc;
    ftq_idx_t        ftq_idx;
    br_kind_e        kind;
    bit              taken;
    longint unsigned target;
    bit              mispredict;
    longint unsigned seq;
  } upd_t;

  typedef struct {
    ftq_idx_t        ftq_idx;
    longint unsigned seq;
    longint unsigned ready;
  } cmt_t;

  typedef struct {
    longint unsigned addr;
    longint unsigned due;
    bit              fault;
  } icreq_t;

  logic  clk = 1'b0;
  logic  rst = 1'b1;
  xlen_t boot_addr;
  logic  tlb_hit;
  logic  tlb_page_fault;
  logic  tlb_access_fault;
  logic  tlb_uncached;

  always #5 clk = ~clk;

  wh_fetch_if fetch_if ();
  wh_icache_if ic_if ();
  wh_tlb_if itlb_if ();
  wh_redirect_if br_if ();
  wh_redirect_if dec_if ();
  wh_redirect_if com_if ();
  wh_bp_update_if upd_if ();
  wh_commit_if commit_if ();
  wh_perf_if perf_if ();
  wh_mop_lookup_if mop_if ();

  wh_fetch_bind u_bind ();

  wh_fetch dut (
      .clk_i            (clk),
      .rst_i            (rst),
      .boot_addr_i      (boot_addr),
      .fetch_o          (fetch_if),
      .icache_o         (ic_if),
      .itlb_o           (itlb_if),
      .br_redirect_i    (br_if),
      .dec_redirect_i   (dec_if),
      .commit_redirect_i(com_if),
      .bp_update_i      (upd_if),
      .commit_i         (commit_if),
      .mop_o            (mop_if),
      .perf_o           (perf_if)
  );

  // Identity translation with random misses.
  assign itlb_if.resp_hit          = tlb_hit;
  assign itlb_if.resp_paddr        = itlb_if.req_vaddr[PAddrWidth-1:0];
  assign itlb_if.resp_page_fault   = tlb_page_fault;
  assign itlb_if.resp_access_fault = tlb_access_fault;
  assign itlb_if.resp_cacheable    = !tlb_uncached;
  assign itlb_if.refill            = 1'b0;

  virtual wh_redirect_if br_vif = br_if;
  virtual wh_redirect_if dec_vif = dec_if;
  virtual wh_redirect_if com_vif = com_if;

  fetch_program prog;
  fetch_ref_model model;
  int unsigned rng = Seed;
  longint unsigned cycle = 0;
  longint unsigned expected_pc;
  bit wrong_path = 1'b0;
  redir_t pend;
  upd_t upd_q[$];
  upd_t wp_q[$];  // wrong-path resolutions, sent before the redirect
  cmt_t cmt_q[$];
  icreq_t ic_q[$];
  longint unsigned ic_last_due = 0;
  longint unsigned seq = 0;
  longint unsigned last_progress = 0;
  int unsigned errors = 0;
  // Latency from a redirect to the first instruction offered
  longint unsigned redir_cycle = 0;
  bit redir_watch = 1'b0;
  longint unsigned min_redir_lat = 1000;
  redir_src_e redir_src_last;
  longint unsigned min_com_lat = 1000;  // commit redirects alone
  // Statistics over the second half: [kind] counts and mispredictions
  int unsigned n_exec[string];
  int unsigned n_miss[string];
  int unsigned n_straddle = 0;
  int unsigned n_mid_taken = 0;
  int unsigned n_offset_entry = 0;
  int unsigned n_redirect[redir_src_e];
  int unsigned n_faults = 0;
  int unsigned n_page_faults = 0;
  int unsigned n_stale_idx = 0;  // commit redirects with a stale FTQ index
  bit faulted[longint unsigned];  // blocks answered with a fault, by address
  int unsigned n_none_miss_late = 0;  // taken predictions on non-branches after the patch
  int unsigned n_ret_hits = 0;
  int unsigned n_ras_pred = 0;  // returns predicted from the return stack
  int unsigned n_ras_miss = 0;
  bit entered_by_jump = 1'b0;
  bit patched = 1'b0;
  bit reset_done = 1'b0;
  bit loop_only = 1'b0;  // +loop_only: the single-loop history test
  bit stream = 1'b0;  // +stream: bandwidth on straight code, no stalls
  bit leaf_calls = 1'b0;
  bit coroutine = 1'b0;
  bit long_loop = 1'b0;
  bit conflict = 1'b0;
  bit directed = 1'b0;  // one of the directed programs other than loop_only and stream
  int unsigned n_wrong_sent = 0;  // wrong-path resolutions sent
  int unsigned n_wrong_pred = 0;  // correct-path predictions of a wrong-path target
  longint unsigned half_cycle = 0;  // cycle at which the second half started
  int unsigned n_patched = 0;
  int unsigned n_self = 0;

  // MOP pointer table model. A block is never held (class 0), held with a random miss per
  // lookup (class 1, as a lookup racing an invalidation), or always held (classes 2, 3). Its
  // pointer at parcel k is a fixed function of the block and k.
  int unsigned n_mop_exact = 0;  // slots whose expected pointer is exact and non-zero
  int unsigned n_mop_straddle = 0;  // of them, 32-bit instructions starting in parcel 7
  int unsigned n_mop_lookups = 0;
  bit mop_req_q = 1'b0;  // the lookup of the previous cycle, answered in this one
  xlen_t mop_pc_q;
  bit ic_fire_prev = 1'b0;  // an I-cache request was accepted in the previous cycle
  longint unsigned ic_fire_addr_prev;

  function automatic int unsigned mop_hash(longint unsigned blk, int unsigned k);
    int unsigned h = int'(blk[31:0]) * 32'h9e37_79b1 + k * 32'h85eb_ca6b;
    h ^= h >> 15;
    h *= 32'hc2b2_ae35;
    h ^= h >> 13;
    return h;
  endfunction

  function automatic int unsigned mop_class(longint unsigned pc);
    return mop_hash(pc >> 4, 99) % 4;
  endfunction

  function automatic mop_ptr_t mop_value(longint unsigned pc);
    return mop_ptr_t'(mop_hash(pc >> 4, int'(pc[3:1])));
  endfunction

  // Called at the start of each cycle, when the DUT's flops hold that cycle's state: the
  // lookup is made from the F1 flop, the cycle after its block's I-cache request.
  task automatic mop_sample();
    if (mop_if.req != ic_fire_prev) begin
      fail($sformatf(
           "MOP lookup %0d, I-cache request in the previous cycle %0d", mop_if.req, ic_fire_prev));
    end else if (mop_if.req && ((mop_if.blk_pc >> 4) != (ic_fire_addr_prev >> 4))) begin
      fail($sformatf("MOP lookup of %h for the request of %h", mop_if.blk_pc, ic_fire_addr_prev));
    end
    if (mop_if.req) n_mop_lookups++;
    ic_fire_prev = 1'b0;
  endtask

  // Answer, the cycle after the request; without one the outputs carry noise.
  task automatic mop_model();
    // mop_req_q/mop_pc_q hold the lookup of the previous cycle here.
    for (int k = 0; k < FetchParcels; k++) begin
      mop_if.ptrs[k] = mop_req_q ? mop_value({mop_pc_q[63:4], 4'h0} + 2 * k) :
          mop_ptr_t'(rnd(1 << $bits(mop_ptr_t)));
    end
    if (!mop_req_q) mop_if.hit = rnd(2) == 0;
    else if (mop_class(mop_pc_q) == 0) mop_if.hit = 1'b0;
    else if (mop_class(mop_pc_q) == 1) mop_if.hit = rnd(3) != 0;
    else mop_if.hit = 1'b1;
  endtask

  // The slot's pointer: that of the parcel it starts at when the lookup hit, else 0.
  task automatic check_mop(fetch_slot_t s, bit is32);
    mop_ptr_t exp = mop_value(s.pc);
    int unsigned cls = mop_class(s.pc);
    if (cls == 0 && s.mop_ptr != '0) begin
      fail($sformatf("pc %h: MOP pointer %h from a block the table does not hold", s.pc, s.mop_ptr
           ));
    end else if (cls == 1 && s.mop_ptr != '0 && s.mop_ptr != exp) begin
      fail($sformatf("pc %h: MOP pointer %h, expected %h or 0", s.pc, s.mop_ptr, exp));
    end else if (cls >= 2 && s.mop_ptr != exp) begin
      fail($sformatf("pc %h: MOP pointer %h, expected %h", s.pc, s.mop_ptr, exp));
    end
    if (cls >= 2 && exp != '0) begin
      n_mop_exact++;
      if (is32 && s.pc[3:1] == 3'd7) n_mop_straddle++;
    end
  endtask

  // Self-redirects of the aligner (stale BTB slot inside a 32-bit instruction), for coverage.
  always @(posedge clk) begin
    if (!rst && dut.u_align.self_q) n_self++;
  end

  function automatic int unsigned rnd(int unsigned n);
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return (n == 0) ? 0 : rng % n;
  endfunction

  function automatic void fail(string msg);
    $display("ERROR @%0d: %s", cycle, msg);
    errors++;
    if (errors > 10) begin
      $display("FAIL fetch: too many errors");
      $fatal(1);
    end
  endfunction

  function automatic string class_of(longint unsigned pc, br_kind_e kind);
    int unsigned idx = int'((pc - fetch_program::Base) >> 1);
    if (kind == BR_COND) begin
      unique case (prog.beh_kind[idx])
        fetch_program::BEH_LOOP:   return "loop";
        fetch_program::BEH_ALWAYS: return "always";
        fetch_program::BEH_NEVER:  return "never";
        default:                   return "other";
      endcase
    end
    if (kind == BR_RET || kind == BR_CORET) return "ret";
    if (kind == BR_NONE) return "none";
    return "jal";
  endfunction

  task automatic schedule(redir_src_e src, longint unsigned pc, ftq_idx_t idx, bit taken,
                          br_kind_e kind, int unsigned delay);
    pend.valid   = 1'b1;
    pend.src     = src;
    pend.pc      = pc;
    pend.ftq_idx = idx;
    pend.taken   = taken;
    pend.kind    = kind;
    pend.due     = cycle + delay;
    wrong_path   = 1'b1;
  endtask

  // One correct-path slot.
  task automatic check_slot(fetch_slot_t s);
    bit              [15:0] lo;
    bit                     is32;
    bit              [31:0] exp_instr;
    longint unsigned        next;
    br_kind_e               kind;
    bit                     taken;
    longint unsigned        target;
    bit                     ok;
    longint unsigned        pred_next;
    string                  cls;
    if (s.pc != expected_pc) begin
      fail($sformatf("pc %h, expected %h", s.pc, expected_pc));
      return;
    end
    if (s.pred_taken && (s.pred_target & ~64'hffff) == WrongTarget) n_wrong_pred++;
    if (s.exc_valid) begin
      // The fault must belong to the instruction's own block (or, for one that straddles, to
      // the next block).
      if (!faulted.exists(s.pc & ~64'hf) && !faulted.exists((s.pc + 2) & ~64'hf)) begin
        fail($sformatf("fault at %h, whose blocks were not faulted", s.pc));
      end
      if (s.exc_cause == EXC_INSTR_PAGE_FAULT) n_page_faults++;
      else if (s.exc_cause != EXC_INSTR_ACCESS) fail("fault cause");
      n_faults++;
      schedule(R_COM, s.pc, s.ftq_idx, 1'b0, BR_NONE, 2 + rnd(5));
      return;
    end
    lo        = prog.parcel(s.pc);
    is32      = (lo[1:0] == 2'b11);
    exp_instr = is32 ? {prog.parcel(s.pc + 2), lo} : {16'h0, lo};
    if (s.instr != exp_instr || s.is_rvc != !is32) begin
      fail($sformatf("pc %h: instr %h rvc %0d, expected %h", s.pc, s.instr, s.is_rvc, exp_instr));
    end
    check_mop(s, is32);
    model.step(s.pc, next, kind, taken, target, ok);
    if (!ok) fail("return with an empty call stack (bench program)");
    pred_next = s.pred_taken ? s.pred_target : s.pc + (is32 ? 4 : 2);
    seq++;
    last_progress = cycle;
    cmt_q.push_back('{ftq_idx: s.ftq_idx, seq: seq, ready: cycle + 3 + rnd(8)});
    if (kind != BR_NONE) begin
      upd_q.push_back('{pc: s.pc, ftq_idx: s.ftq_idx, kind: kind, taken: taken, target: target,
                      mispredict: (pred_next != next), seq: seq});
    end
    // Coverage of the alignment cases.
    if (is32 && s.pc[3:1] == 3'd7) n_straddle++;
    if (s.pred_taken && pred_next == next && ((s.pc + (is32 ? 2 : 0)) & 14) != 14) begin
      n_mid_taken++;
    end
    if (entered_by_jump && s.pc[3:1] != 0) n_offset_entry++;
    entered_by_jump = taken;
    if ((kind == BR_RET || kind == BR_CORET) && s.pred_taken && s.pred_kind == kind) begin
      n_ras_pred++;
      if (pred_next != next) n_ras_miss++;
    end
    if (seq == TargetInstrs / 2) half_cycle = cycle;
    if (seq > TargetInstrs / 2) begin
      cls = class_of(s.pc, kind);
      n_exec[cls] = n_exec.exists(cls) ? n_exec[cls] + 1 : 1;
      if (pred_next != next) n_miss[cls] = n_miss.exists(cls) ? n_miss[cls] + 1 : 1;
      if ((kind == BR_RET || kind == BR_CORET) && pred_next == next) n_ret_hits++;
    end
    if (pred_next != next) begin
      if (kind == BR_NONE && patched) n_none_miss_late++;
      if (kind == BR_NONE) begin
        schedule(R_DEC, next, s.ftq_idx, 1'b0, BR_NONE, 1);
      end else if ((kind == BR_JUMP || kind == BR_CALL) && rnd(2) == 0) begin
        schedule(R_DEC, next, s.ftq_idx, 1'b1, kind, 1);
      end else begin
        schedule(R_BR, next, s.ftq_idx, taken, kind, 2 + rnd(7));
      end
    end else if (kind == BR_NONE && !loop_only && !stream && !directed && rnd(400) == 0) begin
      schedule(R_COM, next, s.ftq_idx, 1'b0, BR_NONE, 1 + rnd(6));
    end
    // As in the core, an instruction that redirects fetch from the branch unit or decode
    // retires only after its redirect, and one that redirects at commit no earlier than it.
    if (pend.valid && cmt_q.size() != 0 && cmt_q[$].seq == seq) begin
      longint unsigned after = (pend.src == R_COM) ? pend.due : pend.due + 1;
      if (cmt_q[$].ready < after) cmt_q[$].ready = after;
    end
    expected_pc = next;
  endtask

  task automatic drive_redirect(wh_pkg::xlen_t pc, ftq_idx_t idx, bit taken, br_kind_e kind,
                                redir_src_e src);
    virtual wh_redirect_if vif = com_vif;
    if (src == R_BR) vif = br_vif;
    if (src == R_DEC) vif = dec_vif;
    vif.valid   = 1'b1;
    vif.pc      = pc;
    vif.ftq_idx = idx;
    vif.taken   = taken;
    vif.kind    = kind;
  endtask

  task automatic drive_update(upd_t u);
    upd_if.valid      = 1'b1;
    upd_if.pc         = u.pc;
    upd_if.ftq_idx    = u.ftq_idx;
    upd_if.kind       = u.kind;
    upd_if.taken      = u.taken;
    upd_if.target     = u.target;
    upd_if.mispredict = u.mispredict;
  endtask

  // Inputs for this cycle; returns whether a redirect is driven.
  task automatic drive_inputs(output bit redirected);
    longint unsigned oldest_upd;
    int unsigned     n;
    redirected = 1'b0;
    // The ROB head is valid while a delivered instruction waits to retire; a commit redirect
    // with an empty ROB carries no meaningful entry index.
    commit_if.head_valid = (cmt_q.size() != 0);
    br_if.valid = 1'b0;
    dec_if.valid = 1'b0;
    com_if.valid = 1'b0;
    if (pend.valid && pend.due <= cycle) begin
      // A commit redirect with nothing left to retire (an empty ROB) may carry a stale
      // entry index; fetch then restarts after its head.
      if (pend.src == R_COM && cmt_q.size() == 0 && rnd(4) == 0) begin
        pend.ftq_idx = ftq_idx_t'(rnd(FtqEntries));
        n_stale_idx++;
      end
      drive_redirect(pend.pc, pend.ftq_idx, pend.taken, pend.kind, pend.src);
      // A lower-priority redirect in the same cycle must lose.
      if (pend.src != R_DEC && rnd(4) == 0) begin
        drive_redirect(64'h8000_0000 + 2 * rnd(4096), ftq_idx_t'(rnd(FtqEntries)), 1'b1, BR_COND,
                       (pend.src == R_COM && rnd(2) == 0) ? R_BR : R_DEC);
      end
      // Once, a quarter into the run, the code changes under a commit redirect (which
      // flushes everything fetched so far, as FENCE.I would).
      if (pend.src == R_COM && !patched && !loop_only && !stream && !directed &&
          seq > TargetInstrs / 4) begin
        n_patched = prog.patch_code(pend.pc);
        $display("  code patch at cycle %0d", cycle);
        patched = 1'b1;
      end
      n_redirect[pend.src] = n_redirect.exists(pend.src) ? n_redirect[pend.src] + 1 : 1;
      pend.valid = 1'b0;
      wp_q.delete();
      wrong_path = 1'b0;
      expected_pc = pend.pc;
      entered_by_jump = 1'b1;
      redirected = 1'b1;
      redir_cycle = cycle;
      redir_watch = 1'b1;
      redir_src_last = pend.src;
    end
    // Training, one a cycle; a wrong-path resolution before the redirect takes the port.
    upd_if.valid = 1'b0;
    if (!redirected && wp_q.size() != 0 && rnd(2) == 0) begin
      drive_update(wp_q.pop_front());
      n_wrong_sent++;
    end else if (upd_q.size() != 0 && rnd(5) != 0) begin
      drive_update(upd_q.pop_front());
    end
    // Commit in order, never ahead of an instruction's training.
    oldest_upd = (upd_q.size() != 0) ? upd_q[0].seq : 64'hffff_ffff_ffff_ffff;
    commit_if.valid = '0;
    n = 0;
    while (n < CommitWidth && cmt_q.size() != 0 && cmt_q[0].ready <= cycle &&
           cmt_q[0].seq < oldest_upd && (stream || rnd(
        8
    ) != 0)) begin
      cmt_t c = cmt_q.pop_front();
      commit_if.valid[n]   = 1'b1;
      commit_if.ftq_idx[n] = c.ftq_idx;
      n++;
    end
    fetch_if.ready = stream || (rnd(100) < 85);
    ic_if.req_ready = stream || (rnd(100) < 80);
    tlb_hit = stream || (rnd(100) < 95);
    // Occasional translation faults (a handler then returns to the instruction).
    tlb_page_fault = !stream && !loop_only && !directed && (rnd(500) == 0);
    tlb_access_fault = !stream && !loop_only && !directed && !tlb_page_fault && (rnd(1000) == 0);
    tlb_uncached = !stream && !loop_only && !directed && !tlb_page_fault && !tlb_access_fault &&
        (rnd(1000) == 0);
  endtask

  // I-cache model: answers in order from T+2, cancels on kill.
  task automatic icache_model();
    ic_if.resp_valid = 1'b0;
    ic_if.resp_fault = 1'b0;
    ic_if.resp_data  = '0;
    if (ic_if.kill) begin
      ic_q.delete();
      ic_last_due = 0;
    end else if (ic_q.size() != 0 && ic_q[0].due <= cycle) begin
      icreq_t r = ic_q.pop_front();
      ic_if.resp_valid = 1'b1;
      ic_if.resp_fault = r.fault;
      for (int k = 0; k < 8; k++) begin
        ic_if.resp_data[16*k+:16] = r.fault ? 16'h0 : prog.parcel(r.addr + 2 * k);
      end
    end
    if (ic_if.req_valid && ic_if.req_ready) begin
      icreq_t r;
      if (ic_if.req_paddr[3:0] != 0) fail("unaligned I-cache request");
      ic_fire_prev = 1'b1;
      ic_fire_addr_prev = {24'h0, ic_if.req_paddr};
      r.addr = {24'h0, ic_if.req_paddr};
      r.due = cycle + 2;
      if (ic_last_due + 1 > r.due) r.due = ic_last_due + 1;
      if (!stream && rnd(10) == 0) r.due += 3 + rnd(18);
      r.fault = !loop_only && !stream && !directed && (rnd(400) == 0);
      if (r.fault) faulted[r.addr] = 1'b1;
      ic_last_due = r.due;
      ic_q.push_back(r);
    end
  endtask

  // Kind of a wrong-path instruction from its bits alone (the model cannot run a wrong path).
  function automatic br_kind_e static_kind(fetch_slot_t s);
    bit [31:0] ins = s.instr;
    if (s.exc_valid) return BR_NONE;
    if (!s.is_rvc) begin
      if (ins[6:0] == 7'b1100011) return BR_COND;
      if (ins[6:0] == 7'b1101111) return BR_JUMP;
      if (ins[6:0] == 7'b1100111) return BR_INDIR;
      return BR_NONE;
    end
    if (ins[1:0] == 2'b01 && ins[15:14] == 2'b11) return BR_COND;
    if (ins[1:0] == 2'b01 && ins[15:13] == 3'b101) return BR_JUMP;
    return BR_NONE;
  endfunction

  // A wrong-path branch resolved taken to a target no program holds; sent only while its FTQ
  // entry is live, before the redirect that discards it.
  task automatic wrong_path_slot(fetch_slot_t s);
    br_kind_e k = static_kind(s);
    if (k == BR_NONE || loop_only || stream || directed) return;
    wp_q.push_back('{pc: s.pc, ftq_idx: s.ftq_idx, kind: k, taken: 1'b1,
                   target: WrongTarget | (s.pc & 64'hfffe), mispredict: 1'b1, seq: 0});
  endtask

  task automatic consume();
    bit seen_invalid = 1'b0;
    for (int i = 0; i < FetchWidth; i++) begin
      if (!fetch_if.valid[i]) seen_invalid = 1'b1;
      else if (seen_invalid) fail("fetch valid bits not contiguous");
    end
    if (!fetch_if.ready) return;
    for (int i = 0; i < FetchWidth; i++) begin
      if (fetch_if.valid[i] && !wrong_path) check_slot(fetch_if.slot[i]);
      else if (fetch_if.valid[i]) wrong_path_slot(fetch_if.slot[i]);
    end
  endtask

  function automatic real rate(string cls);
    if (!n_exec.exists(cls) || n_exec[cls] == 0) return 0.0;
    return (n_miss.exists(cls) ? real'(n_miss[cls]) : 0.0) / real'(n_exec[cls]);
  endfunction

  // Largest number of control-flow instructions that map to one BTB set (static count over
  // the program, by the block of each instruction's last parcel).
  function automatic int unsigned btb_set_load();
    int unsigned     load                        [int unsigned];
    int unsigned     worst = 0;
    longint unsigned pc = fetch_program::Base;
    int unsigned     sets = BtbEntries / BtbWays;
    while (pc < prog.here()) begin
      bit [15:0] lo = prog.parcel(pc);
      bit [31:0] ins = {prog.parcel(pc + 2), lo};
      bit is32 = (lo[1:0] == 2'b11);
      bit        cf = is32 ? (ins[6:0] == 7'b1100011 || ins[6:0] == 7'b1101111 ||
                              ins[6:0] == 7'b1100111) :
                             ((lo[1:0] == 2'b01 && lo[15:13] >= 3'b101) || lo == 16'h8082);
      if (cf) begin
        int unsigned set = int'(((pc + (is32 ? 2 : 0)) >> 4) % sets);
        load[set] = load.exists(set) ? load[set] + 1 : 1;
        if (load[set] > worst) worst = load[set];
      end
      pc += is32 ? 4 : 2;
    end
    return worst;
  endfunction

  // Every run must have checked exact pointers; the random program also at straddles.
  function automatic bit mop_report(bit need_straddle);
    $display("  MOP lookups %0d; slots with an exact pointer %0d (straddling %0d)", n_mop_lookups,
             n_mop_exact, n_mop_straddle);
    if (n_mop_exact == 0 || (need_straddle && n_mop_straddle == 0)) begin
      $display("  MOP pointers not exercised");
      return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic report();
    bit ok = (errors == 0);
    if (!directed) ok &= mop_report(!stream && !loop_only);
    $display("  program %0d bytes; most control-flow instructions in one BTB set: %0d (ways %0d)",
             prog.here() - fetch_program::Base, btb_set_load(), BtbWays);
    foreach (n_exec[c]) begin
      $display("  %-6s executed %6d mispredicted %5d (%.3f)", c, n_exec[c], n_miss.exists(c
               ) ? n_miss[c] : 0, rate(c));
    end
    if (stream) begin
      // One 16-byte block a cycle holds more than FetchWidth instructions of mixed encodings
      // (5.3 on average), so decode is fed FetchWidth a cycle less the jump's restart.
      real ipc = real'(TargetInstrs / 2) / real'(cycle - half_cycle);
      if (ipc < 0.95 * FetchWidth) begin
        ok = 0;
        $display("  fetch bandwidth %.2f instructions per cycle, below 0.95 x FetchWidth", ipc);
      end
      if (ok) $display("PASS fetch stream: %.2f instructions per cycle", ipc);
      else begin
        $display("FAIL fetch stream");
        $fatal(1);
      end
      return;
    end
    if (directed) begin
      report_directed();
      return;
    end
    if (loop_only) begin
      // A five-trip loop and its re-entry jump make a period-6 history pattern, within the
      // history length of both configurations: after training it is predicted exactly.
      if (rate("loop") > 0.01) begin
        ok = 0;
        $display("  loop pattern not learnt by the global history");
      end
      if (ok) $display("PASS fetch loop: %0d instructions in %0d cycles", seq, cycle);
      else begin
        $display("FAIL fetch loop");
        $fatal(1);
      end
      return;
    end
    // Wrong-path resolutions must never train: a correct-path prediction of their target
    // means one did.
    $display("  wrong-path resolutions sent %0d; predictions of their targets %0d", n_wrong_sent,
             n_wrong_pred);
    if (n_wrong_sent == 0 || n_wrong_pred != 0) begin
      ok = 0;
      $display("  wrong-path resolutions trained the predictor (or none was sent)");
    end
    $display("  straddling %0d, taken mid-block %0d, entered at offset %0d, faults %0d",
             n_straddle, n_mid_taken, n_offset_entry, n_faults);
    $display("  code patch: %0d instructions changed; self-redirects %0d", n_patched, n_self);
    if (n_patched == 0 || n_self == 0) begin
      ok = 0;
      $display("  the stale-BTB cases were not exercised");
    end
    // A stale entry predicting a non-branch is dropped at its first decode redirect.
    $display("  taken predictions on non-branches after the patch %0d; page faults %0d",
             n_none_miss_late, n_page_faults);
    $display("  commit redirects with a stale entry index %0d", n_stale_idx);
    if (n_stale_idx == 0) begin
      ok = 0;
      $display("  stale redirect index not exercised");
    end
    if (n_none_miss_late > n_patched) begin
      ok = 0;
      $display("  stale BTB entries not invalidated");
    end
    if (n_page_faults == 0 || n_page_faults == n_faults) begin
      ok = 0;
      $display("  page and access faults not both exercised");
    end
    $display("  redirects: branch %0d decode %0d commit %0d; min redirect-to-decode %0d",
             n_redirect.exists(R_BR) ? n_redirect[R_BR] : 0, n_redirect.exists(R_DEC
             ) ? n_redirect[R_DEC] : 0, n_redirect.exists(R_COM) ? n_redirect[R_COM] : 0,
             min_redir_lat);
    // Training: a trained loop branch misses at most at its exit (trip count >= 2 gives at
    // most one miss in two, and loop trips here are 2..8 with history to help); branches that
    // never change direction and direct jumps miss only on BTB replacement; returns hit the
    // stack (call depth 2 < RasEntries).
    if (rate("loop") > 0.34) begin
      ok = 0;
      $display("  loop branches not trained");
    end
    if (rate("always") > 0.05) begin
      ok = 0;
      $display("  always-taken not trained");
    end
    if (rate("never") > 0.05) begin
      ok = 0;
      $display("  never-taken mispredicted");
    end
    if (rate("jal") > 0.05) begin
      ok = 0;
      $display("  jumps not trained");
    end
    // A return predicted from the stack is wrong only when wrong-path calls wrapped the
    // linked stack around onto live entries: rare, at most one in 200 here.
    $display("  returns predicted from the stack %0d, wrong %0d", n_ras_pred, n_ras_miss);
    if (n_ras_miss * 200 > n_ras_pred) begin
      ok = 0;
      $display("  return stack not kept");
    end
    if (rate("ret") > 0.05) begin
      ok = 0;
      $display("  returns not predicted");
    end
    if (n_straddle == 0 || n_mid_taken == 0 || n_offset_entry == 0 || n_faults == 0) begin
      ok = 0;
      $display("  an alignment or fault case was not exercised");
    end
    if (!n_redirect.exists(R_BR) || !n_redirect.exists(R_DEC) || !n_redirect.exists(R_COM)) begin
      ok = 0;
      $display("  a redirect source was not exercised");
    end
    // Stage map: the redirect in F0, F1, F2, the cut in F3, decode (D1) four cycles later.
    // A commit redirect empties fetch in its cycle and restarts it from a registered copy in
    // the next: one cycle more.
    $display("  commit redirect to decode: %0d", min_com_lat);
    if (min_com_lat != 5) begin
      ok = 0;
      $display("  commit-redirect-to-decode latency %0d, specified 5", min_com_lat);
    end
    if (min_redir_lat != 4) begin
      ok = 0;
      $display("  redirect-to-decode latency %0d, specified 4", min_redir_lat);
    end
    if (ok)
      $display(
          "PASS fetch: %0d instructions in %0d cycles (FetchWidth %0d)", seq, cycle, FetchWidth
      );
    else begin
      $display("FAIL fetch");
      $fatal(1);
    end
  endtask

  // Checks of the directed programs, from their construction: the return stack holds depth
  // 2 exactly, so after warm-up no return is mispredicted; a loop of LongTrips trips misses
  // only at its exit once its counter is trained (a counter updated from a stale value loses
  // its hysteresis while many iterations are in flight); a set with more branches than ways
  // keeps the instruction stream correct and its replacements are exercised.
  task automatic report_directed();
    bit ok = (errors == 0) && mop_report(1'b0);
    $display("  wrong-path resolutions sent %0d; predictions of their targets %0d", n_wrong_sent,
             n_wrong_pred);
    if (n_wrong_pred != 0) ok = 0;
    if (leaf_calls || coroutine) begin
      if (!n_exec.exists("ret") || n_exec["ret"] == 0 || n_miss.exists("ret")) begin
        ok = 0;
        $display("  returns mispredicted at call depth 2");
      end
    end
    if (long_loop && (rate("loop") > 1.0 / LongTrips + 0.005)) begin
      ok = 0;
      $display("  loop mispredicted more than once per exit (bound %.3f)", 1.0 / LongTrips);
    end
    if (conflict && (btb_set_load() <= BtbWays || !n_miss.exists("jal"))) begin
      ok = 0;
      $display("  the BTB set was not overfilled");
    end
    if (ok) $display("PASS fetch directed: %0d instructions in %0d cycles", seq, cycle);
    else begin
      $display("FAIL fetch directed");
      $fatal(1);
    end
  endtask

  initial begin
    loop_only  = $test$plusargs("loop_only");
    stream     = $test$plusargs("stream");
    leaf_calls = $test$plusargs("leaf_calls");
    coroutine  = $test$plusargs("coroutine");
    long_loop  = $test$plusargs("long_loop");
    conflict   = $test$plusargs("conflict");
    directed   = leaf_calls || coroutine || long_loop || conflict;
    // The first program from the fixed seed sequence whose branches fit the BTB sets.
    for (int unsigned k = 0; k < 64; k++) begin
      prog = new(Seed + k);
      if (loop_only) prog.generate_loop_program(5);
      else if (stream) prog.generate_stream_program(3000);
      else if (leaf_calls) prog.generate_leaf_program(RasEntries + 4);
      else if (coroutine) prog.generate_coroutine_program(RasEntries);
      else if (long_loop) prog.generate_loop_program(LongTrips);
      else if (conflict) prog.generate_conflict_program(BtbWays, 16 * BtbEntries / BtbWays);
      else prog.generate_program(Leaves, Mids, MainSegments);
      if (conflict || btb_set_load() <= BtbWays) break;
    end
    if (!conflict && btb_set_load() > BtbWays) begin
      $display("FAIL fetch: no bench program fits the BTB");
      $fatal(1);
    end
    model                = new(prog, Seed ^ 32'h9e37_79b9);
    boot_addr            = prog.boot_pc();
    expected_pc          = prog.boot_pc();
    pend.valid           = 1'b0;
    fetch_if.ready       = 1'b0;
    ic_if.req_ready      = 1'b0;
    ic_if.resp_valid     = 1'b0;
    ic_if.resp_data      = '0;
    ic_if.resp_fault     = 1'b0;
    tlb_hit              = 1'b1;
    tlb_page_fault       = 1'b0;
    tlb_access_fault     = 1'b0;
    tlb_uncached         = 1'b0;
    br_if.valid          = 1'b0;
    dec_if.valid         = 1'b0;
    com_if.valid         = 1'b0;
    upd_if.valid         = 1'b0;
    commit_if.valid      = '0;
    commit_if.ftq_idx    = '0;
    commit_if.head_valid = 1'b0;
    mop_if.hit           = 1'b0;
    mop_if.ptrs          = '0;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    forever begin
      bit redirected;
      @(negedge clk);
      cycle++;
      mop_model();
      mop_req_q = mop_if.req;
      mop_pc_q  = mop_if.blk_pc;
      mop_sample();
      drive_inputs(redirected);
      #1;
      icache_model();
      if (itlb_if.req_valid && tlb_hit && (tlb_page_fault || tlb_access_fault || tlb_uncached))
      begin
        faulted[itlb_if.req_vaddr] = 1'b1;
      end
      #1;
      if (redir_watch && fetch_if.valid[0] && !redirected) begin
        // A translation fault is answered without the I-cache; it does not count.
        if (!fetch_if.slot[0].exc_valid && redir_src_last != R_COM &&
            cycle - redir_cycle < min_redir_lat) begin
          min_redir_lat = cycle - redir_cycle;
        end
        if (!fetch_if.slot[0].exc_valid && redir_src_last == R_COM &&
            cycle - redir_cycle < min_com_lat) begin
          min_com_lat = cycle - redir_cycle;
        end
        redir_watch = 1'b0;
      end
      if (!redirected) consume();
      if (cycle - last_progress > Watchdog) begin
        $display("FAIL fetch: no progress for %0d cycles at pc %h", Watchdog, expected_pc);
        $fatal(1);
      end
      // Reset under traffic, once: the unit restarts from the entry point with empty tables.
      if (!reset_done && !loop_only && !stream && !directed && seq > 2 * TargetInstrs / 5) begin
        reset_done = 1'b1;
        $display("  reset under traffic at cycle %0d", cycle);
        rst              = 1'b1;
        ic_if.resp_valid = 1'b0;
        br_if.valid      = 1'b0;
        dec_if.valid     = 1'b0;
        com_if.valid     = 1'b0;
        upd_if.valid     = 1'b0;
        commit_if.valid  = '0;
        // Released after a rising edge, so the next cycle is processed from its negative edge.
        repeat (3) @(posedge clk);
        #1;
        cycle += 3;
        rst         = 1'b0;
        model       = new(prog, Seed ^ 32'h7f4a_7c15);
        expected_pc = prog.boot_pc();
        wrong_path  = 1'b0;
        pend.valid  = 1'b0;
        upd_q.delete();
        wp_q.delete();
        cmt_q.delete();
        ic_q.delete();
        ic_last_due = 0;
        ic_fire_prev = 1'b0;
        mop_req_q = 1'b0;
        last_progress = cycle;
        entered_by_jump = 1'b1;
      end
      if (seq >= TargetInstrs) begin
        report();
        $finish;
      end
    end
  end

endmodule
