// Interrupt checks of the scoreboard, from the reference model's pending and enable state
// (RISC-V privileged specification, "Machine Interrupt Registers (mip and mie)" and
// "Supervisor Interrupt Registers (sip and sie)": priority MEI, MSI, MTI, SEI, SSI, STI; an
// interrupt not delegated by mideleg is taken in M-mode when MIE is set, and always below M;
// a delegated one in S-mode when SIE is set, and always in U-mode).
// The platform lines and the time the Sstc comparison uses reach the core later than the
// bench drives them (the two-stage synchronizer of each line, the time crossing, registered
// decisions) and the trace shows a trap later still, so a line counts as
// * possibly pending at an instruction when the agent drove it high at some cycle of the last
//   Window cycles (the time: the latest time driven), and
// * surely pending when the agent drove it high through all of the last Window cycles (the
//   time: the one driven Window cycles ago).
// Software bits (SSIP, STIP without Sstc, software SEIP) change in program order and are the
// model's own. Checks:
// 1. An interrupt the core takes (one of the six standard causes) is possibly pending and
//    enabled at that instruction, and no other interrupt that is surely pending and enabled
//    there comes before it in the priority order.
// 2. While an interrupt is surely pending and enabled, at most TakeBound instructions retire
//    before the core takes an interrupt (the bound and its derivation: doc/testplan.rst).
//    Pending and enabled are those of the model's choice (pending_interrupt), check 1's
//    enable is interrupt_enabled: a fault in either of the model's two shows.
// max_wait is the longest run of such retirements seen (printed at the end of a run).
class wh_irq_checker;

  localparam int unsigned Window = 16;
  localparam int unsigned TakeBound = 32;
  localparam bit [63:0] StandardCauses = 64'h0000_0000_0000_0AAA;

  wh_irq_agent irq;
  int unsigned wait_count;
  int unsigned max_wait;
  longint unsigned taken[32];

  function new(wh_irq_agent irq);
    this.irq = irq;
  endfunction

  // Interrupt cause the model would take at this instruction with the platform lines
  // `lines` (plus the bits in `force`) and time `now`, or -1.
  protected function int model_choice(wh_rv_model model, bit [63:0] lines, bit [63:0] now,
                                      bit [63:0] force_bits);
    bit [63:0] hw = model.csr.mip_hw;
    bit [63:0] t = model.csr.time_now;
    int c;
    model.csr.mip_hw = (lines & wh_rv_csr_file::IrqLineMask) | force_bits;
    model.csr.time_now = now;
    c = model.csr.pending_interrupt();
    model.csr.mip_hw = hw;
    model.csr.time_now = t;
    return c;
  endfunction

  protected function bit model_pending(wh_rv_model model, int cause, bit [63:0] lines,
                                       bit [63:0] now);
    bit [63:0] hw = model.csr.mip_hw;
    bit [63:0] t = model.csr.time_now;
    bit [63:0] v;
    model.csr.mip_hw = lines & wh_rv_csr_file::IrqLineMask;
    model.csr.time_now = now;
    v = model.csr.mip();
    model.csr.mip_hw = hw;
    model.csr.time_now = t;
    return v[cause];
  endfunction

  // Check 1 for interrupt `cause` taken by the core before the model's next instruction;
  // returns "" or the failure.
  function string check_taken(wh_rv_model model, int cause);
    int first;
    wait_count = 0;
    if (cause < 32) taken[cause]++;
    if (!StandardCauses[cause]) return "";
    if (!model_pending(model, cause, irq.lines_any(Window), irq.time_ago(0)))
      return $sformatf(
          "interrupt %0d taken at pc 0x%h while not pending in the model", cause, model.pc
      );
    first = model_choice(model, irq.lines_all(Window), irq.time_ago(Window), 64'h1 << cause);
    if (first != cause)
      return $sformatf(
          "interrupt %0d taken at pc 0x%h while interrupt %0d, pending and enabled, comes first",
          cause,
          model.pc,
          first
      );
    return "";
  endfunction

  // Check 2, before the model steps over a retired instruction; returns "" or the failure.
  function string count_retire(wh_rv_model model);
    int c = model_choice(model, irq.lines_all(Window), irq.time_ago(Window), '0);
    // The enables are pending_interrupt()'s own (not interrupt_enabled(), which check 1 and
    // the scoreboard use), so that the two are checked against each other; a single step
    // holds interrupts back.
    bit held = model.step_done || (model.step_active &&
                                   !model.csr.dcsr[wh_rv_csr_file::DcsrStepie]);
    if (c < 0 || held) begin
      wait_count = 0;
      return "";
    end
    wait_count++;
    if (wait_count > max_wait) max_wait = wait_count;
    if (wait_count > TakeBound)
      return $sformatf(
          "interrupt %0d pending and enabled for %0d retirements without being taken (pc 0x%h)",
          c,
          wait_count,
          model.pc
      );
    return "";
  endfunction

endclass
