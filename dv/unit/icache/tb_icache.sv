// I-cache bench: wh_icache against a memory model behind a wh_mem_if slave with random AR
// back-pressure, random latency, interleaved bursts of different tags and bus errors on a
// fixed set of lines: SLVERR on a beat, or a burst the BIU ends early (r_last with r_err on
// beat 0, 1 or 2, no further beats: the bus interface unit's page, "Errors"). Directed phases measure the hit latency and back-to-back hit
// throughput and check that a refilled line survives the next miss in its set; a random
// phase mixes hits, misses, sequential streams (prefetch), kills and code changes with
// fence_i, and kill pairs as fetch makes them for a commit redirect (a kill with no request,
// then a kill with the new path's first request, which must be answered). A directed phase
// ends demand, drained and prefetch reads early; another takes over an orphaned refill around
// the cycle of its last beat. No request waits more than Watchdog cycles.
// Every response is checked in order against the model: data of the requested block, or
// resp_fault for a line whose refill reports an error. After a fence_i only the new contents
// are accepted.
module tb_icache;
  import wh_pkg::*;
  import wh_cfg_pkg::*;

  localparam int unsigned Seed = 32'h5bd1_e995;
  localparam int unsigned RandomRequests = 60000;
  localparam int unsigned Watchdog = 2000;
  localparam longint unsigned Base = 64'h8000_0000;
  localparam int unsigned RegionLines = 2 * IcacheBytes / LineBytes;  // twice the capacity
  localparam longint unsigned StreamBase = Base + 64'h10_0000;  // the directed stream's lines

  typedef struct {
    longint unsigned addr;
    longint unsigned accept;
    int unsigned     gen;
  } exp_t;

  typedef struct {
    logic [3:0]      tag;
    bit [3:0][127:0] data;
    bit              err;
    longint unsigned line;
    int unsigned     sent;
    int unsigned     last;   // beat with r_last
    longint unsigned start;
  } burst_t;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #5 clk = ~clk;


  wh_icache_if ic_if ();
  wh_mem_if mem_if ();
  wh_ctrl_if ctrl_if ();
  wh_perf_if perf_if ();

  wh_icache_bind u_bind ();

  wh_icache dut (
      .clk_i  (clk),
      .rst_i  (rst),
      .fetch_i(ic_if),
      .mem_o  (mem_if),
      .ctrl_i (ctrl_if),
      .perf_o (perf_if)
  );

  int unsigned rng = Seed;
  longint unsigned cycle = 0;
  exp_t exp_q[$];
  burst_t bursts[$];
  int unsigned gen[longint unsigned];  // code generation per line address
  longint unsigned last_fence = 0;
  longint unsigned last_resp = 0;
  int unsigned errors = 0;
  int unsigned n_resp = 0;
  int unsigned n_fault = 0;
  int unsigned n_kill = 0;
  // Fetch's commit redirect: a kill with no request, then the registered redirect's kill in
  // the next cycle with the first request of the new path, which must be answered.
  bit kill_pair_next = 1'b0;
  int unsigned n_kill_pairs = 0;
  int unsigned n_fence = 0;
  int unsigned n_ar = 0;
  int unsigned n_short = 0;  // bursts ended early
  longint unsigned wait_since = 0;  // the oldest request is waiting since
  int unsigned min_lat = 1000;
  int unsigned misses = 0;
  bit reset_done = 1'b0;
  int unsigned ar_stall = 0;
  int unsigned n_miss_ev = 0;  // EV_ICACHE_MISS increments
  bit slow_mem = 1'b0;  // directed phase: 40 cycles to the first beat, 8 between
  // Request generator state
  bit req_on;
  longint unsigned req_addr;
  longint unsigned stream_addr = Base;
  longint unsigned revisit[$];  // lines changed at the last fence, to request again

  // Demand refills counted by the unit's event output.
  always @(posedge clk) begin
    if (!rst) n_miss_ev += int'(perf_if.inc[EV_ICACHE_MISS]);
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
      $display("FAIL icache: too many errors");
      $fatal(1);
    end
  endfunction

  function automatic int unsigned gen_of(longint unsigned line);
    return gen.exists(line) ? gen[line] : 0;
  endfunction

  // Memory contents: a function of the address and the line's generation.
  function automatic bit [127:0] block_data(longint unsigned addr, int unsigned g);
    bit [127:0] d;
    for (int k = 0; k < 4; k++) begin
      d[32*k+:32] = 32'(addr + 4 * k) ^ (32'h9e37_79b9 * (g + 1)) ^ 32'(k * 7);
    end
    return d;
  endfunction

  // Lines whose refill returns a bus error on one beat.
  function automatic bit bad_line(longint unsigned line);
    return ((line * 64'd2654435761) >> 20) % 23 == 0;
  endfunction

  // Half of the bad lines end their burst early, at beat 0, 1 or 2; the others, and those of
  // the directed stream's region (its figures are measured with SLVERR lines), answer SLVERR
  // on beat 2.
  function automatic int unsigned last_beat(longint unsigned line);
    bit stream = (line >= (StreamBase >> 6)) && (line < ((StreamBase + 64'h1_0000) >> 6));
    return (bad_line(line) && line[0] && !stream) ? int'((line >> 1) % 3) : 3;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Memory slave: captures the line at AR, returns it later, bursts of different tags
  // interleave.
  // ---------------------------------------------------------------------------------------
  task automatic mem_slave();
    mem_if.r_valid = 1'b0;
    mem_if.r_last  = 1'b0;
    mem_if.r_err   = 1'b0;
    mem_if.r_data  = '0;
    mem_if.r_tag   = '0;
    if (bursts.size() != 0 && (slow_mem ? (cycle % 8 == 0) : (rnd(10) < 8))) begin
      int unsigned pick = rnd(bursts.size());
      if (bursts[pick].start <= cycle) begin
        mem_if.r_valid = 1'b1;
        mem_if.r_tag = bursts[pick].tag;
        mem_if.r_data = bursts[pick].data[bursts[pick].sent];
        mem_if.r_last = (bursts[pick].sent == bursts[pick].last);
        mem_if.r_err   = bursts[pick].err &&
                         ((bursts[pick].last < 3) ? mem_if.r_last : (bursts[pick].sent == 2));
        if (bursts[pick].last < 3 && mem_if.r_last) n_short++;
        bursts[pick].sent++;
        if (bursts[pick].sent > bursts[pick].last) bursts.delete(pick);
      end
    end
    if (mem_if.ar_valid && mem_if.ar_ready) begin
      burst_t          b;
      longint unsigned line = {24'h0, mem_if.ar_addr} >> 6;
      if (mem_if.ar_len != 3 || mem_if.ar_size != 4 || !mem_if.ar_cacheable || !mem_if.ar_instr ||
          mem_if.ar_addr[5:0] != 0) begin
        fail("AR attributes");
      end
      foreach (bursts[i]) if (bursts[i].tag == mem_if.ar_tag) fail("AR tag reused while busy");
      b.tag = mem_if.ar_tag;
      for (int k = 0; k < 4; k++) b.data[k] = block_data((line << 6) + 16 * k, gen_of(line));
      b.err   = bad_line(line);
      b.line  = line;
      b.sent  = 0;
      b.last  = last_beat(line);
      b.start = cycle + 2 + (slow_mem ? 40 : rnd(rnd(4) == 0 ? 60 : 12));
      bursts.push_back(b);
      n_ar++;
    end
  endtask

  // Response check, in order.
  task automatic check_response();
    exp_t            e;
    longint unsigned line;
    bit              match;
    if (!ic_if.resp_valid) return;
    if (ic_if.kill) fail("response in a kill cycle");
    if (exp_q.size() == 0) begin
      fail("response without a request");
      return;
    end
    e         = exp_q.pop_front();
    line      = e.addr >> 6;
    last_resp = cycle;
    n_resp++;
    if (cycle - e.accept < min_lat) min_lat = int'(cycle - e.accept);
    if (cycle - e.accept > 2) misses++;
    if (bad_line(line)) begin
      if (!ic_if.resp_fault) fail($sformatf("no fault for bad line %h", e.addr));
      n_fault++;
      return;
    end
    if (ic_if.resp_fault) begin
      fail($sformatf("fault for good line %h", e.addr));
      return;
    end
    // A request accepted before the last fence may see old or new code, later ones new only.
    match = (ic_if.resp_data == block_data(e.addr, gen_of(line)));
    if (e.accept <= last_fence) begin
      for (int unsigned g = e.gen; g < gen_of(line); g++) begin
        if (ic_if.resp_data == block_data(e.addr, g)) match = 1'b1;
      end
    end
    if (!match) fail($sformatf("data for %h", e.addr));
  endtask

  task automatic pick_request();
    int unsigned r = rnd(100);
    if (revisit.size() != 0 && r < 30) begin
      req_addr = revisit.pop_front() + 16 * rnd(4);
    end else if (r < 40) begin
      stream_addr += 16;  // sequential stream: exercises the next-line prefetch
      if (stream_addr >= Base + RegionLines * LineBytes) stream_addr = Base;
      req_addr = stream_addr;
    end else if (r < 85) begin
      req_addr = Base + 16 * rnd(16 * 8);  // a hot set of 32 lines
    end else begin
      req_addr = Base + 16 * rnd(RegionLines * 4);
    end
  endtask

  task automatic cycle_random(bit allow_kill_fence);
    bit kill;
    ctrl_if.fence_i = 1'b0;
    kill = allow_kill_fence && (kill_pair_next || (rnd(60) == 0));
    // Code change under fence.i: the lines being refilled or prefetched (their data was
    // read before the change), the lines requested, and a few others get a new generation,
    // and are requested again soon after.
    if (allow_kill_fence && rnd(1500) == 0) begin
      longint unsigned changed[$];
      foreach (bursts[i]) changed.push_back(bursts[i].line);
      foreach (exp_q[i]) changed.push_back(exp_q[i].addr >> 6);
      for (int i = 0; i < 4; i++) changed.push_back((Base >> 6) + rnd(RegionLines));
      foreach (changed[i]) begin
        gen[changed[i]] = gen_of(changed[i]) + 1;
        revisit.push_back(changed[i] << 6);
      end
      ctrl_if.fence_i = 1'b1;
      last_fence      = cycle;
      n_fence++;
    end
    if (!req_on || rnd(4) == 0) pick_request();
    req_on = (rnd(10) < 8);
    if (kill_pair_next) begin
      kill_pair_next = 1'b0;
      req_on         = 1'b1;
      n_kill_pairs++;
    end else if (kill && rnd(2) == 0) begin
      kill_pair_next = 1'b1;
      req_on         = 1'b0;
    end
    ic_if.kill      = kill;
    ic_if.req_valid = req_on;
    ic_if.req_paddr = req_addr[PAddrWidth-1:0];
    // AR back-pressure: random, with occasional long stalls.
    if (ar_stall != 0) ar_stall--;
    else if (rnd(200) == 0) ar_stall = 10 + rnd(50);
    mem_if.ar_ready = (ar_stall == 0) && (rnd(10) < 7);
    #1;
    mem_slave();
    #1;
    check_response();
    if (kill) begin
      exp_q.delete();
      n_kill++;
    end
    if (ic_if.req_valid && ic_if.req_ready) begin
      exp_q.push_back('{addr: req_addr, accept: cycle, gen: gen_of(req_addr >> 6)});
    end
  endtask

  // One cycle of the directed phases: slave and response check, optional request and kill.
  task automatic directed_cycle(bit req, longint unsigned addr, bit kill, output bit accepted);
    @(negedge clk);
    cycle++;
    ic_if.req_valid = req;
    ic_if.req_paddr = addr[PAddrWidth-1:0];
    ic_if.kill      = kill;
    mem_if.ar_ready = 1'b1;
    #1;
    mem_slave();
    #1;
    check_response();
    if (kill) exp_q.delete();
    if (exp_q.size() == 0 || last_resp == cycle) wait_since = cycle;
    else if (cycle - wait_since > Watchdog) begin
      $display("FAIL icache: no response for %0d cycles (directed)", Watchdog);
      $fatal(1);
    end
    accepted = req && ic_if.req_ready;
    if (accepted) exp_q.push_back('{addr: addr, accept: cycle, gen: gen_of(addr >> 6)});
  endtask

  task automatic one_request(longint unsigned addr);
    bit acc = 1'b0;
    while (!acc) directed_cycle(1'b1, addr, 1'b0, acc);
  endtask

  // Until every response and every read is done, including the reads the cache starts on
  // its own after a prefetch-buffer hit (a refill of the next line and its prefetch).
  task automatic settle();
    bit acc;
    do begin
      while (exp_q.size() != 0 || bursts.size() != 0) directed_cycle(1'b0, 0, 1'b0, acc);
      repeat (24) directed_cycle(1'b0, 0, 1'b0, acc);
    end while (bursts.size() != 0);
  endtask

  // Directed: a prefetched line is copied into the array while an orphaned refill (killed
  // request) of another line in the same set is still arriving: they must not share a way.
  task automatic prefetch_copy_during_refill();
    // a + 64 and x are the last lines of their pages (x has no prefetch to replace the
    // buffer) and share a set in both configurations.
    longint unsigned a = Base + 64 * 62;
    longint unsigned x = a + 64 + 8192;
    bit              acc;
    one_request(a);  // demand a, prefetch a + 64
    settle();
    slow_mem = 1'b1;
    one_request(x);
    repeat (3) directed_cycle(1'b0, 0, 1'b0, acc);  // x misses and starts its refill
    directed_cycle(1'b0, 0, 1'b1, acc);  // kill: the refill of x is orphaned
    one_request(a + 64);  // answered from the prefetch buffer, copied into the array
    // Read a + 64 again while the beats of x arrive.
    for (int k = 0; k < 40; k++) begin
      one_request(a + 64 + 16 * (k % 4));
      repeat (2) directed_cycle(1'b0, 0, 1'b0, acc);
    end
    slow_mem = 1'b0;
    settle();
    one_request(a + 64);
    one_request(x);
    settle();
  endtask

  // Directed: a miss takes over a refill orphaned by a kill. With the slow memory a line takes
  // 40 cycles to its first beat and 8 between beats (64 in all); a miss on another line that
  // waited for the orphan would be answered no sooner than 64 + 64 cycles after its request.
  // x and y: last lines of their pages (no prefetch), not touched elsewhere, good memory.
  task automatic orphan_take_over(longint unsigned x, longint unsigned y);
    longint unsigned start;
    bit              acc;
    settle();
    slow_mem = 1'b1;
    one_request(x);
    repeat (3) directed_cycle(1'b0, 0, 1'b0, acc);  // x misses and starts its refill
    directed_cycle(1'b0, 0, 1'b1, acc);  // kill: the refill of x is orphaned
    start = cycle;
    one_request(y);
    while (exp_q.size() != 0) directed_cycle(1'b0, 0, 1'b0, acc);
    slow_mem = 1'b0;
    $display("  take-over: miss answered %0d cycles after its request", cycle - start);
    if (cycle - start >= 128) fail("a miss waited for an orphaned refill");
    settle();
  endtask

  // Directed: a sequential stream over cold lines of good memory. A hit in the prefetch
  // buffer for line N refills N + 1 and prefetches N + 2, so only a line that starts the
  // stream needs a demand refill (counted by EV_ICACHE_MISS): the first one, the first after
  // a line the stream skips (a bus-error line, never read), and the first of a 4 KiB page
  // (nothing is prefetched across a page).
  task automatic sequential_stream();
    longint unsigned base = StreamBase;  // lines not touched elsewhere
    int unsigned     lines = 64;
    int unsigned     good = 0;
    int unsigned     starts = 0;
    bit              skipped = 1'b1;
    longint unsigned start = cycle;
    int unsigned     misses_before = n_miss_ev;
    for (int unsigned l = 0; l < lines + 16 && good < lines; l++) begin
      longint unsigned line = (base >> 6) + l;
      if (bad_line(line)) begin
        skipped = 1'b1;
        continue;
      end
      if (skipped || (line % 64) == 0) starts++;
      skipped = 1'b0;
      good++;
      for (int b = 0; b < 4; b++) one_request(base + 64 * l + 16 * b);
    end
    settle();
    $display("  stream: %0d lines, %0d demand refills for %0d stream starts, %0d cycles", good,
             n_miss_ev - misses_before, starts, cycle - start);
    if (n_miss_ev - misses_before > starts) fail("prefetch not ahead of the stream");
  endtask

  // Directed: a refill start marks its way used ("Replacement" of the unit's page), so the
  // next miss in that set must take another way. The set is first filled with IcacheWays
  // other lines (no way is left invalid); then x misses (its request killed after the
  // miss), y misses, and x must still hit (no demand refill). The lines are the last of their 4 KiB pages (no prefetch), in good memory
  // and in a region not touched elsewhere.
  task automatic refill_marks_used();
    longint unsigned lines                                          [$];

    longint unsigned way_bytes = IcacheBytes / IcacheWays;
    longint unsigned stride = (way_bytes > 4096) ? way_bytes : 4096;
    longint unsigned a = Base + 64'h30_0000 + 64 * 63;
    int unsigned     refills_before;
    bit              acc;
    while (lines.size() < IcacheWays + 2) begin
      if (!bad_line(a >> 6)) lines.push_back(a);
      a += stride;
    end
    foreach (lines[i]) begin
      one_request(lines[i]);
      // x's request is killed once its refill has started, so no replayed hit marks its way:
      // only the refill start does.
      if (i == IcacheWays) begin
        repeat (3) directed_cycle(1'b0, 0, 1'b0, acc);
        directed_cycle(1'b0, 0, 1'b1, acc);
      end
      settle();
    end
    refills_before = n_miss_ev;
    one_request(lines[IcacheWays]);
    settle();
    $display("  replacement: %0d demand refills for the line refilled before the last miss",
             n_miss_ev - refills_before);
    if (n_miss_ev != refills_before)
      fail("the line refilled just before a miss in its set was evicted");
  endtask

  // The first line at or after `from` (64-byte aligned) that ends its burst at beat `beat`
  // and, with `page_end`, is the last line of its 4 KiB page (no next-line prefetch), else
  // follows a good line of its page.
  function automatic longint unsigned short_line_at(longint unsigned from, int unsigned beat,
                                                    bit page_end);
    longint unsigned a = from;
    while (last_beat(
        a >> 6
    ) != beat || (page_end && ((a >> 6) % 64 != 63)) ||
        (!page_end && (((a >> 6) % 64 == 0) || bad_line(
        (a >> 6) - 1
    ))))
    a += 64;
    return a;
  endfunction

  // The first good line at or after `from` that is the last line of its 4 KiB page.
  function automatic longint unsigned good_page_end(longint unsigned from);
    longint unsigned a = from | 64'hfc0;
    while (bad_line(a >> 6)) a += 64'h1000;
    return a;
  endfunction

  // Directed: reads the BIU ends early, at beat 0, 1 and 2 (r_last with r_err, no further
  // beats). Demand: the request takes a fault, a good line is answered after it. Prefetch: a
  // good line's next-line prefetch of the short line ends early; the short line's request
  // takes a fault. Drain: a short read orphaned by a kill and taken over by another miss;
  // the drain ends at the short burst's last beat, so a later miss takes over an orphaned
  // refill again without waiting for it.
  task automatic short_bursts();
    longint unsigned region = Base + 64'h50_0000;  // lines not touched elsewhere
    for (int unsigned beat = 0; beat < 3; beat++) begin
      longint unsigned d = short_line_at(region + 64'h1_0000 * beat, beat, 1'b1);
      longint unsigned p = short_line_at(region + 64'h1_0000 * beat + 64'h4000, beat, 1'b0);
      longint unsigned x = short_line_at(region + 64'h1_0000 * beat + 64'h8000, beat, 1'b1);
      longint unsigned g = good_page_end(region + 64'h1_0000 * beat + 64'hc000);
      bit              acc;
      settle();
      one_request(d);
      one_request(good_page_end(d + 64'h1000));
      settle();
      one_request(p - 64);
      settle();
      one_request(p + 16);
      settle();
      slow_mem = 1'b1;
      one_request(x);
      repeat (3) directed_cycle(1'b0, 0, 1'b0, acc);  // x misses and starts its refill
      directed_cycle(1'b0, 0, 1'b1, acc);  // kill: the refill of x is orphaned
      one_request(g);  // takes over; x's short burst is drained
      while (exp_q.size() != 0) directed_cycle(1'b0, 0, 1'b0, acc);
      slow_mem = 1'b0;
      settle();
      orphan_take_over(good_page_end(g + 64'h1000), good_page_end(g + 64'h3000));
    end
    $display("  short bursts: %0d bursts ended early", n_short);
  endtask

  // Directed: a miss on a bad line y takes over the orphaned refill of a good line x of the
  // same set (x's way is the set's invalid way, so y picks it), the take-over swept over the
  // cycles around x's last beat. y must fault on every request, also after its refill: the
  // way y rewrites must not be left valid by x's last beat.
  task automatic take_over_at_last_beat();
    longint unsigned way_bytes = IcacheBytes / IcacheWays;
    for (int unsigned d = 0; d < 6; d++) begin
      longint unsigned x = good_page_end(Base + 64'h60_0000 + 64'h1_0000 * d);
      longint unsigned y = x + way_bytes;
      longint unsigned last_cycle;
      bit              acc;
      bit              three_sent;
      while (!bad_line(y >> 6)) y += way_bytes;
      settle();
      slow_mem = 1'b1;
      one_request(x);
      repeat (3) directed_cycle(1'b0, 0, 1'b0, acc);  // x misses and starts its refill
      directed_cycle(1'b0, 0, 1'b1, acc);  // kill: the refill of x is orphaned
      do begin
        three_sent = 1'b0;
        foreach (bursts[i]) three_sent |= (bursts[i].line == (x >> 6)) && (bursts[i].sent == 3);
        if (!three_sent) directed_cycle(1'b0, 0, 1'b0, acc);
      end while (!three_sent);
      // The slow memory sends a beat in the cycles that are multiples of 8.
      last_cycle = cycle + 8 - (cycle % 8);
      while (cycle + 1 < last_cycle - d) directed_cycle(1'b0, 0, 1'b0, acc);
      one_request(y);
      while (exp_q.size() != 0) directed_cycle(1'b0, 0, 1'b0, acc);
      slow_mem = 1'b0;
      settle();
      one_request(y);
      one_request(y + 16);
      settle();
    end
  endtask

  initial begin
    ic_if.req_valid = 1'b0;
    ic_if.req_paddr = '0;
    ic_if.kill      = 1'b0;
    mem_if.ar_ready = 1'b0;
    mem_if.r_valid  = 1'b0;
    mem_if.aw_ready = 1'b0;
    mem_if.w_ready  = 1'b0;
    mem_if.b_valid  = 1'b0;
    mem_if.b_err    = 1'b0;
    mem_if.b_tag    = '0;
    ctrl_if.fence_i = 1'b0;
    repeat (4) @(negedge clk);
    rst = 1'b0;
    prefetch_copy_during_refill();
    ic_if.kill = 1'b0;
    // Directed: warm four lines, then back-to-back hits to them.
    begin
      longint unsigned start;
      int unsigned     hits_before;
      for (int i = 0; i < 4; i++) begin
        one_request(Base + 64 * i);
        settle();
      end
      min_lat = 1000;
      hits_before = n_resp;
      start = cycle;
      for (int i = 0; i < 400; i++) begin
        @(negedge clk);
        cycle++;
        req_addr = Base + 16 * (i % 16);
        ic_if.req_valid = 1'b1;
        ic_if.req_paddr = req_addr[PAddrWidth-1:0];
        #1;
        mem_slave();
        #1;
        check_response();
        if (ic_if.req_ready) exp_q.push_back('{addr: req_addr, accept: cycle, gen: 0});
        else fail("req_ready low during hits");
      end
      repeat (3) begin
        @(negedge clk);
        cycle++;
        ic_if.req_valid = 1'b0;
        #1;
        mem_slave();
        #1;
        check_response();
      end
      if (n_resp - hits_before != 400 || cycle - start != 403)
        fail($sformatf(
             "hit throughput %0d %0d %0d", n_resp - hits_before, cycle - start, exp_q.size()));
      if (min_lat != 2) fail($sformatf("hit latency %0d, specified 2", min_lat));
      $display("  directed: 400 hits in %0d cycles, hit latency %0d", cycle - start - 3, min_lat);
      sequential_stream();
      orphan_take_over(Base + 64'h20_0000 + 64 * 63, Base + 64'h20_0000 + 64 * 63 + 64'h2000);
      short_bursts();
      take_over_at_last_beat();
      refill_marks_used();
    end
    // Random traffic, with one reset in the middle of it (the bus side is reset with it).
    misses = 0;
    while (n_resp < RandomRequests) begin
      @(negedge clk);
      cycle++;
      if (n_resp == RandomRequests / 2 && rst == 1'b0 && !reset_done) begin
        reset_done = 1'b1;
        rst = 1'b1;
        ic_if.req_valid = 1'b0;
        mem_if.r_valid = 1'b0;
        // Released after a rising edge, so the next cycle is processed from its negative edge.
        repeat (3) @(posedge clk);
        #1;
        cycle += 3;
        rst = 1'b0;
        exp_q.delete();
        bursts.delete();
        last_resp = cycle;
        continue;
      end
      cycle_random(1'b1);
      if (exp_q.size() != 0 && cycle - last_resp > Watchdog) begin
        $display("FAIL icache: no response for %0d cycles", Watchdog);
        $fatal(1);
      end
    end
    $display("  random: %0d responses, %0d faults, %0d slow, %0d kills, %0d fences, %0d AR",
             n_resp, n_fault, misses, n_kill, n_fence, n_ar);
    $display("  kill pairs (no request, then a kill with a request): %0d", n_kill_pairs);
    $display("  bursts ended early (directed and random): %0d", n_short);
    if (n_fault == 0 || n_kill == 0 || n_fence == 0 || !reset_done || n_kill_pairs == 0 ||
        n_short == 0) begin
      fail("a case was not exercised");
    end
    if (errors == 0) $display("PASS icache: %0d responses checked", n_resp);
    else begin
      $display("FAIL icache");
      $fatal(1);
    end
    $finish;
  end

endmodule
