// Interrupt agent: drives the platform's four interrupt levels (machine external, timer and
// software, supervisor external: what ACLINT and PLIC drive) and time_i in the core clock
// domain. STIP comes from software or Sstc and SSIP from software, so the core's supervisor
// timer and software inputs, while the core still has them, are held low.
// time_i counts up once every `time_div` core cycles. A line is high while the program's
// device registers or mailbox ask for it (wh_irq_device, fed with the retired stores by the
// scoreboard, so a level changes two core cycles after the store's retirement is traced), or
// when raised at a given cycle from a plusarg and held for `hold_cycles` cycles.
class wh_irq_agent;

  virtual wh_tb_irq_if vif;
  wh_irq_device dev;
  int time_div = 10;
  longint unsigned cycle;
  // Per line (mcause code 1..11): cycle to raise it (0 = never) and how long to hold it.
  longint unsigned raise_at[12];
  longint unsigned hold_cycles = 200;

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

  // One core cycle, called by the bench at each rising clock edge.
  function void tick();
    cycle++;
    dev.tick(cycle);
    m_ext_d   = level(11);
    m_timer_d = level(7);
    m_soft_d  = level(3);
    s_ext_d   = level(9);
    if (cycle % time_div == 0) mtime_d = mtime_d + 1;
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
