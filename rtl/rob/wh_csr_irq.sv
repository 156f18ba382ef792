// Interrupt registers of the CSR file: mip, mie, mideleg, sip, sie and the Sstc stimecmp, and
// the choice of the interrupt to take.
// Inputs: the platform lines pass through wh_sync (2 core cycles) before any use; time_i is
// the platform time already in the core clock domain; the supervisor timer comparison
// (time >= stimecmp) is registered, so STIP follows time or a stimecmp write one cycle later.
// Read: rd_addr_i is answered combinationally; rmw_data_o is the value a CSRRS/CSRRC
// modifies (for mip the software-writable SEIP bit alone, not its OR with the line).
// Write: wr_*_i at the end of its cycle (the CSR file registers the commit's write once, so
// it lands one cycle after the commit). A counter overflow (lcofi_set_i) sets LCOFIP;
// one signalled after the CSR instruction read mip or sip is kept by that instruction's write.
// Decision: irq_valid_o, irq_cause_o and wfi_wake_o are registered, one cycle after the state
// that raises them (lines, enables, privilege, masks). Every change of an enable, the
// privilege or the mask comes with a pipeline flush, so the ROB holds nothing in that cycle
// and the next, and no decision sees the old value. A pending bit can fall without a flush
// (a line released by its device): irq_valid_o also needs the chosen cause still pending.
module wh_csr_irq
  import wh_pkg::*;
  import wh_csr_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_i,
    // Platform interrupt lines, level, not synchronized
    input  logic            irq_m_ext_i,
    input  logic            irq_m_timer_i,
    input  logic            irq_m_soft_i,
    input  logic            irq_s_ext_i,
    // Other interrupt sources
    input  xlen_t           time_i,         // platform time, core clock domain
    input  logic            stce_i,         // menvcfg.STCE
    input  logic            lcofi_set_i,    // an hpm counter overflowed with OF clear
    input  logic            bus_err_i,      // the bus-error record is valid
    // Enables
    input  priv_e           priv_i,
    input  logic            mstatus_mie_i,
    input  logic            mstatus_sie_i,
    input  logic            masked_i,       // no interrupt (debug mode, single step)
    // CSR access
    input  logic            rd_valid_i,     // a CSR instruction reads in this cycle
    input  csr_addr_t       rd_addr_i,
    output xlen_t           rd_data_o,
    output xlen_t           rmw_data_o,
    output logic            rd_hit_o,
    input  logic            wr_valid_i,
    input  csr_addr_t       wr_addr_i,
    input  xlen_t           wr_data_i,
    // Decision
    output logic            irq_valid_o,    // an enabled interrupt is pending
    output logic      [4:0] irq_cause_o,
    output logic            wfi_wake_o,     // mip & mie is not zero
    output irq_vec_t        mideleg_o
);

  localparam int unsigned NumLines = 4;

  irq_vec_t                mie_q;
  irq_vec_t                mideleg_q;
  irq_vec_t                mip_sw_q;  // software-writable SSIP, STIP, SEIP, LCOFIP
  xlen_t                   stimecmp_q;
  logic                    stimer_q;  // time >= stimecmp, registered
  logic                    lcof_new_q;  // an overflow came after the last CSR read

  // ------------------------------------------------------------------------------------
  // Platform lines, synchronized
  // ------------------------------------------------------------------------------------
  logic     [NumLines-1:0] lines_raw;
  logic     [NumLines-1:0] lines;
  logic                    m_ext;
  logic                    m_timer;
  logic                    m_soft;
  logic                    s_ext;

  assign lines_raw = {irq_m_ext_i, irq_m_timer_i, irq_m_soft_i, irq_s_ext_i};

  wh_sync #(
      .Width(NumLines)
  ) i_line_sync (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .d_i  (lines_raw),
      .q_o  (lines)
  );

  assign {m_ext, m_timer, m_soft, s_ext} = lines;

  // ------------------------------------------------------------------------------------
  // mip: machine lines read-only; SEIP is the software bit OR the line; STIP is the
  // comparison with Sstc enabled, else the software bit; bit 24 follows the bus-error record.
  // ------------------------------------------------------------------------------------
  irq_vec_t mip;
  irq_vec_t mip_rmw;

  always_comb begin
    mip              = '0;
    mip[IrqMei]      = m_ext;
    mip[IrqMti]      = m_timer;
    mip[IrqMsi]      = m_soft;
    mip[IrqSei]      = s_ext || mip_sw_q[IrqSei];
    mip[IrqSti]      = stce_i ? stimer_q : mip_sw_q[IrqSti];
    mip[IrqSsi]      = mip_sw_q[IrqSsi];
    mip[IrqLcofi]    = mip_sw_q[IrqLcofi];
    mip[IrqBusError] = bus_err_i;
    mip_rmw          = mip;
    mip_rmw[IrqSei]  = mip_sw_q[IrqSei];
  end

  always_comb begin
    rd_hit_o  = 1'b1;
    rd_data_o = '0;
    unique case (rd_addr_i)
      CSR_MIP:      rd_data_o = 64'(mip);
      CSR_MIE:      rd_data_o = 64'(mie_q);
      CSR_MIDELEG:  rd_data_o = 64'(mideleg_q);
      CSR_SIP:      rd_data_o = 64'(mip & mideleg_q);
      CSR_SIE:      rd_data_o = 64'(mie_q & mideleg_q);
      CSR_STIMECMP: rd_data_o = stimecmp_q;
      default:      rd_hit_o = 1'b0;
    endcase
    rmw_data_o = (rd_addr_i == CSR_MIP) ? 64'(mip_rmw) : rd_data_o;
  end

  // ------------------------------------------------------------------------------------
  // Writes at commit
  // ------------------------------------------------------------------------------------
  irq_vec_t wv;
  irq_vec_t mip_wmask;
  irq_vec_t sw_next;
  logic     lcof_set;

  assign wv = wr_data_i[IrqBits-1:0];
  assign lcof_set = lcofi_set_i || lcof_new_q;

  // With Sstc enabled STIP is read-only in mip: its software bit keeps its value.
  always_comb begin
    mip_wmask = MipWMask;
    if (stce_i) begin
      mip_wmask[IrqSti] = 1'b0;
    end
    sw_next = mip_sw_q;
    if (wr_valid_i && (wr_addr_i == CSR_MIP)) begin
      sw_next = (mip_sw_q & ~mip_wmask) | (wv & mip_wmask);
    end else if (wr_valid_i && (wr_addr_i == CSR_SIP)) begin
      sw_next = (mip_sw_q & ~(mideleg_q & SipWMask)) | (wv & mideleg_q & SipWMask);
    end
    if (lcof_set) begin
      sw_next[IrqLcofi] = 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      mip_sw_q <= '0;
    end else begin
      mip_sw_q <= sw_next;
    end
  end

  // An overflow between a read of mip or sip and the write of the same instruction must not
  // be lost by a write computed from the old value.
  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      lcof_new_q <= 1'b0;
    end else if (rd_valid_i) begin
      lcof_new_q <= lcofi_set_i;
    end else if (lcofi_set_i) begin
      lcof_new_q <= 1'b1;
    end else if (wr_valid_i) begin
      lcof_new_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      mie_q     <= '0;
      mideleg_q <= '0;
    end else if (wr_valid_i) begin
      unique case (wr_addr_i)
        CSR_MIE:     mie_q <= wv & IrqMask;
        CSR_SIE:     mie_q <= (mie_q & ~mideleg_q) | (wv & mideleg_q);
        CSR_MIDELEG: mideleg_q <= wv & SIrqMask;
        default:     ;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      stimecmp_q <= '0;
    end else if (wr_valid_i && (wr_addr_i == CSR_STIMECMP)) begin
      stimecmp_q <= wr_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      stimer_q <= 1'b0;
    end else begin
      stimer_q <= (time_i >= stimecmp_q);
    end
  end

  // ------------------------------------------------------------------------------------
  // Interrupt to take: machine-level (not delegated) before supervisor-level
  // ------------------------------------------------------------------------------------
  irq_vec_t pending;
  irq_vec_t m_enabled;
  irq_vec_t s_enabled;
  logic     m_ie;
  logic     s_ie;

  assign pending   = mip & mie_q;
  assign m_ie      = (priv_i != PRIV_M) || mstatus_mie_i;
  assign s_ie      = (priv_i == PRIV_U) || ((priv_i == PRIV_S) && mstatus_sie_i);
  assign m_enabled = pending & ~mideleg_q & {IrqBits{m_ie}};
  assign s_enabled = pending & mideleg_q & {IrqBits{s_ie}};
  assign mideleg_o = mideleg_q;

  logic       irq_valid_q;
  logic [4:0] irq_cause_q;
  logic       wfi_wake_q;

  always_ff @(posedge clk_i) begin
    if (rst_i) begin
      irq_valid_q <= 1'b0;
      irq_cause_q <= '0;
      wfi_wake_q  <= 1'b0;
    end else begin
      irq_valid_q <= !masked_i && ((m_enabled != '0) || (s_enabled != '0));
      irq_cause_q <= (m_enabled != '0) ? irq_pick(m_enabled) : irq_pick(s_enabled);
      wfi_wake_q  <= (pending != '0);
    end
  end

  assign irq_valid_o = irq_valid_q && pending[irq_cause_q];
  assign irq_cause_o = irq_cause_q;
  assign wfi_wake_o  = wfi_wake_q;

endmodule
