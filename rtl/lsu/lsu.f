rtl/lsu/wh_lsu_pkg.sv
rtl/lsu/wh_lsu_ring.sv
rtl/lsu/wh_lsu_trig.sv
rtl/lsu/wh_lsu_ldtrig.sv
rtl/lsu/wh_lsu_pipe.sv
rtl/lsu/wh_lsu_tlb_link.sv
rtl/lsu/wh_lsu_dc_link.sv
rtl/lsu/wh_lsu_lq.sv
rtl/lsu/wh_lsu_sq.sv
rtl/lsu/wh_lsu_ssp.sv
rtl/lsu/wh_lsu_viol.sv
rtl/lsu/wh_lsu_head.sv
rtl/lsu/wh_lsu.sv
