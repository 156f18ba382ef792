[options]
mode prove
depth 4

[engines]
smtbmc

[script]
read_slang --top wh_age_matrix_formal wh_age_matrix.sv wh_age_matrix_formal.sv
prep -top wh_age_matrix_formal

[files]
../../rtl/common/wh_age_matrix.sv
wh_age_matrix_formal.sv
