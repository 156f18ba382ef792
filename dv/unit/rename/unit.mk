# Unit test of rename: random groups, pairs, commits, branch kills and flushes against a model
# of the maps, wake tags and free list; both configurations, assertions bound.
RENAME_SRCS := $(shell cat rtl/common/common.f rtl/interfaces/interfaces.f rtl/rename/rename.f) \
  dv/assertions/rename/wh_rename_chk.sv dv/assertions/rename/wh_rename_bind.sv \
  dv/unit/rename/tb_rename.sv
RENAME_VFLAGS := --binary --timing --assert -Wno-fatal --build-jobs 2 -Wno-lint -Wno-style \
  --timescale 1ns/1ps --top-module tb_rename --x-assign unique --x-initial unique

.PHONY: test-rename
UNIT_TESTS += test-rename

# $(1): configuration
define RENAME_RUN
	@mkdir -p $(BUILD)/rename/$(1)
	@verilator $(RENAME_VFLAGS) $(CONFIG_DEFINES_$(1)) -Mdir $(BUILD)/rename/$(1) \
	  $(RENAME_SRCS) > $(BUILD)/rename/$(1)/build.log 2>&1 || \
	  { echo "FAIL rename $(1): build failed, see $(BUILD)/rename/$(1)/build.log"; exit 1; }
	@$(BUILD)/rename/$(1)/Vtb_rename +verilator+rand+reset+2 +verilator+seed+7 || { echo "FAIL rename $(1)"; exit 1; }
endef

test-rename:
	$(call RENAME_RUN,vision-host)
	$(call RENAME_RUN,bringup-min)
