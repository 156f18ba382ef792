dv/assertions/dcache/wh_dcache_chk.sv
dv/assertions/dcache/wh_dcache_bind.sv
