rtl/perf/wh_hpm.sv
