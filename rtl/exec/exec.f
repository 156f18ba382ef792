rtl/exec/wh_exec_pkg.sv
rtl/exec/wh_prf.sv
rtl/exec/wh_bypass.sv
rtl/exec/wh_operand_read.sv
rtl/exec/wh_alu.sv
rtl/exec/wh_bru.sv
rtl/exec/wh_alu_lane.sv
rtl/exec/wh_csa_tree.sv
rtl/exec/wh_mul.sv
rtl/exec/wh_lzc.sv
rtl/exec/wh_div.sv
rtl/exec/wh_mdu.sv
rtl/exec/wh_branch_arb.sv
rtl/exec/wh_exec.sv
