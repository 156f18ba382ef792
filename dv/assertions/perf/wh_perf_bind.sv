// Binds the top-down accounting checker to every wh_topdown and the monitor's checker to
// every wh_hpm, by module type.
module wh_perf_bind;

  bind wh_hpm wh_hpm_chk #(
      .NumSources(NumSources)
  ) i_wh_hpm_chk (
      .clk_i    (clk_i),
      .rst_i    (rst_i),
      .events_i (events_i),
      .mcycle   (mcycle),
      .wr_mcycle(wr_mcycle),
      .inhibit  (csr_i.inhibit)
  );

  bind wh_topdown wh_topdown_chk i_wh_topdown_chk (
      .clk_i         (clk_i),
      .rst_i         (rst_i),
      .kill          (kill),
      .dispatch      (dispatch_q),
      .decode_valid_q(decode_valid_q),
      .decode_ready_q(decode_ready_q),
      .rn2_valid_q   (rn2_valid_q),
      .disp_inc      (n_disp),
      .rec_inc       (rec_inc),
      .fe_inc        (fe_inc),
      .mem_inc       (mem_inc),
      .core_inc      (core_inc),
      .disp_rec_inc  (perf_o.inc[wh_pkg::EV_TD_DISP_RECOVERY])
  );

endmodule
