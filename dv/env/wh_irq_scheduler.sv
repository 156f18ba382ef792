// Interrupt scheduler of the interrupt agent: raises the platform's lines (machine external,
// software and timer, supervisor external) at random times, as devices would, and holds each
// until the program acknowledges it: a retired store to `ack_addr` (a doubleword in main
// memory the random privileged program names) clears the lines whose mip bits are set in the
// stored value. The gap between two raises is drawn from min_gap..max_gap core cycles; a raise
// sets one line, or now and then two to four at once (so that several are pending together
// and the priority order decides). A line already high stays so. Draws come from its own
// generator (xorshift32) seeded by the test, independent of the other random streams.
class wh_irq_scheduler;

  localparam int unsigned NumLines = 4;
  localparam int unsigned LineCodes[NumLines] = '{3, 7, 9, 11};  // MSI, MTI, SEI, MEI

  bit [63:0] ack_addr;
  bit [63:0] lines;  // raised and not acknowledged, as an mip image
  int unsigned min_gap = 100;
  int unsigned max_gap = 1500;
  longint unsigned next_at;
  longint unsigned raised[12];  // raises per mcause code
  protected bit [31:0] state;

  function new(int unsigned seed, bit [63:0] ack_addr);
    state = (seed * 32'h9E37_79B9) ^ 32'h5A5A_1234;
    if (state == 0) state = 32'h1;
    this.ack_addr = ack_addr;
    next_at = longint'(min_gap) + rnd() % max_gap;
  endfunction

  protected function bit [31:0] rnd();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  protected function void raise_one();
    int unsigned code = LineCodes[rnd()%NumLines];
    if (!lines[code]) raised[code]++;
    lines[code] = 1'b1;
  endfunction

  // Called once per core cycle.
  function void tick(longint unsigned now);
    if (now < next_at) return;
    raise_one();
    if (rnd() % 4 == 0) begin
      int unsigned extra = 1 + rnd() % 3;
      for (int unsigned i = 0; i < extra; i++) raise_one();
    end
    next_at = now + longint'(min_gap + rnd() % (max_gap - min_gap + 1));
  endfunction

  function void observe_store(bit [63:0] addr, bit [63:0] data);
    if (addr == ack_addr) lines &= ~data;
  endfunction

endclass
