// Read ports of the physical register file for the commit trace: the ROB presents the
// destination registers of the instructions retiring this cycle and receives their values in
// the same cycle. Completion is reported no earlier than the register-file write, so a
// retiring instruction's value is always in the file.
interface wh_prf_read_if #(
    parameter int unsigned N = 1
);
  import wh_pkg::*;

  preg_t [N-1:0] addr;
  xlen_t [N-1:0] data;

  modport reader(output addr, input data);
  modport prf(input addr, output data);
endinterface
