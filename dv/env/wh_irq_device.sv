// Interrupt sources the test programs control with stores, shared by the bench (through the
// interrupt agent) and the model-only run. Two kinds:
//
// * Device registers at Spike's platform addresses, so Spike takes the same interrupts at the
//   same instructions: the CLINT's msip (bit 0 raises the machine software interrupt) and
//   mtimecmp (the machine timer interrupt is pending while time >= mtimecmp; it resets to all
//   ones, so nothing is pending until a program writes it), and the interrupt-enable register
//   of the UART (bit 1, transmitter empty: PLIC source 1, always pending while enabled). The
//   PLIC routes source 1 as Spike's does: to context 0 (machine external interrupt) and
//   context 1 (supervisor external interrupt) when its priority exceeds the context's
//   threshold and the context enables it. The PLIC's registers are plain memory otherwise
//   (no claim or completion).
// * A mailbox doubleword in main memory (the ELF symbol wh_irq_mailbox): a store of
//   {delay[31:16], lines[11:0]} sets the interrupt lines to `lines` (an mip image) `delay`
//   cycles later (retired instructions in the model-only run). Spike sees an ordinary store
//   and takes no interrupt, so handlers driven through it are asynchronous (see the test plan).
// * The interrupt scheduler (wh_irq_scheduler, when the test sets `sched`): lines raised at
//   random times and held until the program acknowledges them.
class wh_irq_device;

  localparam bit [63:0] MsipAddr = 64'h0200_0000;
  localparam bit [63:0] MtimecmpAddr = 64'h0200_4000;
  localparam bit [63:0] UartIerAddr = 64'h1000_0001;
  localparam int unsigned UartIerThri = 1;
  localparam bit [63:0] PlicPrio1Addr = 64'h0C00_0004;
  localparam bit [63:0] PlicEnableBase = 64'h0C00_2000;  // + 0x80 per context
  localparam bit [63:0] PlicThresholdBase = 64'h0C20_0000;  // + 0x1000 per context
  localparam int unsigned PlicContexts = 2;
  localparam int unsigned UartSource = 1;
  localparam bit [63:0] LineMask = 64'hA88;  // MEI, SEI, MTI, MSI

  typedef struct {
    longint unsigned due;
    bit [63:0] lines;
  } action_t;

  bit [63:0] mailbox_addr;  // 0: the program has no mailbox
  bit msip;
  bit [63:0] mtimecmp = '1;
  bit [7:0] uart_ier;
  bit [31:0] plic_prio1;
  bit [31:0] plic_enable[PlicContexts];
  bit [31:0] plic_threshold[PlicContexts];
  bit [63:0] mailbox_lines;
  wh_irq_scheduler sched;
  protected action_t actions[$];

  // Applies a retired store (address, data and size as the trace reports them) at time `now`.
  function void observe_store(bit [63:0] addr, bit [63:0] data, bit [1:0] size,
                              longint unsigned now);
    int unsigned nbytes = 1 << size;
    if (addr == MsipAddr) msip = data[0];
    if (addr == MtimecmpAddr) begin
      if (nbytes == 8) mtimecmp = data;
      else mtimecmp[31:0] = data[31:0];
    end
    if (addr == MtimecmpAddr + 4 && nbytes == 4) mtimecmp[63:32] = data[31:0];
    if (addr == UartIerAddr) uart_ier = data[7:0];
    if (addr == PlicPrio1Addr) plic_prio1 = data[31:0];
    for (int c = 0; c < PlicContexts; c++) begin
      if (addr == PlicEnableBase + 64'(c) * 'h80) plic_enable[c] = data[31:0];
      if (addr == PlicThresholdBase + 64'(c) * 'h1000) plic_threshold[c] = data[31:0];
    end
    if (sched != null) sched.observe_store(addr, data);
    if (mailbox_addr != 0 && addr == mailbox_addr) begin
      action_t a;
      a.due   = now + longint'(data[31:16]);
      a.lines = data & LineMask;
      actions.push_back(a);
    end
  endfunction

  // Applies the mailbox actions that are due at `now`.
  function void tick(longint unsigned now);
    if (sched != null) sched.tick(now);
    while (actions.size() > 0 && actions[0].due <= now) begin
      mailbox_lines = actions[0].lines;
      void'(actions.pop_front());
    end
  endfunction

  // Interrupt levels as an mip image at platform time `mtime`.
  function bit [63:0] lines(bit [63:0] mtime);
    bit [63:0] v = mailbox_lines | ((sched != null) ? (sched.lines & LineMask) : '0);
    v[3]  = v[3] | msip;
    v[7]  = v[7] | (mtime >= mtimecmp);
    v[11] = v[11] | plic_routes(0);
    v[9]  = v[9] | plic_routes(1);
    return v;
  endfunction

  // Whether the PLIC asserts context c's interrupt for the UART source.
  function bit plic_routes(int c);
    return uart_ier[UartIerThri] && plic_enable[c][UartSource] && plic_prio1 > plic_threshold[c];
  endfunction

endclass
