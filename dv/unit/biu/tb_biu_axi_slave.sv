// AXI4 slave model of the BIU bench (system clock). Random ready on AR, AW and W; each read
// waits a random latency (or a fixed one in stream mode, counted from the AR handshake to the
// first beat), then its beats are sent interleaved with other ready reads in random order, so
// IDs complete out of order; B responses are reordered the same way. Responses follow the
// error-injection rule; a write with an error response leaves memory unchanged. Checks the
// master side: attributes of every request, IDs unique while in flight, W beats per AW.
// With +bad_last, half of the read bursts to lines that answer SLVERR on every beat leave
// RLAST low on their last beat: the BIU must end the burst by its length, with the error, and
// report a protocol error. With +late_last, +early_last and +dup_b (tb_biu_pkg) the stale
// responses of a faulty burst or write wait until the master has issued their ID again: they
// are sent while an AR (AW) with that ID waits on AXI, which is not accepted until they have
// been sent (or, when no such request comes, after StaleWaitCycles). proto_sent counts the
// protocol errors the BIU must report (one per RLAST fault, one per stale response);
// stale_in_window counts the bursts and writes whose stale responses began while a request
// of their ID was waiting.
// send_strays(n) makes the idle slave send n R beats and n B responses whose IDs are not in
// flight (protocol errors the BIU must drop and report); the bench calls it when the BIU
// is idle, so no ID can be allocated meanwhile. The IDs sent are kept, by direction and in
// order, for the bench to check the reports (stray_r_ids, stray_b_ids).
module tb_biu_axi_slave (
    input  logic           clk_i,
    input  logic           rst_i,
    input  bit             stream_i,      // no backpressure, fixed latency
    input  longint         latency_ps_i,  // stream mode latency
    // AXI4 slave port
    input  logic           aw_valid_i,
    output logic           aw_ready_o,
    input  logic   [  2:0] aw_id_i,
    input  logic   [ 39:0] aw_addr_i,
    input  logic   [  7:0] aw_len_i,
    input  logic   [  2:0] aw_size_i,
    input  logic   [  1:0] aw_burst_i,
    input  logic           aw_lock_i,
    input  logic   [  3:0] aw_cache_i,
    input  logic   [  2:0] aw_prot_i,
    input  logic           w_valid_i,
    output logic           w_ready_o,
    input  logic   [127:0] w_data_i,
    input  logic   [ 15:0] w_strb_i,
    input  logic           w_last_i,
    output logic           b_valid_o,
    input  logic           b_ready_i,
    output logic   [  2:0] b_id_o,
    output logic   [  1:0] b_resp_o,
    input  logic           ar_valid_i,
    output logic           ar_ready_o,
    input  logic   [  2:0] ar_id_i,
    input  logic   [ 39:0] ar_addr_i,
    input  logic   [  7:0] ar_len_i,
    input  logic   [  2:0] ar_size_i,
    input  logic   [  1:0] ar_burst_i,
    input  logic           ar_lock_i,
    input  logic   [  3:0] ar_cache_i,
    input  logic   [  2:0] ar_prot_i,
    output logic           r_valid_o,
    input  logic           r_ready_i,
    output logic   [  2:0] r_id_o,
    output logic   [127:0] r_data_o,
    output logic   [  1:0] r_resp_o,
    output logic           r_last_o
);

  import tb_biu_pkg::*;

  typedef struct {
    logic [2:0]  id;
    addr_t       addr;
    int unsigned len;
    int unsigned beat;
    longint      ready_ps;
    logic [1:0]  resp;         // writes: the B response
    int unsigned beats;        // reads: beats sent (len + 1, one more with +late_last)
    int          rlast_beat;   // reads: the beat sent with RLAST, -1 for none
    int unsigned stale_beat;   // reads: the first stale beat (beats when there is none)
    longint      stale_since;  // the cycle the first stale response became due
  } burst_t;

  localparam longint StaleWaitCycles = 200;

  logic        [  7:0] mem                                                          [addr_t];
  burst_t              reads                                                        [     $];
  burst_t              aws                                                          [     $];
  burst_t              bs                                                           [     $];
  logic        [127:0] w_data_q                                                     [     $];
  logic        [ 15:0] w_strb_q                                                     [     $];
  bit                  w_last_q                                                     [     $];
  bit                  rd_id_busy                                                   [     8];
  bit                  wr_id_busy                                                   [     8];
  int                  r_sel;  // index in reads of the beat on R, -1 when R is idle
  int                  b_sel;
  int unsigned         stray_r;  // stray responses still to send
  int unsigned         stray_b;
  bit                  stray_on_r;  // the beat on R is a stray
  bit                  stray_on_b;
  bit                  bad_last;
  int unsigned         proto_sent;
  int unsigned         stale_in_window;
  burst_t              dups                                                         [     $];
  int                  dup_sel;  // index in dups of the second B on B, -1 when none
  longint              cycle;

  bit          [  2:0] stray_r_ids                                                  [     $];
  bit          [  2:0] stray_b_ids                                                  [     $];

  function automatic logic [7:0] mem_read(addr_t addr);
    return mem.exists(addr) ? mem[addr] : init_byte(addr);
  endfunction

  function automatic longint latency();
    return stream_i ? latency_ps_i : longint'($urandom_range(60)) * 1000;
  endfunction

  // The attributes the client asked for, and the fixed ones.
  function automatic void check_attr(string ch, addr_t addr, logic [1:0] burst, logic lock,
                                     logic [3:0] cache, logic [2:0] prot, logic [7:0] len,
                                     logic [2:0] size);
    logic [2:0] attr;
    attr = (ch == "AR") ? line_attr_rd[line_of(addr)] : line_attr_wr[line_of(addr)];
    if (burst != 2'b01) fail($sformatf("%s %h: burst %b", ch, addr, burst));
    if (lock != 1'b0) fail($sformatf("%s %h: lock set", ch, addr));
    if (cache != (attr[2] ? 4'b1111 : 4'b0000)) fail($sformatf("%s %h: cache %b", ch, addr, cache));
    if (prot != {attr[1], 1'b0, attr[0]})
      fail($sformatf("%s %h: prot %b, expected %b", ch, addr, prot, {attr[1], 1'b0, attr[0]}));
    if (attr[2] && (len != 8'd3 || size != 3'd4 || addr[5:0] != 0)) begin
      fail($sformatf("%s %h: line burst len %0d size %0d", ch, addr, len, size));
    end
  endfunction

  initial begin
    aw_ready_o = 1'b0;
    w_ready_o = 1'b0;
    ar_ready_o = 1'b0;
    b_valid_o = 1'b0;
    r_valid_o = 1'b0;
    b_id_o = '0;
    b_resp_o = '0;
    r_id_o = '0;
    r_data_o = '0;
    r_resp_o = '0;
    r_last_o = 1'b0;
    r_sel = -1;
    b_sel = -1;
    stray_r = 0;
    stray_b = 0;
    stray_on_r = 1'b0;
    stray_on_b = 1'b0;
    proto_sent = 0;
    bad_last = $test$plusargs("bad_last");
    stale_in_window = 0;
    dup_sel = -1;
    cycle = 0;
    foreach (rd_id_busy[i]) rd_id_busy[i] = 1'b0;
    foreach (wr_id_busy[i]) wr_id_busy[i] = 1'b0;
  end

  // Requests and write data. A reset drops every transaction in flight; writes whose beats
  // all arrived stay in memory.
  always @(posedge clk_i) begin
    if (rst_i) begin
      reads.delete();
      aws.delete();
      bs.delete();
      w_data_q.delete();
      w_strb_q.delete();
      w_last_q.delete();
      foreach (rd_id_busy[i]) rd_id_busy[i] = 1'b0;
      foreach (wr_id_busy[i]) wr_id_busy[i] = 1'b0;
      ar_ready_o <= 1'b0;
      aw_ready_o <= 1'b0;
      w_ready_o  <= 1'b0;
    end else begin
      if (ar_valid_i && ar_ready_o) begin
        burst_t r;
        check_attr("AR", ar_addr_i, ar_burst_i, ar_lock_i, ar_cache_i, ar_prot_i, ar_len_i,
                   ar_size_i);
        if (rd_id_busy[ar_id_i]) fail($sformatf("AR ID %0d reused while in flight", ar_id_i));
        rd_id_busy[ar_id_i] = 1'b1;
        r.id = ar_id_i;
        r.addr = ar_addr_i;
        r.len = ar_len_i;
        r.beat = 0;
        r.ready_ps = $time / 1ps + latency();
        r.resp = '0;
        r.beats = r.len + 1;
        r.rlast_beat = r.len;
        r.stale_beat = r.beats;
        r.stale_since = 0;
        if (bad_last_burst(ar_addr_i, r.len)) begin
          r.rlast_beat = -1;
        end else if (late_last && rlast_fault(ar_addr_i, r.len)) begin
          r.beats = r.len + 2;
          r.rlast_beat = r.len + 1;
          r.stale_beat = r.len + 1;
        end else if (early_last && rlast_fault(ar_addr_i, r.len)) begin
          r.rlast_beat = 0;
          r.stale_beat = 1;
        end
        // An RLAST fault is one protocol error, and so is each stale beat.
        if (r.rlast_beat != r.len) proto_sent += 1 + r.beats - r.stale_beat;
        reads.push_back(r);
      end
      if (aw_valid_i && aw_ready_o) begin
        burst_t a;
        check_attr("AW", aw_addr_i, aw_burst_i, aw_lock_i, aw_cache_i, aw_prot_i, aw_len_i,
                   aw_size_i);
        if (wr_id_busy[aw_id_i]) fail($sformatf("AW ID %0d reused while in flight", aw_id_i));
        wr_id_busy[aw_id_i] = 1'b1;
        a.id = aw_id_i;
        a.addr = aw_addr_i;
        a.len = aw_len_i;
        a.beat = 0;
        a.ready_ps = 0;
        a.resp = inject_resp(aw_addr_i, 0, aw_len_i, 1'b1);
        aws.push_back(a);
      end
      if (w_valid_i && w_ready_o) begin
        w_data_q.push_back(w_data_i);
        w_strb_q.push_back(w_strb_i);
        w_last_q.push_back(w_last_i);
      end
      // A write completes when its AW and all its beats are here (W follows AW order).
      while (aws.size() > 0 && w_data_q.size() > aws[0].len) begin
        burst_t a;
        a = aws.pop_front();
        for (int unsigned b = 0; b <= a.len; b++) begin
          logic [127:0] d;
          logic [ 15:0] s;
          bit           l;
          d = w_data_q.pop_front();
          s = w_strb_q.pop_front();
          l = w_last_q.pop_front();
          if (l != (b == a.len))
            fail($sformatf("W last %0b on beat %0d of %0d for %h", l, b, a.len + 1, a.addr));
          if (a.resp == RespOkay) begin
            for (int unsigned i = 0; i < 16; i++) begin
              if (s[i]) mem[{a.addr[39:4], 4'b0}+addr_t'(16*b+i)] = d[8*i+:8];
            end
          end
        end
        a.ready_ps = $time / 1ps + latency();
        bs.push_back(a);
      end
      cycle++;
      ar_ready_o <= (late_last || early_last) ? ar_take_next() : random_ready(60);
      aw_ready_o <= dup_b ? aw_take_next() : random_ready(60);
      w_ready_o  <= stream_i || ($urandom_range(99) < 70);
    end
  end

  // Read data: a beat stays on R until accepted; the next beat is drawn from every read whose
  // latency has passed.
  always @(posedge clk_i) begin
    if (rst_i) begin
      r_sel = -1;
      r_valid_o <= 1'b0;
    end else begin
      if (r_valid_o && r_ready_i && stray_on_r) begin
        stray_r_ids.push_back(r_id_o);
        stray_r--;
        stray_on_r = 1'b0;
      end else if (r_valid_o && r_ready_i) begin
        reads[r_sel].beat++;
        if (reads[r_sel].beat == reads[r_sel].stale_beat) reads[r_sel].stale_since = cycle;
        if (reads[r_sel].beat == reads[r_sel].beats) begin
          rd_id_busy[reads[r_sel].id] = 1'b0;
          reads.delete(r_sel);
        end
        r_sel = -1;
      end
      if (r_sel < 0) begin
        int eligible[$];
        eligible.delete();
        foreach (reads[i]) begin
          if (reads[i].ready_ps <= $time / 1ps && beat_due(reads[i])) eligible.push_back(i);
        end
        if (eligible.size() > 0 && (stream_i || $urandom_range(99) < 80)) begin
          // Stream mode keeps beats of one burst together, oldest first.
          r_sel = stream_i ? eligible[0] : eligible[$urandom_range(eligible.size()-1)];
          if (reads[r_sel].beat == reads[r_sel].stale_beat && ar_valid_i &&
              ar_id_i == reads[r_sel].id)
            stale_in_window++;
        end
      end
      if (stray_on_r) begin
        // the stray beat waits for its handshake
      end else if ((r_sel < 0) && (stray_r > 0) && (stray_r >= stray_b) && !stray_on_b &&
                   (reads.size() == 0) && ($urandom_range(
              9
          ) == 0)) begin
        stray_on_r = 1'b1;
        r_valid_o <= 1'b1;
        r_id_o    <= 3'($urandom_range(7));
        r_last_o  <= 1'($urandom_range(1));
        r_resp_o  <= 2'b00;
        r_data_o  <= '0;
      end else if (r_sel >= 0) begin
        burst_t r;
        addr_t  base;
        r = reads[r_sel];
        base = {r.addr[39:4], 4'b0} + addr_t'(16 * r.beat);
        r_valid_o <= 1'b1;
        r_id_o <= r.id;
        r_last_o <= (r.beat == r.rlast_beat);
        r_resp_o <= inject_resp(r.addr, r.beat, r.len, 1'b0);
        for (int unsigned i = 0; i < 16; i++) r_data_o[8*i+:8] <= mem_read(base + addr_t'(i));
      end else begin
        r_valid_o <= 1'b0;
      end
    end
  end

  // Write responses, reordered
  always @(posedge clk_i) begin
    if (rst_i) begin
      b_sel   = -1;
      dup_sel = -1;
      dups.delete();
      b_valid_o <= 1'b0;
    end else begin
      if (b_valid_o && b_ready_i && stray_on_b) begin
        stray_b_ids.push_back(b_id_o);
        stray_b--;
        stray_on_b = 1'b0;
      end else if (b_valid_o && b_ready_i && dup_sel >= 0) begin
        wr_id_busy[dups[dup_sel].id] = 1'b0;
        dups.delete(dup_sel);
        dup_sel = -1;
      end else if (b_valid_o && b_ready_i) begin
        // With +dup_b a write to a fault line keeps its ID until its second B is sent.
        if (dup_b && fault_line(bs[b_sel].addr)) begin
          burst_t d;
          d = bs[b_sel];
          d.stale_since = cycle;
          dups.push_back(d);
          proto_sent++;
        end else begin
          wr_id_busy[bs[b_sel].id] = 1'b0;
        end
        bs.delete(b_sel);
        b_sel = -1;
      end
      if (b_sel < 0 && dup_sel < 0) begin
        foreach (dups[i]) begin
          if (dup_sel < 0 && stale_due(dups[i], 1'b1)) begin
            dup_sel = i;
            if (aw_valid_i && aw_id_i == dups[i].id) stale_in_window++;
          end
        end
      end
      if (b_sel < 0 && dup_sel < 0) begin
        int eligible[$];
        eligible.delete();
        foreach (bs[i]) begin
          if (bs[i].ready_ps <= $time / 1ps) eligible.push_back(i);
        end
        if (eligible.size() > 0 && (stream_i || $urandom_range(99) < 80)) begin
          b_sel = eligible[$urandom_range(eligible.size()-1)];
        end
      end
      if (stray_on_b) begin
        // the stray response waits for its handshake
      end else if (dup_sel >= 0) begin
        b_valid_o <= 1'b1;
        b_id_o    <= dups[dup_sel].id;
        b_resp_o  <= dups[dup_sel].resp;
      end else if ((b_sel < 0) && (stray_b > stray_r) && !stray_on_r && (bs.size() == 0) &&
                   ($urandom_range(
              9
          ) == 0)) begin
        stray_on_b = 1'b1;
        b_valid_o <= 1'b1;
        b_id_o    <= 3'($urandom_range(7));
        b_resp_o  <= 2'b00;
      end else if (b_sel >= 0) begin
        b_valid_o <= 1'b1;
        b_id_o <= bs[b_sel].id;
        b_resp_o <= bs[b_sel].resp;
      end else begin
        b_valid_o <= 1'b0;
      end
    end
  end

  // +bad_last: half of the line reads of the lines that answer SLVERR lack RLAST.
  function automatic bit bad_last_burst(addr_t addr, int unsigned len);
    if (!bad_last || (len == 0) || (inject_resp(addr, len, len, 1'b0) != RespSlvErr)) return 0;
    return $urandom_range(1) == 0;
  endfunction

  function automatic bit random_ready(int unsigned percent);
    return stream_i || ($urandom_range(99) < percent);
  endfunction

  // Whether the next beat of a read may be sent: a stale one only when due.
  function automatic bit beat_due(burst_t r);
    return (r.beat < r.stale_beat) || stale_due(r, 1'b0);
  endfunction

  // No response is still to come: every read and write done, every stale response sent.
  function automatic bit quiet();
    return (reads.size() == 0) && (bs.size() == 0) && (dups.size() == 0);
  endfunction

  // Whether the stale responses of b may be sent: a request with its ID waits on AXI, or none
  // came for StaleWaitCycles.
  function automatic bit stale_due(burst_t b, bit is_write);
    bit waiting;
    waiting = is_write ? (aw_valid_i && (aw_id_i == b.id)) : (ar_valid_i && (ar_id_i == b.id));
    return waiting || (cycle - b.stale_since >= StaleWaitCycles);
  endfunction

  // Ready for the next cycle when stale responses are held back: only for a request seen
  // waiting (not taken at this edge) whose ID has no stale response still to come.
  function automatic bit ar_take_next();
    if (!ar_valid_i || ar_ready_o) return 1'b0;
    foreach (reads[i]) begin
      if (reads[i].id == ar_id_i && reads[i].stale_beat < reads[i].beats) return 1'b0;
    end
    return $urandom_range(99) < 60;
  endfunction

  function automatic bit aw_take_next();
    if (!aw_valid_i || aw_ready_o) return 1'b0;
    foreach (dups[i]) begin
      if (dups[i].id == aw_id_i) return 1'b0;
    end
    return $urandom_range(99) < 60;
  endfunction

  task automatic send_strays(int unsigned n);
    stray_r = n;
    stray_b = n;
  endtask

  // After a reset under traffic the memory is what the slave holds: writes cut off by the
  // reset may or may not have completed.
  function automatic void resync_reference();
    ref_mem.delete();
    foreach (mem[a]) ref_mem[a] = mem[a];
  endfunction

  // Final check: every byte the slave holds equals the reference memory.
  function automatic void compare_memory();
    foreach (mem[a]) begin
      if (mem[a] !== ref_read(a)) begin
        fail($sformatf("memory %h holds %h, reference %h", a, mem[a], ref_read(a)));
      end
    end
  endfunction

endmodule
