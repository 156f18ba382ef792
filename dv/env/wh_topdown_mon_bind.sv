// Binds the bench's top-down slot classifier into every wh_core; connections name the
// interfaces between decode, rename, the ROB and the branch unit, and rename's event vector
// (bench builds only, never the product file lists). The bench reads u_topdown_mon.slots_q.
bind wh_core wh_topdown_mon u_topdown_mon (
    .clk_i          (clk_i),
    .rst_i          (hart_rst),
    .decode_valid_i (decode_rename.valid),
    .decode_ready_i (decode_rename.ready),
    .alloc_valid_i  (rob_alloc.valid),
    .alloc_ready_i  (rob_alloc.ready),
    .br_kill_i      (flush.br_kill),
    .flush_all_i    (flush.flush_all),
    .head_valid_i   (commit.head_valid),
    .head_load_i    (commit.is_load[0]),
    .head_store_i   (commit.is_store[0]),
    .retire0_i      (commit.valid[0]),
    .lsq_stall_inc_i(rename_perf.inc[wh_pkg::EV_LSQ_FULL])
);
