// Bench side of the core's interrupt and time inputs and its WFI output (core clock domain),
// and the monitor of the lines as the core's CSR file sees them.
interface wh_tb_irq_if (
    input logic clk
);
  logic        m_ext;
  logic        m_timer;
  logic        m_soft;
  logic        s_ext;
  logic        s_timer;
  logic        s_soft;
  logic [63:0] mtime;
  logic        wfi;
  // Monitor of the core's CSR file: the platform lines after its synchronizer
  // ({m_ext, m_timer, m_soft, s_ext}, what mip shows) and its CSR read strobe.
  logic [ 3:0] csr_lines;
  logic        csr_read;
endinterface
