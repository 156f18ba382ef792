rtl/icache/wh_icache_miss.sv
rtl/icache/wh_icache.sv
