# Unit tests of the execute block: wh_exec as a whole (tb_exec), and the multiplier and
# divider on their own (dv/unit/mul, dv/unit/div). Each bench is built with its assertions
# bound and run on a fixed seed in both shipped configurations, from random initial values
# (Verilator's x-initial randomisation), so that nothing relies on an initial value.
EXEC_TB_SRCS = $(shell cat rtl/common/common.f rtl/interfaces/interfaces.f rtl/exec/exec.f \
  dv/assertions/exec/exec_chk.f) dv/unit/exec/tb_exec_ref_pkg.sv \
  dv/unit/exec/tb_ckpt_pool_pkg.sv
EXEC_TB_VFLAGS = --binary --timing --assert -Wno-fatal --build-jobs 2 -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique
EXEC_TB_SEED ?= 1

# $(call exec_unit_run,name,top module,bench files[,configurations])
define exec_unit_run
	@set -e; for cfg in $(if $(4),$(4),vision-host bringup-min); do \
	  defs=""; if [ $$cfg = bringup-min ]; then defs="$(CONFIG_DEFINES_bringup-min)"; fi; \
	  dir=$(BUILD)/$(1)/$$cfg; mkdir -p $$dir; \
	  verilator $(EXEC_TB_VFLAGS) $$defs -Mdir $$dir --top-module $(2) $(EXEC_TB_SRCS) $(3) \
	    > $$dir/build.log 2>&1 || \
	    { echo "FAIL $(1) $$cfg: build failed, see $$dir/build.log"; exit 1; }; \
	  $$dir/V$(2) +seed=$(EXEC_TB_SEED) +verilator+rand+reset+2 \
	    +verilator+seed+$(EXEC_TB_SEED) > $$dir/run.log 2>&1 || \
	    { tail -n 20 $$dir/run.log; echo "FAIL $(1) $$cfg: see $$dir/run.log"; exit 1; }; \
	  grep "^PASS" $$dir/run.log | sed "s/^PASS $(1)/PASS $(1) $$cfg/"; \
	done
endef

# One check per configuration, so that make test builds the two benches in parallel.
.PHONY: test-exec test-exec.vision-host test-exec.bringup-min
UNIT_TESTS += test-exec.vision-host test-exec.bringup-min

test-exec: test-exec.vision-host test-exec.bringup-min

test-exec.vision-host test-exec.bringup-min: test-exec.%:
	$(call exec_unit_run,exec,tb_exec,dv/unit/exec/tb_exec_inst.sv dv/unit/exec/tb_exec.sv,$*)
