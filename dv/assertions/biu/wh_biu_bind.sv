// Binds the BIU checkers to every instance of their modules, by module type.
module wh_biu_bind;

  bind wh_biu wh_biu_chk i_wh_biu_chk (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .sys_clk_i     (sys_clk_i),
      .sys_rst_i     (sys_rst_i),
      // The system reset seen in the core domain, outside a core reset (the property is off
      // during rst_i): the core-side halves' reset.
      .sys_rst_core  (core_fifo_rst),
      .rd_busy       (rd_busy),
      .wr_busy       (wr_busy),
      .ar_ready      (ar_ready),
      .aw_ready      (aw_ready),
      .r_valid       (r_valid),
      .b_valid       (b_valid),
      .axi_aw_valid_o(axi_aw_valid_o),
      .axi_aw_ready_i(axi_aw_ready_i),
      .axi_aw_id_o   (axi_aw_id_o),
      .axi_aw_addr_o (axi_aw_addr_o),
      .axi_aw_len_o  (axi_aw_len_o),
      .axi_aw_burst_o(axi_aw_burst_o),
      .axi_aw_lock_o (axi_aw_lock_o),
      .axi_w_valid_o (axi_w_valid_o),
      .axi_w_ready_i (axi_w_ready_i),
      .axi_w_data_o  (axi_w_data_o),
      .axi_w_strb_o  (axi_w_strb_o),
      .axi_w_last_o  (axi_w_last_o),
      .axi_ar_valid_o(axi_ar_valid_o),
      .axi_ar_ready_i(axi_ar_ready_i),
      .axi_ar_id_o   (axi_ar_id_o),
      .axi_ar_addr_o (axi_ar_addr_o),
      .axi_ar_len_o  (axi_ar_len_o),
      .axi_ar_burst_o(axi_ar_burst_o),
      .axi_ar_lock_o (axi_ar_lock_o)
  );

  bind wh_biu wh_biu_order_chk #(
      .IdWidth  (wh_cfg_pkg::AxiIdWidth),
      .AddrWidth(wh_cfg_pkg::PAddrWidth)
  ) i_wh_biu_order_chk (
      .sys_clk_i     (sys_clk_i),
      // The AXI-side half's own reset (sys_rst_i or the core reset through its synchronizer):
      // a core reset (ndmreset included) drops the transfers in flight, and the integration
      // document has the fabric reset with them.
      .sys_rst_i     (sys_fifo_rst),
      .axi_aw_valid_o(axi_aw_valid_o),
      .axi_aw_ready_i(axi_aw_ready_i),
      .axi_aw_id_o   (axi_aw_id_o),
      .axi_aw_addr_o (axi_aw_addr_o),
      .axi_b_valid_i (axi_b_valid_i),
      .axi_b_ready_o (axi_b_ready_o),
      .axi_b_id_i    (axi_b_id_i),
      .axi_ar_valid_o(axi_ar_valid_o),
      .axi_ar_ready_i(axi_ar_ready_i),
      .axi_ar_addr_o (axi_ar_addr_o)
  );

  bind wh_biu wh_biu_axi_id_chk #(
      .IdWidth(wh_cfg_pkg::AxiIdWidth)
  ) i_wh_biu_axi_id_chk (
      .sys_clk_i     (sys_clk_i),
      .sys_rst_i     (sys_fifo_rst),
      .axi_ar_valid_o(axi_ar_valid_o),
      .axi_ar_ready_i(axi_ar_ready_i),
      .axi_ar_id_o   (axi_ar_id_o),
      .axi_ar_len_o  (axi_ar_len_o),
      .axi_aw_valid_o(axi_aw_valid_o),
      .axi_aw_ready_i(axi_aw_ready_i),
      .axi_aw_id_o   (axi_aw_id_o),
      .axi_r_valid_i (axi_r_valid_i),
      .axi_r_ready_o (axi_r_ready_o),
      .axi_r_id_i    (axi_r_id_i),
      .axi_r_last_i  (axi_r_last_i),
      .r_stale       (r_axi.stale),
      .axi_b_valid_i (axi_b_valid_i),
      .axi_b_ready_o (axi_b_ready_o),
      .axi_b_id_i    (axi_b_id_i),
      .b_stale       (b_axi.stale)
  );

  bind wh_biu_read wh_biu_stale_chk i_wh_biu_stale_chk (
      .clk_i    (clk_i),
      .rst_i    (rst_i),
      .pop      (r_pop),
      .stale    (r_pop_data_i.stale),
      .deliver  (|r_valid_d),
      .proto_err(proto_err_o)
  );

  bind wh_biu_write wh_biu_stale_chk i_wh_biu_stale_chk (
      .clk_i    (clk_i),
      .rst_i    (rst_i),
      .pop      (b_pop_valid_i),
      .stale    (b_pop_data_i.stale),
      .deliver  (|b_valid_d),
      .proto_err(proto_err_o)
  );

  bind wh_biu_id_table wh_biu_id_table_chk #(
      .NumIds (wh_biu_pkg::NumAxiIds),
      .IdWidth(wh_cfg_pkg::AxiIdWidth)
  ) i_wh_biu_id_table_chk (
      .clk_i       (clk_i),
      .rst_i       (rst_i),
      .alloc_i     (alloc_i),
      .alloc_ok_o  (alloc_ok_o),
      .alloc_id_o  (alloc_id_o),
      .release_i   (release_i),
      .release_id_i(release_id_i),
      .busy_q      (busy_q)
  );

  bind wh_biu_write wh_biu_write_chk i_wh_biu_write_chk (
      .clk_i      (clk_i),
      .rst_i      (rst_i),
      .accept     (accept),
      .aw_len     (req_sel.len),
      .w_take     (w_take),
      .w_last     (w_push_data_o.last),
      .order_valid(order_valid)
  );

endmodule
