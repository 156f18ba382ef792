// Binds the common-cell checkers to every instance of their modules, by module type.
module wh_common_bind;

  bind wh_fifo wh_fifo_chk #(
      .Depth   (Depth),
      .PtrWidth(PtrWidth)
  ) i_wh_fifo_chk (
      .clk_i       (clk_i),
      .rst_i       (rst_i),
      .flush_i     (flush_i),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready_o),
      .pop_valid_o (pop_valid_o),
      .pop_ready_i (pop_ready_i),
      .count_q     (count_q)
  );

  bind wh_async_fifo wh_async_fifo_chk #(
      .Depth    (Depth),
      .AddrWidth(AddrWidth)
  ) i_wh_async_fifo_chk (
      .wr_clk_i  (wr_clk_i),
      .wr_rst_i  (wr_rst_i),
      .rd_clk_i  (rd_clk_i),
      .rd_rst_i  (rd_rst_i),
      .push      (push),
      .pop       (pop),
      .wr_ready_o(wr_ready_o),
      .rd_valid_o(rd_valid_o),
      .wr_bin_q  (wr_bin_q),
      .rd_bin_q  (rd_bin_q),
      .wr_gray_q (wr_gray_q),
      .rd_gray_q (rd_gray_q),
      .rd_gray_wr(rd_gray_wr),
      .wr_gray_rd(wr_gray_rd)
  );

  bind wh_rr_arb wh_rr_arb_chk #(
      .N(N)
  ) i_wh_rr_arb_chk (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .req_i(req_i),
      .gnt_o(gnt_o),
      .advance_i(advance_i)
  );

  bind wh_age_matrix wh_age_matrix_chk #(
      .N(N)
  ) i_wh_age_matrix_chk (
      .clk_i   (clk_i),
      .rst_i   (rst_i),
      .alloc_i (alloc_i),
      .req_i   (req_i),
      .oldest_o(oldest_o),
      .older   (older)
  );

endmodule
