// L1 instruction cache: physically indexed and tagged, IcacheWays-way, 64-byte lines, one
// demand refill plus a next-line prefetch into a one-line buffer (wh_icache_miss); a hit in
// the buffer prefetches the line after it unless the array holds that line; tree pseudo-LRU
// replacement; a miss takes over a refill orphaned by a kill.
// Latency: a request accepted in T (req_valid && req_ready) is read from the arrays in T+1
// and answered in T+2 on a hit in the array or the prefetch buffer. On a miss the request and
// every later one wait; after the refill the missing request is replayed through the arrays
// (answered two cycles after the last beat). Responses are in request order.
// Handshakes: req_ready is low only when the four-entry request queue is full. kill cancels
// every request accepted before the kill cycle (none of them is answered, and nothing is
// answered in the kill cycle); a request accepted in the kill cycle is kept.
// fence_i clears every valid bit and the prefetch buffer.
module wh_icache
  import wh_pkg::*;
  import wh_cfg_pkg::*;
(
    input logic               clk_i,
    input logic               rst_i,
          wh_icache_if.icache fetch_i,  // fetch block requests and responses
          wh_mem_if.client    mem_o,    // line refills to the bus interface unit
          wh_ctrl_if.sink     ctrl_i,   // fence_i, priv (AxPROT[0] of refills)
          wh_perf_if.source   perf_o    // EV_ICACHE_MISS, EV_ICACHE_PREFETCH
);

  localparam int unsigned Ways = IcacheWays;
  localparam int unsigned Sets = IcacheBytes / (IcacheWays * LineBytes);
  localparam int unsigned SetWidth = $clog2(Sets);
  localparam int unsigned WayWidth = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned LineOffWidth = $clog2(LineBytes);
  localparam int unsigned Banks = LineBytes / 16;
  localparam int unsigned BankWidth = $clog2(Banks);
  localparam int unsigned TagWidth = PAddrWidth - LineOffWidth - SetWidth;
  localparam int unsigned LineAddrWidth = PAddrWidth - LineOffWidth;
  localparam int unsigned RqDepth = 4;
  localparam int unsigned RqPtrWidth = $clog2(RqDepth);
  localparam int unsigned PlruBits = (Ways > 1) ? Ways - 1 : 1;
  localparam int unsigned PlruLevels = WayWidth;
  localparam int unsigned PageLineBits = 12 - LineOffWidth;

  if ((Sets & (Sets - 1)) != 0 || Sets < 2) begin : gen_sets_check
    $error("wh_icache: the set count must be a power of two, at least 2");
  end
  if ((Ways & (Ways - 1)) != 0) begin : gen_ways_check
    $error("wh_icache: IcacheWays must be a power of two");
  end
  if (LineBytes != 64) begin : gen_line_check
    $error("wh_icache: the refill is built for 64-byte lines");
  end

  typedef logic [PAddrWidth-1:4] blk_addr_t;  // 16-byte block address
  typedef logic [RqPtrWidth:0] rq_ptr_t;  // {wrap, index}

  typedef enum logic {
    M_RUN,  // lookups flow
    M_WAIT  // the head request missed; waiting for the refill engine
  } miss_state_e;

  // ---------------------------------------------------------------------------------------
  // Request queue: requests stay until answered, so a miss replays them in order.
  // ---------------------------------------------------------------------------------------
  blk_addr_t rq_addr_q[RqDepth];
  rq_ptr_t rq_head_q;  // oldest request not answered
  rq_ptr_t rq_rd_q;  // next request to read from the arrays
  rq_ptr_t rq_tail_q;  // next free entry
  rq_ptr_t rq_count;
  logic push;

  // Lookup stage: the RAM outputs belong to request look_ptr_q.
  logic look_valid_q;
  logic [RqPtrWidth-1:0] look_ptr_q;
  miss_state_e mstate_q;
  miss_state_e mstate_d;

  // Arrays
  logic [Sets-1:0][Ways-1:0] valid_q;
  logic [Ways-1:0][TagWidth-1:0] tag_rdata;
  logic [Ways-1:0][Banks-1:0][127:0] data_rdata;
  logic [Ways-1:0] tag_we;
  logic [Ways-1:0][Banks-1:0] data_we;
  logic [SetWidth-1:0] wr_set;
  logic [TagWidth-1:0] wr_tag;
  logic [Banks-1:0][127:0] wr_data;

  // Refill bookkeeping
  logic dm_start;
  logic dm_busy;
  logic dm_beat;
  logic [BankWidth-1:0] dm_beat_idx;
  logic [127:0] dm_beat_data;
  logic dm_done;
  logic dm_err;
  logic [SetWidth-1:0] dm_set_q;
  logic [TagWidth-1:0] dm_tag_q;
  logic [WayWidth-1:0] dm_way_q;
  logic dm_owner_q;  // started by the head request, no kill since
  logic dm_stale_q;  // fence.i arrived during the refill
  logic fault_q;  // the head's refill failed: answer with a fault
  logic pf_busy;
  logic pf_valid;
  logic [LineAddrWidth-1:0] pf_line;
  logic [Banks-1:0][127:0] pf_data;
  logic inst_pend_q;  // prefetch buffer answered a miss: copy into the array
  logic inst_done_q;  // the buffer's line is already in the array
  logic inst_now;
  logic [Sets-1:0][PlruBits-1:0] plru_q;  // tree pseudo-LRU state per set
  logic dm_take_ok;
  logic dm_take;  // this miss takes over an orphaned refill
  logic pf_for_look;  // the looked-up line is being prefetched
  logic nx_start;  // the line after a buffer hit starts its refill (no request waits)
  logic rf_start;  // a refill starts: a miss or nx_start
  logic [SetWidth-1:0] rf_set;
  logic [TagWidth-1:0] rf_tag;
  logic [WayWidth-1:0] rf_victim;
  logic [LineAddrWidth-1:0] rf_line;
  logic pf_start;
  // Prefetch of the line after a prefetch-buffer hit, after a tag probe of that line
  logic nx_pend_q;  // a line waits for its probe
  logic [LineAddrWidth-1:0] nx_line_q;
  logic nx_probe;  // tag RAMs read for the probe this cycle
  logic nx_look_q;  // the tag RAM outputs belong to the probe
  logic nx_held;  // the array holds the probed line
  logic nx_req_q;  // probe missed: refill the line when the engine is idle
  logic [LineAddrWidth-1:0] nx_next;  // the line after the looked-up one
  logic [SetWidth-1:0] nx_set;
  logic [TagWidth-1:0] nx_tag;
  logic [Ways-1:0] nx_way_hit;
  logic nx_ask;  // ask for nx_next

  // Lookup results
  blk_addr_t look_addr;
  logic [SetWidth-1:0] look_set;
  logic [TagWidth-1:0] look_tag;
  logic [BankWidth-1:0] look_bank;
  logic [LineAddrWidth-1:0] look_line;
  logic [Ways-1:0] way_hit;
  logic look_now;
  logic arr_hit;
  logic pf_hit;
  logic look_miss;
  logic pf_for_head;
  logic [LineAddrWidth-1:0] head_line;
  logic fault_resp;
  logic wait_replay;
  logic rd_issue;
  logic [SetWidth-1:0] rd_set;
  logic [BankWidth-1:0] rd_bank;
  logic arr_wr;
  logic [127:0] arr_data;
  logic [WayWidth-1:0] dm_victim;
  logic [WayWidth-1:0] pf_victim;
  logic [SetWidth-1:0] pf_set;

  // ---------------------------------------------------------------------------------------
  // Request queue
  // ---------------------------------------------------------------------------------------
  assign rq_count          = rq_tail_q - rq_head_q;
  assign fetch_i.req_ready = (rq_count != rq_ptr_t'(RqDepth));
  assign push              = fetch_i.req_valid && fetch_i.req_ready;

  always_ff @(posedge clk_i) begin
    if (push) begin
      rq_addr_q[rq_tail_q[RqPtrWidth-1:0]] <= fetch_i.req_paddr[PAddrWidth-1:4];
    end
  end

  // Pointers. A kill empties the queue; the request of the kill cycle enters it afresh.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      rq_head_q <= '0;
      rq_rd_q   <= '0;
      rq_tail_q <= '0;
    end else if (fetch_i.kill) begin
      rq_head_q <= rq_tail_q;
      rq_rd_q   <= rq_tail_q;
      rq_tail_q <= rq_tail_q + rq_ptr_t'(push);
    end else begin
      rq_tail_q <= rq_tail_q + rq_ptr_t'(push);
      if (arr_hit || pf_hit || fault_resp) begin
        rq_head_q <= rq_head_q + 1'b1;
      end
      if (look_miss) begin
        rq_rd_q <= rq_head_q;
      end else if (fault_resp) begin
        rq_rd_q <= rq_head_q + 1'b1;
      end else if (rd_issue) begin
        rq_rd_q <= rq_rd_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Array read: the next queued request, unless the arrays are written this cycle. The read
  // is issued before this cycle's lookup result is known; a miss discards it.
  // ---------------------------------------------------------------------------------------
  assign wait_replay = (mstate_q == M_WAIT) && !fault_q && !dm_busy && !pf_for_head;
  assign rd_issue = ((mstate_q == M_RUN) || wait_replay) && (rq_rd_q != rq_tail_q) && !arr_wr &&
                    !nx_probe;
  assign rd_set = rq_addr_q[rq_rd_q[RqPtrWidth-1:0]][LineOffWidth+:SetWidth];
  assign rd_bank = rq_addr_q[rq_rd_q[RqPtrWidth-1:0]][4+:BankWidth];

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      look_valid_q <= 1'b0;
      look_ptr_q   <= '0;
    end else begin
      look_valid_q <= rd_issue && !look_miss && !fetch_i.kill;
      look_ptr_q   <= rq_rd_q[RqPtrWidth-1:0];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Lookup of the head request
  // ---------------------------------------------------------------------------------------
  assign look_addr = rq_addr_q[look_ptr_q];
  assign look_set  = look_addr[LineOffWidth+:SetWidth];
  assign look_tag  = look_addr[PAddrWidth-1-:TagWidth];
  assign look_bank = look_addr[4+:BankWidth];
  assign look_line = look_addr[PAddrWidth-1:LineOffWidth];
  assign look_now  = look_valid_q && (mstate_q == M_RUN) && !fetch_i.kill;

  for (genvar w = 0; w < Ways; w++) begin : gen_hit
    assign way_hit[w] = valid_q[look_set][w] && (tag_rdata[w] == look_tag);
  end

  assign arr_hit = look_now && (|way_hit);
  assign pf_hit = look_now && !(|way_hit) && pf_valid && (pf_line == look_line);
  assign look_miss = look_now && !arr_hit && !pf_hit;

  // The head's line is being prefetched: wait for the prefetch rather than read it twice.
  assign head_line = rq_addr_q[rq_head_q[RqPtrWidth-1:0]][PAddrWidth-1:LineOffWidth];
  assign pf_for_head = pf_busy && (pf_line == head_line);
  assign fault_resp = (mstate_q == M_WAIT) && fault_q && !fetch_i.kill;

  // One-hot way select of the hit (AND-OR, so an unwritten way never reaches the output).
  always_comb begin
    arr_data = '0;
    for (int w = 0; w < Ways; w++) begin
      arr_data |= {128{way_hit[w]}} & data_rdata[w][look_bank];
    end
  end

  assign fetch_i.resp_valid = arr_hit || pf_hit || fault_resp;
  assign fetch_i.resp_data  = fault_resp ? '0 : (arr_hit ? arr_data : pf_data[look_bank]);
  assign fetch_i.resp_fault = fault_resp;

  // ---------------------------------------------------------------------------------------
  // Miss handling
  // ---------------------------------------------------------------------------------------
  always_comb begin
    mstate_d = mstate_q;
    if (mstate_q == M_RUN && look_miss) begin
      mstate_d = M_WAIT;
    end else if (mstate_q == M_WAIT && (fault_resp || wait_replay)) begin
      mstate_d = M_RUN;
    end
    if (fetch_i.kill) begin
      mstate_d = M_RUN;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      mstate_q <= M_RUN;
    end else begin
      mstate_q <= mstate_d;
    end
  end

  // A demand refill starts at a miss when the engine is idle, no prefetch of the line is in
  // flight, and the prefetch buffer is not being copied into the array this cycle (the two
  // could pick the same invalid way). A miss that cannot start replays once the engine is
  // idle.
  // A refill orphaned by a kill (no request waits for it) is taken over by a miss on another
  // line once its AR has gone: its remaining beats are dropped and the new line is read.
  assign pf_for_look = pf_busy && (pf_line == look_line);
  assign dm_take = dm_busy && dm_take_ok && !dm_owner_q && ({dm_tag_q, dm_set_q} != look_line);
  assign dm_start = look_miss && (!dm_busy || dm_take) && !pf_for_look && !inst_now;

  // Tree pseudo-LRU: node n (0 is the root, children 2n+1 and 2n+2) points to the half that
  // was used less recently; a use points every node on the way's path away from it.
  function automatic logic [WayWidth-1:0] plru_victim(logic [PlruBits-1:0] bits);
    int unsigned node;
    logic [WayWidth-1:0] way;
    node = 0;
    way  = '0;
    for (int l = 0; l < PlruLevels; l++) begin
      way[PlruLevels-1-l] = bits[node];
      node = 2 * node + 1 + int'(bits[node]);
    end
    return way;
  endfunction

  function automatic logic [PlruBits-1:0] plru_touch(logic [PlruBits-1:0] bits,
                                                     logic [WayWidth-1:0] way);
    int unsigned node;
    logic [PlruBits-1:0] r;
    r    = bits;
    node = 0;
    for (int l = 0; l < PlruLevels; l++) begin
      r[node] = !way[PlruLevels-1-l];
      node    = 2 * node + 1 + int'(way[PlruLevels-1-l]);
    end
    return r;
  endfunction

  // An invalid way first, else the pseudo-LRU way.
  function automatic logic [WayWidth-1:0] pick_victim(logic [Ways-1:0] valid,
                                                      logic [WayWidth-1:0] lru_way);
    logic [WayWidth-1:0] way;
    logic                found;
    way   = lru_way;
    found = 1'b0;
    for (int w = 0; w < Ways; w++) begin
      if (!valid[w] && !found) begin
        way   = WayWidth'(w);
        found = 1'b1;
      end
    end
    return way;
  endfunction

  assign dm_victim = pick_victim(valid_q[look_set], plru_victim(plru_q[look_set]));
  assign rf_start = dm_start || nx_start;
  assign rf_set = dm_start ? look_set : nx_set;
  assign rf_tag = dm_start ? look_tag : nx_tag;
  assign rf_line = dm_start ? look_line : nx_line_q;
  assign rf_victim = dm_start ? dm_victim : pick_victim(
      valid_q[nx_set], plru_victim(plru_q[nx_set])
  );
  assign pf_set = pf_line[SetWidth-1:0];
  assign pf_victim = pick_victim(valid_q[pf_set], plru_victim(plru_q[pf_set]));

  // Replacement state: a hit uses its way, a refill or buffer copy the way it fills. A copy
  // and a hit in one cycle touch their sets in that order (a hit on the copied set wins).
  logic [WayWidth-1:0] hit_way;
  always_comb begin
    hit_way = '0;
    for (int w = 0; w < Ways; w++) begin
      if (way_hit[w]) begin
        hit_way = WayWidth'(w);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      plru_q <= '0;
    end else begin
      if (rf_start) begin
        plru_q[rf_set] <= plru_touch(plru_q[rf_set], rf_victim);
      end
      if (inst_now) begin
        plru_q[pf_set] <= plru_touch(plru_q[pf_set], pf_victim);
      end
      if (arr_hit) begin
        plru_q[look_set] <= plru_touch(plru_q[look_set], hit_way);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rf_start) begin
      dm_set_q <= rf_set;
      dm_tag_q <= rf_tag;
      dm_way_q <= rf_victim;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      dm_owner_q <= 1'b0;
      dm_stale_q <= 1'b0;
      fault_q    <= 1'b0;
    end else begin
      if (rf_start) begin
        dm_owner_q <= dm_start;
        dm_stale_q <= 1'b0;
      end else begin
        if (fetch_i.kill || dm_done) begin
          dm_owner_q <= 1'b0;
        end
        if (ctrl_i.fence_i && dm_busy) begin
          dm_stale_q <= 1'b1;
        end
      end
      if (fetch_i.kill || fault_resp) begin
        fault_q <= 1'b0;
      end else if (dm_done && dm_err && dm_owner_q) begin
        fault_q <= 1'b1;
      end
    end
  end

  // Prefetch buffer copy into the array, once per buffered line, when no demand beat is
  // being written.
  assign inst_now = inst_pend_q && !dm_beat && pf_valid && !ctrl_i.fence_i && !dm_busy;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      inst_pend_q <= 1'b0;
      inst_done_q <= 1'b0;
    end else begin
      if (!pf_valid || ctrl_i.fence_i) begin
        inst_pend_q <= 1'b0;
        inst_done_q <= 1'b0;
      end else if (inst_now) begin
        inst_pend_q <= 1'b0;
        inst_done_q <= 1'b1;
      end else if (pf_hit && !inst_done_q) begin
        inst_pend_q <= 1'b1;
      end
    end
  end

  // Valid bits: cleared for the victim when its refill starts, set by the last good beat or
  // the buffer copy; fence.i clears them all. A start that takes over an orphaned refill in
  // the cycle of its last beat may pick that refill's way (it is still invalid): the clear
  // comes last, so the way the new refill writes is not left valid.
  always_ff @(posedge clk_i) begin
    if (rst_i || ctrl_i.fence_i) begin
      valid_q <= '0;
    end else begin
      if (dm_done && !dm_err && !dm_stale_q) begin
        valid_q[dm_set_q][dm_way_q] <= 1'b1;
      end
      if (inst_now) begin
        valid_q[pf_set][pf_victim] <= 1'b1;
      end
      if (rf_start) begin
        valid_q[rf_set][rf_victim] <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Prefetch after a buffer hit: a hit in the prefetch buffer for line N (the stream has
  // reached the prefetched line) asks for N + 1 in the same page. Its tags are probed first
  // (the probe takes the tag port from the next lookup for a cycle, once per line); a line
  // the array holds is not read again. Once the buffer is
  // copied into the array and the demand engine is idle, N + 1 is refilled into the array
  // with no request waiting for it, and its start prefetches N + 2 into the buffer, so the
  // stream stays two lines ahead. A miss has priority and clears the request, unless it could
  // not start its own prefetch (below).
  // ---------------------------------------------------------------------------------------

  assign nx_next  = look_line + 1'b1;
  // A buffer hit asks for the next line; so does a demand miss whose own next-line prefetch
  // cannot start (the prefetch engine is busy): that line is refilled after the demand.
  assign nx_ask   = (pf_hit || (dm_start && !pf_start)) && (nx_next[PageLineBits-1:0] != '0);
  assign nx_set   = nx_line_q[SetWidth-1:0];
  assign nx_tag   = nx_line_q[LineAddrWidth-1-:TagWidth];
  assign nx_probe = nx_pend_q && !nx_look_q && !arr_wr;

  for (genvar w = 0; w < Ways; w++) begin : gen_nx_hit
    assign nx_way_hit[w] = valid_q[nx_set][w] && (tag_rdata[w] == nx_tag);
  end
  // The probe reads a valid bit that a refill sets only with its last beat, so it misses a
  // line whose refill is in flight (or starts while the probe's result is on its way): a
  // next-line refill of the line the last refill fetched is not started, as it would put the
  // line into a second way. A later demand refill clears the request (below).
  assign nx_held = |nx_way_hit;
  assign nx_start = nx_req_q && !dm_busy && !look_miss && !inst_now && !inst_pend_q &&
                    !((pf_valid || pf_busy) && (pf_line == nx_line_q)) &&
                    ({dm_tag_q, dm_set_q} != nx_line_q);

  always_ff @(posedge clk_i) begin
    if (rst_i || ctrl_i.fence_i) begin
      nx_pend_q <= 1'b0;
      nx_look_q <= 1'b0;
      nx_req_q  <= 1'b0;
    end else begin
      // A probe issued in the cycle a new line is asked for read the old line's set: its
      // result is dropped and the new line is probed in the next cycle.
      nx_look_q <= nx_probe && !nx_ask;
      if (nx_ask) begin
        nx_pend_q <= 1'b1;
        nx_req_q  <= 1'b0;
      end else if (nx_look_q) begin
        nx_pend_q <= 1'b0;
        nx_req_q  <= !nx_held;
      end else if (nx_start || dm_start || (pf_valid && (pf_line == nx_line_q))) begin
        nx_req_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (nx_ask) begin
      nx_line_q <= nx_next;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Array write port: demand beats (data bank of the beat; tag with the last beat) or the
  // whole prefetched line.
  // ---------------------------------------------------------------------------------------
  assign arr_wr = dm_beat || inst_now;
  assign wr_set = dm_beat ? dm_set_q : pf_set;
  assign wr_tag = dm_beat ? dm_tag_q : pf_line[LineAddrWidth-1-:TagWidth];
  always_comb begin
    for (int b = 0; b < Banks; b++) begin
      wr_data[b] = dm_beat ? dm_beat_data : pf_data[b];
    end
  end

  always_comb begin
    tag_we  = '0;
    data_we = '0;
    if (dm_beat) begin
      data_we[dm_way_q][dm_beat_idx] = 1'b1;
      tag_we[dm_way_q]               = dm_done;
    end else if (inst_now) begin
      data_we[pf_victim] = '1;
      tag_we[pf_victim]  = 1'b1;
    end
  end

  for (genvar w = 0; w < Ways; w++) begin : gen_way
    wh_ram_1p #(
        .Width(TagWidth),
        .Depth(Sets)
    ) u_tag_ram (
        .clk_i  (clk_i),
        .en_i   (rd_issue || tag_we[w] || nx_probe),
        .we_i   (tag_we[w]),
        .addr_i (tag_we[w] ? wr_set : (rd_issue ? rd_set : nx_set)),
        .wdata_i(wr_tag),
        .rdata_o(tag_rdata[w])
    );
    for (genvar b = 0; b < Banks; b++) begin : gen_bank
      wh_ram_1p #(
          .Width(128),
          .Depth(Sets)
      ) u_data_ram (
          .clk_i  (clk_i),
          .en_i   ((rd_issue && (rd_bank == BankWidth'(b))) || data_we[w][b]),
          .we_i   (data_we[w][b]),
          .addr_i (data_we[w][b] ? wr_set : rd_set),
          .wdata_i(wr_data[b]),
          .rdata_o(data_rdata[w][b])
      );
    end
  end

  wh_icache_miss u_miss (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .mem_o         (mem_o),
      .dm_start_i    (rf_start),
      .dm_line_i     (rf_line),
      .priv_i        (ctrl_i.priv != PRIV_U),
      .dm_busy_o     (dm_busy),
      .dm_beat_o     (dm_beat),
      .dm_beat_idx_o (dm_beat_idx),
      .dm_beat_data_o(dm_beat_data),
      .dm_done_o     (dm_done),
      .dm_err_o      (dm_err),
      .dm_take_ok_o  (dm_take_ok),
      .pf_clear_i    (ctrl_i.fence_i),
      .pf_hold_i     (inst_pend_q),
      .pf_start_o    (pf_start),
      .pf_busy_o     (pf_busy),
      .pf_valid_o    (pf_valid),
      .pf_line_o     (pf_line),
      .pf_data_o     (pf_data)
  );

  // ---------------------------------------------------------------------------------------
  // Performance events: one miss per demand refill started, one prefetch per prefetch read.
  // ---------------------------------------------------------------------------------------
  always_comb begin
    perf_o.inc                     = '0;
    perf_o.inc[EV_ICACHE_MISS]     = 3'(dm_start);
    perf_o.inc[EV_ICACHE_PREFETCH] = 3'(pf_start) + 3'(nx_start);
  end

  // Control inputs this unit does not use.
  logic unused_ctrl;
  assign unused_ctrl = ^{ctrl_i.ld_st_priv, ctrl_i.satp, ctrl_i.sum, ctrl_i.mxr,
                         ctrl_i.grouping_off, ctrl_i.sfence_vma, ctrl_i.sfence_use_vaddr,
                         ctrl_i.sfence_vaddr, ctrl_i.sfence_use_asid, ctrl_i.sfence_asid,
                         fetch_i.req_paddr[3:0]};

endmodule
