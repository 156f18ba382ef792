rtl/biu/wh_biu_pkg.sv
rtl/biu/wh_biu_id_table.sv
rtl/biu/wh_biu_read.sv
rtl/biu/wh_biu_write.sv
rtl/biu/wh_biu_slice.sv
rtl/biu/wh_biu_skid.sv
rtl/biu/wh_biu_inflight.sv
rtl/biu/wh_biu.sv
