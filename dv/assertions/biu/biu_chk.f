dv/assertions/biu/wh_biu_chk.sv
dv/assertions/biu/wh_biu_id_table_chk.sv
dv/assertions/biu/wh_biu_write_chk.sv
dv/assertions/biu/wh_biu_order_chk.sv
dv/assertions/biu/wh_biu_axi_id_chk.sv
dv/assertions/biu/wh_biu_stale_chk.sv
dv/assertions/biu/wh_biu_bind.sv
