// Binds the pipeline-view monitor into every wh_core; connections name the core's interface
// instances and the hart's reset (bench builds only, never the product file lists).
bind wh_core wh_pipeview_mon #(
    .ExecReports(4),
    .LsuReports (3)
) u_pipeview_mon (
    .clk_i              (clk_i),
    .rst_i              (hart_rst),
    .fetch_valid_i      (fetch_decode.valid),
    .fetch_slot_i       (fetch_decode.slot),
    .fetch_ready_i      (fetch_decode.ready),
    .decode_valid_i     (decode_rename.valid),
    .decode_uop_i       (decode_rename.uop),
    .decode_ready_i     (decode_rename.ready),
    .decode_redirect_i  (dec_redirect.valid),
    .rob_alloc_valid_i  (rob_alloc.valid),
    .rob_alloc_entry_i  (rob_alloc.entry),
    .rob_alloc_tail_id_i(rob_alloc.tail_id),
    .dispatch_valid_i   (dispatch.valid),
    .dispatch_entry_i   (dispatch.entry),
    .issue_valid_i      (issue.valid),
    .issue_uop_i        (issue.uop),
    .issue_is_pair_i    (issue.is_pair),
    .issue_tail_i       (issue.tail),
    .exec_complete_i    (exec_complete.port),
    .lsu_complete_i     (lsu_complete.port),
    .commit_valid_i     (commit.valid),
    .commit_head_id_i   (commit.head_id),
    .br_kill_i          (flush.br_kill),
    .br_rob_id_i        (flush.br_rob_id),
    .flush_all_i        (flush.flush_all)
);
