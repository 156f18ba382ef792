rtl/dcache/wh_dcache_pkg.sv
rtl/dcache/wh_dcache_amo.sv
rtl/dcache/wh_dcache_load_pipe.sv
rtl/dcache/wh_dcache_load.sv
rtl/dcache/wh_dcache_mshr.sv
rtl/dcache/wh_dcache_wbb.sv
rtl/dcache/wh_dcache_store_pipe.sv
rtl/dcache/wh_dcache_store_serial.sv
rtl/dcache/wh_dcache_store.sv
rtl/dcache/wh_dcache_banks.sv
rtl/dcache/wh_dcache_ar.sv
rtl/dcache/wh_dcache_prefetch.sv
rtl/dcache/wh_dcache_fill.sv
rtl/dcache/wh_dcache.sv
