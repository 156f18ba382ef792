# Unit bench of the bus interface unit: random traffic from two clients at several unrelated
# clock ratios, and the streaming read rate at 400 / 250 MHz. The BIU's sizes do not depend
# on the configuration, so one build serves both.
BIU_SRCS := $(shell cat rtl/common/common.f rtl/interfaces/interfaces.f rtl/biu/biu.f \
  dv/assertions/common/common_chk.f dv/assertions/biu/biu_chk.f) \
  dv/unit/biu/tb_biu_pkg.sv dv/unit/biu/tb_biu_client.sv dv/unit/biu/tb_biu_axi_slave.sv \
  dv/unit/biu/tb_biu_axi_lanes.sv dv/unit/biu/tb_biu.sv
BIU_RUNS := "+core_ps=2500 +sys_ps=4000" "+core_ps=2500 +sys_ps=2530" \
  "+core_ps=2500 +sys_ps=9700" "+core_ps=2500 +sys_ps=1900" "+core_ps=2500 +sys_ps=4000 +stream" \
  "+core_ps=2500 +sys_ps=4000 +reset_mid" "+core_ps=2500 +sys_ps=7100 +reset_mid" \
  "+core_ps=2500 +sys_ps=4000 +stray" "+core_ps=2500 +sys_ps=4000 +reset_core" \
  "+core_ps=2500 +sys_ps=4000 +reset_sys" "+core_ps=2500 +sys_ps=9700 +reset_sys" \
  "+core_ps=2500 +sys_ps=4000 +bad_last" "+core_ps=2500 +sys_ps=4000 +same_line" \
  "+core_ps=2500 +sys_ps=9700 +same_line" "+core_ps=2500 +sys_ps=1900 +same_line" \
  "+core_ps=2500 +sys_ps=4000 +late_last" "+core_ps=2500 +sys_ps=4000 +early_last" \
  "+core_ps=2500 +sys_ps=4000 +dup_b"

.PHONY: test-biu
UNIT_TESTS += test-biu

test-biu:
	@mkdir -p $(BUILD)/biu
	@verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --build-jobs 2 \
	  --x-assign unique --x-initial unique --timescale 1ns/1ps -Mdir $(BUILD)/biu \
	  --top-module tb_biu $(BIU_SRCS) > $(BUILD)/biu/build.log 2>&1 || \
	  { echo "FAIL biu: build failed, see $(BUILD)/biu/build.log"; exit 1; }
	@set -e; for run in $(BIU_RUNS); do \
	  $(BUILD)/biu/Vtb_biu +verilator+rand+reset+2 +verilator+seed+7 $$run || \
	    { echo "FAIL biu $$run"; exit 1; }; \
	done
