// AXI4 slave agent: serves the core's 128-bit master port from a sparse byte memory.
//
// Reads: the first R beat of a burst is ready `read_latency` core-clock cycles after its AR
// handshake. Bursts of different IDs are returned in a random order (one whole burst at a
// time); bursts of one ID stay in order. Writes: data is applied with its strobes as beats
// arrive (W may come before AW); B is ready `write_latency` core cycles after WLAST.
// Every ready and valid the agent drives is held low at random for `stall_pct` percent of the
// cycles. The memory map of wh_platform decides SLVERR and DECERR; further address ranges can
// be given either response. Protocol errors (payload changed while
// valid and not ready, WLAST misplaced, reserved burst type, size above the bus width) are
// counted in `errors` with a message.
class wh_axi_slave;

  localparam int unsigned BeatBytes = 16;
  localparam bit [1:0] RespOkay = 2'b00;
  localparam bit [1:0] RespSlverr = 2'b10;
  localparam bit [1:0] RespDecerr = 2'b11;
  localparam bit [1:0] BurstFixed = 2'b00;
  localparam bit [1:0] BurstWrap = 2'b10;

  typedef struct {
    bit [2:0]  id;
    bit [63:0] addr;
    int        len;
    int        size;
    bit [1:0]  burst;
    longint    ready_ps;
    int        beat;
    bit [1:0]  resp;
  } burst_t;

  virtual wh_tb_axi_if vif;
  wh_sparse_mem mem;
  int read_latency = 100;
  int write_latency = 20;
  int stall_pct = 0;
  longint core_period_ps = 2500;
  bit [63:0] slverr_lo[$];
  bit [63:0] slverr_hi[$];
  bit [63:0] decerr_lo[$];
  bit [63:0] decerr_hi[$];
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

  protected function burst_t take_addr(bit [2:0] id, bit [39:0] addr, bit [7:0] len, bit [2:0] size,
                                       bit [1:0] burst, int latency);
    burst_t b;
    b.id = id;
    b.addr = 64'(addr);
    b.len = int'(len);
    b.size = int'(size);
    b.burst = burst;
    b.ready_ps = $time + core_period_ps * latency;
    b.beat = 0;
    b.resp = resp_for(64'(addr));
    if (burst == 2'b11) error($sformatf("reserved burst type, id %0d addr 0x%h", id, addr));
    if (size > 3'd4) error($sformatf("size %0d above the bus width", size));
    if (burst == BurstWrap && !(len inside {8'd1, 8'd3, 8'd7, 8'd15})) begin
      error($sformatf("WRAP burst of %0d beats", len + 1));
    end
    return b;
  endfunction

  // Applies one W beat to the oldest write burst; queues its B response after the last beat.
  protected function void write_beat(bit [127:0] data, bit [15:0] strb, bit last);
    burst_t b = writes[0];
    bit [63:0] a = beat_addr(b, b.beat) & ~64'(BeatBytes - 1);
    if (b.resp == RespOkay) begin
      for (int i = 0; i < BeatBytes; i++) if (strb[i]) mem.write_byte(a + 64'(i), data[8*i+:8]);
    end
    if (last != (b.beat == b.len))
      error($sformatf("WLAST %0d on beat %0d of %0d", last, b.beat, b.len + 1));
    b.beat++;
    write_beats++;
    writes[0] = b;
    if (b.beat > b.len) begin
      void'(writes.pop_front());
      b.ready_ps = $time + core_period_ps * write_latency;
      bresps.push_back(b);
    end
  endfunction

  // Index of a read burst that may be answered now: ready, and the oldest of its ID.
  protected function int pick_read();
    int candidates[$];
    bit [7:0] seen = '0;
    foreach (reads[i]) begin
      if (!seen[reads[i].id] && reads[i].ready_ps <= $time) candidates.push_back(i);
      seen[reads[i].id] = 1'b1;
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom%candidates.size()];
  endfunction

  protected function void drive_read_beat();
    burst_t b = reads[cur_read];
    bit [63:0] a = beat_addr(b, b.beat) & ~64'(BeatBytes - 1);
    bit [127:0] data;
    for (int i = 0; i < BeatBytes; i++) data[8*i+:8] = mem.read_byte(a + 64'(i));
    vif.r_valid <= 1'b1;
    vif.r_id <= b.id;
    vif.r_data <= (b.resp == RespOkay) ? data : '0;
    vif.r_resp <= b.resp;
    vif.r_last <= (b.beat == b.len);
  endfunction

  task run();
    bit [55:0] ar_prev;
    bit [55:0] aw_prev;
    bit ar_wait = 1'b0;
    bit aw_wait = 1'b0;
    vif.ar_ready <= 1'b0;
    vif.aw_ready <= 1'b0;
    vif.w_ready <= 1'b0;
    vif.r_valid <= 1'b0;
    vif.b_valid <= 1'b0;
    vif.r_id <= '0;
    vif.r_data <= '0;
    vif.r_resp <= '0;
    vif.r_last <= 1'b0;
    vif.b_id <= '0;
    vif.b_resp <= '0;
    forever begin
      @(posedge vif.clk);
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
        reads.push_back(
            take_addr(vif.ar_id, vif.ar_addr, vif.ar_len, vif.ar_size, vif.ar_burst, read_latency));
      end
      if (vif.aw_valid && vif.aw_ready) begin
        burst_t b = take_addr(vif.aw_id, vif.aw_addr, vif.aw_len, vif.aw_size, vif.aw_burst, 0);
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
        if (reads[cur_read].beat > reads[cur_read].len) begin
          reads.delete(cur_read);
          cur_read = -1;
        end
      end
      if (vif.b_valid && vif.b_ready) begin
        bresps.delete(cur_b);
        cur_b = -1;
      end
      // Drive the next cycle.
      vif.ar_ready <= !stall();
      vif.aw_ready <= !stall();
      vif.w_ready  <= !stall();
      if (!(vif.r_valid && !vif.r_ready)) begin
        vif.r_valid <= 1'b0;
        if (cur_read < 0) cur_read = pick_read();
        if (cur_read >= 0 && !stall()) drive_read_beat();
      end
      if (!(vif.b_valid && !vif.b_ready)) begin
        vif.b_valid <= 1'b0;
        cur_b = -1;
        foreach (bresps[i]) begin
          if (bresps[i].ready_ps <= $time) begin
            cur_b = i;
            break;
          end
        end
        if (cur_b >= 0 && !stall()) begin
          vif.b_valid <= 1'b1;
          vif.b_id <= bresps[cur_b].id;
          vif.b_resp <= bresps[cur_b].resp;
        end
      end
    end
  endtask

endclass
