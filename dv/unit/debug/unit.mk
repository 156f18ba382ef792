# Unit test of the JTAG debug transport module (wh_dtm, with its checker bound): power-up with
# tck stopped, resets under a DMI session (the core's reset leaves the TAP and the DMI status
# alone; TRST resets them), DMI accesses across the core's reset, IDCODE, dtmcs and DMI
# accesses. Built once (the transport has no configuration parameter), run from random
# initial values on each of the fixed seeds DTM_TB_SEEDS.
DTM_TB_SRCS = $(shell cat rtl/common/common.f) rtl/interfaces/wh_dmi_if.sv \
  rtl/debug/wh_dbg_pkg.sv rtl/debug/wh_dtm_tap.sv rtl/debug/wh_dtm.sv \
  $(shell cat dv/assertions/debug/debug_chk.f) dv/unit/debug/tb_dtm.sv
DTM_TB_VFLAGS = --binary --timing --assert -Wno-fatal --build-jobs 2 -Wno-lint -Wno-style \
  --x-assign unique --x-initial unique
DTM_TB_SEEDS ?= 1 2 3 4 5 6 7 8

.PHONY: test-dtm
UNIT_TESTS += test-dtm

test-dtm:
	@set -e; dir=$(BUILD)/dtm; mkdir -p $$dir; \
	verilator $(DTM_TB_VFLAGS) -Mdir $$dir --top-module tb_dtm $(DTM_TB_SRCS) \
	  > $$dir/build.log 2>&1 || { echo "FAIL dtm: build failed, see $$dir/build.log"; exit 1; }; \
	for seed in $(DTM_TB_SEEDS); do \
	  $$dir/Vtb_dtm +verilator+rand+reset+2 +verilator+seed+$$seed > $$dir/run-$$seed.log 2>&1 || \
	    { tail -n 20 $$dir/run-$$seed.log; echo "FAIL dtm: seed $$seed, see $$dir/run-$$seed.log"; \
	      exit 1; }; \
	  grep -q '^PASS' $$dir/run-$$seed.log || \
	    { echo "FAIL dtm: seed $$seed, no PASS line in $$dir/run-$$seed.log"; exit 1; }; \
	  echo "seed $$seed: $$(grep '^PASS' $$dir/run-$$seed.log)"; \
	done
