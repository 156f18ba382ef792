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

# sfence.vma next to a fetch-side walk that would hit an L2 TLB leaf cached by the data side
# (tb_mmu_test_fence_l2.svh), on its own build.
.PHONY: test-mmu-fence-l2
UNIT_TESTS += test-mmu-fence-l2

test-mmu-fence-l2:
	@mkdir -p $(BUILD)/mmu-fence-l2
	@set -e; for cfg in vision-host bringup-min; do \
	  verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --build-jobs 2 \
	    --x-assign unique --x-initial unique --timescale 1ns/1ps -Idv/unit/mmu \
	    $$( [ $$cfg = bringup-min ] && echo +define+WH_CONFIG_BRINGUP_MIN ) \
	    -Mdir $(BUILD)/mmu-fence-l2/$$cfg --top-module tb_mmu $(MMU_SRCS) \
	    > $(BUILD)/mmu-fence-l2/$$cfg.build.log 2>&1 || \
	    { echo "FAIL mmu-fence-l2 $$cfg: build failed"; exit 1; }; \
	  echo "mmu-fence-l2 $$cfg:"; \
	  $(BUILD)/mmu-fence-l2/$$cfg/Vtb_mmu +verilator+rand+reset+2 +verilator+seed+7 +fence_l2 || \
	    { echo "FAIL mmu-fence-l2 $$cfg"; exit 1; }; \
	done
