# Unit tests of the common cells: one Verilator bench per cell group, assertions bound. The
# ASAP7 RAM mappings are built from their own file list with the macro models.
COMMON_TBS := tb_fifo tb_async_fifo tb_rr_arb tb_age_matrix tb_select
COMMON_SRCS := $(shell cat rtl/common/common.f) $(shell cat dv/assertions/common/common_chk.f)
COMMON_ASAP7_SRCS := $(shell cat rtl/common/asap7/common_asap7.f) \
  $(shell cat rtl/common/asap7/models/models.f)
COMMON_VFLAGS := --binary --timing --assert -Wno-fatal --build-jobs 2 -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique \
  --timescale 1ns/1ps

.PHONY: test-common
UNIT_TESTS += test-common

test-common:
	@mkdir -p $(BUILD)/common
	@set -e; for tb in $(COMMON_TBS) tb_ram_asap7; do \
	  if [ $$tb = tb_ram_asap7 ]; then srcs="$(COMMON_ASAP7_SRCS)"; \
	  else srcs="$(COMMON_SRCS)"; fi; \
	  verilator $(COMMON_VFLAGS) -Mdir $(BUILD)/common/$$tb --top-module $$tb \
	    $$srcs dv/unit/common/$$tb*.sv > $(BUILD)/common/$$tb.build.log 2>&1 || \
	    { echo "FAIL common $$tb: build failed, see $(BUILD)/common/$$tb.build.log"; exit 1; }; \
	  $(BUILD)/common/$$tb/V$$tb +verilator+rand+reset+2 +verilator+seed+7 || \
	    { echo "FAIL common $$tb"; exit 1; }; \
	done; echo "PASS common"
