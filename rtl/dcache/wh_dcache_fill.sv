// Line-install engine of the L1 data cache, with the valid, dirty and replacement state of
// every line, the FENCE.I clean walk and the line operations of cbo.clean/flush/inval.
// Install, for the lowest full MSHR (fill_*), when the store port is off the arrays
// (st_arr_busy_i low) and, for a dirty victim, a write-back entry is free: cycle X (read_o)
// chooses the victim (first invalid way, else the set's round-robin pointer) and reads its
// tag (store port's copy) and its 8 banks; X+1 pushes a dirty victim to the write-back
// buffer, writes the line (bank_we_o) and the tag row into every copy (tag_we_o), marks the
// way valid, clean or, when the MSHR holds store bytes (fill_dirty_i), dirty, and pulses
// refill_valid_o. A refill with a bus error on any beat is
// not installed: the same two cycles write nothing, evict nothing, and the pulse carries
// refill_err_o, so each requester waiting on the MSHR takes an access fault.
// busy_o covers both cycles (every bank is taken). block_o keeps the store port from
// starting while an install is pending or running.
// Clean walk (clean_req_i): sets in turn, one a cycle without dirty ways; each dirty way goes
// through the same two cycles without the line write (pushed, then clean); after the last
// set, once no write-back entry waits for its B, clean_done_o pulses. Refills go first.
// Line operation (cbo_req_i, the store port holds installs off meanwhile): a dirty way with
// cbo_wb_i goes through the clean's two cycles, invalidated too with cbo_inv_i; otherwise
// the way is invalidated (cbo_inv_i) or left alone in one cycle. cbo_done_o ends it.
module wh_dcache_fill
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_dcache_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    // MSHR to install
    input logic fill_valid_i,
    input dc_mshr_id_t fill_mshr_i,
    input dc_line_addr_t fill_line_i,
    input logic fill_err_i,
    input logic fill_dirty_i,  // the line holds store bytes: installed dirty
    output dc_mshr_id_t fill_sel_o,  // MSHR whose line is read
    output logic fill_done_o,  // fill_sel_o installed
    // Store port
    input logic st_arr_busy_i,
    output logic block_o,
    input logic st_dirty_we_i,
    input dc_set_t st_set_i,
    input dc_way_t st_way_i,
    input logic clean_req_i,
    output logic clean_done_o,
    input logic cbo_req_i,
    input dc_line_addr_t cbo_line_i,
    input dc_way_t cbo_way_i,
    input logic cbo_wb_i,  // write a dirty line back
    input logic cbo_inv_i,  // invalidate the line
    output logic cbo_done_o,
    // Line state
    output logic [DcSets-1:0][DcacheWays-1:0] valid_o,
    // Arrays
    output logic busy_o,
    output logic read_o,
    output logic bank_we_o,
    output dc_set_t set_o,
    output dc_way_t way_o,
    input dc_tag_row_t tag_rdata_i,  // store port's copy, read in X
    input logic [DcBanks-1:0][63:0] bank_rdata_i,
    output logic tag_we_o,
    output dc_tag_row_t tag_wdata_o,
    // Write-back buffer
    input logic wbb_free_i,
    input logic wbb_busy_i,  // some entry waits for its B
    output logic wbb_push_o,
    output dc_line_addr_t wbb_push_line_o,
    output dc_line_t wbb_push_data_o,
    // Load ports and reservation
    output logic refill_valid_o,
    output dc_mshr_id_t refill_mshr_o,
    output logic refill_err_o,
    output logic evict_valid_o,
    output dc_line_addr_t evict_line_o
);

  typedef enum logic [1:0] {
    CL_IDLE  = 2'd0,
    CL_WALK  = 2'd1,  // sets in turn; each dirty way is written back through the engine
    CL_DRAIN = 2'd2,  // every write-back entry answered
    CL_DONE  = 2'd3   // clean_done_o to the store port
  } clean_state_e;

  typedef enum logic [1:0] {
    INS_IDLE  = 2'd0,
    INS_READ  = 2'd1,  // victim tag and data read
    INS_WRITE = 2'd2   // line and tag written, victim pushed, refill pulse
  } ins_state_e;

  logic         [DcSets-1:0][DcacheWays-1:0] valid_q;
  logic         [DcSets-1:0][DcacheWays-1:0] dirty_q;
  dc_way_t      [DcSets-1:0]                 repl_q;
  ins_state_e                                ins_state_q;
  ins_state_e                                ins_state_d;
  dc_mshr_id_t                               ins_mshr_q;
  dc_set_t                                   ins_set_q;
  dc_way_t                                   ins_way_q;
  logic                                      ins_victim_valid_q;
  logic                                      ins_victim_dirty_q;
  logic                                      ins_err_q;
  logic                                      ins_clean_q;
  logic                                      ins_inv_q;  // the clean also invalidates (flush)
  dc_set_t                                   cbo_set;
  logic                                      cbo_dirty;
  logic                                      cbo_start;  // write-back of the line, two cycles
  logic                                      cbo_quick;  // invalidate or nothing, one cycle
  logic                                      ins_start;
  dc_set_t                                   fill_set;
  dc_way_t                                   victim_way;
  logic                                      victim_valid;
  logic                                      victim_dirty;
  clean_state_e                              clean_state_q;
  clean_state_e                              clean_state_d;
  dc_set_t                                   clean_set_q;
  logic                                      clean_start;
  logic                                      clean_next_set;
  dc_way_t                                   clean_way;

  assign fill_sel_o = (ins_state_q == INS_IDLE) ? fill_mshr_i : ins_mshr_q;
  assign fill_set   = fill_line_i[DcIndexBits-1:0];
  assign busy_o     = (ins_state_q != INS_IDLE);
  assign read_o     = (ins_state_q == INS_READ);
  assign bank_we_o  = (ins_state_q == INS_WRITE) && !ins_clean_q && !ins_err_q;
  assign set_o      = ins_set_q;
  assign way_o      = ins_way_q;
  assign block_o    = fill_valid_i || busy_o;
  assign valid_o    = valid_q;

  // Victim: the first invalid way of the set, else its round-robin pointer.
  always_comb begin
    victim_way = repl_q[fill_set];
    for (int w = DcacheWays - 1; w >= 0; w--) begin
      if (!valid_q[fill_set][w]) begin
        victim_way = dc_way_t'(w);
      end
    end
  end

  assign victim_valid = valid_q[fill_set][victim_way];
  assign victim_dirty = victim_valid && dirty_q[fill_set][victim_way];
  assign ins_start    = (ins_state_q == INS_IDLE) && fill_valid_i && !st_arr_busy_i &&
                        (!victim_dirty || wbb_free_i || fill_err_i);
  assign fill_done_o = (ins_state_q == INS_WRITE) && !ins_clean_q;

  // Clean walk: one set per cycle, a dirty way in two cycles (read, push to the write-back
  // buffer, clear dirty). Refills go first; the store port is busy with the FENCE.I request,
  // so no line becomes dirty during the walk.
  always_comb begin
    clean_way = '0;
    for (int w = DcacheWays - 1; w >= 0; w--) begin
      if (dirty_q[clean_set_q][w]) begin
        clean_way = dc_way_t'(w);
      end
    end
  end

  logic clean_slot;
  assign clean_slot     = (clean_state_q == CL_WALK) && (ins_state_q == INS_IDLE) &&
                          !fill_valid_i && !st_arr_busy_i;
  assign clean_start = clean_slot && (|dirty_q[clean_set_q]) && wbb_free_i;
  assign clean_next_set = clean_slot && !(|dirty_q[clean_set_q]);
  assign clean_done_o = (clean_state_q == CL_DONE);

  // Line operation: the store port keeps installs and the clean walk off while it asks.
  assign cbo_set = cbo_line_i[DcIndexBits-1:0];
  assign cbo_dirty = valid_q[cbo_set][cbo_way_i] && dirty_q[cbo_set][cbo_way_i];
  assign cbo_start = (ins_state_q == INS_IDLE) && cbo_req_i && cbo_wb_i && cbo_dirty && wbb_free_i;
  assign cbo_quick = (ins_state_q == INS_IDLE) && cbo_req_i && !(cbo_wb_i && cbo_dirty);
  assign cbo_done_o = cbo_quick || ((ins_state_q == INS_WRITE) && ins_clean_q && cbo_req_i);

  always_comb begin
    clean_state_d = clean_state_q;
    unique case (clean_state_q)
      CL_IDLE:  clean_state_d = clean_req_i ? CL_WALK : CL_IDLE;
      CL_WALK: begin
        if (clean_next_set && (clean_set_q == dc_set_t'(DcSets - 1))) begin
          clean_state_d = CL_DRAIN;
        end
      end
      CL_DRAIN: clean_state_d = wbb_busy_i ? CL_DRAIN : CL_DONE;
      CL_DONE:  clean_state_d = CL_IDLE;
      default:  clean_state_d = CL_IDLE;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      clean_state_q <= CL_IDLE;
      clean_set_q   <= '0;
    end else begin
      clean_state_q <= clean_state_d;
      if (clean_state_q == CL_IDLE) begin
        clean_set_q <= '0;
      end else if (clean_next_set) begin
        clean_set_q <= clean_set_q + 1'b1;
      end
    end
  end

  always_comb begin
    ins_state_d = ins_state_q;
    unique case (ins_state_q)
      INS_IDLE:  ins_state_d = (ins_start || clean_start || cbo_start) ? INS_READ : INS_IDLE;
      INS_READ:  ins_state_d = INS_WRITE;
      INS_WRITE: ins_state_d = INS_IDLE;
      default:   ins_state_d = INS_IDLE;
    endcase
  end

  // Tag row with the victim way replaced (the other ways from the victim read)
  always_comb begin
    tag_wdata_o            = tag_rdata_i;
    tag_wdata_o[ins_way_q] = fill_line_i[DcLineBits-1-:DcTagBits];
  end

  assign tag_we_o = (ins_state_q == INS_WRITE) && !ins_clean_q && !ins_err_q;
  // An eviction: a victim replaced, a line flushed, a line invalidated in one cycle
  assign evict_line_o = cbo_quick ? cbo_line_i : {tag_rdata_i[ins_way_q], ins_set_q};
  assign evict_valid_o   = ((ins_state_q == INS_WRITE) && ins_victim_valid_q &&
                            (!ins_clean_q || ins_inv_q) && !ins_err_q) ||
                           (cbo_quick && cbo_inv_i);
  assign wbb_push_o = (ins_state_q == INS_WRITE) && ins_victim_dirty_q && !ins_err_q;
  assign wbb_push_line_o = evict_line_o;
  always_comb begin
    for (int b = 0; b < DcBanks; b++) begin
      wbb_push_data_o[64*b+:64] = bank_rdata_i[b];
    end
  end

  // refill_valid_o: the line is in the array from the next cycle on.
  assign refill_valid_o = fill_done_o;
  assign refill_mshr_o  = fill_sel_o;
  assign refill_err_o   = fill_done_o && ins_err_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ins_state_q <= INS_IDLE;
      ins_clean_q <= 1'b0;
      ins_inv_q   <= 1'b0;
    end else begin
      ins_state_q <= ins_state_d;
      if (ins_start) begin
        ins_clean_q <= 1'b0;
        ins_inv_q   <= 1'b0;
      end else if (clean_start || cbo_start) begin
        ins_clean_q <= 1'b1;
        ins_inv_q   <= cbo_start && cbo_inv_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ins_start) begin
      ins_mshr_q         <= fill_mshr_i;
      ins_set_q          <= fill_set;
      ins_way_q          <= victim_way;
      ins_victim_valid_q <= victim_valid;
      ins_victim_dirty_q <= victim_dirty;
      ins_err_q          <= fill_err_i;
    end else if (clean_start || cbo_start) begin
      ins_set_q          <= cbo_start ? cbo_set : clean_set_q;
      ins_way_q          <= cbo_start ? cbo_way_i : clean_way;
      ins_victim_valid_q <= 1'b1;
      ins_victim_dirty_q <= 1'b1;
      ins_err_q          <= 1'b0;
    end
  end

  // Valid, dirty and replacement state
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      valid_q <= '0;
      dirty_q <= '0;
      repl_q  <= '0;
    end else if ((ins_state_q == INS_WRITE) && ins_clean_q) begin
      dirty_q[ins_set_q][ins_way_q] <= 1'b0;
      if (ins_inv_q) begin
        valid_q[ins_set_q][ins_way_q] <= 1'b0;
      end
    end else if (cbo_quick && cbo_inv_i) begin
      // cbo.inval: the line is dropped, dirty or not
      valid_q[cbo_set][cbo_way_i] <= 1'b0;
      dirty_q[cbo_set][cbo_way_i] <= 1'b0;
    end else if ((ins_state_q == INS_WRITE) && !ins_err_q) begin
      valid_q[ins_set_q][ins_way_q] <= 1'b1;
      dirty_q[ins_set_q][ins_way_q] <= fill_dirty_i;
      repl_q[ins_set_q]             <= repl_q[ins_set_q] + 1'b1;
    end else if (st_dirty_we_i) begin
      dirty_q[st_set_i][st_way_i] <= 1'b1;
    end
  end

endmodule
