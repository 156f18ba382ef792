// AXI4 slave agent: serves the core's 128-bit master port from a sparse byte memory, as an
// adversary when asked (AXI4 specification, "Transaction ordering" and "Read data
// interleaving"):
//
// Reads: the first R beat of a burst is ready `read_latency` core-clock cycles after its AR
// handshake, plus a random 0..`latency_jitter` cycles per transaction. With `interleave` set
// the next beat is chosen at random among the ready bursts, so beats of different IDs
// interleave; otherwise a burst is sent whole. Bursts of one ID stay in order.
// Writes: W may come before AW; a write takes effect in memory when its B response is sent,
// `write_latency` (plus the jitter) core cycles after WLAST. B responses of different IDs are
// sent in a random order among the ready ones; those of one ID stay in order.
// Every ready and valid the agent drives is held low at random for `stall_pct` percent of the
// cycles. The memory map of wh_platform decides SLVERR and DECERR; further address ranges can
// be given either response (reads and writes), SLVERR for writes only (`wr_slverr_*`,
// write-backs and device writes), SLVERR for reads only (`rd_slverr_*`, refills), or SLVERR
// on the single read beats whose 16-byte address lies in the range (`beat_slverr_*`: the
// first, a middle or the last beat of a line burst, the others answer OKAY).
// Protocol faults on purpose (`prot_*` ranges, by the burst's start address): a read burst
// with RLAST on beat k < its last, the burst ending there or its remaining beats following
// (RLAST then also on the last); a read burst with RLAST low on its last beat and one extra
// beat (data 0) with RLAST; a write answered by a second B with its ID right after the
// first, DupBCycles later. The beats after an early RLAST and the extra beat follow at once,
// as a burst in progress does. These stale responses come before the ID's next request: AR
// is not ready while a burst has such beats to send (R may be back-pressured), AW while a
// duplicate B is to be sent. Each injection is kept in `injected` and printed (AXI-INJECT).
// ID check: an AR or AW whose ID still has a transaction that the agent has not answered
// whole (its beats or B responses) is an error: two transactions of one ID in flight.
// Memory checker: a read of a line whose write burst has been accepted (AW) but not yet
// answered (B) is an error: until B the write need not be visible, so such a read may return
// old data (here it does), and a master must wait for B before it fetches a line again.
// Protocol errors (payload changed while valid and not ready, WLAST misplaced, reserved burst
// type, size above the bus width) and checker errors are counted in `errors` with a message.
class wh_axi_slave;

  localparam int unsigned BeatBytes = 16;
  localparam bit [1:0] RespOkay = 2'b00;
  localparam bit [1:0] RespSlverr = 2'b10;
  localparam bit [1:0] RespDecerr = 2'b11;
  localparam bit [1:0] BurstFixed = 2'b00;
  localparam bit [1:0] BurstWrap = 2'b10;

  // Protocol faults of the `prot_*` ranges.
  typedef enum int {
    ProtRlastEarly,      // RLAST on beat prot_beat, the burst ends there
    ProtRlastEarlyTail,  // RLAST on beat prot_beat, the remaining beats follow
    ProtRlastLate,       // RLAST low on the last beat, one extra beat with RLAST
    ProtBDup             // a second B response for the write
  } prot_kind_t;
  localparam int unsigned DupBCycles = 4;  // core cycles from the first B to the duplicate

  typedef struct {
    longint     time_ps;
    prot_kind_t kind;
    bit [2:0]   id;
    bit [63:0]  addr;
  } injection_t;

  typedef struct {
    bit [2:0]  id;
    bit [63:0] addr;
    int        len;
    int        size;
    bit [1:0]  burst;
    longint    ready_ps;
    int        beat;
    bit [1:0]  resp;
    int        last_beat;   // beat with RLAST (reads; -1: the burst's last)
    int        beats;       // beats sent (reads)
    bit        dup_b;       // a duplicate B follows the B response (writes)
    bit        duplicate;   // this B response is the duplicate (the write is done)
    // Write data held until B (bytes of the burst with their addresses).
    bit [63:0] wr_addr[$];
    bit [7:0]  wr_data[$];
  } burst_t;

  localparam int unsigned LineBytes = 64;

  virtual wh_tb_axi_if vif;
  wh_sparse_mem mem;
  int read_latency = 100;
  int write_latency = 20;
  int stall_pct = 0;
  int latency_jitter = 0;
  bit interleave = 1'b0;
  bit order_check = 1'b1;
  bit [63:0] wr_slverr_lo[$];
  bit [63:0] wr_slverr_hi[$];
  bit [63:0] rd_slverr_lo[$];
  bit [63:0] rd_slverr_hi[$];
  bit [63:0] beat_slverr_lo[$];
  bit [63:0] beat_slverr_hi[$];
  longint core_period_ps = 2500;
  bit [63:0] slverr_lo[$];
  bit [63:0] slverr_hi[$];
  bit [63:0] decerr_lo[$];
  bit [63:0] decerr_hi[$];
  bit [63:0] prot_lo[$];
  bit [63:0] prot_hi[$];
  prot_kind_t prot_kind[$];
  int prot_beat[$];
  injection_t injected[$];
  int errors;
  longint unsigned read_beats;
  longint unsigned write_beats;

  protected burst_t reads[$];
  protected burst_t writes[$];  // AW received, W beats pending
  protected burst_t bresps[$];
  protected bit [127:0] early_w_data[$];  // W beats before their AW
  protected bit [15:0] early_w_strb[$];
  protected bit early_w_last[$];
  protected int cur_read = -1;
  protected int cur_b = -1;
  // Write bursts accepted and not yet answered, per 64-byte line.
  protected int writes_open[bit [63:0]];
  // The outputs of the next cycle, put on the pins by drive() at the falling clock edge: the
  // core samples them at the next rising edge, as it would a register's output (a class's
  // nonblocking assignment to an interface costs the simulator a process each time).
  protected bit ar_ready_d;
  protected bit aw_ready_d;
  protected bit w_ready_d;
  protected bit r_valid_d;
  protected bit [2:0] r_id_d;
  protected bit [127:0] r_data_d;
  protected bit [1:0] r_resp_d;
  protected bit r_last_d;
  protected bit b_valid_d;
  protected bit [2:0] b_id_d;
  protected bit [1:0] b_resp_d;
  // Address payloads of the last cycle and whether they waited for ready (stability check).
  protected bit [55:0] ar_prev;
  protected bit [55:0] aw_prev;
  protected bit ar_wait = 1'b0;
  protected bit aw_wait = 1'b0;

  function new(virtual wh_tb_axi_if vif, wh_sparse_mem mem);
    this.vif = vif;
    this.mem = mem;
  endfunction

  function void error(string msg);
    errors++;
    $display("AXI-ERROR %0t %s", $time, msg);
  endfunction

  function bit [1:0] resp_for(bit [63:0] addr);
    foreach (decerr_lo[i]) if (addr >= decerr_lo[i] && addr <= decerr_hi[i]) return RespDecerr;
    foreach (slverr_lo[i]) if (addr >= slverr_lo[i] && addr <= slverr_hi[i]) return RespSlverr;
    if (wh_platform::in_slverr(addr)) return RespSlverr;
    if (!wh_platform::in_memory(addr) && !wh_platform::in_device(addr)) return RespDecerr;
    return RespOkay;
  endfunction

  // Address of beat `n` of a burst (AXI4 INCR, WRAP and FIXED).
  static function bit [63:0] beat_addr(burst_t b, int n);
    bit [63:0] bytes = 64'h1 << b.size;
    bit [63:0] aligned = b.addr & ~(bytes - 1);
    bit [63:0] wrap_bytes = bytes * 64'(b.len + 1);
    bit [63:0] a;
    if (b.burst == BurstFixed) return b.addr;
    if (n == 0) return b.addr;
    a = aligned + bytes * 64'(n);
    if (b.burst == BurstWrap) begin
      a = (b.addr & ~(wrap_bytes - 1)) | (a & (wrap_bytes - 1));
    end
    return a;
  endfunction

  protected function bit stall();
    return stall_pct > 0 && ($urandom % 100) < stall_pct;
  endfunction

  protected function int jitter();
    return (latency_jitter > 0) ? int'($urandom % (latency_jitter + 1)) : 0;
  endfunction

  // Lines a burst touches.
  protected function void burst_lines(burst_t b, ref bit [63:0] lines[$]);
    for (int n = 0; n <= b.len; n++) begin
      bit [63:0] line = beat_addr(b, n) & ~64'(LineBytes - 1);
      if (lines.size() == 0 || lines[$] != line) lines.push_back(line);
    end
  endfunction

  protected function void open_write(burst_t b, int delta);
    bit [63:0] lines[$];
    burst_lines(b, lines);
    foreach (lines[i]) begin
      if (!writes_open.exists(lines[i])) writes_open[lines[i]] = 0;
      writes_open[lines[i]] += delta;
      if (writes_open[lines[i]] == 0) writes_open.delete(lines[i]);
    end
  endfunction

  protected function void check_read_order(burst_t b);
    bit [63:0] lines[$];
    if (!order_check) return;
    burst_lines(b, lines);
    foreach (lines[i]) begin
      if (writes_open.exists(lines[i])) begin
        error($sformatf(
              "read of line 0x%h (id %0d) before the B response of its write", lines[i], b.id));
      end
    end
  endfunction

  protected function burst_t take_addr(bit [2:0] id, bit [39:0] addr, bit [7:0] len, bit [2:0] size,
                                       bit [1:0] burst, int latency);
    burst_t b;
    b.id = id;
    b.addr = 64'(addr);
    b.len = int'(len);
    b.size = int'(size);
    b.burst = burst;
    b.ready_ps = $time + core_period_ps * (latency + jitter());
    b.beat = 0;
    b.resp = resp_for(64'(addr));
    if (burst == 2'b11) error($sformatf("reserved burst type, id %0d addr 0x%h", id, addr));
    if (size > 3'd4) error($sformatf("size %0d above the bus width", size));
    if (burst == BurstWrap && !(len inside {8'd1, 8'd3, 8'd7, 8'd15})) begin
      error($sformatf("WRAP burst of %0d beats", len + 1));
    end
    return b;
  endfunction

  // The protocol fault of the range holding `addr`, for a burst of `len` + 1 beats: 1 if one
  // applies (an early RLAST only to a burst with a beat after beat prot_beat).
  function bit prot_fault(bit [63:0] addr, bit write, int len, output prot_kind_t kind,
                          output int beat);
    foreach (prot_lo[i]) begin
      if (addr >= prot_lo[i] && addr <= prot_hi[i] && (write == (prot_kind[i] == ProtBDup)) &&
          (prot_kind[i] inside {ProtRlastLate, ProtBDup} || prot_beat[i] < len)) begin
        kind = prot_kind[i];
        beat = prot_beat[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  protected function void inject(prot_kind_t kind, burst_t b);
    injection_t r;
    r.time_ps = $time;
    r.kind = kind;
    r.id = b.id;
    r.addr = b.addr;
    injected.push_back(r);
    $display("AXI-INJECT %0t %s id %0d addr 0x%h", $time, kind.name(), b.id, b.addr);
  endfunction

  // Shapes a read burst of a fault range: where RLAST goes and how many beats are sent.
  protected function void shape_read(ref burst_t b);
    prot_kind_t kind;
    int beat;
    b.last_beat = -1;
    b.beats = b.len + 1;
    if (!prot_fault(b.addr, 1'b0, b.len, kind, beat)) return;
    inject(kind, b);
    if (kind == ProtRlastLate) begin
      b.beats = b.len + 2;
    end else begin
      b.last_beat = beat;
      if (kind == ProtRlastEarly) b.beats = beat + 1;
    end
  endfunction

  // A burst past its first beat with RLAST (or its last beat), with beats still to send.
  protected function bit read_stale(burst_t b);
    int first_end = (b.last_beat >= 0) ? b.last_beat : b.len;
    return b.beat > first_end && b.beat < b.beats;
  endfunction

  // Stale responses to send: no AR (AW) is accepted until they are sent.
  protected function bit reads_stale();
    foreach (reads[i]) if (read_stale(reads[i])) return 1'b1;
    return 1'b0;
  endfunction

  protected function bit writes_stale();
    foreach (bresps[i]) if (bresps[i].duplicate) return 1'b1;
    return 1'b0;
  endfunction

  // An AR or AW of an ID that the agent has not answered whole.
  protected function void check_id_free(bit [2:0] id, bit write);
    bit busy = 1'b0;
    if (write) begin
      foreach (writes[i]) busy |= (writes[i].id == id);
      foreach (bresps[i]) busy |= (bresps[i].id == id);
    end else begin
      foreach (reads[i]) busy |= (reads[i].id == id);
    end
    if (busy)
      error($sformatf(
            "%s id %0d while a transaction of that ID is in flight", write ? "AW" : "AR", id));
  endfunction

  function bit write_error(bit [63:0] addr);
    foreach (wr_slverr_lo[i]) if (addr >= wr_slverr_lo[i] && addr <= wr_slverr_hi[i]) return 1'b1;
    return 1'b0;
  endfunction

  function bit beat_error(bit [63:0] beat_addr);
    foreach (beat_slverr_lo[i]) begin
      if (beat_addr >= beat_slverr_lo[i] && beat_addr <= beat_slverr_hi[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit read_error(bit [63:0] addr);
    foreach (rd_slverr_lo[i]) if (addr >= rd_slverr_lo[i] && addr <= rd_slverr_hi[i]) return 1'b1;
    return 1'b0;
  endfunction

  // Takes one W beat for the oldest write burst; queues its B response after the last beat.
  protected function void write_beat(bit [127:0] data, bit [15:0] strb, bit last);
    burst_t b = writes[0];
    bit [63:0] a = beat_addr(b, b.beat) & ~64'(BeatBytes - 1);
    if (b.resp == RespOkay) begin
      for (int i = 0; i < BeatBytes; i++) begin
        if (strb[i]) begin
          b.wr_addr.push_back(a + 64'(i));
          b.wr_data.push_back(data[8*i+:8]);
        end
      end
    end
    if (last != (b.beat == b.len))
      error($sformatf("WLAST %0d on beat %0d of %0d", last, b.beat, b.len + 1));
    b.beat++;
    write_beats++;
    writes[0] = b;
    if (b.beat > b.len) begin
      prot_kind_t kind;
      int beat;
      void'(writes.pop_front());
      b.dup_b = prot_fault(b.addr, 1'b1, b.len, kind, beat);
      b.ready_ps = $time + core_period_ps * (write_latency + jitter());
      bresps.push_back(b);
    end
  endfunction

  // Index of a burst that may be answered now: ready, and the oldest of its ID; a random one
  // of them.
  protected function int pick_ready(ref burst_t q[$]);
    int candidates[$];
    bit [7:0] seen = '0;
    foreach (q[i]) begin
      if (!seen[q[i].id] && q[i].ready_ps <= $time) candidates.push_back(i);
      seen[q[i].id] = 1'b1;
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom%candidates.size()];
  endfunction

  // The read burst of the next beat: with interleaving any ready burst, else the one in
  // progress (a burst started is sent whole) or a new one.
  protected function int pick_read_beat();
    if (!interleave) begin
      foreach (reads[i]) if (reads[i].beat > 0) return i;
    end
    return pick_ready(reads);
  endfunction

  // The write of a B response takes effect.
  protected function void complete_write(burst_t b);
    foreach (b.wr_addr[i]) mem.write_byte(b.wr_addr[i], b.wr_data[i]);
    open_write(b, -1);
  endfunction

  protected function void drive_read_beat();
    burst_t b = reads[cur_read];
    bit [63:0] a = beat_addr(b, b.beat) & ~64'(BeatBytes - 1);
    bit [127:0] data;
    for (int i = 0; i < BeatBytes; i++) data[8*i+:8] = mem.read_byte(a + 64'(i));
    r_valid_d = 1'b1;
    r_id_d = b.id;
    r_resp_d = (b.resp == RespOkay && beat_error(a)) ? RespSlverr : b.resp;
    r_data_d = (r_resp_d == RespOkay && b.beat <= b.len) ? data : '0;
    r_last_d = (b.beat == b.last_beat) || (b.beat == b.beats - 1);
  endfunction

  // A reset of the core's AXI port: every transaction in flight is forgotten.
  function void restart();
    reads.delete();
    writes.delete();
    bresps.delete();
    early_w_data.delete();
    early_w_strb.delete();
    early_w_last.delete();
    writes_open.delete();
    cur_read = -1;
    cur_b = -1;
    r_valid_d = 1'b0;
    b_valid_d = 1'b0;
  endfunction

  function bit busy();
    return reads.size() > 0 || writes.size() > 0 || bresps.size() > 0;
  endfunction

  function void start();
    ar_ready_d = 1'b0;
    aw_ready_d = 1'b0;
    w_ready_d = 1'b0;
    r_valid_d = 1'b0;
    b_valid_d = 1'b0;
    r_id_d = '0;
    r_data_d = '0;
    r_resp_d = '0;
    r_last_d = 1'b0;
    b_id_d = '0;
    b_resp_d = '0;
    drive();
  endfunction

  // Called by the bench at each falling edge of the AXI clock.
  function void drive();
    vif.ar_ready = ar_ready_d;
    vif.aw_ready = aw_ready_d;
    vif.w_ready  = w_ready_d;
    vif.r_valid  = r_valid_d;
    vif.r_id     = r_id_d;
    vif.r_data   = r_data_d;
    vif.r_resp   = r_resp_d;
    vif.r_last   = r_last_d;
    vif.b_valid  = b_valid_d;
    vif.b_id     = b_id_d;
    vif.b_resp   = b_resp_d;
  endfunction

  // One AXI clock cycle, called by the bench at each rising edge of the AXI clock.
  function void tick();
    // Stable payload while valid and not ready.
    if (ar_wait && vif.ar_valid && {vif.ar_id, vif.ar_addr, vif.ar_len} != ar_prev) begin
      error("AR payload changed while waiting for ready");
    end
    if (aw_wait && vif.aw_valid && {vif.aw_id, vif.aw_addr, vif.aw_len} != aw_prev) begin
      error("AW payload changed while waiting for ready");
    end
    ar_wait = vif.ar_valid && !vif.ar_ready;
    aw_wait = vif.aw_valid && !vif.aw_ready;
    ar_prev = {vif.ar_id, vif.ar_addr, vif.ar_len};
    aw_prev = {vif.aw_id, vif.aw_addr, vif.aw_len};
    // Handshakes of the cycle that ended.
    if (vif.ar_valid && vif.ar_ready) begin
      burst_t b = take_addr(
          vif.ar_id, vif.ar_addr, vif.ar_len, vif.ar_size, vif.ar_burst, read_latency
      );
      if (b.resp == RespOkay && read_error(b.addr)) b.resp = RespSlverr;
      check_read_order(b);
      check_id_free(b.id, 1'b0);
      shape_read(b);
      reads.push_back(b);
    end
    if (vif.aw_valid && vif.aw_ready) begin
      burst_t b = take_addr(vif.aw_id, vif.aw_addr, vif.aw_len, vif.aw_size, vif.aw_burst, 0);
      if (b.resp == RespOkay && write_error(b.addr)) b.resp = RespSlverr;
      check_id_free(b.id, 1'b1);
      open_write(b, 1);
      writes.push_back(b);
      while (early_w_data.size() > 0 && writes.size() > 0) begin
        write_beat(early_w_data.pop_front(), early_w_strb.pop_front(), early_w_last.pop_front());
      end
    end
    if (vif.w_valid && vif.w_ready) begin
      if (writes.size() == 0) begin
        early_w_data.push_back(vif.w_data);
        early_w_strb.push_back(vif.w_strb);
        early_w_last.push_back(vif.w_last);
      end else begin
        write_beat(vif.w_data, vif.w_strb, vif.w_last);
      end
    end
    if (vif.r_valid && vif.r_ready) begin
      read_beats++;
      reads[cur_read].beat++;
      if (reads[cur_read].beat >= reads[cur_read].beats) reads.delete(cur_read);
      cur_read = -1;
    end
    if (vif.b_valid && vif.b_ready) begin
      burst_t b = bresps[cur_b];
      if (!b.duplicate) complete_write(b);
      bresps.delete(cur_b);
      if (b.dup_b) begin
        inject(ProtBDup, b);
        b.dup_b = 1'b0;
        b.duplicate = 1'b1;
        b.ready_ps = $time + core_period_ps * DupBCycles;
        bresps.push_back(b);
      end
      cur_b = -1;
    end
    // Drive the next cycle.
    ar_ready_d = !stall() && !reads_stale();
    aw_ready_d = !stall() && !writes_stale();
    w_ready_d  = !stall();
    if (!(vif.r_valid && !vif.r_ready)) begin
      r_valid_d = 1'b0;
      // A burst in progress continues unless beats may interleave.
      if (cur_read < 0 || interleave) cur_read = pick_read_beat();
      if (cur_read >= 0 && !stall()) drive_read_beat();
    end
    if (!(vif.b_valid && !vif.b_ready)) begin
      b_valid_d = 1'b0;
      cur_b = pick_ready(bresps);
      if (cur_b >= 0 && !stall()) begin
        b_valid_d = 1'b1;
        b_id_d = bresps[cur_b].id;
        b_resp_d = bresps[cur_b].resp;
      end
    end
  endfunction

endclass
