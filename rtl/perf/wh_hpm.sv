// Performance monitor: mcycle, minstret and HpmCounters programmable counters
// (mhpmcounter3.., selected by mhpmevent3..). Each cycle a counter takes the increment of the
// event its selector names (0..CommitWidth from the merged unit vectors), unless its bit of
// csr_i.inhibit is set (mcountinhibit, all ones in debug mode with dcsr.stopcount) or the
// selector's MINH, SINH or UINH bit names the privilege of the cycle (Sscofpmf); mcycle takes
// one, minstret the retirements of the cycle. Latency: the increments of cycle C are
// registered and added in C+1, so that the commit decision and the event sources do not
// reach the 64-bit adders; the value read (and the base of the next count) is the register
// plus its pending increment, which holds every event up to C-1 exactly as if added in C-1.
// A programmable counter that wraps to zero sets its selector's OF bit (one cycle after its
// events); if OF was clear, csr_i.ovf_set requests the counter-overflow interrupt (LCOFIP)
// in the same cycle.
// Read: csr_i.rd_addr is answered in the same cycle for the machine counters (0xB00..0xB1F),
// their user aliases (0xC00..0xC1F without time) and the selectors (0x323..0x33F);
// counters and selectors beyond the implemented ones read zero. Write: applied at the end of
// the cycle of wr_valid and taking the place of that cycle's increment.
module wh_hpm
  import wh_pkg::*;
  import wh_cfg_pkg::*;
  import wh_csr_pkg::*;
(
    input logic              clk_i,
    input logic              rst_i,
          wh_hpm_if.hpm      csr_i,    // counter access from the CSR file
          wh_perf_if.monitor events_i  // merged events of all units
);

  localparam int unsigned InhibitCy = 0;
  localparam int unsigned InhibitIr = 2;
  localparam int unsigned FirstHpm = 3;
  localparam int unsigned EventBits = $bits(perf_event_e);

  if (FirstHpm + HpmCounters > 32) begin : gen_count_check
    $error("wh_hpm: at most 29 programmable counters");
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

  logic       wr_mcycle;
  logic       wr_minstret;
  logic       cycle_inc_q;  // pending increments, added in the next cycle
  logic [2:0] instret_inc_q;

  assign wr_mcycle   = wr_counter && (widx == 5'd0);
  assign wr_minstret = wr_counter && (widx == 5'd2);

  // A write takes the place of its cycle's increment.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      cycle_inc_q   <= 1'b0;
      instret_inc_q <= '0;
    end else begin
      cycle_inc_q   <= !csr_i.inhibit[InhibitCy] && !wr_mcycle;
      instret_inc_q <= (csr_i.inhibit[InhibitIr] || wr_minstret) ? 3'd0 : csr_i.instret;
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

  // Privilege filter of each selector for the privilege of this cycle.
  logic [HpmCounters-1:0] mode_inhibit;
  always_comb begin
    unique case (csr_i.priv)
      PRIV_M:  mode_inhibit = minh_q;
      PRIV_S:  mode_inhibit = sinh_q;
      default: mode_inhibit = uinh_q;
    endcase
  end

  for (genvar i = 0; i < HpmCounters; i++) begin : gen_counter
    logic [2:0] inc;
    logic [2:0] inc_q;  // pending increment, counted in the cycle of its events
    logic       count_en;
    logic       wr_this_counter;
    logic       wr_this_event;
    logic       carry;

    assign inc = (event_q[i] < EventBits'(NumPerfEvents)) ? events_i.inc[event_q[i]] : 3'd0;
    assign count_en = !csr_i.inhibit[FirstHpm+i] && !mode_inhibit[i];
    assign wr_this_counter = wr_counter && (widx == 5'(FirstHpm + i));
    assign wr_this_event = wr_event && (widx == 5'(FirstHpm + i));

    always_ff @(posedge clk_i) begin
      if (rst_i) begin
        inc_q <= '0;
      end else begin
        inc_q <= (count_en && !wr_this_counter) ? inc : 3'd0;
      end
    end

    // The pending increment wraps the counter in this cycle; a write now does not undo it,
    // as its events came before the write.
    assign {carry, counter[i]} = {1'b0, counter_q[i]} + 65'(inc_q);
    assign overflow[i] = carry;

    always_ff @(posedge clk_i) begin
      if (rst_i) begin
        counter_q[i] <= '0;
      end else if (wr_this_counter) begin
        counter_q[i] <= csr_i.wr_data;
      end else if (inc_q != '0) begin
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
