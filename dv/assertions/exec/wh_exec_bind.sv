// Binds the execute-block checkers to every instance of their modules, by module type.
module wh_exec_bind;

  bind wh_exec wh_exec_chk i_wh_exec_chk (
      .clk_i           (clk_i),
      .rst_i           (rst_i),
      .wb_src          (wb_src),
      .mem_live        (mem_live),
      .st_valid        (st_valid),
      .br_kill         (br_kill),
      .kill_mask       (kill_mask),
      .redirect_valid  (redirect_o.valid),
      .agu_port_block  (agu_o.port_block),
      .issue_port_block(issue_i.port_block[5:4])
  );

  bind wh_alu_lane wh_alu_lane_chk #(
      .HasPair(HasPair)
  ) i_wh_alu_lane_chk (
      .clk_i          (clk_i),
      .rst_i          (rst_i),
      .issue_valid_i  (issue_valid_i),
      .issue_uop_i    (issue_uop_i),
      .issue_is_pair_i(issue_is_pair_i),
      .issue_tail_i   (issue_tail_i),
      .ws_valid_q     (ws_valid_q),
      .wb_valid_q     (wb_valid_q),
      .ex_valid_q     (ex_valid_q)
  );

  bind wh_mdu wh_mdu_chk i_wh_mdu_chk (
      .clk_i        (clk_i),
      .rst_i        (rst_i),
      .issue_valid_i(issue_valid_i),
      .port_block_o (port_block_o),
      .div_busy_o   (div_busy_o),
      .issue_is_div (issue_uop_i.fu == FU_DIV),
      .ex_is_csr    (ex_is_csr),
      .mul_valid    (mul_valid),
      .mul_busy     (i_mul.ex2_valid_q || i_mul.ex3_valid_q),
      .div_accept   (div_accept),
      .div_busy     (div_busy),
      .wb_valid_q   (wb_valid_q)
  );

  bind wh_div wh_div_chk i_wh_div_chk (
      .clk_i       (clk_i),
      .rst_i       (rst_i),
      .in_valid_i  (in_valid_i),
      .busy_o      (busy_o),
      .done_valid_o(done_valid_o),
      .done_ready_i(done_ready_i),
      .live        (live)
  );

endmodule
