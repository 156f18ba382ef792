// Counter check: the scoreboard hands it every record it has checked against the reference
// model (count()), and it accumulates, each core cycle, the increments of every performance
// event (the counts an uninhibited counter selecting that event would hold, whatever the
// program does with mcountinhibit, dcsr.stopcount or the mode filters). At the end of a run
// the event totals must agree with the commit stream (doc/registers.rst, "Performance
// events"):
// - EV_INSTRET ("instructions retired") equals the retirements, EV_EXCEPTION and
//   EV_INTERRUPT the exceptions and interrupts taken (debug-mode entries are neither);
// - events whose definition counts speculative work are bounded below only:
//   EV_TD_DISPATCHED (renamed into the ROB, flushed instructions included) by the
//   retirements, EV_BR_RESOLVED (resolved, wrong-path branches included) by the retired
//   conditional branches, EV_LOAD and EV_STORE (executed: wrong-path and replayed accesses
//   included) by the retired loads and stores (LR, SC, AMO and cache-block operations
//   excluded);
// - EV_MOP_REF_CYCLE, EV_MOP_REF_LASTARR and EV_MOP_REF_SPLIT each at most EV_MOP_REFUSED,
//   EV_STLF at most EV_LOAD, and EV_TD_DISP_RECOVERY = EV_TD_DISPATCHED + EV_TD_RECOVERY;
// - the five top-down slot events add up to W x EV_CYCLES exactly between a sample
//   TopDownBaseSample cycles after reset and the end (each cycle's slots are counted in the
//   next cycle, so the edges of the run are left out), and, with +topdown_classifier=1 (the
//   top-down checks), from that sample on each cycle's five increments equal, category by
//   category, those of the bench's own classifier (wh_topdown_mon, written from "Top-down
//   accounting"), on the vif's td_expect.
// Alignment: at the falling edge of cycle C the trace port shows the retirements of cycle
// C-1, the scoreboard has checked those of C-2 (the monitor samples the port at the rising
// edge, before it changes), and the increments sampled are those of cycle C; a snapshot
// pairs the counts with the totals up to cycle C-2. Snapshots stop when the scoreboard has
// seen the program's end (it checks nothing after it). Instructions of the
// debug module's region (debug ROM, program buffer) are left out of the lower bounds.
// A program that names wh_hpm_deltas (64 doublewords: the counter deltas of event numbers 0..63)
// and wh_hpm_expect (64 bytes) has its deltas checked too (check_program): expectation 0 the
// delta is 0, 1 it is not, 2 it is not with grouping on and is 0 with grouping off, 3 it is
// not with grouping on and is not checked with grouping off.
class wh_counter_check;

  localparam int unsigned Events = wh_pkg::NumPerfEvents;
  localparam int unsigned Slots = wh_cfg_pkg::DecodeWidth;
  localparam int unsigned EventIndexWidth = $clog2(Events);

  virtual wh_tb_perf_if vif;
  wh_scoreboard sb;
  int errors;
  string reason;
  // Counts from the checked commit stream.
  longint unsigned retired;
  longint unsigned branches;
  longint unsigned loads;
  longint unsigned stores;
  longint unsigned amos;  // LR, SC and AMO (the A extension)
  longint unsigned exceptions;
  longint unsigned interrupts;
  // Event totals, and the snapshot of counts and totals at the last sample.
  protected longint unsigned total[Events];
  protected longint unsigned total_prev[Events];  // the totals one sample earlier
  protected longint unsigned snap_total[Events];
  protected longint unsigned snap_count[6];
  protected bit sampled;
  localparam int unsigned TopDownBaseSample = 16;
  protected int unsigned samples;
  protected longint unsigned td_base;
  protected longint unsigned cycles_base;
  // The bench classifier's totals per top-down category, and the cycles where it disagreed.
  localparam int unsigned TdCategories = 5;
  protected longint unsigned td_model[TdCategories];
  protected longint unsigned td_core[TdCategories];
  protected longint unsigned td_mismatches;
  bit td_compare;  // +topdown_classifier=1

  function new(virtual wh_tb_perf_if vif, wh_scoreboard sb);
    int unsigned v;
    this.vif = vif;
    this.sb = sb;
    td_compare = $value$plusargs("topdown_classifier=%d", v) && v != 0;
  endfunction

  protected function void fail(string msg);
    errors++;
    if (errors == 1) reason = {"counters: ", msg};
    $display("COUNTER-MISMATCH %0t %s", $time, msg);
  endfunction

  // Kinds of a retired instruction, from its encoding (compressed forms included).
  static function bit is_branch(bit [31:0] i, bit rvc);
    if (rvc) return i[1:0] == 2'b01 && i[15:14] == 2'b11;  // C.BEQZ, C.BNEZ
    return i[6:0] == 7'b1100011;
  endfunction

  static function bit is_load(bit [31:0] i, bit rvc);
    // C.LW, C.LD (quadrant 0), C.LWSP, C.LDSP (quadrant 2)
    if (rvc) return (i[1:0] == 2'b00 || i[1:0] == 2'b10) && i[15:14] == 2'b01;
    return i[6:0] == 7'b0000011;
  endfunction

  static function bit is_store(bit [31:0] i, bit rvc);
    // C.SW, C.SD, C.SWSP, C.SDSP
    if (rvc) return (i[1:0] == 2'b00 || i[1:0] == 2'b10) && i[15:14] == 2'b11;
    return i[6:0] == 7'b0100011;
  endfunction

  static function bit is_amo(bit [31:0] i, bit rvc);
    return !rvc && i[6:0] == 7'b0101111;
  endfunction

  // A record the scoreboard has checked (a retirement or a trap).
  function void count(wh_retire_t r);
    if (r.trap) begin
      if (!r.interrupt) exceptions++;
      else if (!wh_scoreboard::debug_entry(r)) interrupts++;
      return;
    end
    retired++;
    if (wh_rv_mmu::in_debug_region(r.pc)) return;
    if (is_branch(r.instr, r.rvc)) branches++;
    if (is_load(r.instr, r.rvc)) loads++;
    if (is_store(r.instr, r.rvc)) stores++;
    if (is_amo(r.instr, r.rvc)) amos++;
  endfunction

  // The share of the checked retirements that are loads, stores, LR, SC and AMOs, in percent
  // (printed by the test as the run's mix; a random run may require a minimum).
  function real memory_percent();
    if (retired == 0) return 0.0;
    return 100.0 * real'(loads + stores + amos) / real'(retired);
  endfunction

  protected function void sample ();
    if (sb.done) return;
    snap_total = total_prev;
    total_prev = total;
    snap_count = '{retired, branches, loads, stores, exceptions, interrupts};
    sampled = 1'b1;
    if (samples == TopDownBaseSample) begin
      td_base = top_down_slots(snap_total);
      cycles_base = snap_total[EventIndexWidth'(wh_pkg::EV_CYCLES)];
    end
    if (td_compare && samples >= TopDownBaseSample) compare_top_down();
    samples++;
    foreach (total[e]) total[e] += longint'(vif.inc[e]);
  endfunction

  // This cycle's top-down increments against the bench classifier's counts of the same cycle.
  protected function void compare_top_down();
    bit differ = 1'b0;
    for (int k = 0; k < TdCategories; k++) begin
      longint unsigned core_inc = longint'(vif.inc[wh_pkg::EV_TD_DISPATCHED+k]);
      longint unsigned model_inc = longint'(vif.td_expect[k]);
      td_core[k] += core_inc;
      td_model[k] += model_inc;
      differ |= core_inc != model_inc;
    end
    if (!differ) return;
    td_mismatches++;
    if (td_mismatches == 1) begin
      fail($sformatf(
           "top-down slots at sample %0d: core %0d/%0d/%0d/%0d/%0d, %s",
           samples,
           vif.inc[wh_pkg::EV_TD_DISPATCHED],
           vif.inc[wh_pkg::EV_TD_RECOVERY],
           vif.inc[wh_pkg::EV_TD_FRONTEND],
           vif.inc[wh_pkg::EV_TD_MEMORY],
           vif.inc[wh_pkg::EV_TD_CORE],
           $sformatf(
               "bench classifier %0d/%0d/%0d/%0d/%0d (dispatched/recovery/front-end/%s",
               vif.td_expect[0],
               vif.td_expect[1],
               vif.td_expect[2],
               vif.td_expect[3],
               vif.td_expect[4],
               "memory/core)"
           )
           ));
    end
  endfunction

  // The five top-down slot events of the totals `t`.
  static function longint unsigned top_down_slots(const ref longint unsigned t[Events]);
    longint unsigned sum = 0;
    for (int e = wh_pkg::EV_TD_DISPATCHED; e <= wh_pkg::EV_TD_CORE; e++) sum += t[e];
    return sum;
  endfunction

  // Called by the bench at each falling core clock edge.
  function void tick();
    if (vif.rst !== 1'b1) sample ();
  endfunction

  function void restart();
    retired = 0;
    branches = 0;
    loads = 0;
    stores = 0;
    amos = 0;
    exceptions = 0;
    interrupts = 0;
    foreach (total[e]) total[e] = 0;
    foreach (total_prev[e]) total_prev[e] = 0;
    sampled = 1'b0;
    samples = 0;
    foreach (td_model[k]) td_model[k] = 0;
    foreach (td_core[k]) td_core[k] = 0;
    td_mismatches = 0;
  endfunction

  protected function longint unsigned ev_total(wh_pkg::perf_event_e ev);
    return snap_total[EventIndexWidth'(ev)];
  endfunction

  protected function void at_least(wh_pkg::perf_event_e ev, longint unsigned n, string what);
    if (ev_total(ev) < n)
      fail($sformatf("%s %0d, below the %0d %s", ev.name(), ev_total(ev), n, what));
  endfunction

  protected function void at_most(wh_pkg::perf_event_e ev, wh_pkg::perf_event_e bound);
    string what = bound.name();
    if (ev_total(ev) > ev_total(bound))
      fail($sformatf("%s %0d, above %s %0d", ev.name(), ev_total(ev), what, ev_total(bound)));
  endfunction

  protected function void equal(wh_pkg::perf_event_e ev, longint unsigned n, string what);
    if (ev_total(ev) != n) fail($sformatf("%s %0d, %0d %s", ev.name(), ev_total(ev), n, what));
  endfunction

  // The event deltas_addr a program recorded (see the header); returns 0 after a mismatch.
  function bit check_program(wh_elf_image elf, wh_sparse_mem mem, bit grouping_off);
    localparam int unsigned MaxEvents = 64;
    bit [63:0] deltas_addr = elf.symbol("wh_hpm_deltas");
    bit [63:0] expect_addr = elf.symbol("wh_hpm_expect");
    int unsigned checked = 0;
    if (deltas_addr == 0 && expect_addr == 0) return 1'b1;
    if (deltas_addr == 0 || expect_addr == 0 || expect_addr - deltas_addr != 8 * MaxEvents) begin
      fail("wh_hpm_deltas and wh_hpm_expect do not describe 64 events");
      return 1'b0;
    end
    for (int unsigned e = 0; e < MaxEvents; e++) begin
      bit [63:0] delta = mem.read(deltas_addr + 8 * e, 8);
      bit [7:0] want = 8'(mem.read(expect_addr + e, 1));
      bit must_move = want == 8'd1 || (want inside {8'd2, 8'd3} && !grouping_off);
      bit must_stay = want == 8'd0 || (want == 8'd2 && grouping_off);
      if (want > 8'd3) fail($sformatf("event %0d: expectation %0d unknown", e, want));
      if (must_move && delta == 0) fail($sformatf("event %0d did not move", e));
      if (must_stay && delta != 0) fail($sformatf("event %0d counted %0d, expected 0", e, delta));
      if (must_move || must_stay) checked++;
    end
    $display("COUNTERS events checked=%0d of %0d", checked, MaxEvents);
    return errors == 0;
  endfunction

  // The classifier comparison's totals (with +topdown_classifier=1), printed at every end.
  function void report_top_down();
    if (!td_compare) return;
    $display("TOPDOWN-CLASSIFIER core %0d/%0d/%0d/%0d/%0d bench %0d/%0d/%0d/%0d/%0d %s %0d",
             td_core[0], td_core[1], td_core[2], td_core[3], td_core[4], td_model[0], td_model[1],
             td_model[2], td_model[3], td_model[4],
             "(dispatched/recovery/front-end/memory/core), cycles that differ:", td_mismatches);
  endfunction

  // End of run: returns 0 after a mismatch.
  function bit check();
    longint unsigned td_sum;
    longint unsigned td_expect;
    if (!sampled) begin
      fail("no sample of the event increments");
      return 1'b0;
    end
    equal(wh_pkg::EV_EXCEPTION, snap_count[4], "exceptions in the commit stream");
    equal(wh_pkg::EV_INTERRUPT, snap_count[5], "interrupts in the commit stream");
    equal(wh_pkg::EV_INSTRET, snap_count[0], "retirements in the commit stream");
    at_least(wh_pkg::EV_TD_DISPATCHED, snap_count[0], "retirements");
    at_least(wh_pkg::EV_BR_RESOLVED, snap_count[1], "retired conditional branches");
    at_least(wh_pkg::EV_LOAD, snap_count[2], "retired loads");
    at_least(wh_pkg::EV_STORE, snap_count[3], "retired stores");
    at_most(wh_pkg::EV_MOP_REF_CYCLE, wh_pkg::EV_MOP_REFUSED);
    at_most(wh_pkg::EV_MOP_REF_LASTARR, wh_pkg::EV_MOP_REFUSED);
    at_most(wh_pkg::EV_MOP_REF_SPLIT, wh_pkg::EV_MOP_REFUSED);
    at_most(wh_pkg::EV_STLF, wh_pkg::EV_LOAD);
    td_sum = ev_total(wh_pkg::EV_TD_DISPATCHED) + ev_total(wh_pkg::EV_TD_RECOVERY);
    equal(wh_pkg::EV_TD_DISP_RECOVERY, td_sum, "dispatched and recovery slots");
    if (samples > TopDownBaseSample) begin
      longint unsigned cycles = ev_total(wh_pkg::EV_CYCLES) - cycles_base;
      td_sum = top_down_slots(snap_total) - td_base;
      td_expect = Slots * cycles;
      if (td_sum != td_expect)
        fail($sformatf("top-down slots %0d, %0d cycles x %0d", td_sum, cycles, Slots));
    end
    $display("COUNTERS retired=%0d branches=%0d loads=%0d stores=%0d exceptions=%0d %s",
             snap_count[0], snap_count[1], snap_count[2], snap_count[3], snap_count[4],
             $sformatf("interrupts=%0d EV_INSTRET=%0d EV_BR_RESOLVED=%0d EV_LOAD=%0d EV_STORE=%0d",
                       snap_count[5], ev_total(wh_pkg::EV_INSTRET), ev_total(wh_pkg::EV_BR_RESOLVED
                       ), ev_total(wh_pkg::EV_LOAD), ev_total(wh_pkg::EV_STORE)));
    return errors == 0;
  endfunction

endclass
