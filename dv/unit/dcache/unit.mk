# Unit bench of the L1 data cache, both configurations, with the stream prefetcher (the
# product) and without it (-GPrefetch=0, for the bandwidth comparison of the windowed stream).
DCACHE_TB_SRCS := dv/unit/dcache/tb_ctrl_machine.sv dv/unit/dcache/tb_amo_ref_pkg.sv \
                  dv/unit/dcache/tb_dcache_ref_pkg.sv dv/unit/dcache/tb_mem_slave.sv \
                  dv/unit/dcache/tb_load_driver.sv dv/unit/dcache/tb_dcache.sv
DCACHE_VARIANTS := $(CONFIGS) $(addsuffix -nopf,$(CONFIGS))
DCACHE_GEN_nopf := -GPrefetch=0

.PHONY: test-dcache $(addprefix test-dcache-,$(DCACHE_VARIANTS))
UNIT_TESTS += $(addprefix test-dcache-,$(DCACHE_VARIANTS))

test-dcache: $(addprefix test-dcache-,$(DCACHE_VARIANTS))

# test-dcache-<config> and test-dcache-<config>-nopf
$(addprefix test-dcache-,$(DCACHE_VARIANTS)): test-dcache-%:
	$(VERILATOR) --binary --timing --assert -Wno-fatal --build-jobs 2 --top-module tb \
	  --x-assign unique --x-initial unique -Mdir $(BUILD)/dcache-$* \
	  $(CONFIG_DEFINES_$(patsubst %-nopf,%,$*)) $(if $(filter %-nopf,$*),$(DCACHE_GEN_nopf)) \
	  -f rtl/common/common.f -f rtl/interfaces/interfaces.f -f rtl/dcache/dcache.f \
	  $(wildcard dv/assertions/dcache/*.sv) $(DCACHE_TB_SRCS) -o Vtb > $(BUILD)/dcache-$*.build.log 2>&1 \
	  || { tail -n 30 $(BUILD)/dcache-$*.build.log; exit 1; }
	$(BUILD)/dcache-$*/Vtb +verilator+rand+reset+2 +verilator+seed+5 | tee $(BUILD)/dcache-$*.log
	grep -q '^PASS dcache' $(BUILD)/dcache-$*.log
