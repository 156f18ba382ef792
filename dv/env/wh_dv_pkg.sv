// Verification environment package: agents, monitor, scoreboard, watchdog, random program
// generator and the test class of the top-level bench, one class per file.
package wh_dv_pkg;
  import wh_model_pkg::*;

  `include "wh_program.sv"
  `include "wh_perf_report.sv"

endpackage
