dv/assertions/fetch/wh_fetch_chk.sv
dv/assertions/fetch/wh_fetch_bind.sv
