// Performance events of one unit: per cycle, the increment of each event the unit owns
// (zero for the events it does not own). wh_core merges the units' vectors for the monitor.
interface wh_perf_if;
  import wh_pkg::*;

  perf_inc_t inc;

  modport source(output inc);
  modport monitor(input inc);
endinterface
