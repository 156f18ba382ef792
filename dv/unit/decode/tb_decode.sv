// Unit bench of wh_decode, on fixed seeds:
//   random words: every RV64IMAC, Zicsr, Zifencei and RVC class from encoding templates, fully
//     random 32-bit and 16-bit words, the all-zero parcel, fetch faults and random fetch
//     predictions (decode redirects), now and then an arbitrary MOP pointer;
//   loop programs: random programs with dependence chains run many times, so the detector
//     trains the MOP table and formation pairs instructions; program switches at the same
//     address leave stale pointers; grouping_off, fence_i, flushes, fetch bubbles and rename
//     backpressure are applied at random;
//   directed: a jump under a trained pointer, one and four dependent chains (pairs across
//     decode groups), and instructions between heads and tails replaced under the pointers.
// The bench plays fetch: slots carry the table's pointers, and the lookup port is requested
// and its responses checked against the table mirror. Every group on decode_o is compared with
// the decoder and macro-op models, every table write with the detector model, the redirect
// pulse with the expected correction, and the event totals with the models' counts. Prints
// one PASS or FAIL line.
module tb;
  import wh_cfg_pkg::*;
  import wh_pkg::*;
  import wh_decode_pkg::*;
  import tb_decode_pkg::*;

  localparam int unsigned W = DecodeWidth;
  localparam int unsigned WatchdogCycles = 400000;

  logic clk;
  logic rst;

  wh_fetch_if fetch_if ();
  wh_decode_if decode_if ();
  wh_redirect_if redirect_if ();
  wh_flush_if flush_if ();
  wh_mop_lookup_if lookup_if ();  // driven by the bench as fetch drives it
  wh_ctrl_if ctrl_if ();
  wh_perf_if perf_if ();

  wh_decode u_dut (
      .clk_i       (clk),
      .rst_i       (rst),
      .fetch_i     (fetch_if),
      .decode_o    (decode_if),
      .redirect_o  (redirect_if),
      .flush_i     (flush_if),
      .mop_lookup_i(lookup_if),
      .ctrl_i      (ctrl_if),
      .perf_o      (perf_if)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // ---------------------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------------------
  typedef struct {
    int   n;
    uop_t u[W];
  } group_t;

  typedef struct {
    int   cycle;
    uop_t us[$];
  } arrival_t;

  typedef struct {
    int        cycle;
    blk_t      blk;
    mop_ptrs_t ptrs;
  } write_t;

  // A slot fetch delivered that has not left decode, with its pointer.
  typedef struct {
    fetch_slot_t slot;
    mop_ptr_t    ptr;
  } held_t;

  tb_decode_model dm;
  tb_mop_model mm;
  tb_prog prog;

  group_t exp_q[$];
  arrival_t arrivals[$];
  write_t exp_wr[$];
  held_t hold_q[$];
  int cuts;  // groups ended before a head so that its tail follows it
  int max_held;

  int cycle;
  int errors;
  int groups_checked;
  int uops_checked;
  int pairs_seen;
  int paired_uops;  // uops checked that are the head or the tail of a formed pair
  int xgroup_seen;  // tails checked whose head was in the previous group
  real chain_share;  // share of paired uops in the chain phase
  real chains4_share;  // the same with four interleaved chains
  int redirects_expected;
  int illegal_seen;
  int rvc_seen;
  longint ev_total[NumPerfEvents];

  // Expected redirect of the group taken in the previous cycle.
  bit redir_pending;
  xlen_t redir_pc;
  bit redir_taken;
  br_kind_e redir_kind;
  ftq_idx_t redir_ftq;

  // Lookup requested in the previous cycle: its expected response from the table mirror.
  bit look_pending;
  bit look_exp_hit;
  mop_ptrs_t look_exp_ptrs;
  int lookups_checked;
  int lookup_hits;
  int lookup_fence_misses;  // a hit turned into a miss by FENCE.I in the response cycle
  int lookup_new_hits;  // hits on an entry written in the cycle before the request
  bit look_new;  // the pending lookup reads the entry written in the cycle before it
  blk_t last_wr_blk;
  bit last_wr_vld;

  // Fetch driver.
  bit phase_prog;
  bit grp_pending;
  logic [FetchWidth-1:0] grp_valid;
  fetch_slot_t [FetchWidth-1:0] grp_slot;
  xlen_t rand_pc;
  int ready_pct;
  int bubble_pct;
  int kill_pct;
  bit grouping_off_req;  // applied at the next drive

  function void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Stimulus: random-word groups
  // ---------------------------------------------------------------------------------------
  function automatic bit [31:0] random_word(output bit rvc);
    int r;
    r   = $urandom_range(99);
    rvc = 0;
    if (r < 35) begin
      return dm.random_of($urandom_range(dm.pats.size() - 1));
    end else if (r < 45) begin
      // Near miss: a template with one or two of its fixed bits flipped (not the size bits).
      bit [31:0] w;
      int        p;
      p = $urandom_range(dm.pats.size() - 1);
      w = dm.random_of(p);
      for (int f = 0; f < 2; f++) begin
        int b;
        b = $urandom_range(31, 2);
        if (dm.pats[p].mask[b] && (f == 0 || $urandom_range(1))) w[b] = !w[b];
      end
      return w;
    end else if (r < 60) begin
      bit [31:0] w;
      w = $urandom();
      w[1:0] = 2'b11;
      return w;
    end else if (r < 97) begin
      bit [15:0] c;
      c   = 16'($urandom());
      rvc = 1;
      if (c[1:0] == 2'b11) c[1:0] = 2'($urandom_range(2));
      return {16'($urandom()), c};
    end else begin
      rvc = 1;
      return {16'($urandom()), 16'h0000};
    end
  endfunction

  function automatic void random_group();
    int n;
    n = $urandom_range(W, 1);
    grp_valid = '0;
    grp_slot = '0;
    for (int s = 0; s < n; s++) begin
      bit        rvc;
      bit [31:0] w;
      w                     = random_word(rvc);
      grp_valid[s]          = 1'b1;
      grp_slot[s].pc        = rand_pc;
      grp_slot[s].instr     = w;
      grp_slot[s].is_rvc    = rvc;
      grp_slot[s].ftq_idx   = ftq_idx_t'($urandom());
      grp_slot[s].pred_kind = br_kind_e'($urandom_range(6));
      if ($urandom_range(49) == 0) begin
        grp_slot[s].exc_valid = 1'b1;
        grp_slot[s].exc_cause = $urandom_range(1) ? EXC_INSTR_PAGE_FAULT : EXC_INSTR_ACCESS;
        // A 32-bit instruction can fault on its second half only.
        grp_slot[s].exc_upper = !rvc && ($urandom_range(1) == 0);
      end
      if ($urandom_range(9) == 0) begin
        uop_t u;
        u = dm.decode_slot(grp_slot[s]);
        grp_slot[s].pred_taken = 1'b1;
        grp_slot[s].pred_target = ($urandom_range(1) && u.op == OP_JAL) ?
            dm.jal_target(u) : {32'h0, $urandom()} & ~64'h1;
        // Now and then a prediction that is right only in its low bits.
        if ($urandom_range(9) == 0) grp_slot[s].pred_target[40] = !grp_slot[s].pred_target[40];
      end
      rand_pc += rvc ? 2 : 4;
      if (grp_slot[s].pred_taken) begin
        rand_pc = grp_slot[s].pred_target;
        break;
      end
    end
  endfunction

  // Pointers as fetch gives them: the table's entry for each slot's block, looked up before the
  // group reaches decode (the mirror as it stands), the pointer of the slot's parcel; in the
  // random-word phase now and then an arbitrary pointer (an aliased or stale entry).
  function automatic void new_group();
    if (phase_prog) begin
      prog.next_group(grp_valid, grp_slot, $urandom_range(W, 1));
    end else begin
      random_group();
    end
    for (int s = 0; s < W; s++) begin
      mop_ptrs_t p;
      grp_slot[s].mop_ptr = '0;
      if (grp_valid[s] && mm.table_read(tb_mop_model::blk_of(grp_slot[s].pc), p)) begin
        grp_slot[s].mop_ptr = p[grp_slot[s].pc[3:1]];
      end
      if (grp_valid[s] && !phase_prog && $urandom_range(19) == 0) begin
        grp_slot[s].mop_ptr = mop_ptr_t'($urandom());
      end
    end
  endfunction

  // Address of a lookup request: a block of the program or of the random stream, an alias of
  // one (same index, another tag), the block written in this cycle or the one before.
  function automatic xlen_t lookup_pc();
    int    r;
    xlen_t pc;
    r = $urandom_range(99);
    pc = phase_prog ? prog.insts[$urandom_range(prog.insts.size()-1)].pc :
        rand_pc + 64'($urandom_range(3) * FetchBlockBytes);
    if (r < 25 && exp_wr.size() != 0) begin
      pc = xlen_t'(exp_wr[0].blk) << BlkLsb;
    end else if (r < 40 && last_wr_vld) begin
      pc = xlen_t'(last_wr_blk) << BlkLsb;
    end else if (r < 55) begin
      pc += 64'($urandom_range(3, 1) * MopTableEntries * FetchBlockBytes);
    end
    return {pc[XLEN-1:BlkLsb], 4'($urandom())};
  endfunction

  // ---------------------------------------------------------------------------------------
  // Expected decode of the group leaving decode in this cycle: the held slots, then the fetch
  // group when it is taken (take), the first W of them; updates the held slots.
  // ---------------------------------------------------------------------------------------
  function automatic void expect_group(input bit take, output group_t g, output bit redir,
                                       output xlen_t rpc, output bit rtaken, output br_kind_e rkind,
                                       output ftq_idx_t rftq);
    held_t    vis     [$];
    mop_ptr_t ptrs    [W];
    uop_t     us      [W];
    int       n_split;
    int       n_path;
    int       n_vis;
    int       cut;
    int       n;
    vis = hold_q;
    if (take) begin
      for (int s = 0; s < W; s++) begin
        held_t e;
        if (!grp_valid[s]) break;
        // Each slot brings the pointer fetch looked up for it.
        e.slot = grp_slot[s];
        e.ptr  = grp_slot[s].mop_ptr;
        vis.push_back(e);
      end
    end
    n_vis  = (vis.size() < W) ? vis.size() : W;
    n      = 0;
    redir  = 0;
    rpc    = '0;
    rtaken = 0;
    rkind  = BR_NONE;
    rftq   = '0;
    for (int s = 0; s < W; s++) begin
      us[s]   = '0;
      ptrs[s] = '0;
    end
    for (int s = 0; s < n_vis; s++) begin
      uop_t u;
      bit   need_ft;
      bit   need_jal;
      u = dm.decode_slot(vis[s].slot);
      ptrs[s] = vis[s].ptr;
      need_ft = !vis[s].slot.exc_valid && u.pred_taken && !dm.is_ctrl(vis[s].slot);
      need_jal = !u.exc_valid && u.op == OP_JAL && !dm.jal_predicted(u);
      if (need_ft) begin
        redir        = 1;
        rpc          = dm.fall_through(u);
        rkind        = BR_NONE;
        u.pred_taken = 0;
      end
      if (need_jal) begin
        redir         = 1;
        rpc           = dm.jal_target(u);
        rtaken        = 1;
        rkind         = u.br_kind;
        u.pred_taken  = 1;
        u.pred_target = rpc;
      end
      rftq  = vis[s].slot.ftq_idx;
      us[s] = u;
      n++;
      if (redir) break;
    end
    mm.form(us, n, n_vis, ptrs, ctrl_if.grouping_off, redir, us, n_split, n_path, cut);
    mm.n_split += n_split;
    mm.n_form_path += n_path;
    if (cut >= 0) begin
      // The redirecting slot, if any, is at or after the cut and is decoded again.
      redir = 0;
      n     = cut;
      cuts++;
    end
    g.n = n;
    for (int s = 0; s < W; s++) g.u[s] = (s < n) ? us[s] : '0;
    // Held slots: everything after the slots that leave, none after a redirect.
    hold_q.delete();
    if (!redir) begin
      for (int j = (cut >= 0) ? cut : W; j < vis.size(); j++) hold_q.push_back(vis[j]);
    end
    if (hold_q.size() > max_held) max_held = hold_q.size();
  endfunction

  // ---------------------------------------------------------------------------------------
  // One cycle: drive at the falling edge, check and update the models before the rising edge
  // ---------------------------------------------------------------------------------------
  task automatic run_cycle(bit allow_fetch, bit do_kill, bit do_flush_all, bit do_fence);
    bit       in_fire;  // fetch group taken
    bit       grp_fire;  // a group leaves decode into its output register
    bit       adv;
    bit       out_fire;
    bit       kill;
    bit       clear;
    bit       goff;
    group_t   g;
    bit       redir;
    xlen_t    rpc;
    bit       rtaken;
    br_kind_e rkind;
    ftq_idx_t rftq;
    int       restart_idx;  // program walk position after a kill
    xlen_t    restart_pc;  // where fetch restarts after a kill
    @(negedge clk);
    cycle++;
    // A kill comes with its redirect of fetch (execute's for br_kill, commit's for flush_all):
    // the walk restarts at a random instruction, the random stream where it stands.
    restart_idx = phase_prog ? $urandom_range(prog.insts.size() - 1) : 0;
    restart_pc  = phase_prog ? prog.insts[restart_idx].pc : rand_pc;
    // Drive. In a redirect pulse cycle fetch shows a group that both sides drop.
    if (redir_pending) begin
      fetch_slot_t [FetchWidth-1:0] junk;
      for (int s = 0; s < W; s++) begin
        junk[s]        = '0;
        junk[s].pc     = {32'h8000_0000, $urandom()} & ~64'h1;
        junk[s].instr  = $urandom();
        junk[s].is_rvc = 1'($urandom_range(1));
      end
      fetch_if.valid = '1;
      fetch_if.slot  = junk;
    end else begin
      if (!grp_pending && allow_fetch && $urandom_range(99) >= bubble_pct) begin
        new_group();
        grp_pending = 1;
      end
      fetch_if.valid = grp_pending ? grp_valid : '0;
      fetch_if.slot  = grp_slot;
    end
    decode_if.ready = ($urandom_range(99) < ready_pct);
    flush_if.br_kill   = do_kill;
    flush_if.br_rob_id = '0;
    flush_if.br_ckpt   = '0;
    flush_if.flush_all = do_flush_all;
    lookup_if.req = ($urandom_range(9) != 0);
    lookup_if.blk_pc = lookup_pc();
    ctrl_if.fence_i    = do_fence;
    ctrl_if.grouping_off = grouping_off_req;
    #1;
    kill     = do_kill || do_flush_all;
    clear    = kill || do_fence;
    goff     = ctrl_if.grouping_off;
    in_fire  = grp_pending && fetch_if.valid[0] && fetch_if.ready && !kill;
    out_fire = (decode_if.valid != '0) && decode_if.ready;
    adv      = (exp_q.size() == 0 || decode_if.ready) && !redir_pending;
    grp_fire = adv && !kill && (hold_q.size() != 0 || in_fire);
    if (fetch_if.ready !== (adv && hold_q.size() < W)) begin
      fail($sformatf("fetch ready %b with %0d slots held", fetch_if.ready, hold_q.size()));
    end

    // Lookup response to the request of the previous cycle; FENCE.I now makes it a miss.
    begin
      bit eh;
      eh = look_pending && look_exp_hit && !do_fence;
      if (lookup_if.hit !== eh || lookup_if.ptrs !== (eh ? look_exp_ptrs : '0)) begin
        fail($sformatf(
             "MOP lookup hit %b ptrs %h, expected %b %h",
             lookup_if.hit,
             lookup_if.ptrs,
             eh,
             eh ? look_exp_ptrs : '0
             ));
      end
      if (look_pending) lookups_checked++;
      if (eh) lookup_hits++;
      if (eh && look_new) lookup_new_hits++;
      if (look_pending && look_exp_hit && do_fence) lookup_fence_misses++;
    end

    // Redirect pulse.
    if (redirect_if.valid !== (redir_pending && !kill)) begin
      fail($sformatf("redirect valid %b, expected %b", redirect_if.valid, redir_pending && !kill));
    end else if (redirect_if.valid) begin
      if (redirect_if.pc !== redir_pc || redirect_if.taken !== redir_taken ||
          redirect_if.kind !== redir_kind || redirect_if.ftq_idx !== redir_ftq) begin
        fail($sformatf(
             "redirect pc %h taken %b kind %s, expected %h %b %s",
             redirect_if.pc,
             redirect_if.taken,
             redirect_if.kind.name(),
             redir_pc,
             redir_taken,
             redir_kind.name()
             ));
      end
      if (fetch_if.ready) fail("fetch ready during the redirect pulse");
    end
    if (redir_pending && !kill) redirects_expected++;

    // Output group.
    if (kill) begin
      exp_q.delete();
    end else if (out_fire) begin
      if (exp_q.size() == 0) begin
        fail("decode_o valid without an expected group");
      end else begin
        group_t e;
        e = exp_q.pop_front();
        for (int s = 0; s < W; s++) begin
          if (decode_if.valid[s] !== (s < e.n)) begin
            fail($sformatf("slot %0d valid %b, expected %b", s, decode_if.valid[s], s < e.n));
          end else if (s < e.n) begin
            string m;
            uop_t  got;
            got = decode_if.uop[s];
            m   = dm.compare(e.u[s], got);
            if (got.mop_head !== e.u[s].mop_head || got.mop_tail !== e.u[s].mop_tail ||
                (e.u[s].mop_head && got.mop_offset !== e.u[s].mop_offset)) begin
              m = {
                m,
                $sformatf(
                    " pairing (head %b/%b off %0d/%0d tail %b/%b)",
                    got.mop_head,
                    e.u[s].mop_head,
                    got.mop_offset,
                    e.u[s].mop_offset,
                    got.mop_tail,
                    e.u[s].mop_tail
                )
              };
            end
            if (m != "") begin
              fail($sformatf("slot %0d pc %h instr %h:%s", s, e.u[s].pc, e.u[s].instr, m));
            end
            uops_checked++;
            dm.note_checked(e.u[s]);
            // A pair is counted at its tail (a head whose tail is in the next group may still
            // be refused there).
            if (e.u[s].mop_tail) begin
              bit in_group;
              in_group = 0;
              for (int h = 0; h < s; h++) begin
                if (e.u[h].mop_head && h + int'(e.u[h].mop_offset) == s) in_group = 1;
              end
              pairs_seen++;
              paired_uops += 2;
              if (!in_group) xgroup_seen++;
            end
            if (e.u[s].exc_valid) illegal_seen++;
            if (e.u[s].is_rvc) rvc_seen++;
          end
        end
        groups_checked++;
      end
    end

    // Detector model: arrivals reach the evaluation stage two cycles after leaving decode.
    if (clear) begin
      mm.clear();
      arrivals.delete();
    end else begin
      arrival_t  a;
      bit        arrived;
      blk_t      wb;
      mop_ptrs_t wp;
      arrived = arrivals.size() != 0 && arrivals[0].cycle == cycle;
      if (arrived) a = arrivals.pop_front();
      if (mm.write_stage(arrived, a.us, !goff, wb, wp)) begin
        exp_wr.push_back('{cycle: cycle + 1, blk: wb, ptrs: wp});
      end
    end
    if (out_fire && !clear) begin
      arrival_t a;
      a.cycle = cycle + 2;
      for (int s = 0; s < W; s++) begin
        if (decode_if.valid[s]) a.us.push_back(decode_if.uop[s]);
      end
      arrivals.push_back(a);
    end

    // Group leaving decode.
    redir_pending = 0;
    redir = 0;
    if (kill) begin
      hold_q.delete();
      mm.pend_clear();
    end
    if (grp_fire) begin
      expect_group(in_fire, g, redir, rpc, rtaken, rkind, rftq);
      exp_q.push_back(g);
      redir_pending = redir;
      redir_pc      = rpc;
      redir_taken   = rtaken;
      redir_kind    = rkind;
      redir_ftq     = rftq;
    end

    // Lookup requested now: the table as it is before this cycle's write; FENCE.I now makes
    // it a miss.
    look_pending = lookup_if.req;
    look_new = last_wr_vld && tb_mop_model::blk_of(lookup_if.blk_pc) == last_wr_blk;
    look_exp_hit = lookup_if.req && !do_fence &&
        mm.table_read(tb_mop_model::blk_of(lookup_if.blk_pc), look_exp_ptrs);

    // Table write of this cycle.
    if (exp_wr.size() != 0 && exp_wr[0].cycle == cycle) begin
      write_t w;
      w = exp_wr.pop_front();
      if (u_dut.det_wr !== 1'b1) begin
        fail("expected a MOP table write");
      end else if (u_dut.det_wr_blk !== w.blk || u_dut.det_wr_ptrs !== w.ptrs) begin
        fail($sformatf(
             "table write blk %h ptrs %h, expected %h %h",
             u_dut.det_wr_blk,
             u_dut.det_wr_ptrs,
             w.blk,
             w.ptrs
             ));
      end
      mm.table_write(w.blk, w.ptrs);
      last_wr_vld = 1;
      last_wr_blk = w.blk;
    end else begin
      last_wr_vld = 0;
      if (u_dut.det_wr === 1'b1)
        fail($sformatf("unexpected MOP table write blk %h", u_dut.det_wr_blk));
    end
    if (do_fence) mm.table_invalidate();

    // Events.
    for (int ev = 0; ev < int'(NumPerfEvents); ev++) begin
      ev_total[ev] += perf_if.inc[ev];
    end

    // Fetch driver after the edge.
    if (kill) begin
      grp_pending = 0;
      if (phase_prog) prog.idx = restart_idx;
    end else if (redirect_if.valid) begin
      grp_pending = 0;  // dropped by both sides
    end else begin
      if (in_fire) grp_pending = 0;
      // A decode redirect: fetch continues at its target; a group not taken is dropped in
      // the pulse cycle.
      if (redir) begin
        if (phase_prog) prog.idx = prog.index_of(rpc);
        else rand_pc = rpc;
      end
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------------------
  task automatic reset_dut();
    rst = 1'b1;
    fetch_if.valid = '0;
    fetch_if.slot = '0;
    decode_if.ready = 1'b0;
    flush_if.br_kill = 1'b0;
    flush_if.flush_all = 1'b0;
    lookup_if.req = 1'b0;
    lookup_if.blk_pc = '0;
    ctrl_if.fence_i = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst = 1'b0;
    mm.clear();
    mm.table_invalidate();
    exp_q.delete();
    arrivals.delete();
    exp_wr.delete();
    redir_pending = 0;
    hold_q.delete();
    mm.pend_clear();
    look_pending = 0;
    last_wr_vld  = 0;
    grp_pending  = 0;
  endtask

  // Reset in the middle of traffic: fetch keeps offering groups, events keep being summed (the
  // registered counts of the cycle before the reset still appear), everything else restarts.
  task automatic reset_under_traffic();
    for (int i = 0; i < 3; i++) begin
      @(negedge clk);
      cycle++;
      rst = 1'b1;
      lookup_if.req = 1'b0;
      if (!grp_pending) new_group();
      grp_pending = 1;
      fetch_if.valid = grp_valid;
      fetch_if.slot = grp_slot;
      decode_if.ready = 1'b1;
      #1;
      for (int ev = 0; ev < int'(NumPerfEvents); ev++) begin
        ev_total[ev] += perf_if.inc[ev];
      end
    end
    @(negedge clk);
    rst = 1'b0;
    fetch_if.valid = '0;
    mm.clear();
    mm.table_invalidate();
    exp_q.delete();
    arrivals.delete();
    exp_wr.delete();
    redir_pending = 0;
    hold_q.delete();
    mm.pend_clear();
    look_pending = 0;
    last_wr_vld  = 0;
    grp_pending  = 0;
    if (phase_prog) prog.idx = 0;
  endtask

  task automatic drain();
    for (int i = 0; i < 12; i++) begin
      ready_pct = 100;
      run_cycle(0, 0, 0, 0);
    end
  endtask

  task automatic phase_words(int cycles);
    phase_prog = 0;
    rand_pc    = 64'h8000_0000;
    for (int i = 0; i < cycles; i++) begin
      int r;
      r = $urandom_range(999);
      ready_pct = (i % 3000 < 1500) ? 100 : 60;
      bubble_pct = 10;
      if (i % 997 == 0) grouping_off_req = !grouping_off_req;
      run_cycle(1, r < 8, r == 8, r == 9);
    end
  endtask

  task automatic phase_programs(int progs, int cycles_each);
    phase_prog = 1;
    for (int p = 0; p < progs; p++) begin
      xlen_t b;
      // Programs at a new address, at the previous address with a few instructions changed
      // (the table then holds pointers that are stale in small ways), or at an address that
      // shares the previous one's table index but not its tag.
      case (p % 4)
        0: begin
          b = 64'h8000_0000 + 64'(($urandom_range(15)) * 16 + 2 * ($urandom_range(3)));
          // Now and then a loop of one or two instructions (the same parcel repeats).
          prog.build(b, (p % 8 == 4) ? $urandom_range(2, 1) : $urandom_range(40, 8), $urandom_range(
                     6, 3));
        end
        1, 3: prog.mutate($urandom_range(8, 2));
        default: begin
          b = prog.base + 64'(MopTableEntries * FetchBlockBytes);
          prog.build(b, $urandom_range(40, 8), $urandom_range(6, 3));
        end
      endcase
      grouping_off_req = 1'b0;
      if (p == progs / 2) reset_under_traffic();
      for (int i = 0; i < cycles_each; i++) begin
        int r;
        bit fence;
        r = $urandom_range(999);
        ready_pct = (i % 1000 < 700) ? 100 : 70;
        bubble_pct = (i % 1000 < 500) ? 0 : 20;
        kill_pct = 2;
        if (i % 1500 == 1200) grouping_off_req = 1'b1;
        if (i % 1500 == 1350) grouping_off_req = 1'b0;
        fence = (i % 1700 == 1000);
        // Code changed under the table: the next passes see stale pointers.
        if (i % 200 == 100) prog.mutate($urandom_range(3, 1));
        run_cycle(1, r < kill_pct, r == 999 || fence, 1'b0);
        if (fence) run_cycle(1, 0, 0, 1);
      end
    end
  endtask

  // Directed: pointers trained across a jump meet the path without it, and the other way.
  task automatic phase_path_case(int rounds);
    phase_prog = 1;
    grouping_off_req = 1'b0;
    prog.build_path_case(64'h8000_4000);
    for (int r = 0; r < rounds; r++) begin
      for (int i = 0; i < 200; i++) begin
        ready_pct  = 100;
        bubble_pct = 0;
        run_cycle(1, 0, 0, 0);
      end
      prog.toggle_jump();
    end
  endtask

  // Directed: `chains` interleaved chains of dependent adds under random fetch group
  // boundaries. Returns the share of the instructions that leave decode in a pair.
  task automatic phase_chain(int chains, int cycles, output real share);
    int paired0;
    int uops0;
    phase_prog = 1;
    grouping_off_req = 1'b0;
    prog.build_chain(64'h8000_8000 + 64'(chains * 'h400), chains, 12);
    paired0 = paired_uops;
    uops0   = uops_checked;
    for (int i = 0; i < cycles; i++) begin
      ready_pct  = 100;
      bubble_pct = 0;
      run_cycle(1, 0, 0, 0);
    end
    share = real'(paired_uops - paired0) / real'(uops_checked - uops0);
  endtask

  // Directed: four interleaved chains trained across decode groups, then an instruction
  // between heads and tails replaced by one that the trained pointers may not span (the
  // pointers in the table and in flight are stale for a pass), and restored.
  task automatic phase_stale_chain(int rounds);
    phase_prog = 1;
    grouping_off_req = 1'b0;
    prog.build_chain(64'h8000_c000, 4, 6);
    for (int r = 0; r < rounds; r++) begin
      int             i;
      tb_prog::inst_t old;
      for (int c = 0; c < 40; c++) begin
        ready_pct  = 100;
        bubble_pct = 0;
        run_cycle(1, 0, 0, 0);
      end
      i   = $urandom_range(prog.insts.size() - 3, 1);
      old = prog.stale_inst(i);
      for (int c = 0; c < 30; c++) begin
        ready_pct  = 100;
        bubble_pct = 0;
        run_cycle(1, 0, 0, 0);
      end
      prog.restore_inst(i, old);
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    groups_checked = 0;
    uops_checked = 0;
    pairs_seen = 0;
    paired_uops = 0;
    xgroup_seen = 0;
    redirects_expected = 0;
    lookups_checked = 0;
    lookup_hits = 0;
    lookup_new_hits = 0;
    lookup_fence_misses = 0;
    cuts = 0;
    max_held = 0;
    illegal_seen = 0;
    rvc_seen = 0;
    foreach (ev_total[i]) ev_total[i] = 0;
    void'($urandom(32'h5eed_dec0));
    dm = new();
    mm = new();
    prog = new();
    ctrl_if.grouping_off = 1'b0;
    grouping_off_req = 1'b0;
    ctrl_if.priv = PRIV_M;
    ctrl_if.ld_st_priv = PRIV_M;
    ctrl_if.satp = '0;
    ctrl_if.sum = 1'b0;
    ctrl_if.mxr = 1'b0;
    ctrl_if.sfence_vma = 1'b0;
    ctrl_if.sfence_use_vaddr = 1'b0;
    ctrl_if.sfence_vaddr = '0;
    ctrl_if.sfence_use_asid = 1'b0;
    ctrl_if.sfence_asid = '0;
    reset_dut();
    phase_words(30000);
    drain();
    phase_programs(24, 5000);
    drain();
    phase_path_case(10);
    drain();
    phase_chain(1, 3000, chain_share);
    drain();
    phase_chain(4, 3000, chains4_share);
    drain();
    phase_stale_chain(150);
    drain();
    check_totals();
    // Cover point: a second entry finished in one cycle was written from the buffer.
    if (mm.n_buffered == 0) fail("no MOP table write from the detector's write buffer");
    $display("decode: %0d MOP lookups checked, %0d hits, %0d on an entry written %s",
             lookups_checked, lookup_hits, lookup_new_hits,
             $sformatf("the cycle before, %0d turned into misses by FENCE.I", lookup_fence_misses));
    if (lookup_hits < 1000 || lookup_new_hits == 0 || lookup_fence_misses == 0) begin
      fail("MOP lookup cases not exercised");
    end
    $display("decode: %0d MOP table writes from the detector's write buffer", mm.n_buffered);
    if (errors == 0) begin
      $display("PASS decode W=%0d groups=%0d uops=%0d pairs=%0d redirects=%0d illegal=%0d rvc=%0d",
               W, groups_checked, uops_checked, pairs_seen, redirects_expected, illegal_seen,
               rvc_seen);
    end else begin
      $display("FAIL decode: %0d errors", errors);
    end
    $finish;
  end

  task automatic check_totals();
    int refused;
    refused = mm.n_split + mm.n_form_path + mm.n_cycle + mm.n_lastarr + mm.n_path;
    $display("decode: formed %0d trained %0d split %0d path %0d/%0d cycle %0d lastarr %0d",
             pairs_seen, mm.n_pairs_trained, mm.n_split, mm.n_form_path, mm.n_path, mm.n_cycle,
             mm.n_lastarr);
    $display("decode: trained pairs by offset 1..7: %0d %0d %0d %0d %0d %0d %0d",
             mm.n_trained_at[1], mm.n_trained_at[2], mm.n_trained_at[3], mm.n_trained_at[4],
             mm.n_trained_at[5], mm.n_trained_at[6], mm.n_trained_at[7]);
    if (ev_total[EV_DECODE_REDIRECT] != redirects_expected) fail("EV_DECODE_REDIRECT total");
    if (ev_total[EV_MOP_REF_SPLIT] != mm.n_split) fail("EV_MOP_REF_SPLIT total");
    if (ev_total[EV_MOP_REF_CYCLE] != mm.n_cycle) fail("EV_MOP_REF_CYCLE total");
    if (ev_total[EV_MOP_REF_LASTARR] != mm.n_lastarr) fail("EV_MOP_REF_LASTARR total");
    if (ev_total[EV_MOP_REFUSED] != refused) begin
      fail($sformatf("EV_MOP_REFUSED total %0d, expected %0d", ev_total[EV_MOP_REFUSED], refused));
    end
    for (int ev = 0; ev < int'(NumPerfEvents); ev++) begin
      if (!(ev inside {EV_DECODE_REDIRECT, EV_MOP_REFUSED, EV_MOP_REF_CYCLE, EV_MOP_REF_LASTARR,
                       EV_MOP_REF_SPLIT}) && ev_total[ev] != 0) begin
        fail($sformatf("event %0d counted by decode", ev));
      end
    end
    $display("decode: dependent-add chain: %0.2f of the instructions leave decode paired",
             chain_share);
    $display("decode: four interleaved chains: %0.2f of the instructions leave decode paired",
             chains4_share);
    $display("decode: %0d pairs formed with a head of the previous group, %0d reached rename",
             mm.n_xgroup, xgroup_seen);
    if (xgroup_seen < 100) fail("too few pairs across decode groups");
    $display("decode: %0d groups cut before a head, at most %0d slots held", cuts, max_held);
    if (cuts < 100) fail("too few group cuts");
    if (max_held > 2 * W - 2) fail("more slots held than the hold capacity");
    if (chain_share < ((W > 2) ? 0.6 : 0.5)) fail("dependent-add chain paired too rarely");
    // The run must have exercised what it checks.
    if (pairs_seen < 100) fail("too few pairs formed");
    if (mm.n_cycle == 0 || mm.n_lastarr == 0 || mm.n_split == 0 || mm.n_path == 0) begin
      fail("a refusal reason was never exercised");
    end
    if (redirects_expected < 50) fail("too few decode redirects");
    if (dm.uncovered() != 0)
      fail($sformatf("%0d instruction classes never checked", dm.uncovered()));
    if (W > 2 && mm.n_form_path == 0) fail("formation path refusal never exercised");
  endtask

  // Watchdog.
  initial begin
    #(WatchdogCycles * 10);
    $display("FAIL decode: watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule
