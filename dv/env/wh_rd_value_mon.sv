// Bench monitor of the destination values of retiring instructions, bound into wh_core
// (wh_rd_value_mon_bind.sv). The core's commit trace carries no register values; this
// monitor keeps a copy of the physical register file, written from the file's write ports,
// and reads it for the destination register of each instruction the commit interface retires.
// Latency: the values of the instructions retiring in cycle C are in rd_data_q from C+1, the
// cycle the commit trace register shows them; a write in cycle C is visible to retirements
// from C+1, as in the register file. No handshakes (inputs only).
module wh_rd_value_mon
  import wh_pkg::*;
  import wh_cfg_pkg::*;
#(
    parameter int unsigned NumWrite = 6
) (
    input logic                    clk_i,
    // Register-file write ports
    input logic  [   NumWrite-1:0] wr_en_i,
    input preg_t [   NumWrite-1:0] wr_addr_i,
    input xlen_t [   NumWrite-1:0] wr_data_i,
    // Retirement: slots retiring this cycle and their destination registers
    input logic  [CommitWidth-1:0] retire_i,
    input preg_t [CommitWidth-1:0] rd_preg_i
);

  xlen_t                   regs      [PhysRegs];
  xlen_t [CommitWidth-1:0] rd_data_q;

  // Both updates are nonblocking: a retirement reads the copy as the cycle began.
  always @(posedge clk_i) begin
    for (int j = 0; j < CommitWidth; j++) begin
      if (retire_i[j]) rd_data_q[j] <= regs[rd_preg_i[j]];
    end
    for (int w = 0; w < NumWrite; w++) begin
      if (wr_en_i[w]) regs[wr_addr_i[w]] <= wr_data_i[w];
    end
  end

endmodule
