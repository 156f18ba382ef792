// Binds wh_icache_chk to every wh_icache, by module type.
module wh_icache_bind;

  bind wh_icache wh_icache_chk #(
      .Ways      (Ways),
      .RqPtrWidth(RqPtrWidth)
  ) i_wh_icache_chk (
      .clk_i     (clk_i),
      .rst_i     (rst_i),
      .kill      (fetch_i.kill),
      .req_valid (fetch_i.req_valid),
      .req_ready (fetch_i.req_ready),
      .resp_valid(fetch_i.resp_valid),
      .rq_head_q (rq_head_q),
      .rq_tail_q (rq_tail_q),
      .look_now  (look_now),
      .look_ptr_q(look_ptr_q),
      .way_hit   (way_hit),
      .arr_wr    (arr_wr),
      .rd_issue  (rd_issue),
      .ar_valid  (mem_o.ar_valid),
      .ar_ready  (mem_o.ar_ready),
      .ar_addr   (mem_o.ar_addr),
      .ar_tag    (mem_o.ar_tag),
      .r_valid   (mem_o.r_valid),
      .r_tag     (mem_o.r_tag),
      .dm_busy   (dm_busy),
      .dr_busy   (u_miss.dr_busy_q),
      .pf_busy   (pf_busy)
  );

endmodule
