// Binds wh_fetch_chk to every wh_fetch, by module type.
module wh_fetch_bind;

  bind wh_fetch wh_fetch_chk i_wh_fetch_chk (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .fetch_valid   (fetch_o.valid),
      .fetch_slot    (fetch_o.slot),
      .fetch_ready   (fetch_o.ready),
      .redirect      (redirect),
      .br_valid      (br_redirect_i.valid),
      .br_ftq_idx    (br_redirect_i.ftq_idx),
      .dec_valid     (dec_redirect_i.valid),
      .dec_ftq_idx   (dec_redirect_i.ftq_idx),
      .com_valid     (commit_redirect_i.valid),
      .head_q        (u_ftq.head_q),
      .bp_q          (u_ftq.bp_q),
      .if_q          (u_ftq.if_q),
      .bp_valid      (bp_update_i.valid),
      .bp_ftq_idx    (bp_update_i.ftq_idx),
      .commit_valid  (commit_i.valid),
      .commit_ftq_idx(commit_i.ftq_idx),
      .ic_req_valid  (icache_o.req_valid),
      .ic_req_ready  (icache_o.req_ready),
      .ic_kill       (icache_o.kill),
      .ic_resp_valid (icache_o.resp_valid),
      .mop_req       (mop_o.req),
      .inflight_q    (u_ifu.inflight_q),
      .bq_count_q    (u_ifu.bq_count_q),
      .drop_rd_q     (u_ifu.drop_rd_q),
      .drop_wr_q     (u_ifu.drop_wr_q),
      .bq_pop        (bq_pop),
      .bq_valid      (bq_valid),
      .ibuf_cnt_q    (u_align.ibuf_cnt_q)
  );

endmodule
