# Unit bench of the load-store unit, both configurations.
LSU_TB_SRCS := dv/unit/dcache/tb_amo_ref_pkg.sv dv/unit/lsu/tb_lsu_mem_pkg.sv dv/unit/lsu/tb_lsu_cache_model.sv dv/unit/lsu/tb_lsu.sv

.PHONY: test-lsu $(addprefix test-lsu-,$(CONFIGS))
UNIT_TESTS += $(addprefix test-lsu-,$(CONFIGS))

test-lsu: $(addprefix test-lsu-,$(CONFIGS))

$(addprefix test-lsu-,$(CONFIGS)): test-lsu-%:
	@mkdir -p $(BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal --build-jobs 2 --top-module tb \
	  --x-assign unique --x-initial unique -Mdir $(BUILD)/lsu-$* $(CONFIG_DEFINES_$*) \
	  -f rtl/common/common.f -f rtl/interfaces/interfaces.f -f rtl/lsu/lsu.f rtl/dcache/wh_dcache_amo.sv \
	  $(wildcard dv/assertions/lsu/*.sv) $(LSU_TB_SRCS) -o Vtb > $(BUILD)/lsu-$*.build.log 2>&1 \
	  || { tail -n 30 $(BUILD)/lsu-$*.build.log; exit 1; }
	$(BUILD)/lsu-$*/Vtb +verilator+rand+reset+2 +verilator+seed+5 | tee $(BUILD)/lsu-$*.log
	grep -q '^PASS lsu' $(BUILD)/lsu-$*.log

# Directed bench of the memory-ordering machinery (overlap shapes, store sets), both
# configurations.
LSU_ORDER_SRCS := dv/unit/dcache/tb_ctrl_machine.sv dv/unit/dcache/tb_amo_ref_pkg.sv \
                  dv/unit/lsu/tb_lsu_mem_pkg.sv dv/unit/lsu/tb_lsu_cache_model.sv \
                  dv/unit/lsu/tb_lsu_order.sv

.PHONY: test-lsu-order $(addprefix test-lsu-order-,$(CONFIGS))
UNIT_TESTS += $(addprefix test-lsu-order-,$(CONFIGS))

test-lsu-order: $(addprefix test-lsu-order-,$(CONFIGS))

$(addprefix test-lsu-order-,$(CONFIGS)): test-lsu-order-%:
	@mkdir -p $(BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal --build-jobs 2 --top-module tb \
	  --x-assign unique --x-initial unique -Mdir $(BUILD)/lsu-order-$* $(CONFIG_DEFINES_$*) \
	  -f rtl/common/common.f -f rtl/interfaces/interfaces.f -f rtl/lsu/lsu.f \
	  rtl/dcache/wh_dcache_amo.sv $(wildcard dv/assertions/lsu/*.sv) $(LSU_ORDER_SRCS) -o Vtb \
	  > $(BUILD)/lsu-order-$*.build.log 2>&1 || { tail -n 30 $(BUILD)/lsu-order-$*.build.log; exit 1; }
	$(BUILD)/lsu-order-$*/Vtb +verilator+rand+reset+2 +verilator+seed+5 | tee $(BUILD)/lsu-order-$*.log
	grep -q '^PASS lsu-order' $(BUILD)/lsu-order-$*.log

# Unit bench of the store-set predictor against its own model, both configurations.
LSU_SSP_SRCS := dv/unit/lsu/tb_lsu_ssp_model.sv dv/unit/lsu/tb_lsu_ssp.sv

.PHONY: test-lsu-ssp $(addprefix test-lsu-ssp-,$(CONFIGS))
UNIT_TESTS += $(addprefix test-lsu-ssp-,$(CONFIGS))

test-lsu-ssp: $(addprefix test-lsu-ssp-,$(CONFIGS))

$(addprefix test-lsu-ssp-,$(CONFIGS)): test-lsu-ssp-%:
	@mkdir -p $(BUILD)
	$(VERILATOR) --binary --timing --assert -Wno-fatal --build-jobs 2 --top-module tb \
	  --x-assign unique --x-initial unique -Mdir $(BUILD)/lsu-ssp-$* $(CONFIG_DEFINES_$*) \
	  -f rtl/common/common.f -f rtl/interfaces/interfaces.f rtl/lsu/wh_lsu_pkg.sv \
	  rtl/lsu/wh_lsu_ssp.sv $(LSU_SSP_SRCS) -o Vtb > $(BUILD)/lsu-ssp-$*.build.log 2>&1 \
	  || { tail -n 30 $(BUILD)/lsu-ssp-$*.build.log; exit 1; }
	$(BUILD)/lsu-ssp-$*/Vtb +verilator+rand+reset+2 +verilator+seed+5 | tee $(BUILD)/lsu-ssp-$*.log
	grep -q '^PASS lsu-ssp' $(BUILD)/lsu-ssp-$*.log
