// Binds the debug unit's checkers to every instance of their modules, by module type.
module wh_debug_bind;

  bind wh_dbg_route wh_dbg_route_chk i_wh_dbg_route_chk (
      .clk_i        (clk_i),
      .rst_i        (rst_i),
      .biu_ar_valid (biu_o.ar_valid),
      .biu_ar_addr  (biu_o.ar_addr),
      .biu_aw_valid (biu_o.aw_valid),
      .biu_aw_addr  (biu_o.aw_addr),
      .biu_r_valid  (biu_o.r_valid),
      .biu_b_valid  (biu_o.b_valid),
      .ar_take      (ar_take),
      .ar_len       (client_i.ar_len),
      .rbeat_valid_q(rbeat_valid_q),
      .rbeat_send   (rbeat_send),
      .rbeat_last_q (rbeat_last_q),
      .rbeat_data_q (rbeat_data_q),
      .aw_take      (aw_take),
      .aw_region    (aw_region),
      .b_valid_q    (b_valid_q),
      .b_send       (b_send)
  );

  bind wh_dm wh_dm_chk i_wh_dm_chk (
      .clk_i       (clk_i),
      .rst_i       (rst_i),
      .req_valid   (dmi_i.req_valid),
      .req_ready   (dmi_i.req_ready),
      .resp_valid  (dmi_i.resp_valid),
      .resp_ready  (dmi_i.resp_ready),
      .resp_data   (dmi_i.resp_data),
      .halted_ev   (halted_ev),
      .going_ev    (going_ev),
      .resuming_ev (resuming_ev),
      .exception_ev(exception_ev)
  );

  bind wh_dm_regs wh_dm_regs_chk i_wh_dm_regs_chk (
      .clk_i          (clk_i),
      .dm_rst         (dm_rst),
      .hart_in_reset_i(hart_in_reset_i),
      .busy_q         (busy_q),
      .go_q           (go_q),
      .resume_q       (resume_q),
      .halted_q       (halted_q)
  );

  bind wh_dtm wh_dtm_chk i_wh_dtm_chk (
      .clk_i          (clk_i),
      .tck_i          (tck_i),
      .xing_rst_clk   (xing_rst_clk),
      .xing_rst_tck   (xing_rst_tck),
      .core_rst_clk   (core_rst_clk),
      .req_valid      (dmi_o.req_valid),
      .req_ready      (dmi_o.req_ready),
      .req_addr       (dmi_o.req_addr),
      .resp_valid     (dmi_o.resp_valid),
      .resp_ready     (dmi_o.resp_ready),
      .outstanding_q  (outstanding_q),
      .resp_push      (resp_push),
      .resp_push_ready(resp_push_ready),
      .resp_push_op   (resp_push_data.op),
      .req_push       (req_push),
      .resp_pop_valid (resp_pop_valid),
      .dmireset       (dmireset),
      .busy_q         (busy_q),
      .sticky_q       (sticky_q),
      .trst_ni        (trst_ni),
      .tap_rst        (tap_rst),
      .tap_shift      (i_tap.state_q inside {i_tap.SHIFT_IR, i_tap.SHIFT_DR}),
      .tdo_oe_o       (tdo_oe_o)
  );

  bind wh_dm_sba wh_dm_sba_chk i_wh_dm_sba_chk (
      .clk_i    (clk_i),
      .rst_bus_i(rst_bus_i),
      .ar_valid (mem_o.ar_valid),
      .ar_ready (mem_o.ar_ready),
      .ar_addr  (mem_o.ar_addr),
      .aw_valid (mem_o.aw_valid),
      .aw_ready (mem_o.aw_ready),
      .aw_addr  (mem_o.aw_addr),
      .w_valid  (mem_o.w_valid),
      .w_ready  (mem_o.w_ready),
      .r_valid  (mem_o.r_valid),
      .b_valid  (mem_o.b_valid)
  );

endmodule
