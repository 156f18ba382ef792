// Binds the decode checker to every wh_decode instance, by module type.
module wh_decode_bind;

  bind wh_decode wh_decode_chk i_wh_decode_chk (
      .clk_i           (clk_i),
      .rst_i           (rst_i),
      .fetch_ready_i   (fetch_i.ready),
      .dec_valid_i     (decode_o.valid),
      .dec_uop_i       (decode_o.uop),
      .dec_ready_i     (decode_o.ready),
      .redirect_valid_i(redirect_o.valid),
      .kill_i          (flush_i.br_kill || flush_i.flush_all)
  );

endmodule
