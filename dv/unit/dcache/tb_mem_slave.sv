// Bus model for the data-cache bench: serves wh_mem_if from a sparse byte memory.
//
// Reads: AR accepted with random back-pressure; each burst waits a random latency, then its
// beats are returned one per cycle at most, a random ready burst chosen each cycle, so beats
// of different tags interleave and bursts complete out of order. Lines in the error window
// answer every beat with r_err. Writes: AW and W with random back-pressure, bytes written by
// strobe at W time, B after a random delay. With latency_i set the model instead answers
// after that many cycles, without back-pressure, one beat a cycle (for bandwidth
// measurement). hold_r_i / hold_b_i keep R beats / B responses back (they queue up and
// follow one a cycle once released). Protocol checks (fatal): stable AR/AW/W payload
// while valid and not ready; two refills of one line in flight; a refill of a line whose
// write-back has no B yet; a tag reused while in flight.
module tb_mem_slave
  import wh_pkg::*;
(
    input logic clk_i,
    input logic rst_i,
    input int unsigned latency_i,  // 0: random latency and back-pressure; else this latency,
                                   // no back-pressure, a beat every cycle
    input logic hold_r_i,  // send no R beat
    input logic hold_b_i,  // send no B response
    wh_mem_if.biu mem
);

  localparam int unsigned MinLatency = 2;
  localparam int unsigned MaxLatency = 40;


  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
    int unsigned     sent;
    int unsigned     size;
    int unsigned     ready_at;
    logic [3:0]      tag;
  } burst_t;

  burst_t                rd_q         [$];
  int unsigned           cycle;
  int unsigned           pending_b    [$];  // cycle at which each B may be sent
  logic            [3:0] pending_b_tag[$];
  logic                  pending_b_err[$];
  longint unsigned       wr_line_busy [$];  // lines written, B not yet sent (one per pending B)
  longint unsigned       aw_addr_q;
  int unsigned           aw_size_q;
  logic            [3:0] aw_tag_q;
  int unsigned           w_beat_q;
  logic                  aw_active_q;
  int unsigned           rd_count;
  int unsigned           wr_count;
  int unsigned           err_beats;

  function automatic byte unsigned read_byte(longint unsigned a);
    return tb_dcache_ref_pkg::bus_byte(a);
  endfunction

  function automatic logic in_err(longint unsigned a);
    return tb_dcache_ref_pkg::is_err(a);
  endfunction

  // Random ready signals
  logic ar_ready_q;
  logic aw_ready_q;
  logic w_ready_q;
  assign mem.ar_ready = ar_ready_q;
  assign mem.aw_ready = aw_ready_q && !aw_active_q;
  assign mem.w_ready  = w_ready_q && aw_active_q;

  // Stable payload checks
  logic        ar_wait_q;
  logic [39:0] ar_addr_hold;
  logic [ 3:0] ar_tag_hold;
  logic        aw_wait_q;
  logic [39:0] aw_addr_hold;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ar_wait_q <= 1'b0;
      aw_wait_q <= 1'b0;
    end else begin
      if (ar_wait_q && (!mem.ar_valid || (mem.ar_addr != ar_addr_hold) ||
                        (mem.ar_tag != ar_tag_hold))) begin
        $fatal(1, "FAIL dcache: AR payload changed while waiting for ready");
      end
      if (aw_wait_q && (!mem.aw_valid || (mem.aw_addr != aw_addr_hold))) begin
        $fatal(1, "FAIL dcache: AW payload changed while waiting for ready");
      end
      ar_wait_q    <= mem.ar_valid && !mem.ar_ready;
      ar_addr_hold <= mem.ar_addr;
      ar_tag_hold  <= mem.ar_tag;
      aw_wait_q    <= mem.aw_valid && !mem.aw_ready;
      aw_addr_hold <= mem.aw_addr;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      ar_ready_q  <= 1'b0;
      aw_ready_q  <= 1'b0;
      w_ready_q   <= 1'b0;
      aw_active_q <= 1'b0;
      cycle       <= 0;
      rd_q.delete();
      pending_b.delete();
      pending_b_tag.delete();
      pending_b_err.delete();
      wr_line_busy.delete();
      mem.r_valid <= 1'b0;
      mem.b_valid <= 1'b0;
      rd_count    <= 0;
      wr_count    <= 0;
      err_beats   <= 0;
    end else begin
      cycle      <= cycle + 1;
      ar_ready_q <= (latency_i != 0) || ($urandom_range(99) < 70);
      aw_ready_q <= (latency_i != 0) || ($urandom_range(99) < 70);
      w_ready_q  <= (latency_i != 0) || ($urandom_range(99) < 75);

      // AR
      if (mem.ar_valid && mem.ar_ready) begin
        burst_t b;
        b.addr = longint'(mem.ar_addr);
        b.beats = int'(mem.ar_len) + 1;
        b.sent = 0;
        b.size = 1 << mem.ar_size;
        b.ready_at = cycle +
            ((latency_i != 0) ? latency_i : (MinLatency + $urandom_range(MaxLatency - MinLatency)));
        b.tag = mem.ar_tag;
        foreach (rd_q[i]) begin
          if (rd_q[i].tag == mem.ar_tag) begin
            $fatal(1, "FAIL dcache: read tag %0d reused while in flight", mem.ar_tag);
          end
          if (mem.ar_cacheable && ((rd_q[i].addr >> 6) == (b.addr >> 6))) begin
            $fatal(1, "FAIL dcache: second refill of line %h in flight", b.addr);
          end
        end
        foreach (wr_line_busy[i]) begin
          if (mem.ar_cacheable && (wr_line_busy[i] == (b.addr >> 6))) begin
            $fatal(1, "FAIL dcache: refill of line %h before its write-back completed", b.addr);
          end
        end
        if (mem.ar_cacheable && ((mem.ar_len != 8'd3) || (mem.ar_size != 3'd4) ||
                                 (mem.ar_addr[5:0] != 6'd0))) begin
          $fatal(1, "FAIL dcache: refill AR not a 64-byte line burst");
        end
        // Store-port requests carry a random privilege (AxPROT[0], checked for device reads
        // by the bench), so a refill or a device read may be unprivileged. No data access is
        // an instruction fetch; AxCACHE follows the memory type
        if (mem.ar_instr || (mem.ar_cacheable != (longint'(mem.ar_addr) >= 64'h8000_0000))) begin
          $fatal(1, "FAIL dcache: AR %h priv %0b instr %0b cacheable %0b", mem.ar_addr,
                 mem.ar_priv, mem.ar_instr, mem.ar_cacheable);
        end
        if ($test$plusargs("trace"))
          $display("[%0d] AR %h tag %0d len %0d", cycle, b.addr, b.tag, mem.ar_len);
        rd_q.push_back(b);
        rd_count <= rd_count + 1;
      end

      // R: one beat of a random ready burst
      mem.r_valid <= 1'b0;
      begin
        int ready_cnt;
        ready_cnt = 0;
        foreach (rd_q[i]) begin
          if (rd_q[i].ready_at <= cycle) begin
            ready_cnt++;
          end
        end
        if ((ready_cnt > 0) && !hold_r_i && ((latency_i != 0) || ($urandom_range(99) < 80))) begin
          int k;
          int ready_idx[$];
          longint unsigned a;
          logic [127:0] d;
          ready_idx.delete();
          foreach (rd_q[i]) begin
            if (rd_q[i].ready_at <= cycle) begin
              ready_idx.push_back(i);
            end
          end
          k = ready_idx[$urandom_range(ready_idx.size()-1)];
          a = rd_q[k].addr + longint'(rd_q[k].sent * 16);
          d = '0;
          for (int j = 0; j < 16; j++) begin
            d[8*j+:8] = read_byte(((a >> 4) << 4) + longint'(j));
          end
          mem.r_valid <= 1'b1;
          mem.r_data  <= d;
          mem.r_tag   <= rd_q[k].tag;
          mem.r_err   <= in_err(a);
          if (in_err(a)) begin
            err_beats <= err_beats + 1;
          end
          mem.r_last <= (rd_q[k].sent + 1 == rd_q[k].beats);
          if ($test$plusargs("trace"))
            $display("[%0d] R tag %0d beat %0d", cycle, rd_q[k].tag, rd_q[k].sent);
          rd_q[k].sent = rd_q[k].sent + 1;
          if (rd_q[k].sent == rd_q[k].beats) begin
            rd_q.delete(k);
          end
        end
      end

      // AW and W
      if (mem.aw_valid && mem.aw_ready) begin
        // A write-back is privileged; a device write has its request's privilege (the bench)
        if ((!mem.aw_priv && mem.aw_cacheable) ||
            (mem.aw_cacheable != (longint'(mem.aw_addr) >= 64'h8000_0000))) begin
          $fatal(1, "FAIL dcache: AW %h priv %0b cacheable %0b", mem.aw_addr, mem.aw_priv,
                 mem.aw_cacheable);
        end
        aw_active_q <= 1'b1;
        aw_addr_q   <= longint'(mem.aw_addr);
        aw_size_q   <= 1 << mem.aw_size;
        aw_tag_q    <= mem.aw_tag;
        w_beat_q    <= 0;
        wr_line_busy.push_back(longint'(mem.aw_addr) >> 6);
        foreach (pending_b_tag[i]) begin
          if (pending_b_tag[i] == mem.aw_tag) begin
            $fatal(1, "FAIL dcache: write tag %0d reused while in flight", mem.aw_tag);
          end
        end
      end
      if (mem.w_valid && mem.w_ready) begin
        longint unsigned base;
        base = ((aw_addr_q >> 4) << 4) + longint'(w_beat_q * 16);
        for (int j = 0; j < 16; j++) begin
          if (mem.w_strb[j] && !tb_dcache_ref_pkg::is_err(base)) begin
            tb_dcache_ref_pkg::bus_mem[base+longint'(j)] = mem.w_data[8*j+:8];
          end
        end
        w_beat_q <= w_beat_q + 1;
        if (mem.w_last) begin
          aw_active_q <= 1'b0;
          pending_b.push_back(cycle + 1 + $urandom_range(20));
          pending_b_tag.push_back(aw_tag_q);
          pending_b_err.push_back(in_err(aw_addr_q) || tb_dcache_ref_pkg::is_wb_err(aw_addr_q));
          if (!in_err(aw_addr_q) && tb_dcache_ref_pkg::is_wb_err(aw_addr_q)) begin
            tb_dcache_ref_pkg::n_wb_err_b++;
          end
          wr_count <= wr_count + 1;
        end
      end

      // B: the oldest pending one once its delay has passed
      mem.b_valid <= 1'b0;
      if ((pending_b.size() > 0) && (pending_b[0] <= cycle) && !hold_b_i) begin
        mem.b_valid <= 1'b1;
        mem.b_tag   <= pending_b_tag[0];
        mem.b_err   <= pending_b_err[0];
        void'(pending_b_err.pop_front());
        void'(pending_b.pop_front());
        void'(pending_b_tag.pop_front());
        void'(wr_line_busy.pop_front());
      end
    end
  end

endmodule
