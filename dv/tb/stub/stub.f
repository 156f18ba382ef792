dv/tb/stub/wh_stub_hpm.sv
dv/tb/stub/wh_stub_axi.sv
dv/tb/stub/wh_stub_trace.sv
dv/tb/stub/wh_core.sv
