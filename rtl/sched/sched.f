rtl/sched/wh_sched_pkg.sv
rtl/sched/wh_sched_alloc.sv
rtl/sched/wh_sched_iq.sv
rtl/sched/wh_sched_select.sv
rtl/sched/wh_sched_payload.sv
rtl/sched/wh_sched.sv
