rtl/common/wh_cfg_pkg.sv
rtl/common/wh_pkg.sv
rtl/common/wh_ram_1p.sv
rtl/common/wh_ram_2p.sv
rtl/common/wh_fifo.sv
