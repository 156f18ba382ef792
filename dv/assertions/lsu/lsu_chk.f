dv/assertions/lsu/wh_lsu_chk.sv
dv/assertions/lsu/wh_lsu_bind.sv
