// Client model of the BIU bench on one wh_mem_if port (core clock). Issues random line reads,
// line writes with random strobes and single device reads and writes, holds each AR and AW
// until accepted, offers the W beats of its writes in AW order with random gaps, and checks
// every R beat (data of every enabled byte lane, error flag, tag, count) and every B (error
// flag, tag) against the reference memory and the error-injection rule. A completed OKAY
// write updates the reference memory.
module tb_biu_client #(
    parameter int unsigned ClientId = 0,
    parameter bit          Instr    = 1'b0
) (
    input logic clk_i,
    input logic rst_i,
    input int unsigned num_txn_i,  // transactions to issue
    input bit stream_i,  // line reads only, issued as fast as tags and IDs allow
    output logic done_o,
    output longint first_beat_ps_o,
    output longint last_beat_ps_o,
    output longint stream_bytes_o,
    wh_mem_if.client mem
);

  import tb_biu_pkg::*;

  localparam int unsigned NumTags = 16;

  typedef struct {
    bit           is_write;
    addr_t        addr;
    int unsigned  len;
    int unsigned  size;
    int unsigned  beats;
    logic [127:0] wdata[4];
    logic [15:0]  wstrb[4];
  } txn_t;

  txn_t txn[NumTags];
  bit tag_busy[NumTags];
  int unsigned issued;
  int unsigned outstanding;
  int unsigned w_queue[$];  // tags of writes whose W beats are still to be offered
  int unsigned w_beat;  // next beat of the write at the head of w_queue
  int unsigned cycle;

  function automatic int unsigned beat_bytes(int unsigned size);
    return 1 << size;
  endfunction

  // Byte lanes of beat b: a line beat uses all 16, a single transfer those of its address.
  function automatic logic [15:0] beat_lanes(txn_t t);
    if (t.len != 0) return 16'hFFFF;
    return 16'(((1 << beat_bytes(t.size)) - 1) << t.addr[3:0]);
  endfunction

  function automatic addr_t beat_base(txn_t t, int unsigned b);
    return {t.addr[39:4], 4'b0} + addr_t'(16 * b);
  endfunction

  // Finds a free tag and a free pool line; returns 0 if none this cycle.
  function automatic bit pick(output int unsigned tag, output addr_t addr, input bit device,
                              input int unsigned size, input bit is_write);
    int unsigned k;
    tag = NumTags;
    for (int unsigned i = 0; i < NumTags; i++) begin
      if (!tag_busy[i] && tag == NumTags) tag = i;
    end
    if (tag == NumTags) return 0;
    k = $urandom_range((same_line ? SameLinePool : PoolLines) - 1);
    addr = (device ? DeviceBase : MainBase) + addr_t'(64 * k);
    if (same_line) begin
      if (is_write && line_write.exists(addr) && line_write[addr]) return 0;
      if (!is_write && line_reads.exists(addr) && line_reads[addr] != 0) return 0;
    end else if (line_busy.exists(addr) && line_busy[addr]) begin
      return 0;
    end
    if (device) begin
      addr = addr + addr_t'(($urandom_range(63) >> size) << size);
    end
    return 1;
  endfunction

  // Line locks: taken when a request is issued, released when it completes or is dropped.
  function automatic void lock_line(addr_t addr, bit is_write, logic [2:0] attr);
    addr_t line;
    line = line_of(addr);
    line_busy[line] = 1'b1;
    if (is_write) begin
      line_write[line]   = 1'b1;
      line_attr_wr[line] = attr;
    end else begin
      line_reads[line]   = (line_reads.exists(line) ? line_reads[line] : 0) + 1;
      line_attr_rd[line] = attr;
    end
  endfunction

  function automatic void unlock_line(addr_t addr, bit is_write);
    addr_t line;
    line = line_of(addr);
    line_busy[line] = 1'b0;
    if (is_write) line_write[line] = 1'b0;
    else if (line_reads.exists(line) && line_reads[line] != 0) line_reads[line]--;
  endfunction

  initial begin
    mem.ar_valid = 1'b0;
    mem.aw_valid = 1'b0;
    mem.w_valid = 1'b0;
    mem.ar_addr = '0;
    mem.ar_len = '0;
    mem.ar_size = '0;
    mem.ar_cacheable = 1'b0;
    mem.ar_instr = 1'b0;
    mem.ar_priv = 1'b0;
    mem.ar_tag = '0;
    mem.aw_addr = '0;
    mem.aw_len = '0;
    mem.aw_size = '0;
    mem.aw_cacheable = 1'b0;
    mem.aw_priv = 1'b0;
    mem.aw_tag = '0;
    mem.w_data = '0;
    mem.w_strb = '0;
    mem.w_last = 1'b0;
    issued = 0;
    outstanding = 0;
    w_beat = 0;
    cycle = 0;
    done_o = 1'b0;
    first_beat_ps_o = 0;
    last_beat_ps_o = 0;
    stream_bytes_o = 0;
    foreach (tag_busy[i]) tag_busy[i] = 1'b0;
  end

  // Responses
  always @(posedge clk_i) begin
    if (!rst_i && mem.r_valid) begin
      int unsigned        tag;
      logic        [15:0] lanes;
      logic        [ 1:0] resp;
      addr_t              base;
      int unsigned        last_beat;
      bit                 err;
      tag = int'(mem.r_tag);
      read_beats++;
      if (!tag_busy[tag] || txn[tag].is_write) begin
        fail($sformatf("client %0d: R beat for tag %0d not in flight", ClientId, tag));
      end else begin
        txn_t t;
        t = txn[tag];
        resp = inject_resp(t.addr, t.beats, t.len, 1'b0);
        lanes = beat_lanes(t);
        base = beat_base(t, t.beats);
        // A burst whose RLAST disagrees with its length ends with an error on its last beat.
        last_beat = client_last_beat(t.addr, t.len);
        err = resp[1] || (rlast_fault(t.addr, t.len) && (t.beats == last_beat));
        if (mem.r_err != err) begin
          fail($sformatf(
               "client %0d: tag %0d addr %h beat %0d r_err %0b, expected %0b",
               ClientId,
               tag,
               t.addr,
               t.beats,
               mem.r_err,
               err
               ));
        end
        if (!resp[1]) begin
          for (int unsigned i = 0; i < 16; i++) begin
            if (lanes[i] && mem.r_data[8*i+:8] !== ref_read(base + addr_t'(i))) begin
              fail($sformatf(
                   "client %0d: tag %0d addr %h byte %0d read %h, expected %h",
                   ClientId,
                   tag,
                   base,
                   i,
                   mem.r_data[8*i+:8],
                   ref_read(
                       base + addr_t'(i)
                   )
                   ));
            end
          end
        end
        if (err) begin
          errors_seen++;
        end
        if (mem.r_last != (t.beats == last_beat)) begin
          fail($sformatf(
               "client %0d: tag %0d r_last %0b on beat %0d of %0d",
               ClientId,
               tag,
               mem.r_last,
               t.beats,
               last_beat + 1
               ));
        end
        if (stream_i) begin
          if (first_beat_ps_o == 0) first_beat_ps_o = $time / 1ps;
          last_beat_ps_o = $time / 1ps;
          stream_bytes_o += 16;
        end
        txn[tag].beats++;
        if (mem.r_last || txn[tag].beats > last_beat) begin
          tag_busy[tag] = 1'b0;
          unlock_line(t.addr, 1'b0);
          outstanding--;
          reads_done++;
        end
      end
    end
    if (!rst_i && mem.b_valid) begin
      int unsigned tag;
      logic [1:0] resp;
      tag = int'(mem.b_tag);
      if (!tag_busy[tag] || !txn[tag].is_write) begin
        fail($sformatf("client %0d: B for tag %0d not in flight", ClientId, tag));
      end else begin
        txn_t t;
        t = txn[tag];
        resp = inject_resp(t.addr, 0, t.len, 1'b1);
        if (mem.b_err != resp[1]) begin
          fail($sformatf(
               "client %0d: tag %0d addr %h b_err %0b, expected %0b",
               ClientId,
               tag,
               t.addr,
               mem.b_err,
               resp[1]
               ));
        end
        if (resp[1]) begin
          errors_seen++;
        end else begin
          for (int unsigned b = 0; b <= t.len; b++) begin
            for (int unsigned i = 0; i < 16; i++) begin
              if (t.wstrb[b][i]) ref_mem[beat_base(t, b)+addr_t'(i)] = t.wdata[b][8*i+:8];
            end
          end
        end
        tag_busy[tag] = 1'b0;
        unlock_line(t.addr, 1'b1);
        outstanding--;
        writes_done++;
      end
    end
  end

  // Requests and W beats. Handshakes are sampled at the edge, new values driven after it.
  // A reset drops everything in flight, as the BIU does.
  always @(posedge clk_i) begin
    if (rst_i) begin
      mem.ar_valid <= 1'b0;
      mem.aw_valid <= 1'b0;
      mem.w_valid  <= 1'b0;
      for (int unsigned i = 0; i < NumTags; i++) begin
        if (tag_busy[i]) unlock_line(txn[i].addr, txn[i].is_write);
        tag_busy[i] = 1'b0;
      end
      w_queue.delete();
      w_beat = 0;
      outstanding = 0;
    end else begin
      cycle++;
      if (mem.ar_valid && mem.ar_ready) mem.ar_valid <= 1'b0;
      if (mem.aw_valid && mem.aw_ready) mem.aw_valid <= 1'b0;
      if (mem.w_valid && mem.w_ready) begin
        write_beats++;
        if (mem.w_last) begin
          void'(w_queue.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
        mem.w_valid <= 1'b0;
      end else if (mem.w_valid) begin
        // Hold the beat until it is taken.
      end
      // New read or write
      if (issued < num_txn_i && !(mem.ar_valid && !mem.ar_ready) &&
          !(mem.aw_valid && !mem.aw_ready) &&
          (stream_i || $urandom_range(
              99
          ) < 35)) begin
        bit          is_write;
        bit          device;
        int unsigned size;
        int unsigned tag;
        addr_t       addr;
        is_write = !stream_i && ($urandom_range(99) < 40);
        device   = !stream_i && ($urandom_range(99) < 20);
        size     = device ? $urandom_range(4) : 4;
        if (pick(tag, addr, device, size, is_write)) begin
          txn_t t;
          t.is_write = is_write;
          t.addr = addr;
          t.len = device ? 0 : 3;
          t.size = size;
          t.beats = 0;
          for (int unsigned b = 0; b < 4; b++) begin
            t.wdata[b] = {$urandom(), $urandom(), $urandom(), $urandom()};
            t.wstrb[b] = beat_lanes(t);
            if (!device && $urandom_range(99) < 30) t.wstrb[b] = 16'($urandom());
          end
          txn[tag] = t;
          tag_busy[tag] = 1'b1;
          lock_line(addr, is_write, {!device, Instr && !is_write, 1'(tag[0])});
          outstanding++;
          issued++;
          if (is_write) begin
            mem.aw_valid <= 1'b1;
            mem.aw_addr <= addr;
            mem.aw_len <= 8'(t.len);
            mem.aw_size <= 3'(size);
            mem.aw_cacheable <= !device;
            mem.aw_priv <= tag[0];
            mem.aw_tag <= 4'(tag);
            w_queue.push_back(tag);
          end else begin
            mem.ar_valid <= 1'b1;
            mem.ar_addr <= addr;
            mem.ar_len <= 8'(t.len);
            mem.ar_size <= 3'(size);
            mem.ar_cacheable <= !device;
            mem.ar_instr <= Instr;
            mem.ar_priv <= tag[0];
            mem.ar_tag <= 4'(tag);
          end
        end
      end
      // Offer the next W beat of the oldest write, with random gaps.
      if (!(mem.w_valid && !mem.w_ready) && w_queue.size() > 0 && $urandom_range(99) < 70) begin
        txn_t t;
        t = txn[w_queue[0]];
        mem.w_valid <= 1'b1;
        mem.w_data  <= t.wdata[w_beat];
        mem.w_strb  <= t.wstrb[w_beat];
        mem.w_last  <= (w_beat == t.len);
      end
      done_o <= (issued >= num_txn_i) && (outstanding == 0);
    end
  end

endmodule
