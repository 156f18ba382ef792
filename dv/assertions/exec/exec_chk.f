dv/assertions/exec/wh_exec_chk.sv
dv/assertions/exec/wh_alu_lane_chk.sv
dv/assertions/exec/wh_mdu_chk.sv
dv/assertions/exec/wh_div_chk.sv
dv/assertions/exec/wh_exec_bind.sv
