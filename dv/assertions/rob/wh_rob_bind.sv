// Binds the ROB checker to every wh_rob by module type.
module wh_rob_bind;

  bind wh_rob wh_rob_chk i_wh_rob_chk (
      .clk_i(clk_i),
      .rst_i(rst_i),
      .retire(retire),
      .head_valid(head_valid),
      .head_done(head_done),
      .head_entry(head_entry),
      .flush(flush),
      .trap(trap),
      .redirect_valid(redirect_o.valid),
      .flush_bcast(flush_bcast_q),
      .alloc_valid(alloc_i.valid),
      .alloc_ready(alloc_i.ready),
      .report_valid({
        lsu_complete_i.port[2].valid,
        lsu_complete_i.port[1].valid,
        lsu_complete_i.port[0].valid,
        exec_complete_i.port[3].valid,
        exec_complete_i.port[2].valid,
        exec_complete_i.port[1].valid,
        exec_complete_i.port[0].valid
      }),
      .report_in_window(i_core.report_in_window),
      .trap_interrupt(trap_interrupt),
      .debug_mode(debug_mode),
      .debug_entry(debug_entry),
      .dret(dret),
      .step_one(step_one),
      .sfence(sfence),
      .head_trig(head_trig),
      .alloc_trig(alloc_trig),
      .bcast_valid(commit_o.valid),
      .bcast_head_valid(commit_o.head_valid)
  );

endmodule
