rtl/interfaces/wh_agu_if.sv
rtl/interfaces/wh_bp_update_if.sv
rtl/interfaces/wh_bus_err_if.sv
rtl/interfaces/wh_commit_if.sv
rtl/interfaces/wh_complete_if.sv
rtl/interfaces/wh_csr_if.sv
rtl/interfaces/wh_ctrl_if.sv
rtl/interfaces/wh_dbg_if.sv
rtl/interfaces/wh_dc_clean_if.sv
rtl/interfaces/wh_dc_load_if.sv
rtl/interfaces/wh_dc_store_if.sv
rtl/interfaces/wh_decode_if.sv
rtl/interfaces/wh_dispatch_if.sv
rtl/interfaces/wh_dmi_if.sv
rtl/interfaces/wh_fetch_if.sv
rtl/interfaces/wh_flush_if.sv
rtl/interfaces/wh_hpm_if.sv
rtl/interfaces/wh_icache_if.sv
rtl/interfaces/wh_issue_if.sv
rtl/interfaces/wh_lsq_alloc_if.sv
rtl/interfaces/wh_mem_if.sv
rtl/interfaces/wh_mop_lookup_if.sv
rtl/interfaces/wh_perf_if.sv
rtl/interfaces/wh_prf_read_if.sv
rtl/interfaces/wh_pte_update_if.sv
rtl/interfaces/wh_redirect_if.sv
rtl/interfaces/wh_regwrite_if.sv
rtl/interfaces/wh_rob_alloc_if.sv
rtl/interfaces/wh_store_info_if.sv
rtl/interfaces/wh_sys_if.sv
rtl/interfaces/wh_tlb_if.sv
rtl/interfaces/wh_trace_if.sv
rtl/interfaces/wh_wakeup_if.sv
rtl/interfaces/wh_spec_wakeup_if.sv
