dv/assertions/icache/wh_icache_chk.sv
dv/assertions/icache/wh_icache_bind.sv
