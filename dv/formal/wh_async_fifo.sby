[options]
mode prove
depth 16
multiclock on

[engines]
abc pdr

[script]
read_slang --top wh_async_fifo_formal wh_sync.sv wh_async_fifo.sv wh_async_fifo_formal.sv
prep -top wh_async_fifo_formal
memory_map

[files]
../../rtl/common/wh_sync.sv
../../rtl/common/wh_async_fifo.sv
wh_async_fifo_formal.sv
