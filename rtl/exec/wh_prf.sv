// Physical register file: PhysRegs registers of XLEN bits, NumRead combinational read ports
// and NumWrite write ports.
// Latency: a read returns the contents in the same cycle; a write takes effect at the end of
// the cycle, so a read of a register written in the same cycle returns the old value (the
// bypass network covers that cycle).
// Handshakes: none. Rename guarantees that at most one write port addresses a register in a
// cycle; the checker asserts it.
// The storage is a flop array, not a RAM wrapper: the one- and two-port wrappers cannot give
// NumRead reads and NumWrite writes in one cycle. Registers have write enables and no reset.
module wh_prf
  import wh_pkg::*;
#(
    parameter int unsigned NumRead  = 2,
    parameter int unsigned NumWrite = 1
) (
    input  logic                 clk_i,
    // Read ports
    input  preg_t [ NumRead-1:0] rd_addr_i,
    output xlen_t [ NumRead-1:0] rd_data_o,
    // Write ports
    input  logic  [NumWrite-1:0] wr_en_i,
    input  preg_t [NumWrite-1:0] wr_addr_i,
    input  xlen_t [NumWrite-1:0] wr_data_i
);

  import wh_cfg_pkg::PhysRegs;

  if (NumRead == 0 || NumWrite == 0) begin : gen_param_check
    $error("wh_prf: NumRead and NumWrite must be at least 1");
  end

  // Register contents, gathered for the read multiplexers.
  xlen_t [PhysRegs-1:0] regs;

  for (genvar r = 0; r < PhysRegs; r++) begin : gen_reg
    logic  [NumWrite-1:0] wr_sel;
    logic                 wr_en;
    xlen_t                wr_data;
    xlen_t                value_q;

    // One-hot write select: at most one port writes register r in a cycle.
    always_comb begin
      wr_data = '0;
      for (int unsigned w = 0; w < NumWrite; w++) begin
        wr_sel[w] = wr_en_i[w] && (wr_addr_i[w] == preg_t'(r));
        wr_data   = wr_data | ({XLEN{wr_sel[w]}} & wr_data_i[w]);
      end
    end

    assign wr_en = |wr_sel;

    always_ff @(posedge clk_i) begin
      if (wr_en) begin
        value_q <= wr_data;
      end
    end

    assign regs[r] = value_q;
  end

  for (genvar p = 0; p < NumRead; p++) begin : gen_read
    assign rd_data_o[p] = regs[rd_addr_i[p]];
  end

endmodule
