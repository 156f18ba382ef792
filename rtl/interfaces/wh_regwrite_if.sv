// Register-file write ports from units outside the execute block (the load pipes): value
// `data` for physical register `preg` in the cycle `valid` is high. The execute block writes
// it at the end of the cycle and offers it on its write-back bypass in the same cycle.
interface wh_regwrite_if #(
    parameter int unsigned N = 1
);
  import wh_pkg::*;

  logic  [N-1:0] valid;
  preg_t [N-1:0] preg;
  xlen_t [N-1:0] data;

  modport source(output valid, output preg, output data);
  modport exec(input valid, input preg, input data);
endinterface
