# I-cache unit bench (tb_icache) in both configurations, assertions bound, random initial
# state (every register and RAM starts from random values).
ICACHE_SRCS := $(shell cat rtl/common/common.f rtl/interfaces/interfaces.f rtl/icache/icache.f \
  dv/assertions/icache/icache_chk.f 2>/dev/null)
ICACHE_VFLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --build-jobs 2 \
  --x-assign unique --x-initial unique \
  --top-module tb_icache

define ICACHE_CONFIG_RULE
.PHONY: test-icache-$(1)
test-icache-$(1):
	@mkdir -p $$(BUILD)/icache/$(1)
	@verilator $$(ICACHE_VFLAGS) $$(CONFIG_DEFINES_$(1)) -Mdir $$(BUILD)/icache/$(1) \
	  $$(ICACHE_SRCS) dv/unit/icache/tb_icache.sv > $$(BUILD)/icache/$(1).build.log 2>&1 || \
	  { echo "FAIL icache $(1): build failed, see $$(BUILD)/icache/$(1).build.log"; exit 1; }
	@$$(BUILD)/icache/$(1)/Vtb_icache +verilator+rand+reset+2 +verilator+seed+7 || \
	  { echo "FAIL icache $(1)"; exit 1; }
endef
$(foreach c,vision-host bringup-min,$(eval $(call ICACHE_CONFIG_RULE,$(c))))

.PHONY: test-icache
UNIT_TESTS += test-icache-vision-host test-icache-bringup-min

test-icache: test-icache-vision-host test-icache-bringup-min
	@echo "PASS icache (vision-host, bringup-min)"
