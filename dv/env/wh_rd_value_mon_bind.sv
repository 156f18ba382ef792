// Binds the destination-value monitor into every wh_core; connections name the register
// file's write ports in the execute block and the core's commit interface (bench builds only,
// never the product file lists). The bench reads u_rd_value_mon.rd_data_q.
bind wh_core wh_rd_value_mon #(
    .NumWrite(wh_exec_pkg::NumWbSources)
) u_rd_value_mon (
    .clk_i    (clk_i),
    .wr_en_i  (u_exec.rf_wr_en),
    .wr_addr_i(u_exec.rf_wr_addr),
    .wr_data_i(u_exec.rf_wr_data),
    .retire_i (commit.valid),
    .rd_preg_i(commit.rd_preg)
);
