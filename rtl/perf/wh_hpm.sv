// Performance monitor: mcycle, minstret and HpmCounters programmable counters
// (mhpmcounter3.., selected by mhpmevent3..) over the event vectors of NumSources units.
// Input stage: every unit's vector is registered at the input (an event of cycle C is in
// src_q in C+1), so no unit logic reaches the sum; the vectors are summed event by event in
// C+1, where each counter registers the increment of its event (inc_q), gated by its bit of
// mcountinhibit (all ones in debug mode with dcsr.stopcount) and the selector's MINH, SINH or
// UINH bit as they were in C-1 (a unit reports a retirement's events the cycle after it), and
// adds it in C+2. minstret takes csr_i.instret (the commit broadcast's retirements, gated
// likewise) registered; mcycle one a cycle. Read: csr_i.rd_addr is answered in the same cycle
// for the machine counters (0xB00..0xB1F), their user aliases (0xC00..0xC1F without time) and
// the selectors (0x323..0x33F), counters as the register plus its pending increment: events
// reported up to R-2 for a read in cycle R (mcycle: the cycles up to R-1); counters and
// selectors beyond the implemented ones read zero. Write: applied at the end of the cycle W
// of wr_valid; it replaces the increments of W (mcycle), of the retirements of W (minstret),
// and of the events reported in W-1..W+1 (programmable counters). A counter that wraps sets
// its OF bit two cycles after its events, and csr_i.ovf_set (LCOFIP) if OF was clear.
module wh_hpm
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_csr_pkg::*;
#(
    parameter int unsigned NumSources = 1  // event vectors summed by the input stage
) (
    input logic                          clk_i,
    input logic                          rst_i,
          wh_hpm_if.hpm                  csr_i,    // counter access from the CSR file
    // Event vectors, one per unit: the increment of each event in this cycle
    input perf_inc_t    [NumSources-1:0] events_i
);

  localparam int unsigned InhibitCy = 0;
  localparam int unsigned InhibitIr = 2;
  localparam int unsigned FirstHpm = 3;
  localparam int unsigned EventBits = $bits(perf_event_e);

  if (FirstHpm + HpmCounters > 32 || NumSources < 1) begin : gen_count_check
    $error("wh_hpm: at most 29 programmable counters and at least one event source");
  end

  // ------------------------------------------------------------------------------------
  // Input stage: the units' vectors registered, then summed event by event. Each event has
  // one owning unit, but the sum keeps the count right should two units drive it.
  // ------------------------------------------------------------------------------------
  perf_inc_t [NumSources-1:0] src_q;
  perf_inc_t                  merged;  // events of the previous cycle
  logic      [          31:0] inhibit_q;  // mcountinhibit of the previous cycle
  logic      [          31:0] inhibit_q2;  // ... and of the cycle before
  priv_e                      priv_q;  // privilege of the previous cycle
  priv_e                      priv_q2;  // ... and of the cycle before

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      src_q      <= '0;
      inhibit_q  <= '1;
      inhibit_q2 <= '1;
      priv_q     <= PRIV_M;
      priv_q2    <= PRIV_M;
    end else begin
      src_q      <= events_i;
      inhibit_q  <= csr_i.inhibit;
      inhibit_q2 <= inhibit_q;
      priv_q     <= csr_i.priv;
      priv_q2    <= priv_q;
    end
  end

  always_comb begin
    for (int e = 0; e < NumPerfEvents; e++) begin
      merged[e] = '0;
      for (int u = 0; u < NumSources; u++) begin
        merged[e] = merged[e] + src_q[u][e];
      end
    end
  end

  xlen_t                                  mcycle_q;
  xlen_t                                  minstret_q;
  xlen_t [HpmCounters-1:0]                counter_q;
  xlen_t                                  mcycle;  // with the pending increment
  xlen_t                                  minstret;
  xlen_t [HpmCounters-1:0]                counter;
  logic  [HpmCounters-1:0][EventBits-1:0] event_q;
  logic  [HpmCounters-1:0]                of_q;  // overflow
  logic  [HpmCounters-1:0]                minh_q;  // not counting in M
  logic  [HpmCounters-1:0]                sinh_q;  // not counting in S
  logic  [HpmCounters-1:0]                uinh_q;  // not counting in U
  logic  [HpmCounters-1:0]                overflow;  // wrapped to zero in this cycle

  // ------------------------------------------------------------------------------------
  // Read
  // ------------------------------------------------------------------------------------
  function automatic xlen_t selector(int i);
    xlen_t r;
    r               = 64'(event_q[i]);
    r[HpmeventOf]   = of_q[i];
    r[HpmeventMinh] = minh_q[i];
    r[HpmeventSinh] = sinh_q[i];
    r[HpmeventUinh] = uinh_q[i];
    return r;
  endfunction

  logic [4:0] idx;
  logic       is_counter;
  logic       is_event;

  assign idx = csr_i.rd_addr[4:0];
  assign is_counter = (csr_i.rd_addr[11:5] == CSR_MCYCLE[11:5]) ||
                      ((csr_i.rd_addr[11:5] == CSR_CYCLE[11:5]) && (idx != 5'd1));
  assign is_event = (csr_i.rd_addr[11:5] == CSR_MCOUNTINHIBIT[11:5]) && (idx >= 5'd3);

  // A read returns the register plus its registered increment (the sum the counter is
  // loaded with), computed for every counter before the address selects one, so the read
  // path holds no event logic; events still in the input register are seen a cycle later.
  logic [HpmCounters-1:0][2:0] inc_d;  // increments registered at the end of this cycle
  logic [HpmCounters-1:0][2:0] inc_q;  // increments added at the end of this cycle
  logic                        cycle_inc_q;  // pending increments of mcycle and minstret
  logic [            2:0]      instret_inc_q;

  always_comb begin
    csr_i.rd_hit  = is_event || (is_counter && (idx != 5'd1));
    csr_i.rd_data = '0;
    if (is_counter) begin
      if (idx == 5'd0) begin
        csr_i.rd_data = mcycle;
      end else if (idx == 5'd2) begin
        csr_i.rd_data = minstret;
      end
    end
    for (int i = 0; i < HpmCounters; i++) begin
      if (idx == 5'(FirstHpm + i)) begin
        if (is_counter) csr_i.rd_data = counter[i];
        if (is_event) csr_i.rd_data = selector(i);
      end
    end
  end

  // ------------------------------------------------------------------------------------
  // Count and write
  // ------------------------------------------------------------------------------------
  logic [4:0] widx;
  logic       wr_counter;
  logic       wr_event;

  assign widx       = csr_i.wr_addr[4:0];
  assign wr_counter = csr_i.wr_valid && (csr_i.wr_addr[11:5] == CSR_MCYCLE[11:5]);
  assign wr_event   = csr_i.wr_valid && (csr_i.wr_addr[11:5] == CSR_MCOUNTINHIBIT[11:5]);

  logic wr_mcycle;
  logic wr_minstret;
  logic wr_minstret_q;  // the writing instruction's retirement arrives a cycle later

  assign wr_mcycle   = wr_counter && (widx == 5'd0);
  assign wr_minstret = wr_counter && (widx == 5'd2);

  // A write takes the place of its cycle's increment. csr_i.instret carries the retirements
  // decided in the previous cycle, so it is gated by the inhibit bit of that cycle, and the
  // writing instruction's own retirement comes in the cycle after the write.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      cycle_inc_q   <= 1'b0;
      instret_inc_q <= '0;
      wr_minstret_q <= 1'b0;
    end else begin
      cycle_inc_q <= !csr_i.inhibit[InhibitCy] && !wr_mcycle;
      instret_inc_q <= (inhibit_q[InhibitIr] || wr_minstret || wr_minstret_q) ? 3'd0 :
                       csr_i.instret;
      wr_minstret_q <= wr_minstret;
    end
  end

  assign mcycle   = mcycle_q + 64'(cycle_inc_q);
  assign minstret = minstret_q + 64'(instret_inc_q);

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      mcycle_q <= '0;
    end else if (wr_mcycle) begin
      mcycle_q <= csr_i.wr_data;
    end else if (cycle_inc_q) begin
      mcycle_q <= mcycle;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      minstret_q <= '0;
    end else if (wr_minstret) begin
      minstret_q <= csr_i.wr_data;
    end else if (instret_inc_q != '0) begin
      minstret_q <= minstret;
    end
  end

  // Privilege filter of each selector. A unit reports an event of a retirement (or of a
  // classified slot) in the cycle after it, so the events of cycle C are filtered with the
  // privilege and mcountinhibit of C-1: those the retiring instruction had.
  logic [HpmCounters-1:0] mode_inhibit;
  always_comb begin
    unique case (priv_q2)
      PRIV_M:  mode_inhibit = minh_q;
      PRIV_S:  mode_inhibit = sinh_q;
      default: mode_inhibit = uinh_q;
    endcase
  end

  for (genvar i = 0; i < HpmCounters; i++) begin : gen_counter
    logic [2:0] inc;
    logic       count_en;
    logic       wr_this_counter;
    logic       wr_this_counter_q;  // the two cycles after a write of the counter
    logic       wr_this_counter_q2;
    logic       wr_this_event;
    logic       carry;

    assign inc = (event_q[i] < EventBits'(NumPerfEvents)) ? merged[event_q[i]] : 3'd0;
    assign count_en = !inhibit_q2[FirstHpm+i] && !mode_inhibit[i];
    assign wr_this_counter = wr_counter && (widx == 5'(FirstHpm + i));
    assign wr_this_event = wr_event && (widx == 5'(FirstHpm + i));
    // A write in cycle W replaces the events of W-1 (pending), W and W+1 (the writing
    // instruction's own retirement is reported in W+1).
    assign inc_d[i] = (count_en && !wr_this_counter && !wr_this_counter_q && !wr_this_counter_q2)
        ? inc : 3'd0;

    always_ff @(posedge clk_i) begin
      if (rst_i) begin
        inc_q[i]           <= '0;
        wr_this_counter_q  <= 1'b0;
        wr_this_counter_q2 <= 1'b0;
      end else begin
        inc_q[i]           <= inc_d[i];
        wr_this_counter_q  <= wr_this_counter;
        wr_this_counter_q2 <= wr_this_counter_q;
      end
    end

    // The pending increment wraps the counter in this cycle; a write now does not undo it,
    // as its events came before the write.
    assign {carry, counter[i]} = {1'b0, counter_q[i]} + 65'(inc_q[i]);
    assign overflow[i] = carry;

    always_ff @(posedge clk_i) begin
      if (rst_i) begin
        counter_q[i] <= '0;
      end else if (wr_this_counter) begin
        counter_q[i] <= csr_i.wr_data;
      end else if (inc_q[i] != '0) begin
        counter_q[i] <= counter[i];
      end
    end

    // Selectors beyond the event list are stored as zero (count nothing).
    always_ff @(posedge clk_i) begin
      if (rst_i) begin
        event_q[i] <= '0;
        minh_q[i]  <= 1'b0;
        sinh_q[i]  <= 1'b0;
        uinh_q[i]  <= 1'b0;
      end else if (wr_this_event) begin
        event_q[i] <= (csr_i.wr_data[HpmeventSelHi:0] < 58'(NumPerfEvents)) ?
                      EventBits'(csr_i.wr_data) : '0;
        minh_q[i] <= csr_i.wr_data[HpmeventMinh];
        sinh_q[i] <= csr_i.wr_data[HpmeventSinh];
        uinh_q[i] <= csr_i.wr_data[HpmeventUinh];
      end
    end

    // An overflow in the cycle of a selector write sets OF after the write.
    always_ff @(posedge clk_i) begin
      if (rst_i) begin
        of_q[i] <= 1'b0;
      end else if (wr_this_event || overflow[i]) begin
        of_q[i] <= (wr_this_event && csr_i.wr_data[HpmeventOf]) || overflow[i];
      end
    end
  end

  always_comb begin
    csr_i.ovf = '0;
    csr_i.ovf[FirstHpm+:HpmCounters] = of_q;
  end
  assign csr_i.ovf_set = ((overflow & ~of_q) != '0);

endmodule
