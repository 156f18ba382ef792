rtl/decode/wh_decode_pkg.sv
rtl/decode/wh_rvc_expand.sv
rtl/decode/wh_instr_decode.sv
rtl/decode/wh_mop_table.sv
rtl/decode/wh_mop_form.sv
rtl/decode/wh_mop_pend.sv
rtl/decode/wh_decode_hold.sv
rtl/decode/wh_mop_detect.sv
rtl/decode/wh_decode.sv
