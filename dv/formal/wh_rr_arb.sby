[options]
mode prove
depth 12

[engines]
smtbmc

[script]
read_slang --top wh_rr_arb_formal wh_rr_arb.sv wh_rr_arb_formal.sv
prep -top wh_rr_arb_formal

[files]
../../rtl/common/wh_rr_arb.sv
wh_rr_arb_formal.sv
