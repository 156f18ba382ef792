// Verification environment package: agents, monitor, scoreboard, watchdog, random program
// generator and the test class of the top-level bench, one class per file.
package wh_dv_pkg;
  import wh_model_pkg::*;

  // Counts of the corner-case cover points bound into the core (wh_core_cov), by name, kept
  // up to date by the cover module during the run; empty when the core has none bound.
  longint unsigned core_cover[string];

  // remote_bitbang JTAG server, dv/tb/wh_jtag_rbb.c: request codes of wh_rbb_next().
  localparam int RbbNone = -1;
  localparam int RbbRead = 8;
  localparam int RbbReset = 16;
  localparam int RbbQuit = 32;
  import "DPI-C" function int wh_rbb_open(input int port);
  import "DPI-C" function int wh_rbb_next();
  import "DPI-C" function void wh_rbb_tdo(input int tdo);
  import "DPI-C" function void wh_rbb_close();

  `include "wh_platform.sv"
  `include "wh_console.sv"
  `include "wh_console_uart.sv"
  `include "wh_irq_scheduler.sv"
  `include "wh_irq_device.sv"
  `include "wh_program.sv"
  `include "wh_platform_mem.sv"
  `include "wh_perf_report.sv"
  `include "wh_axi_slave.sv"
  `include "wh_irq_agent.sv"
  `include "wh_jtag_driver.sv"
  `include "wh_debug_agent.sv"
  `include "wh_rbb_agent.sv"
  `include "wh_rv_asm.sv"
  `include "wh_commit_monitor.sv"
  `include "wh_irq_checker.sv"
  `include "wh_rand_priv_cover.sv"
  `include "wh_etrace_checker.sv"
  `include "wh_coverage.sv"
  typedef class wh_counter_check;
  `include "wh_scoreboard.sv"
  `include "wh_counter_check.sv"
  `include "wh_watchdog.sv"
  typedef class wh_rand_mem_seq;
  `include "wh_rand_program.sv"
  `include "wh_debug_seq.sv"
  `include "wh_debug_halt_test.sv"
  `include "wh_debug_reset_test.sv"
  `include "wh_debug_abstract_test.sv"
  `include "wh_debug_progbuf_test.sv"
  `include "wh_debug_dmrom_test.sv"
  `include "wh_debug_sba_test.sv"
  `include "wh_debug_step_test.sv"
  `include "wh_debug_trigger_test.sv"
  `include "wh_debug_dtrig_test.sv"
  `include "wh_debug_ndmreset_test.sv"
  `include "wh_debug_mode_test.sv"
  `include "wh_debug_tests.sv"
  `include "wh_rand_mem_seq.sv"
  `include "wh_rand_page_table.sv"
  `include "wh_rand_trap_gen.sv"
  `include "wh_rand_priv_body.sv"
  `include "wh_rand_priv_program.sv"
  `include "wh_error_inject.sv"
  `include "wh_test.sv"

endpackage
