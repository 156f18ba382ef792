// Miss status holding registers of the L1 data cache, each with a 64-byte line buffer.
// Lookup (combinational, in the lookup cycle of a load pipe or the store port): a miss whose
// line matches a live MSHR merges into it; otherwise a free MSHR is allocated (requesters in
// order 0, 1, 2; a later one missing on a line an earlier one allocated shares it); with none
// free, lk_full_o. While store_wait_i is high the load pipes may merge but not allocate. A
// prefetch lookup (lk_pf_i) allocates only while two MSHRs are available when pf_keep_i,
// else while one is; without one it parks its line in a one-entry slot, which allocates the
// next MSHR to free under the same rule, first in its cycle, from flops (pend_alloc_o); a
// demand or store lookup of the parked line empties the slot. lk_alloc_o: lookups that
// allocated; room_o: a prefetch may allocate or park. AR: the lowest MSHR waiting to request,
// its line not in the write-back buffer (ar_valid_o, ar_taken_i). R beats (by MSHR tag) fill
// the line buffer in order; the last makes the MSHR full. The install engine takes the lowest
// full MSHR (fill_mshr_o), reads it through fill_sel_i (fill_err_o: a beat had a bus error)
// and frees it (fill_done_i). Store bytes (merge_*, one word a cycle) are written into a live
// MSHR's line buffer and marked; R beats keep the marked bytes (fill_dirty_o: the line is
// dirty; st_pend_o: some MSHR holds store bytes). An MSHR the store port allocates holds its
// read (write validate): stores writing the whole line make it full without a read; a load,
// walker or probe merging into it, or HoldCycles cycles, send the read. A probe (st_probe_i)
// allocates none.
module wh_dcache_mshr
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_dcache_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    // Lookup and allocation
    input logic [DcLookups-1:0] lk_valid_i,
    input dc_line_addr_t [DcLookups-1:0] lk_line_i,
    input logic [DcLookups-1:0] lk_pf_i,  // prefetch lookup
    input logic pf_keep_i,  // a prefetch leaves one MSHR free
    input logic [DcLookups-1:0] lk_priv_i,  // privileged access (AxPROT[0])
    output logic [DcLookups-1:0] lk_ok_o,
    output logic [DcLookups-1:0] lk_full_o,
    output dc_mshr_id_t [DcLookups-1:0] lk_mshr_o,
    output logic [DcLoadPipes-1:0] lk_alloc_o,  // load pipe p allocated
    output logic any_free_o,
    output logic room_o,  // a prefetch may allocate or park
    output logic pend_alloc_o,  // the parked prefetch allocated an MSHR
    input logic store_wait_i,  // store port waits for an MSHR
    input logic st_write_i,  // the store port's lookup is a store's
    input logic st_probe_i,  // ... it matches only, never allocates
    // Write-back buffer contents, for the refill hazard
    input logic [DcacheWbEntries-1:0] wbb_busy_i,
    input dc_line_addr_t [DcacheWbEntries-1:0] wbb_line_i,
    // AR request
    output logic ar_valid_o,
    output dc_line_addr_t ar_line_o,
    output dc_mshr_id_t ar_mshr_o,
    output logic ar_priv_o,
    input logic ar_taken_i,
    // R beats
    input logic r_valid_i,
    input dc_mshr_id_t r_mshr_i,
    input logic [AxiDataWidth-1:0] r_data_i,
    input logic r_err_i,
    input logic r_last_i,
    // Install engine
    output logic fill_valid_o,
    output dc_mshr_id_t fill_mshr_o,
    input dc_mshr_id_t fill_sel_i,  // MSHR the engine reads
    output dc_line_addr_t fill_line_o,
    output dc_line_t fill_data_o,
    output logic fill_err_o,
    input logic fill_done_i,  // fill_sel_i installed: free it
    output logic fill_dirty_o,  // fill_sel_i holds store bytes
    output logic [DcOffsetBits-1:0] fill_st_off_o,  // first store's byte in its line
    // Store bytes merged into a live MSHR
    input logic merge_valid_i,
    input dc_mshr_id_t merge_mshr_i,
    input dc_bank_t merge_word_i,
    input logic [63:0] merge_data_i,
    input logic [7:0] merge_mask_i,
    output logic st_pend_o
);

  typedef enum logic [2:0] {
    MSHR_FREE = 3'd0,
    MSHR_AR   = 3'd1,  // waiting to send its AR
    MSHR_DATA = 3'd2,  // AR sent, beats arriving
    MSHR_FULL = 3'd3,  // line complete, waiting for the install engine
    MSHR_HOLD = 3'd4   // allocated by a store: the read waits for more store bytes
  } mshr_state_e;

  localparam int unsigned N = DcacheMshrs;
  // Cycles a store-allocated MSHR waits for the rest of its line before it reads: eight
  // stores at the drain rate of one a cycle, with room for a copy loop's loads in between
  localparam int unsigned HoldCycles = 32;
  localparam int unsigned HoldBits = $clog2(HoldCycles);

  mshr_state_e [N-1:0] state_q;
  mshr_state_e [N-1:0] state_d;
  dc_line_addr_t [N-1:0] line_q;
  dc_beat_t [N-1:0] beat_q;
  logic [N-1:0] err_q;
  logic [N-1:0] priv_q;  // privilege of the allocating access
  logic [N-1:0] alloc_priv;
  dc_line_t [N-1:0] data_q;
  logic [N-1:0][LineBytes-1:0] stmask_q;  // bytes written by stores
  logic [N-1:0] has_st;
  logic [N-1:0][DcOffsetBits-1:0] st_off_q;  // byte of the first store
  logic [DcOffsetBits-1:0] merge_off;
  logic [N-1:0] line_whole;  // every byte written by stores
  logic [N-1:0] load_merge;  // a load or walker lookup needs the data
  logic [N-1:0] alloc_st;  // allocated by the store port this cycle
  logic [N-1:0][HoldBits-1:0] hold_q;

  logic [N-1:0] live;
  logic [N-1:0] free;
  logic [N-1:0] ar_ok;
  logic [N-1:0] full;
  logic [N-1:0] alloc_set;  // allocated this cycle
  // Parked prefetch: its line, the privilege of its lookup, the MSHR it allocates this cycle
  logic pend_valid_q;
  dc_line_addr_t pend_line_q;
  logic pend_priv_q;
  logic pend_alloc;
  logic [N-1:0] pend_onehot;
  logic pend_drop;  // a demand or store lookup of the parked line
  logic park;  // a prefetch lookup parks its line
  dc_line_addr_t park_line;
  logic park_priv;
  logic [DcLookups-1:0] raw_ok;  // lookup outcome before parking
  logic [DcLookups-1:0] raw_full;
  logic [DcLookups-1:0][N-1:0] alloc_onehot;
  dc_line_addr_t [N-1:0] alloc_line;

  function automatic logic [N-1:0] lowest(logic [N-1:0] v);
    return v & (~v + 1'b1);
  endfunction

  function automatic dc_mshr_id_t enc(logic [N-1:0] oh);
    dc_mshr_id_t id = '0;
    for (int i = 0; i < N; i++) begin
      if (oh[i]) begin
        id = id | dc_mshr_id_t'(i);
      end
    end
    return id;
  endfunction

  always_comb begin
    for (int i = 0; i < N; i++) begin
      live[i] = (state_q[i] == MSHR_AR) || (state_q[i] == MSHR_DATA) ||
                (state_q[i] == MSHR_FULL) || (state_q[i] == MSHR_HOLD);
      free[i] = (state_q[i] == MSHR_FREE);
      full[i] = (state_q[i] == MSHR_FULL);
    end
  end

  always_comb begin
    for (int i = 0; i < N; i++) begin
      has_st[i] = live[i] && (|stmask_q[i]);
      line_whole[i] = &stmask_q[i];
    end
  end

  assign st_pend_o    = |has_st;
  assign fill_dirty_o = |stmask_q[fill_sel_i];
  assign fill_st_off_o = st_off_q[fill_sel_i];

  // Lowest byte a merge writes, for the bus-error record of a refill that loses it
  always_comb begin
    merge_off = {merge_word_i, 3'd0};
    for (int k = 7; k >= 0; k--) begin
      if (merge_mask_i[k]) begin
        merge_off = {merge_word_i, 3'(k)};
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < N; i++) begin
      if (merge_valid_i && (merge_mshr_i == dc_mshr_id_t'(i)) && !(|stmask_q[i])) begin
        st_off_q[i] <= merge_off;
      end
    end
  end
  assign any_free_o = |free;
  assign room_o = (pf_keep_i ? (|(free & (free - 1'b1))) : (|free)) || !pend_valid_q;

  // The parked prefetch allocates the lowest free MSHR before the lookups of the cycle, from
  // flops only (the slot, the free states, the store's wait and pf_keep_i), under the
  // prefetch's rule: not while a store waits, one MSHR left free while pf_keep_i.
  assign pend_alloc = pend_valid_q && !store_wait_i &&
                      (pf_keep_i ? (|(free & (free - 1'b1))) : (|free));
  assign pend_onehot = pend_alloc ? lowest(free) : '0;
  assign pend_alloc_o = pend_alloc;

  // Lookup and allocation, requesters in fixed order
  always_comb begin
    logic [N-1:0] avail;
    logic [N-1:0] m_live;
    logic [N-1:0] m_new;
    avail        = free & ~pend_onehot;
    alloc_set    = pend_onehot;
    alloc_onehot = '0;
    alloc_line   = line_q;
    alloc_priv   = priv_q;
    for (int i = 0; i < N; i++) begin
      if (pend_onehot[i]) begin
        alloc_line[i] = pend_line_q;
        alloc_priv[i] = pend_priv_q;
      end
    end
    raw_ok     = '0;
    raw_full   = '0;
    lk_mshr_o  = '0;
    load_merge = '0;
    for (int r = 0; r < DcLookups; r++) begin
      for (int i = 0; i < N; i++) begin
        m_live[i] = live[i] && (line_q[i] == lk_line_i[r]);
        m_new[i]  = alloc_set[i] && (alloc_line[i] == lk_line_i[r]);
      end
      if (lk_valid_i[r]) begin
        if (|m_live) begin
          raw_ok[r] = 1'b1;
          lk_mshr_o[r] = enc(m_live);
          if (((r != DcLookupStore) && !lk_pf_i[r]) || ((r == DcLookupStore) && !st_write_i)) begin
            load_merge = load_merge | m_live;
          end
        end else if (|m_new) begin
          raw_ok[r] = 1'b1;
          lk_mshr_o[r] = enc(m_new);
        end else if ((r == DcLookupStore) && st_probe_i) begin
          // A cache-block management operation only looks: no MSHR holds the line
          raw_ok[r] = 1'b0;
        end else if (lk_pf_i[r] && pend_valid_q && (pend_line_q == lk_line_i[r])) begin
          // A prefetch of the parked line: done already
          raw_ok[r] = 1'b1;
        end else if ((|avail) && (!store_wait_i || (r == DcLookupStore)) &&
                     (!lk_pf_i[r] || !pf_keep_i || (|(avail & (avail - 1'b1))))) begin
          alloc_onehot[r] = lowest(avail);
          raw_ok[r]       = 1'b1;
          lk_mshr_o[r]    = enc(alloc_onehot[r]);
          alloc_set       = alloc_set | alloc_onehot[r];
          avail           = avail & ~alloc_onehot[r];
          for (int i = 0; i < N; i++) begin
            if (alloc_onehot[r][i]) begin
              alloc_line[i] = lk_line_i[r];
              alloc_priv[i] = lk_priv_i[r];
            end
          end
        end else begin
          raw_full[r] = 1'b1;
        end
      end
    end
  end

  // Parking: the lowest prefetch lookup that found no MSHR it may take keeps its line while
  // the slot is empty and no demand or store lookup of the cycle has that line (a demand
  // lookup may allocate where a prefetch may not). Both pipes' lookups of one offer share it.
  // The slot is emptied by its allocation, or by a demand or store lookup of its line (that
  // lookup allocates, or misses and retries), so the parked line is never in the arrays or in
  // an MSHR.
  always_comb begin
    park      = 1'b0;
    park_line = lk_line_i[0];
    park_priv = lk_priv_i[0];
    for (int r = DcLoadPipes - 1; r >= 0; r--) begin
      if (lk_valid_i[r] && lk_pf_i[r] && raw_full[r]) begin
        park      = !pend_valid_q;
        park_line = lk_line_i[r];
        park_priv = lk_priv_i[r];
      end
    end
    pend_drop = 1'b0;
    for (int r = 0; r < DcLookups; r++) begin
      if (lk_valid_i[r] && !lk_pf_i[r] && (lk_line_i[r] == park_line)) begin
        park = 1'b0;
      end
      if (lk_valid_i[r] && !lk_pf_i[r] && (lk_line_i[r] == pend_line_q)) begin
        pend_drop = 1'b1;
      end
    end
  end

  always_comb begin
    lk_ok_o   = raw_ok;
    lk_full_o = raw_full;
    for (int r = 0; r < DcLoadPipes; r++) begin
      if (park && lk_pf_i[r] && raw_full[r] && (lk_line_i[r] == park_line)) begin
        lk_ok_o[r]   = 1'b1;
        lk_full_o[r] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      pend_valid_q <= 1'b0;
    end else begin
      pend_valid_q <= park || (pend_valid_q && !pend_alloc && !pend_drop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (park) begin
      pend_line_q <= park_line;
      pend_priv_q <= park_priv;
    end
  end

  assign alloc_st = st_write_i ? alloc_onehot[DcLookupStore] : '0;

  for (genvar r = 0; r < DcLoadPipes; r++) begin : gen_alloc
    assign lk_alloc_o[r] = |alloc_onehot[r];
  end

  // AR request: lowest MSHR waiting to send whose line is not being written back
  always_comb begin
    for (int i = 0; i < N; i++) begin
      logic in_wbb;
      in_wbb = 1'b0;
      for (int j = 0; j < DcacheWbEntries; j++) begin
        in_wbb = in_wbb || (wbb_busy_i[j] && (wbb_line_i[j] == line_q[i]));
      end
      ar_ok[i] = (state_q[i] == MSHR_AR) && !in_wbb;
    end
  end

  assign ar_valid_o = |ar_ok;
  assign ar_mshr_o = enc(lowest(ar_ok));
  assign ar_line_o = line_q[ar_mshr_o];
  assign ar_priv_o = priv_q[ar_mshr_o];

  // Install engine view: lowest full MSHR
  assign fill_valid_o = |full;
  assign fill_mshr_o = enc(lowest(full));
  assign fill_line_o = line_q[fill_sel_i];
  assign fill_data_o = data_q[fill_sel_i];
  assign fill_err_o = err_q[fill_sel_i];

  // Next state per MSHR
  always_comb begin
    state_d = state_q;
    for (int i = 0; i < N; i++) begin
      unique case (state_q[i])
        MSHR_FREE: begin
          if (alloc_set[i]) begin
            state_d[i] = alloc_st[i] ? MSHR_HOLD : MSHR_AR;
          end
        end
        MSHR_HOLD: begin
          if (line_whole[i]) begin
            state_d[i] = MSHR_FULL;
          end else if (load_merge[i] || (hold_q[i] == HoldBits'(HoldCycles - 1))) begin
            state_d[i] = MSHR_AR;
          end
        end
        MSHR_AR: begin
          if (ar_taken_i && (ar_mshr_o == dc_mshr_id_t'(i))) begin
            state_d[i] = MSHR_DATA;
          end
        end
        MSHR_DATA: begin
          if (r_valid_i && r_last_i && (r_mshr_i == dc_mshr_id_t'(i))) begin
            state_d[i] = MSHR_FULL;
          end
        end
        MSHR_FULL: begin
          if ((fill_sel_i == dc_mshr_id_t'(i)) && fill_done_i) begin
            state_d[i] = MSHR_FREE;
          end
        end
        default: state_d[i] = MSHR_FREE;
      endcase
    end
  end

  // Control state
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      state_q <= {N{MSHR_FREE}};
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      beat_q <= '0;
      err_q  <= '0;
      hold_q <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (alloc_set[i]) begin
          hold_q[i] <= '0;
        end else if (state_q[i] == MSHR_HOLD) begin
          hold_q[i] <= hold_q[i] + 1'b1;
        end
        if (alloc_set[i]) begin
          beat_q[i] <= '0;
          err_q[i]  <= 1'b0;
        end else if (r_valid_i && (r_mshr_i == dc_mshr_id_t'(i))) begin
          beat_q[i] <= beat_q[i] + 1'b1;
          err_q[i]  <= err_q[i] || r_err_i;
        end
      end
    end
  end

  // Datapath: line addresses and line buffers
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < N; i++) begin
      if (alloc_set[i]) begin
        line_q[i] <= alloc_line[i];
        priv_q[i] <= alloc_priv[i];
      end
    end
  end

  // A beat writes the bytes no store has written; a store's bytes of the same cycle win.
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < N; i++) begin
      if (r_valid_i && (r_mshr_i == dc_mshr_id_t'(i))) begin
        for (int k = 0; k < DcBeatBytes; k++) begin
          if (!stmask_q[i][beat_q[i]*DcBeatBytes+k]) begin
            data_q[i][(beat_q[i]*DcBeatBytes+k)*8+:8] <= r_data_i[8*k+:8];
          end
        end
      end
      if (merge_valid_i && (merge_mshr_i == dc_mshr_id_t'(i))) begin
        for (int k = 0; k < 8; k++) begin
          if (merge_mask_i[k]) begin
            data_q[i][(merge_word_i*8+k)*8+:8] <= merge_data_i[8*k+:8];
          end
        end
      end
    end
  end

  // Store-byte marks: cleared by the allocation, set by a merge
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      stmask_q <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (alloc_set[i]) begin
          stmask_q[i] <= '0;
        end else if (merge_valid_i && (merge_mshr_i == dc_mshr_id_t'(i))) begin
          stmask_q[i][merge_word_i*8+:8] <= stmask_q[i][merge_word_i*8+:8] | merge_mask_i;
        end
      end
    end
  end

endmodule
