// Interrupt agent: drives the platform's four interrupt levels (machine external, timer and
// software, supervisor external: what ACLINT and PLIC drive) and time_i in the core clock
// domain. STIP comes from software or Sstc and SSIP from software, so the core's supervisor
// timer and software inputs, while the core still has them, are held low.
// time_i counts up once every `time_div` core cycles. A line is high while the program's
// device registers or mailbox ask for it (wh_irq_device, fed with the retired stores by the
// scoreboard, so a level changes two core cycles after the store's retirement is traced), or
// when raised at a given cycle from a plusarg and held for `hold_cycles` cycles, or while the
// device's interrupt scheduler holds it (random times, wh_irq_scheduler).
// The agent keeps the last HistCycles cycles of what it drove (lines and time), for the
// scoreboard's interrupt checks (wh_irq_checker): which lines were high at some cycle of a
// window, which were high through all of it, and the time at its start.
// It also monitors the lines where the core's CSR file sees them (after its synchronizer) and
// keeps the cycle and levels of the last ReadHist CSR reads: a retired CSR instruction read
// mip with the levels of the last read at or before its retirement (lines_read_by), which
// is what the scoreboard gives the model, so a program that polls a line is checked read by
// read, wherever the read falls relative to the line's change.
class wh_irq_agent;

  localparam int unsigned HistCycles = 64;

  virtual wh_tb_irq_if vif;
  wh_irq_device dev;
  int time_div = 10;
  longint unsigned cycle;
  // Per line (mcause code 1..11): cycle to raise it (0 = never) and how long to hold it.
  longint unsigned raise_at[12];
  longint unsigned hold_cycles = 200;
  protected bit [63:0] hist_lines[HistCycles];  // indexed by slot(cycle)
  protected bit [63:0] hist_time[HistCycles];
  // CSR reads seen at the CSR file: cycle and levels (an mip image) of the last ReadHist.
  localparam int unsigned ReadHist = 16;
  protected longint unsigned read_cycle[ReadHist];
  protected bit [63:0] read_lines[ReadHist];
  protected longint unsigned reads;

  function new(virtual wh_tb_irq_if vif);
    this.vif = vif;
    dev = new();
    foreach (raise_at[i]) raise_at[i] = 0;
  endfunction

  function bit level(int code);
    bit [63:0] from_dev = dev.lines(vif.mtime);
    if (from_dev[code]) return 1'b1;
    return raise_at[code] != 0 && cycle >= raise_at[code] && cycle < raise_at[code] + hold_cycles;
  endfunction

  // A retired store, seen by the scoreboard.
  function void observe_store(bit [63:0] addr, bit [63:0] data, bit [1:0] size);
    dev.observe_store(addr, data, size, cycle);
  endfunction

  // Current levels as an mip image (bits 3, 7, 9, 11).
  function bit [63:0] lines();
    bit [63:0] v = '0;
    foreach (raise_at[i]) if (level(i)) v[i] = 1'b1;
    return v & wh_irq_device::LineMask;
  endfunction

  // The CSR file's synchronized lines as an mip image.
  protected function bit [63:0] csr_file_lines();
    bit [63:0] v = '0;
    v[11] = vif.csr_lines[3] === 1'b1;
    v[7]  = vif.csr_lines[2] === 1'b1;
    v[3]  = vif.csr_lines[1] === 1'b1;
    v[9]  = vif.csr_lines[0] === 1'b1;
    return v;
  endfunction

  // Levels the last CSR read at or before cycle `c` saw; the levels driven now when no read
  // of that age is known.
  function bit [63:0] lines_read_by(longint unsigned c);
    for (longint unsigned k = reads; k > 0 && reads - k < ReadHist; k--) begin
      int unsigned i = int'((k - 1) % ReadHist);
      if (read_cycle[i] <= c) return read_lines[i];
    end
    return lines();
  endfunction

  static function int unsigned slot(longint unsigned c);
    return int'(c % HistCycles);
  endfunction

  // Lines driven at some cycle of the last `w` cycles (w < HistCycles).
  function bit [63:0] lines_any(int unsigned w);
    bit [63:0] v = '0;
    for (int unsigned i = 0; i <= w && i <= cycle; i++) v |= hist_lines[slot(cycle-i)];
    return v;
  endfunction

  // Lines driven through each of the last `w` cycles (none before `w` cycles have passed).
  function bit [63:0] lines_all(int unsigned w);
    bit [63:0] v = '1;
    if (cycle < w) return '0;
    for (int unsigned i = 0; i <= w; i++) v &= hist_lines[slot(cycle-i)];
    return v;
  endfunction

  // Time driven `w` cycles ago (0 before).
  function bit [63:0] time_ago(int unsigned w);
    if (cycle < w) return '0;
    return hist_time[slot(cycle-w)];
  endfunction

  // The levels of the next cycle, put on the pins by drive() at the falling clock edge: the
  // core samples them at the next rising edge, as it would a register's output (a class's
  // nonblocking assignment to an interface costs the simulator a process each time).
  protected bit m_ext_d;
  protected bit m_timer_d;
  protected bit m_soft_d;
  protected bit s_ext_d;
  protected bit [63:0] mtime_d;

  function void start();
    mtime_d = '0;
    drive();
  endfunction

  // One core cycle, called by the bench at each rising clock edge; the history records what
  // this cycle puts on the pins.
  function void tick();
    bit [63:0] v;
    cycle++;
    // The CSR file's read of the cycle that just ended (sampled before the edge's updates).
    if (vif.csr_read === 1'b1) begin
      read_cycle[int'(reads%ReadHist)] = cycle;
      read_lines[int'(reads%ReadHist)] = csr_file_lines();
      reads++;
    end
    dev.tick(cycle);
    v         = lines();
    m_ext_d   = v[11];
    m_timer_d = v[7];
    m_soft_d  = v[3];
    s_ext_d   = v[9];
    if (cycle % time_div == 0) mtime_d = mtime_d + 1;
    hist_lines[slot(cycle)] = v;
    hist_time[slot(cycle)]  = mtime_d;
  endfunction

  // Called by the bench at each falling clock edge.
  function void drive();
    vif.m_ext   = m_ext_d;
    vif.m_timer = m_timer_d;
    vif.m_soft  = m_soft_d;
    vif.s_ext   = s_ext_d;
    vif.s_timer = 1'b0;
    vif.s_soft  = 1'b0;
    vif.mtime   = mtime_d;
  endfunction

endclass
