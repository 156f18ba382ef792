// Stream prefetcher of the L1 data cache: Streams independent ascending or descending streams
// inside 4 KiB pages, trained by the load pipes and the store pipeline, from flops. Training, from
// registered copies of the load pipes' lookup (T+1) and the store pipeline's L stage, one cycle
// after them: a load miss outside every stream next to one of the last TrainDepth such misses in
// its page starts a stream (in the slot started longest ago); a stream that has requested its
// page's last line continues on a demand miss to the next page's first line, or, while accesses are
// untranslated (cross_ok_i), starts that stream at once (with no demand line yet, so its first line
// is asked for). Demand loads and stores, hits included, ahead of a stream's furthest demand line
// move it forward. Store misses start no stream (write validate, wh_dcache_mshr). Each stream asks
// for the lines up to Distance beyond its furthest demand line, never past its page, the streams in
// turn, one offer a cycle while the MSHR file has room (room_i). Offer, cycle T, from registered
// state only: the line is offered to every load pipe (pf_pipe_o); each pipe takes it when no demand
// load or walker read of its own wants it (pf_take_i, registered here only). T+1 sees from flops
// whether some pipe took it, and rewinds the stream to that line if none did. Taken: T+1 looked up
// like a load (no data bank read; a second pipe that took it merges into the first's MSHR); a hit
// or a live MSHR drops it, a miss allocates an MSHR (one stays for demand misses) or parks in the
// MSHR file's slot; the outcome, registered, rewinds a refused prefetch in T+2. pf_resp_o marks the
// pipes' T+2 responses (to no port). Events (ev_*, T+2, also kept in two counters the unit bench
// reads): prefetches that allocated an MSHR, and demand accesses that reached a line a stream had
// requested.
module wh_dcache_prefetch
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_dcache_pkg::*;
#(
    parameter bit       Enable = 1'b1,          // 0: no prefetch (bench comparison)
    parameter mem_map_t MemMap = DefaultMemMap  // physical memory map: cacheable pages
) (
    input  logic                            clk_i,
    input  logic                            rst_i,
    input  logic                            room_i,        // a prefetch may allocate or park
    input  logic                            pend_alloc_i,  // a parked prefetch took an MSHR
    input  logic                            cross_ok_i,    // untranslated: pages run on
    // Prefetch offer in T, and whether it took its pipe (registered here only)
    output logic          [DcLoadPipes-1:0] pf_pipe_o,     // pipe p is offered the prefetch
    output paddr_t                          pf_paddr_o,
    input  logic          [DcLoadPipes-1:0] pf_take_i,     // the offer on pipe p took the pipe
    // Lookup cycle T+1 of the pipes
    output logic          [DcLoadPipes-1:0] pf_s1_o,       // pipe p looks up a prefetch
    input  logic          [DcLoadPipes-1:0] s1_demand_i,   // pipe p looks up a demand load
    input  logic          [DcLoadPipes-1:0] s1_miss_i,     // ... that missed
    input  dc_line_addr_t [DcLoadPipes-1:0] s1_line_i,
    input  logic          [DcLoadPipes-1:0] s1_hit_i,      // valid tag hit, not refused early
    input  logic          [DcLoadPipes-1:0] lk_ok_i,       // MSHR merged or allocated
    input  logic          [DcLoadPipes-1:0] lk_alloc_i,    // MSHR allocated
    // Store pipeline lookup (L stage)
    input  logic                            st_demand_i,
    input  logic                            st_miss_i,
    input  dc_line_addr_t                   st_line_i,
    // Response cycle T+2
    output logic          [DcLoadPipes-1:0] pf_resp_o,     // pipe p answers a prefetch
    // Events: a prefetch allocated an MSHR; demand accesses reaching a requested line first
    output logic          [            1:0] ev_issued_o,
    output logic          [DcLoadPipes-1:0] ev_useful_o
);

  localparam int unsigned P = DcLoadPipes;
  localparam int unsigned Sources = P + 1;  // the load pipes, then the store pipeline
  // Prefetch distance from the streaming arithmetic (architecture document, cycle targets): a
  // line arrives MemLatency + DcBeats cycles after its request (the 100-cycle memory and the
  // bus interface's two clock crossings); at TargetBytes per cycle the demand stream takes a
  // line every LineCycles cycles, so InFlight lines must be requested ahead of it.
  localparam int unsigned MemLatency = 116;
  localparam int unsigned TargetBytes = 4;
  localparam int unsigned LineCycles = LineBytes / TargetBytes;
  localparam int unsigned InFlight = (MemLatency + DcBeats + LineCycles - 1) / LineCycles;
  localparam int unsigned Distance = !Enable ? 0 :
      ((InFlight < DcacheMshrs) ? InFlight : DcacheMshrs);
  // Streams tracked at once, and recent misses kept for training
  localparam int unsigned Streams = (DcacheMshrs >= 8) ? 4 : 2;
  localparam int unsigned TrainDepth = Streams;
  localparam int unsigned StreamBits = $clog2(Streams);
  localparam int unsigned PageBits = 12;
  localparam int unsigned IdxBits = PageBits - DcOffsetBits;  // line index in the page
  localparam int unsigned PageNumBits = DcLineBits - IdxBits;

  typedef logic [IdxBits-1:0] idx_t;  // stream position: the line index, inverted if descending
  typedef logic [IdxBits:0] pos_t;  // position with a page-end bit
  typedef logic [PageNumBits-1:0] page_t;
  typedef logic [StreamBits-1:0] sid_t;

  if (Enable && (DcacheMshrs < 2)) begin : gen_mshr_check
    $error("wh_dcache_prefetch: needs two MSHRs (one stays for demand misses)");
  end
  if (DcOffsetBits >= PageBits) begin : gen_page_check
    $error("wh_dcache_prefetch: a line must be smaller than a 4 KiB page");
  end
  if ((Streams < 2) || ((Streams & (Streams - 1)) != 0)) begin : gen_stream_check
    $error("wh_dcache_prefetch: the stream count must be a power of two of at least 2");
  end

  // Training: recent demand misses outside every stream
  logic          [TrainDepth-1:0]              train_valid_q;
  dc_line_addr_t [TrainDepth-1:0]              train_line_q;
  // Streams
  logic          [   Streams-1:0]              st_valid_q;
  page_t         [   Streams-1:0]              st_page_q;
  logic          [   Streams-1:0]              st_desc_q;
  idx_t          [   Streams-1:0]              st_dem_q;  // furthest demand position
  pos_t          [   Streams-1:0]              st_next_q;  // next position to request
  page_t         [   Streams-1:0]              st_cont_page_q;  // the page a stream continues in
  logic          [   Streams-1:0]              st_spawned_q;  // it has started a stream there
  logic          [   Streams-1:0]              st_nodem_q;  // started ahead of the demand
  logic          [   Streams-1:0]              st_moved;  // a demand access moves it
  logic          [   Streams-1:0]              spawn_cand;
  logic                                        spawn;
  sid_t                                        spawn_src;
  idx_t                                        new_next;
  logic          [   Streams-1:0]              st_valid_d;
  idx_t          [   Streams-1:0]              st_dem_d;
  pos_t          [   Streams-1:0]              st_next_d;
  sid_t                                        victim_q;  // slot of the next new stream
  sid_t                                        rr_q;  // issue priority
  // Per source
  logic          [   Sources-1:0]              src_demand;
  logic          [   Sources-1:0]              src_miss;
  dc_line_addr_t [   Sources-1:0]              src_line;
  page_t         [   Sources-1:0]              src_page;
  idx_t          [   Sources-1:0]              src_idx;
  logic          [   Sources-1:0][Streams-1:0] in_page;
  logic          [   Sources-1:0][Streams-1:0] ahead;
  idx_t          [   Sources-1:0][Streams-1:0] dm_pos;
  logic          [   Sources-1:0][Streams-1:0] cont;
  logic          [   Sources-1:0]              known;  // the access lies in a stream's page
  logic          [   Sources-1:0]              start;
  logic          [   Sources-1:0]              start_desc;
  // New stream of this cycle (the lowest source that starts one)
  logic                                        new_valid;
  sid_t                                        new_slot;
  page_t                                       new_page;
  logic                                        new_desc;
  idx_t                                        new_pos;
  // Registered training inputs: lookups of the load pipes, then the store pipeline
  logic          [   Sources-1:0]              tr_demand_q;
  logic          [   Sources-1:0]              tr_miss_q;
  dc_line_addr_t [   Sources-1:0]              tr_line_q;
  logic          [         P-1:0]              s1_hit_q;
  logic          [         P-1:0]              lk_ok_q;
  logic          [         P-1:0]              lk_alloc_q;
  // Prefetch in the pipes: the offer (T), the lookup (T+1), the registered outcome (T+2)
  logic                                        offer;
  logic                                        offered_q;
  pos_t                                        off_pos_q;
  sid_t                                        off_sid_q;
  logic                                        pf_lost;
  logic          [         P-1:0]              pf_s1_q;
  logic          [         P-1:0]              pf_s2_q;
  pos_t                                        pf_s2_pos_q;
  sid_t                                        pf_s2_sid_q;
  logic                                        pf_retry;
  logic          [           1:0]              issued;
  logic          [         P-1:0]              useful;
  logic          [          31:0]              issued_count_q;
  logic          [          31:0]              useful_count_q;
  // Issue
  logic          [   Streams-1:0]              cand;
  logic                                        any_cand;
  sid_t                                        pick;
  idx_t                                        pf_idx;
  dc_bank_t                                    pf_bank;

  // A page of a cacheable region (regions are whole pages, wh_cfg_pkg).
  function automatic logic cacheable_page(page_t pg);
    return map_cacheable(MemMap, {pg, {PageBits{1'b0}}});
  endfunction

  // Sources: the load pipes' lookups, then the store pipeline's, one cycle after them. The
  // lookup outcome arrives late in its cycle (tag compare, MSHR match), so it is registered
  // before it moves any stream.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      tr_demand_q <= '0;
      tr_miss_q   <= '0;
      s1_hit_q    <= '0;
      lk_ok_q     <= '0;
      lk_alloc_q  <= '0;
    end else begin
      tr_demand_q <= {st_demand_i, s1_demand_i};
      tr_miss_q   <= {st_miss_i, s1_miss_i};
      s1_hit_q    <= s1_hit_i;
      lk_ok_q     <= lk_ok_i;
      lk_alloc_q  <= lk_alloc_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if ((|s1_demand_i) || (|s1_miss_i) || st_demand_i || st_miss_i) begin
      tr_line_q <= {st_line_i, s1_line_i};
    end
  end

  assign src_demand = tr_demand_q;
  assign src_miss   = tr_miss_q;
  assign src_line   = tr_line_q;

  // Accesses against the streams
  always_comb begin
    for (int t = 0; t < Sources; t++) begin
      src_page[t] = src_line[t][DcLineBits-1:IdxBits];
      src_idx[t]  = src_line[t][IdxBits-1:0];
      known[t]    = 1'b0;
      for (int s = 0; s < Streams; s++) begin
        in_page[t][s] = st_valid_q[s] && (src_page[t] == st_page_q[s]);
        dm_pos[t][s] = st_desc_q[s] ? ~src_idx[t] : src_idx[t];
        // A stream started ahead of the demand (spawned) has no demand position yet: every
        // access of its page is ahead, its first line included.
        ahead[t][s] = src_demand[t] && in_page[t][s] &&
                      ((dm_pos[t][s] > st_dem_q[s]) || st_nodem_q[s]);
        // A stream that requested the last line of its page continues in the next page (in
        // its direction) on a demand miss to that page's first line.
        cont[t][s]    = src_miss[t] && st_valid_q[s] && st_next_q[s][IdxBits] &&
                        !st_spawned_q[s] && (src_page[t] == st_cont_page_q[s]) &&
                        (dm_pos[t][s] == '0) &&
                        cacheable_page(src_page[t]);
        known[t] = known[t] || in_page[t][s];
      end
    end
  end

  // A demand load counts as useful once per line: ahead of its stream's furthest demand line
  // and below the next line to request. Two pipes on one line in one cycle count once.
  always_comb begin
    for (int p = 0; p < P; p++) begin
      useful[p] = 1'b0;
      for (int s = 0; s < Streams; s++) begin
        if (ahead[p][s] && (pos_t'(dm_pos[p][s]) < st_next_q[s])) begin
          useful[p] = 1'b1;
        end
      end
    end
    if (src_line[1] == src_line[0]) begin
      useful[1] = useful[1] && !useful[0];
    end
  end

  // Training: a miss outside every stream next to a recent miss of its page starts a stream
  always_comb begin
    for (int t = 0; t < Sources; t++) begin
      start[t]      = 1'b0;
      start_desc[t] = 1'b0;
      if ((t < P) && src_miss[t] && !known[t] && cacheable_page(src_page[t])) begin
        for (int k = 0; k < TrainDepth; k++) begin
          if (train_valid_q[k] && (train_line_q[k][DcLineBits-1:IdxBits] == src_page[t])) begin
            if (src_idx[t] == train_line_q[k][IdxBits-1:0] + 1'b1) begin
              start[t] = 1'b1;
            end else if (src_idx[t] + 1'b1 == train_line_q[k][IdxBits-1:0]) begin
              start[t]      = 1'b1;
              start_desc[t] = 1'b1;
            end
          end
        end
      end
    end
  end

  // The new stream of this cycle: a continuing stream keeps its slot, a trained one takes the
  // slot of the stream started longest ago; the lowest source wins.
  always_comb begin
    idx_t new_idx;
    new_valid = 1'b0;
    new_slot  = victim_q;
    new_page  = src_page[0];
    new_desc  = 1'b0;
    new_idx   = src_idx[0];
    for (int t = Sources - 1; t >= 0; t--) begin
      for (int s = Streams - 1; s >= 0; s--) begin
        if (cont[t][s]) begin
          new_valid = 1'b1;
          new_slot  = sid_t'(s);
          new_page  = src_page[t];
          new_desc  = st_desc_q[s];
          new_idx   = src_idx[t];
        end
      end
      if (start[t] && !(|cont[t])) begin
        new_valid = 1'b1;
        new_slot  = victim_q;
        new_page  = src_page[t];
        new_desc  = start_desc[t];
        new_idx   = src_idx[t];
      end
    end
    new_pos   = new_desc ? ~new_idx : new_idx;
    new_next  = new_pos + 1'b1;
    // Without a trained stream, a stream that has requested its last line starts the next
    // page's stream (in another slot) before the demand reaches it: when accesses are
    // untranslated the next physical page is the next page of the program.
    spawn     = 1'b0;
    spawn_src = '0;
    for (int s = Streams - 1; s >= 0; s--) begin
      if (spawn_cand[s]) begin
        spawn     = !new_valid;
        spawn_src = sid_t'(s);
      end
    end
    if (spawn) begin
      new_valid = 1'b1;
      new_slot  = (victim_q == spawn_src) ? (victim_q + 1'b1) : victim_q;
      new_page  = st_cont_page_q[spawn_src];
      new_desc  = st_desc_q[spawn_src];
      new_pos   = '0;
      new_next  = '0;
    end
  end

  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      logic next_known;
      next_known = 1'b0;
      for (int k = 0; k < Streams; k++) begin
        next_known = next_known || (st_valid_q[k] && (st_page_q[k] == st_cont_page_q[s]));
      end
      spawn_cand[s] = cross_ok_i && (Distance != 0) && st_valid_q[s] && st_next_q[s][IdxBits] &&
                      !st_spawned_q[s] && !next_known && cacheable_page(st_cont_page_q[s]);
    end
  end

  // Issue: the streams in turn from rr_q, each while within Distance of its demand line and
  // inside its page
  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      // Without a demand line yet (a spawned stream), its first Distance lines
      cand[s] = (Distance != 0) && st_valid_q[s] && !st_next_q[s][IdxBits] &&
                (st_nodem_q[s] ? (st_next_q[s] < pos_t'(Distance)) :
                                 ((st_next_q[s] - pos_t'(st_dem_q[s])) <= pos_t'(Distance)));
    end
    any_cand = (|cand) && room_i;
    pick = rr_q;
    for (int k = Streams - 1; k >= 0; k--) begin
      if (cand[rr_q+sid_t'(k)]) begin
        pick = rr_q + sid_t'(k);
      end
    end
  end

  // The line is offered to every pipe; each pipe takes it when no demand load or walker read
  // of its own wants it (wh_dcache_load), so no pipe's take depends on another pipe's
  // request, and the outcome reaches the prefetcher only through flops (pf_lost in T+1).
  assign offer = any_cand;
  assign pf_pipe_o = {P{offer}};
  assign pf_idx = st_desc_q[pick] ? ~st_next_q[pick][IdxBits-1:0] : st_next_q[pick][IdxBits-1:0];
  // A prefetch reads no data bank and takes part in no bank-conflict check: word 0.
  assign pf_bank = '0;
  assign pf_paddr_o = {st_page_q[pick], pf_idx, pf_bank, {DcWordBits{1'b0}}};

  // T+1: an offer that did not take its pipe; T+2: the registered lookup outcome, dropped
  // (hit or merged), allocated, or refused (retry)
  assign pf_lost = offered_q && !(|pf_s1_q);
  // When both pipes took the offer, the second lookup of the line merges into the MSHR the
  // first allocated: the prefetch is refused only when no pipe found or allocated the line.
  assign pf_retry = (|pf_s2_q) && !(|(pf_s2_q & (s1_hit_q | lk_ok_q)));
  // Issued: a lookup that allocated (T+2), and a parked prefetch that allocated (wh_dcache_mshr)
  assign issued = 2'(|(pf_s2_q & lk_alloc_q)) + 2'(pend_alloc_i);

  // Stream next state: the demand advance, the issue, the retry, then a new stream
  always_comb begin
    for (int s = 0; s < Streams; s++) begin
      idx_t far;
      far = st_dem_q[s];
      st_moved[s] = 1'b0;
      for (int t = 0; t < Sources; t++) begin
        if (ahead[t][s]) begin
          st_moved[s] = 1'b1;
        end
        if (ahead[t][s] && (dm_pos[t][s] > far)) begin
          far = dm_pos[t][s];
        end
      end
      st_valid_d[s] = st_valid_q[s];
      st_next_d[s]  = st_next_q[s];
      if (offer && (pick == sid_t'(s))) begin
        st_next_d[s] = st_next_q[s] + 1'b1;
      end
      if (pf_lost && (off_sid_q == sid_t'(s)) && (off_pos_q < st_next_d[s])) begin
        st_next_d[s] = off_pos_q;
      end
      if (pf_retry && (pf_s2_sid_q == sid_t'(s)) && (pf_s2_pos_q < st_next_d[s])) begin
        st_next_d[s] = pf_s2_pos_q;
      end
      st_dem_d[s] = far;
      // The demand passed the next line (a spawned stream's first line only once demanded)
      if ((!st_nodem_q[s] || st_moved[s]) && (pos_t'(far) >= st_next_d[s])) begin
        st_next_d[s] = pos_t'(far) + 1'b1;
      end
      if (new_valid && (new_slot == sid_t'(s))) begin
        st_valid_d[s] = 1'b1;
        st_dem_d[s]   = new_pos;
        st_next_d[s]  = pos_t'(new_next);
      end
    end
  end

  // Control state
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      train_valid_q <= '0;
      st_valid_q    <= '0;
      st_next_q     <= '0;
      st_dem_q      <= '0;
      victim_q      <= '0;
      st_spawned_q  <= '0;
      st_nodem_q    <= '0;
      rr_q          <= '0;
      offered_q     <= 1'b0;
      pf_s1_q       <= '0;
      pf_s2_q       <= '0;
    end else begin
      st_valid_q <= st_valid_d;
      st_next_q  <= st_next_d;
      st_dem_q   <= st_dem_d;
      offered_q  <= offer;
      pf_s1_q    <= pf_pipe_o & pf_take_i;
      pf_s2_q    <= pf_s1_q;
      if (new_valid) begin
        victim_q <= new_slot + 1'b1;
      end
      for (int s = 0; s < Streams; s++) begin
        if (new_valid && (new_slot == sid_t'(s))) begin
          st_spawned_q[s] <= 1'b0;
        end else if (spawn && (spawn_src == sid_t'(s))) begin
          st_spawned_q[s] <= 1'b1;
        end
        if (new_valid && (new_slot == sid_t'(s))) begin
          st_nodem_q[s] <= spawn;
        end else if (st_moved[s]) begin
          st_nodem_q[s] <= 1'b0;
        end
      end
      if (offer) begin
        rr_q <= pick + 1'b1;
      end
      // One training miss a cycle (the lowest load pipe), shifted in
      for (int t = P - 1; t >= 0; t--) begin
        if (src_miss[t] && !known[t] && !start[t]) begin
          train_valid_q <= {train_valid_q[TrainDepth-2:0], 1'b1};
        end
      end
    end
  end

  // Datapath registers
  always_ff @(posedge clk_i) begin
    logic          tr_push;
    dc_line_addr_t tr_line;
    tr_push = 1'b0;
    tr_line = src_line[0];
    for (int t = P - 1; t >= 0; t--) begin
      if (src_miss[t] && !known[t] && !start[t]) begin
        tr_push = 1'b1;
        tr_line = src_line[t];
      end
    end
    if (tr_push) begin
      train_line_q <= {train_line_q[TrainDepth-2:0], tr_line};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Streams; s++) begin
      if (new_valid && (new_slot == sid_t'(s))) begin
        st_page_q[s] <= new_page;
        st_desc_q[s] <= new_desc;
      end
      // The next page, one cycle after the stream starts (long before its page end)
      if (st_valid_q[s]) begin
        st_cont_page_q[s] <= st_desc_q[s] ? (st_page_q[s] - 1'b1) : (st_page_q[s] + 1'b1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (offer) begin
      off_pos_q <= st_next_q[pick];
      off_sid_q <= pick;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|pf_s1_q) begin
      pf_s2_pos_q <= off_pos_q;
      pf_s2_sid_q <= off_sid_q;
    end
  end

  // Observation counters
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      issued_count_q <= '0;
      useful_count_q <= '0;
    end else begin
      issued_count_q <= issued_count_q + 32'(issued);
      useful_count_q <= useful_count_q + 32'(useful[0]) + 32'(useful[1]);
    end
  end

  assign pf_s1_o = pf_s1_q;
  assign pf_resp_o = pf_s2_q;

  assign ev_issued_o = issued;
  assign ev_useful_o = useful;

endmodule
