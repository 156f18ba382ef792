// Read ports of the physical register file for commit: the ROB presents the registers of
// SFENCE.VMA's rs1 and rs2 at the head and receives their values in the same cycle. Their
// producers have retired (SFENCE.VMA drains before it), so the values are in the file.
interface wh_prf_read_if #(
    parameter int unsigned N = 1
);
  import wh_pkg::*;

  preg_t [N-1:0] addr;
  xlen_t [N-1:0] data;

  modport reader(output addr, input data);
  modport prf(input addr, output data);
endinterface
