// Binds the corner-case cover points into every wh_core; connections name the core's
// interface instances and trace ports (bench builds only, never the product file lists).
bind wh_core wh_core_cov u_core_cov (
    .clk_i             (clk_i),
    .rst_i             (rst_i),
    .dispatch_valid_i  (dispatch.valid),
    .dispatch_entry_i  (dispatch.entry),
    .dispatch_ready_i  (dispatch.ready),
    .issue_valid_i     (issue.valid),
    .issue_uop_i       (issue.uop),
    .issue_is_pair_i   (issue.is_pair),
    .perf_inc_i        (u_hpm.i_wh_hpm_chk.events_now),
    .br_kill_i         (flush.br_kill),
    .br_rob_id_i       (flush.br_rob_id),
    .ptw_req_i         (dc_ptw.req_valid),
    .ptw_resp_valid_i  (dc_ptw.resp_valid),
    .trace_valid_i     (trace_valid_o),
    .trace_trap_i      (trace_trap_o),
    .trace_interrupt_i (trace_interrupt_o),
    .trace_cause_i     (trace_cause_o),
    .trace_trap_pc_i   (trace_trap_pc_o),
    .trace_slot_valid_i(trace_slot_valid_o),
    .trace_slot_pc_i   (trace_slot_pc_o),
    .trace_slot_instr_i(trace_slot_instr_o),
    .trace_mem_valid_i (trace_mem_valid_o),
    .trace_mem_addr_i  (trace_mem_addr_o)
);
