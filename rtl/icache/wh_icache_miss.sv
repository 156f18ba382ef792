// Instruction cache refill engine: one demand line read and one next-line prefetch over
// wh_mem_if, and the one-line prefetch buffer.
// Demand: a start pulse names a line; AR is sent (one of two demand tags), every R beat is
// passed to the cache for its array write as it arrives (beat order 0..3, INCR), and the last
// beat raises dm_done_o with the error of the whole line. A start while a demand read is
// outstanding (allowed once its AR is accepted, dm_take_ok_o) takes over: the old read's
// remaining beats are drained and dropped, and the new read uses the other demand tag.
// Each read (demand, drained, prefetch) ends at its fourth beat or at an earlier beat with
// r_last (the BIU ends a burst whose RLAST comes early); a read that ends short is an error.
// Prefetch: started with the demand for the next line when that line is in the same 4 KiB
// page and the buffer neither holds nor is reading it; its beats fill the buffer, valid after
// the last beat without error; it is not replaced while pf_hold_i says the cache still has to
// copy it into the array. Beats of the reads may interleave and are routed by r_tag.
// pf_clear_i (fence.i) empties the buffer and makes a prefetch in flight finish invalid.
// AxPROT[0] is the fetch privilege (priv_i: M or S) when the read starts.
module wh_icache_miss
  import wh_pkg::*;
  import wh_cfg_pkg::*;
#(
    localparam int unsigned LineAddrWidth = PAddrWidth - $clog2(LineBytes),
    localparam int unsigned Beats         = LineBytes / 16,
    localparam int unsigned BeatWidth     = $clog2(Beats)
) (
    input logic clk_i,
    input logic rst_i,
    // Bus interface unit
    wh_mem_if.client mem_o,
    // Demand refill
    input logic dm_start_i,  // start a read of dm_line_i
    input logic [LineAddrWidth-1:0] dm_line_i,
    input logic priv_i,  // the fetch is in M or S mode
    output logic dm_busy_o,  // read outstanding
    output logic dm_beat_o,  // a demand beat arrives
    output logic [BeatWidth-1:0] dm_beat_idx_o,
    output logic [127:0] dm_beat_data_o,
    output logic dm_done_o,  // last beat arrives this cycle
    output logic dm_err_o,  // with dm_done_o: a beat failed or the read ended short
    output logic dm_take_ok_o,  // a start now takes over the outstanding read
    // Prefetch buffer
    input logic pf_clear_i,
    input logic pf_hold_i,  // buffer not yet written to array
    output logic pf_start_o,  // a prefetch read starts
    output logic pf_busy_o,  // prefetch read outstanding
    output logic pf_valid_o,  // buffer holds pf_line_o
    output logic [LineAddrWidth-1:0] pf_line_o,
    output logic [Beats-1:0][127:0] pf_data_o
);

  localparam logic [3:0] DemandTag = 4'd0;  // and DemandTag | DemandAltBit
  localparam logic [3:0] PrefetchTag = 4'd1;
  localparam logic [3:0] DemandAltBit = 4'd2;
  // Line-address bits that select the line inside a 4 KiB page.
  localparam int unsigned PageLineBits = 12 - $clog2(LineBytes);

  // Demand state
  logic                            dm_busy_q;
  logic                            dm_ar_q;  // AR not yet accepted
  logic [LineAddrWidth-1:0]        dm_line_q;
  logic                            dm_priv_q;
  logic                            pf_priv_q;
  logic [    BeatWidth-1:0]        dm_cnt_q;
  logic                            dm_err_q;
  logic [              3:0]        dm_tag_q;
  // Drain of a read taken over
  logic                            dr_busy_q;
  logic [              3:0]        dr_tag_q;
  logic [    BeatWidth-1:0]        dr_cnt_q;
  logic                            dr_r;
  // Prefetch state
  logic                            pf_busy_q;
  logic                            pf_ar_q;
  logic                            pf_valid_q;
  logic                            pf_stale_q;  // cleared by fence.i while in flight
  logic [LineAddrWidth-1:0]        pf_line_q;
  logic [    BeatWidth-1:0]        pf_cnt_q;
  logic                            pf_err_q;
  logic [        Beats-1:0][127:0] pf_data_q;

  logic [LineAddrWidth-1:0]        next_line;
  logic                            pf_start;
  logic                            next_held;  // the buffer already holds the next line
  logic                            ar_pf;  // the prefetch read is on AR this cycle
  logic                            ar_pf_held_q;  // it was presented and not accepted
  logic                            dm_ar_fire;
  logic                            pf_ar_fire;
  logic                            dm_r;
  logic                            pf_r;
  logic                            pf_last;
  logic                            dm_full;  // the beat count is at the line's last beat
  logic                            dr_full;
  logic                            pf_full;

  assign next_line = dm_line_i + 1'b1;
  // The next line is prefetched only inside the demand line's page, so it has the same
  // physical memory attributes; a line already held or being read is not read again.
  assign next_held = pf_valid_q && (pf_line_q == next_line);
  assign pf_start = dm_start_i && !pf_busy_q && !pf_hold_i &&
                    (next_line[PageLineBits-1:0] != '0) && !next_held;
  assign pf_start_o = pf_start;

  // AR channel: the demand read goes first, except that a prefetch read already presented
  // stays until accepted (AR must not change while valid and not ready).
  assign ar_pf = pf_ar_q && (!dm_ar_q || ar_pf_held_q);
  assign mem_o.ar_valid = dm_ar_q || pf_ar_q;
  assign mem_o.ar_addr = {(ar_pf ? pf_line_q : dm_line_q), {$clog2(LineBytes) {1'b0}}};
  assign mem_o.ar_len = 8'(Beats - 1);
  assign mem_o.ar_size = 3'd4;
  assign mem_o.ar_cacheable = 1'b1;
  assign mem_o.ar_instr = 1'b1;
  assign mem_o.ar_priv = ar_pf ? pf_priv_q : dm_priv_q;
  assign mem_o.ar_tag = ar_pf ? PrefetchTag : dm_tag_q;
  assign dm_ar_fire = !ar_pf && dm_ar_q && mem_o.ar_ready;
  assign pf_ar_fire = ar_pf && mem_o.ar_ready;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ar_pf_held_q <= 1'b0;
    end else begin
      ar_pf_held_q <= ar_pf && !mem_o.ar_ready;
    end
  end

  // Write channel unused.
  assign mem_o.aw_valid = 1'b0;
  assign mem_o.aw_addr = '0;
  assign mem_o.aw_len = '0;
  assign mem_o.aw_size = '0;
  assign mem_o.aw_cacheable = 1'b0;
  assign mem_o.aw_priv = 1'b0;
  assign mem_o.aw_tag = '0;
  assign mem_o.w_valid = 1'b0;
  assign mem_o.w_data = '0;
  assign mem_o.w_strb = '0;
  assign mem_o.w_last = 1'b0;

  // R channel routing by tag. Only a read that is outstanding takes beats.
  assign dm_r = mem_o.r_valid && (mem_o.r_tag == dm_tag_q) && dm_busy_q && !dm_ar_q;
  assign dr_r = mem_o.r_valid && (mem_o.r_tag == dr_tag_q) && dr_busy_q;
  assign dm_take_ok_o = dm_busy_q && !dm_ar_q && !dr_busy_q;
  assign pf_r = mem_o.r_valid && (mem_o.r_tag == PrefetchTag) && pf_busy_q && !pf_ar_q;
  assign dm_full = (dm_cnt_q == BeatWidth'(Beats - 1));
  assign dr_full = (dr_cnt_q == BeatWidth'(Beats - 1));
  assign pf_full = (pf_cnt_q == BeatWidth'(Beats - 1));
  assign pf_last = pf_r && (pf_full || mem_o.r_last);

  assign dm_busy_o = dm_busy_q;
  assign dm_beat_o = dm_r;
  assign dm_beat_idx_o = dm_cnt_q;
  assign dm_beat_data_o = mem_o.r_data;
  assign dm_done_o = dm_r && (dm_full || mem_o.r_last);
  assign dm_err_o = dm_err_q || mem_o.r_err || !dm_full;
  assign pf_busy_o = pf_busy_q;
  assign pf_valid_o = pf_valid_q;
  assign pf_line_o = pf_line_q;
  assign pf_data_o = pf_data_q;

  // Demand control. A start over an outstanding read moves it to the drain (its beats so far
  // counted, the one of this cycle included) and switches the demand tag.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      dm_busy_q <= 1'b0;
      dm_ar_q   <= 1'b0;
      dm_cnt_q  <= '0;
      dm_err_q  <= 1'b0;
      dm_tag_q  <= DemandTag;
    end else if (dm_start_i) begin
      dm_busy_q <= 1'b1;
      dm_ar_q   <= 1'b1;
      dm_cnt_q  <= '0;
      dm_err_q  <= 1'b0;
      if (dm_busy_q && !dm_done_o) begin
        dm_tag_q <= dm_tag_q ^ DemandAltBit;
      end
    end else begin
      if (dm_ar_fire) begin
        dm_ar_q <= 1'b0;
      end
      if (dm_r) begin
        dm_cnt_q <= dm_cnt_q + 1'b1;
        dm_err_q <= dm_err_q || mem_o.r_err;
      end
      if (dm_done_o) begin
        dm_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dm_start_i) begin
      dm_line_q <= dm_line_i;
      dm_priv_q <= priv_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      dr_busy_q <= 1'b0;
      dr_cnt_q  <= '0;
      dr_tag_q  <= DemandTag;
    end else if (dm_start_i && dm_busy_q && !dm_done_o) begin
      dr_busy_q <= 1'b1;
      dr_cnt_q  <= dm_cnt_q + BeatWidth'(dm_r);
      dr_tag_q  <= dm_tag_q;
    end else if (dr_r) begin
      dr_cnt_q <= dr_cnt_q + 1'b1;
      if (dr_full || mem_o.r_last) begin
        dr_busy_q <= 1'b0;
      end
    end
  end

  // Prefetch control
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      pf_busy_q  <= 1'b0;
      pf_ar_q    <= 1'b0;
      pf_valid_q <= 1'b0;
      pf_stale_q <= 1'b0;
      pf_cnt_q   <= '0;
      pf_err_q   <= 1'b0;
    end else if (pf_start) begin
      pf_busy_q  <= 1'b1;
      pf_ar_q    <= 1'b1;
      pf_valid_q <= 1'b0;
      pf_stale_q <= 1'b0;
      pf_cnt_q   <= '0;
      pf_err_q   <= 1'b0;
    end else begin
      if (pf_ar_fire) begin
        pf_ar_q <= 1'b0;
      end
      if (pf_r) begin
        pf_cnt_q <= pf_cnt_q + 1'b1;
        pf_err_q <= pf_err_q || mem_o.r_err;
      end
      if (pf_last) begin
        pf_busy_q  <= 1'b0;
        pf_valid_q <= !(pf_err_q || mem_o.r_err || !pf_full || pf_stale_q || pf_clear_i);
      end else if (pf_clear_i) begin
        pf_valid_q <= 1'b0;
      end
      if (pf_clear_i && pf_busy_q) begin
        pf_stale_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pf_start) begin
      pf_line_q <= next_line;
      pf_priv_q <= priv_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pf_r) begin
      pf_data_q[pf_cnt_q] <= mem_o.r_data;
    end
  end

  // Unused inputs of the client modport.
  logic unused_mem;
  assign unused_mem = ^{mem_o.aw_ready, mem_o.w_ready, mem_o.b_valid, mem_o.b_err, mem_o.b_tag};

endmodule
