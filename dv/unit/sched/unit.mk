# Scheduler unit bench: random dependence graphs with pairs, kills, port blocks and a reset
# under traffic, checked cycle by cycle against the bench's model; measures the select interval
# of a dependent ALU chain and of a pair chain. Both configurations, fixed seed, random initial
# state, assertions on.
.PHONY: test-sched $(addprefix test-sched-,$(CONFIGS))
UNIT_TESTS += $(addprefix test-sched-,$(CONFIGS))

SCHED_TB_SRCS := dv/assertions/sched/wh_sched_chk.sv dv/assertions/sched/wh_sched_bind.sv \
                 dv/unit/sched/sched_tb_pkg.sv dv/unit/sched/tb_sched.sv
SCHED_SEED    ?= 1

test-sched: $(addprefix test-sched-,$(CONFIGS))

$(addprefix test-sched-,$(CONFIGS)): test-sched-%:
	@mkdir -p $(BUILD)/sched/$*
	$(VERILATOR) --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
	  --build-jobs 2 -Mdir $(BUILD)/sched/$* $(CONFIG_DEFINES_$*) \
	  -f rtl/common/common.f -f rtl/interfaces/interfaces.f -f rtl/sched/sched.f \
	  +incdir+dv/unit/sched $(SCHED_TB_SRCS) --top-module tb -o tb
	$(BUILD)/sched/$*/tb +verilator+seed+$(SCHED_SEED) +verilator+rand+reset+2 +seed=$(SCHED_SEED)
