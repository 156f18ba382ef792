// Cover points of the random privileged program, sampled by the scoreboard on the model's
// records: instructions retired in S and U, exceptions and interrupts taken in S (delegated),
// interrupts taken per cause (the six standard ones), instructions fetched from the 2 MiB code
// pages and data accessed through the 1 GiB page below M, page faults, FENCE.I in S (after
// code written at run time) and store-conditionals below M. Each is printed as
// `COVER-PRIV <name> <count>`; check() fails the run when one has not been hit. Pairs formed
// in S and U are counted by the core (a counter that does not count in M) and checked by the
// program itself at its exit.
class wh_rand_priv_cover;

  typedef enum int {
    RetireS,
    RetireU,
    ExcDelegated,
    IrqDelegated,
    IrqSsi,
    IrqMsi,
    IrqSti,
    IrqMti,
    IrqSei,
    IrqMei,
    Fetch2M,
    Data1G,
    PageFault,
    FenceiS,
    ScBelowM,
    NumPoints
  } point_e;

  longint unsigned counts[NumPoints];
  bit [63:0] mega_lo;
  bit [63:0] mega_hi;
  bit [63:0] giga_lo[$];
  bit [63:0] giga_hi[$];

  // Virtual ranges of the superpages the program maps, [lo, hi): the code's 2 MiB pages here,
  // each 1 GiB data page with add_giga().
  function new(bit [63:0] mega_lo, bit [63:0] mega_hi);
    this.mega_lo = mega_lo;
    this.mega_hi = mega_hi;
  endfunction

  function void add_giga(bit [63:0] lo, bit [63:0] hi);
    giga_lo.push_back(lo);
    giga_hi.push_back(hi);
  endfunction

  protected function bit in_giga(bit [63:0] va);
    foreach (giga_lo[i]) if (va >= giga_lo[i] && va < giga_hi[i]) return 1'b1;
    return 1'b0;
  endfunction

  // A retired instruction (the model's record).
  function void sample_retire(wh_retire_t m);
    if (m.priv == 2'b11) return;
    counts[(m.priv==2'b01)?RetireS : RetireU]++;
    if (m.pc >= mega_lo && m.pc < mega_hi) counts[Fetch2M]++;
    if ((m.ld_valid && in_giga(m.ld_addr)) || (m.st_valid && in_giga(m.st_addr))) counts[Data1G]++;
    if (!m.rvc && m.instr == 32'h0000_100F && m.priv == 2'b01) counts[FenceiS]++;
    if (!m.rvc && m.instr[6:0] == 7'b0101111 && m.instr[31:27] == 5'b00011) counts[ScBelowM]++;
  endfunction

  // A trap taken: its record and the privilege it was taken into.
  function void sample_trap(wh_retire_t d, bit [1:0] to_priv);
    if (d.interrupt) begin
      unique case (d.cause)
        5'd1: counts[IrqSsi]++;
        5'd3: counts[IrqMsi]++;
        5'd5: counts[IrqSti]++;
        5'd7: counts[IrqMti]++;
        5'd9: counts[IrqSei]++;
        5'd11: counts[IrqMei]++;
        default: ;
      endcase
      if (to_priv == 2'b01) counts[IrqDelegated]++;
      return;
    end
    if (to_priv == 2'b01) counts[ExcDelegated]++;
    if (d.cause inside {5'd12, 5'd13, 5'd15}) counts[PageFault]++;
  endfunction

  // Prints every point; returns 0 with the names of those not hit in `missing`.
  function bit check(output string missing);
    missing = "";
    for (int p = 0; p < NumPoints; p++) begin
      point_e e = point_e'(p);
      $display("COVER-PRIV %s %0d", e.name(), counts[p]);
      if (counts[p] == 0) missing = {missing, " ", e.name()};
    end
    return missing == "";
  endfunction

endclass
