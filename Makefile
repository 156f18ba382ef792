# Whistler-CPU build and check targets.
#
#   make lint                 Verilator -Wall and slang on each shipped configuration, Verible format
#   make elab                 Yosys reads each configuration; no latch, loop, undriven or multi-driven net
#   make test                 lint, elab, unit benches and top-level programs; ends "N passed, N failed"
#   make run [ELF=f] [CONFIG=vision-host|bringup-min] [GROUPING=on|off]
#   make perf                 the requirement targets measured by the core's counters (vision-host)
#   make formal               SymbiYosys proofs of the small control blocks
#
# Tests listed in dv/known_failures.txt are known issues (see README): they run, and a failure
# is reported as "KNOWN-FAIL" and not counted as failed; everything else must pass.

SHELL        := /bin/bash
CONFIGS      := vision-host bringup-min
CONFIG       ?= vision-host
GROUPING     ?= on
BUILD        ?= build
JOBS         ?= $(shell nproc)
SPIKE        ?= spike
RISCV_PREFIX ?= riscv64-unknown-elf-

FLIST_vision-host := rtl/vision_host.f
FLIST_bringup-min := rtl/bringup_min.f
CONFIG_DEFINES_vision-host :=
CONFIG_DEFINES_bringup-min := +define+WH_CONFIG_BRINGUP_MIN

VERILATOR    ?= verilator
SLANG        ?= slang
YOSYS        ?= yosys
VERIBLE_FMT  ?= verible-verilog-format
VERIBLE_ARGS := --column_limit 100 --indentation_spaces 2

# Every SystemVerilog source of the product and the bench, for the format check.
RTL_SOURCES := $(shell find rtl -name '*.sv' | sort)
DV_SOURCES  := $(shell find dv -name '*.sv' -not -path '*/stub/*' 2>/dev/null | sort)

UNIT_TESTS :=
TOP_TESTS  :=
-include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/dv.mk
-include dv/formal/formal.mk

.PHONY: all lint elab test run perf help $(addprefix lint-,$(CONFIGS)) \
        $(addprefix elab-,$(CONFIGS)) lint-format

all: test

help:
	@sed -n '2,12p' Makefile

# ------------------------------------------------------------------------------------------
# lint
# ------------------------------------------------------------------------------------------
lint: $(addprefix lint-,$(CONFIGS)) lint-format

$(addprefix lint-,$(CONFIGS)): lint-%:
	$(VERILATOR) --lint-only -Wall --top-module wh_core lint/verilator_waivers.vlt \
	  -f $(FLIST_$*)
	$(SLANG) --top wh_core -f $(FLIST_$*) --error-limit=50 -Wextra -Wno-case-redundant-default

lint-format:
	@bad=0; for f in $(RTL_SOURCES) $(DV_SOURCES); do \
	  $(VERIBLE_FMT) --verify $(VERIBLE_ARGS) $$f > /dev/null 2>&1 || \
	    { echo "not formatted: $$f"; bad=1; }; \
	done; [ $$bad -eq 0 ]

# ------------------------------------------------------------------------------------------
# elab: Yosys reads the whole design through slang and checks the netlist
# ------------------------------------------------------------------------------------------
elab: $(addprefix elab-,$(CONFIGS))

$(addprefix elab-,$(CONFIGS)): elab-%:
	@mkdir -p $(BUILD)/elab
	FLIST=$(FLIST_$*) $(YOSYS) -q -l $(BUILD)/elab/$*.log -c lint/elab.tcl

# ------------------------------------------------------------------------------------------
# test: every check counted; known issues are listed in dv/known_failures.txt
# ------------------------------------------------------------------------------------------
CHECKS := $(addprefix lint-,$(CONFIGS)) lint-format $(addprefix elab-,$(CONFIGS)) \
          $(UNIT_TESTS) $(TOP_TESTS)

test:
	@pass=0; fail=0; known=0; \
	for t in $(CHECKS); do \
	  if $(MAKE) --no-print-directory $$t > $(BUILD)/$$t.log 2>&1; then \
	    echo "PASS  $$t"; pass=$$((pass+1)); \
	  elif grep -qx "$$t" dv/known_failures.txt 2>/dev/null; then \
	    echo "KNOWN-FAIL  $$t (listed in dv/known_failures.txt; log $(BUILD)/$$t.log)"; \
	    known=$$((known+1)); \
	  else \
	    echo "FAIL  $$t (log $(BUILD)/$$t.log)"; tail -n 20 $(BUILD)/$$t.log; \
	    fail=$$((fail+1)); \
	  fi; \
	done; \
	echo "known failures: $$known"; \
	echo "$$pass passed, $$fail failed" | tee $(BUILD)/test-summary.txt; \
	[ $$fail -eq 0 ]

$(shell mkdir -p $(BUILD))
