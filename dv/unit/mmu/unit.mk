# Unit bench of the MMU, in both configurations (TLB sizes and walker count differ).
MMU_SRCS := $(shell cat rtl/common/common.f rtl/interfaces/interfaces.f rtl/mmu/mmu.f \
  dv/assertions/common/common_chk.f dv/assertions/mmu/mmu_chk.f) \
  dv/unit/mmu/tb_mmu_pkg.sv dv/unit/mmu/tb_mmu_dcache.sv dv/unit/mmu/tb_mmu_requester.sv \
  dv/unit/mmu/tb_mmu.sv

.PHONY: test-mmu
UNIT_TESTS += test-mmu

test-mmu:
	@mkdir -p $(BUILD)/mmu
	@set -e; for cfg in vision-host bringup-min; do \
	  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --build-jobs 2 \
	    --x-assign unique --x-initial unique --timescale 1ns/1ps -Idv/unit/mmu \
	    $$( [ $$cfg = bringup-min ] && echo +define+WH_CONFIG_BRINGUP_MIN ) \
	    -Mdir $(BUILD)/mmu/$$cfg --top-module tb_mmu $(MMU_SRCS) \
	    > $(BUILD)/mmu/$$cfg.build.log 2>&1 || \
	    { echo "FAIL mmu $$cfg: build failed, see $(BUILD)/mmu/$$cfg.build.log"; exit 1; }; \
	  echo "mmu $$cfg:"; \
	  $(BUILD)/mmu/$$cfg/Vtb_mmu +verilator+rand+reset+2 +verilator+seed+7 || \
	    { echo "FAIL mmu $$cfg"; exit 1; }; \
	done

# The sfence.vma tests next to walks alone (tb_mmu_test_fence_walk.svh,
# tb_mmu_test_fence_l2.svh; +fence_only), one check per configuration, on builds of their own.
.PHONY: test-mmu-fence-l2 test-mmu-fence-l2.vision-host test-mmu-fence-l2.bringup-min
UNIT_TESTS += test-mmu-fence-l2.vision-host test-mmu-fence-l2.bringup-min

test-mmu-fence-l2: test-mmu-fence-l2.vision-host test-mmu-fence-l2.bringup-min

test-mmu-fence-l2.vision-host test-mmu-fence-l2.bringup-min: test-mmu-fence-l2.%:
	@mkdir -p $(BUILD)/mmu-fence-l2
	@verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --build-jobs 2 \
	  --x-assign unique --x-initial unique --timescale 1ns/1ps -Idv/unit/mmu \
	  $(CONFIG_DEFINES_$*) -Mdir $(BUILD)/mmu-fence-l2/$* --top-module tb_mmu $(MMU_SRCS) \
	  > $(BUILD)/mmu-fence-l2/$*.build.log 2>&1 || \
	  { echo "FAIL mmu-fence-l2 $*: build failed, see $(BUILD)/mmu-fence-l2/$*.build.log"; \
	    exit 1; }
	@echo "mmu-fence-l2 $*:"
	@$(BUILD)/mmu-fence-l2/$*/Vtb_mmu +verilator+rand+reset+2 +verilator+seed+7 +fence_only || \
	  { echo "FAIL mmu-fence-l2 $*"; exit 1; }
