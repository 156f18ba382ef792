# Unit test of rename: random groups, pairs, commits, branch kills and flushes against a model
# of the maps, wake tags and free list; both configurations, assertions bound.
RENAME_SRCS := $(shell cat rtl/common/common.f rtl/interfaces/interfaces.f rtl/rename/rename.f) \
  dv/assertions/rename/wh_rename_chk.sv dv/assertions/rename/wh_rename_bind.sv
RENAME_VFLAGS := --binary --timing --assert -Wno-fatal --build-jobs 2 -Wno-lint -Wno-style \
  --timescale 1ns/1ps --top-module tb_rename

.PHONY: test-rename
UNIT_TESTS += test-rename

test-rename:
	@set -e; for cfg in $(CONFIGS); do \
	  mkdir -p $(BUILD)/rename/$$cfg; \
	  verilator $(RENAME_VFLAGS) $(CONFIG_DEFINES_$$cfg) -Mdir $(BUILD)/rename/$$cfg \
	    $(RENAME_SRCS) dv/unit/rename/tb_rename.sv > $(BUILD)/rename/$$cfg/build.log 2>&1 || \
	    { echo "FAIL rename $$cfg: build failed, see $(BUILD)/rename/$$cfg/build.log"; exit 1; }; \
	  $(BUILD)/rename/$$cfg/Vtb_rename || { echo "FAIL rename $$cfg"; exit 1; }; \
	done
