[options]
mode prove
depth 12

[engines]
smtbmc

[script]
read_slang --top wh_fifo_formal wh_fifo.sv wh_fifo_formal.sv
prep -top wh_fifo_formal

[files]
../../rtl/common/wh_fifo.sv
wh_fifo_formal.sv
