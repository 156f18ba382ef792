dv/assertions/common/wh_fifo_chk.sv
dv/assertions/common/wh_async_fifo_chk.sv
dv/assertions/common/wh_rr_arb_chk.sv
dv/assertions/common/wh_age_matrix_chk.sv
dv/assertions/common/wh_common_bind.sv
