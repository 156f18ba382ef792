// Execute (port MDU) to the CSR file. A CSR instruction executes at the ROB head (the scheduler
// selects it only there), so its read here sees all older effects. The read
// value and `illegal` return in the same cycle; the write is held by the CSR file and applied
// when the instruction commits, so a flush before commit leaves no trace.
interface wh_csr_if;
  import wh_pkg::*;

  logic      valid;
  op_e       op;  // OP_CSRRW, OP_CSRRS, OP_CSRRC
  csr_addr_t addr;
  xlen_t     wdata;  // rs1 value or zero-extended uimm
  logic      write;  // CSRRW always; CSRRS/CSRRC when rs1/uimm is not zero
  rob_id_t   rob_id;
  xlen_t     rdata;
  logic      illegal;

  modport exec(
      output valid,
      output op,
      output addr,
      output wdata,
      output write,
      output rob_id,
      input rdata,
      input illegal
  );
  modport csr(
      input valid,
      input op,
      input addr,
      input wdata,
      input write,
      input rob_id,
      output rdata,
      output illegal
  );
endinterface
