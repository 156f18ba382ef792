rtl/common/wh_cfg_pkg.sv
rtl/common/wh_pkg.sv
rtl/common/asap7/wh_asap7_pkg.sv
rtl/common/asap7/wh_asap7_sram_1p.sv
rtl/common/asap7/wh_asap7_regfile_2p.sv
rtl/common/asap7/wh_asap7_read_hold.sv
rtl/common/asap7/wh_ram_1p.sv
rtl/common/asap7/wh_ram_2p.sv
rtl/common/wh_fifo.sv
rtl/common/wh_sync.sv
rtl/common/wh_rst_sync.sv
rtl/common/wh_fifo_rst.sv
rtl/common/asap7/wh_clk_gate.sv
rtl/common/wh_prio_enc.sv
rtl/common/wh_onehot_mux.sv
rtl/common/wh_rr_arb.sv
rtl/common/wh_age_matrix.sv
rtl/common/wh_async_fifo.sv
