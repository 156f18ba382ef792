# Fetch unit bench (tb_fetch) in both configurations, assertions bound, random initial
# state (every register and RAM starts from random values).
FETCH_SRCS := $(shell cat rtl/common/common.f rtl/interfaces/interfaces.f rtl/fetch/fetch.f \
  dv/assertions/fetch/fetch_chk.f 2>/dev/null)
FETCH_TB := dv/unit/fetch/tb_fetch_pkg.sv dv/unit/fetch/tb_fetch.sv
FETCH_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --build-jobs 2 \
  --x-assign unique --x-initial unique \
  -Idv/unit/fetch --top-module tb_fetch

define FETCH_CONFIG_RULE
.PHONY: test-fetch-$(1)
test-fetch-$(1):
	@mkdir -p $$(BUILD)/fetch/$(1)
	@verilator $$(FETCH_VFLAGS) $$(CONFIG_DEFINES_$(1)) -Mdir $$(BUILD)/fetch/$(1) \
	  $$(FETCH_SRCS) $$(FETCH_TB) > $$(BUILD)/fetch/$(1).build.log 2>&1 || \
	  { echo "FAIL fetch $(1): build failed, see $$(BUILD)/fetch/$(1).build.log"; exit 1; }
	@$$(BUILD)/fetch/$(1)/Vtb_fetch +verilator+rand+reset+2 +verilator+seed+7 || \
	  { echo "FAIL fetch $(1)"; exit 1; }
	@$$(BUILD)/fetch/$(1)/Vtb_fetch +verilator+rand+reset+2 +verilator+seed+7 +loop_only || \
	  { echo "FAIL fetch $(1) loop"; exit 1; }
	@$$(BUILD)/fetch/$(1)/Vtb_fetch +verilator+rand+reset+2 +verilator+seed+7 +stream || \
	  { echo "FAIL fetch $(1) stream"; exit 1; }
	@$$(BUILD)/fetch/$(1)/Vtb_fetch +verilator+rand+reset+2 +verilator+seed+7 +leaf_calls || \
	  { echo "FAIL fetch $(1) leaf_calls"; exit 1; }
	@$$(BUILD)/fetch/$(1)/Vtb_fetch +verilator+rand+reset+2 +verilator+seed+7 +coroutine || \
	  { echo "FAIL fetch $(1) coroutine"; exit 1; }
	@$$(BUILD)/fetch/$(1)/Vtb_fetch +verilator+rand+reset+2 +verilator+seed+7 +long_loop || \
	  { echo "FAIL fetch $(1) long_loop"; exit 1; }
	@$$(BUILD)/fetch/$(1)/Vtb_fetch +verilator+rand+reset+2 +verilator+seed+7 +conflict || \
	  { echo "FAIL fetch $(1) conflict"; exit 1; }
endef
$(foreach c,vision-host bringup-min,$(eval $(call FETCH_CONFIG_RULE,$(c))))

.PHONY: test-fetch
UNIT_TESTS += test-fetch-vision-host test-fetch-bringup-min

test-fetch: test-fetch-vision-host test-fetch-bringup-min
	@echo "PASS fetch (vision-host, bringup-min)"
