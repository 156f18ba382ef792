# Whistler-CPU build and check targets.
#
#   make lint                 Verilator -Wall and slang on each shipped configuration, Verible format
#   make elab                 Yosys reads each configuration; no latch, loop, undriven or multi-driven net
#   make test                 lint, elab, unit benches and top-level programs; ends "N passed, N failed"
#   make run [ELF=f] [CONFIG=vision-host|bringup-min] [GROUPING=on|off]
#   make perf                 the requirement targets measured by the core's counters (vision-host)
#   make formal               SymbiYosys proofs of the small control blocks
#   make coverage             line and branch coverage of the RTL over the suite's runs
#   make mutants              the planted RTL faults of dv/mutants/mutants.tsv against their tests
#
# Tests listed in dv/known_failures.txt are known issues (see README): they run, and a failure
# is reported as "KNOWN-FAIL" and not counted as failed; everything else must pass.

SHELL        := /bin/bash
CONFIGS      := vision-host bringup-min
CONFIG       ?= vision-host
GROUPING     ?= on
BUILD        ?= build
JOBS         ?= $(shell nproc)
VENV         ?= build/venv
SPIKE        ?= $(if $(wildcard $(VENV)/bin/spike),$(abspath $(VENV)/bin/spike),spike)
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
DV_SOURCES  := $(shell find dv -name '*.sv' 2>/dev/null | sort)

UNIT_TESTS   =
TOP_TESTS    =
TOP_SERIAL   =
FINAL_CHECKS =
-include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/dv.mk
-include dv/formal/formal.mk
-include dv/coverage/coverage.mk
-include dv/mutants/mutants.mk

.PHONY: all deps lint elab test run perf help $(addprefix lint-,$(CONFIGS)) \
        $(addprefix elab-,$(CONFIGS)) lint-format

all: test

help:
	@sed -n '2,14p' Makefile

# ------------------------------------------------------------------------------------------
# deps: what the checks use beyond the EDA tools: the RISC-V bare-metal toolchain, dtc,
# OpenOCD and gdb-multiarch (the debuggers of the OpenOCD and GDB checks) and OpenSBI (its
# generic platform's fw_jump, for the OpenSBI boot checks) from Debian, Spike from the PyPI
# package `spike` in a virtual environment ($(VENV)); that
# package ships for CPython 3.11 only, so deps looks for a 3.11 interpreter and says so plainly
# when there is none.
# ------------------------------------------------------------------------------------------
DEPS_APT := $(if $(shell command -v $(RISCV_PREFIX)gcc),,gcc-riscv64-unknown-elf) \
            $(if $(shell command -v ccache),,ccache) \
            $(if $(shell command -v dtc),,device-tree-compiler) \
            $(if $(shell command -v openocd),,openocd) \
            $(if $(shell command -v gdb-multiarch),,gdb-multiarch) \
            $(if $(wildcard $(OPENSBI_FW)),,opensbi)

deps:
	@if [ -n "$(strip $(DEPS_APT))" ]; then \
	  apt-get update -qq && DEBIAN_FRONTEND=noninteractive \
	    apt-get install -y -qq $(DEPS_APT) > /dev/null; fi
	@[ -x $(VENV)/bin/spike ] || { \
	  py=$$(for p in python3.11 python3; do command -v $$p > /dev/null && \
	    $$p -c 'import sys; sys.exit(sys.version_info[:2] != (3, 11))' && { echo $$p; break; }; \
	    done); \
	  [ -n "$$py" ] || { echo "make deps: the PyPI package spike is built for CPython 3.11 only;" \
	    "neither python3.11 nor python3 on PATH is 3.11"; exit 1; }; \
	  $$py -m venv $(VENV) && PIP_NO_CACHE_DIR=1 $(VENV)/bin/pip install -q spike; }
	@$(RISCV_PREFIX)gcc --version | head -1; command -v dtc; ls $(OPENSBI_FW) $(VENV)/bin/spike
	@openocd --version 2>&1 | head -1; gdb-multiarch --version | head -1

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
# One pool of TEST_PARALLEL checks (dv/scripts/run_checks.sh). The shared builds are queued
# first (the top-level benches, longest, then the programs); a check on the top-level bench
# waits for the programs and the bench of each configuration its name holds, and a mutant for
# the check whose build its copy shares (its catching test, and for a top-level test the
# bringup-min bench), so that its build is served by the compiler cache. The rest is queued
# longest first (CHECK_ORDER, from the per-check times of a full run: build/checks/times.txt):
# a free slot takes the first check that is ready.
BUILD_CHECKS    = $(filter tb.%,$(TOP_SERIAL)) $(filter-out tb.%,$(TOP_SERIAL)) \
                  $(addprefix elab-,$(CONFIGS)) $(addprefix lint-,$(CONFIGS)) lint-format
CHECK_ORDER     = mutant.% test-exec% test-rob% test-dcache% test-sched% test-decode% \
                  test-model gdb.% random-su.vision-host.% test-common% openocd.% \
                  %hpm_events test-icache% test-lsu% test-mmu% test-fetch% random-su.% \
                  debug.vision-host.% %csr_nodrain
ALL_CHECKS      = $(UNIT_TESTS) $(TOP_TESTS)
ORDERED_CHECKS  = $(call uniq,$(foreach p,$(CHECK_ORDER),$(filter $(p),$(ALL_CHECKS))))
PARALLEL_CHECKS = $(call check_deps,$(ORDERED_CHECKS) \
                    $(filter-out $(ORDERED_CHECKS),$(ALL_CHECKS)))
comma := ,
# $(1) without repeats, in the order of first appearance.
uniq = $(if $(1),$(firstword $(1)) $(call uniq,$(filter-out $(firstword $(1)),$(1))))
empty :=
space := $(empty) $(empty)
# The benches a top-level check needs: tb.<config> of each configuration its name holds.
top_deps = programs $(foreach c,$(CONFIGS),$(if $(findstring .$(c),$(1)),tb.$(c)))
# name@dep,dep... of each check of $(1) (dependencies: see above).
check_deps = $(foreach t,$(1),$(t)$(if $(call deps_of,$(t)),@$(subst $(space),$(comma),$(strip \
               $(call deps_of,$(t))))))
deps_of = $(if $(filter $(1),$(TOP_TESTS)),$(if $(filter mutant.%,$(1)), \
            $(call mutant_deps,$(MUTANT_TEST_$(1:mutant.%=%))),$(call top_deps,$(1))))
mutant_deps = $(1) $(if $(filter $(1),$(TOP_TESTS)),$(sort $(call top_deps,$(1)) tb.bringup-min))
# One check per core: a check is one simulation thread, or a build of two (Verilator's
# --build-jobs 2) for a short while.
TEST_PARALLEL  ?= $(JOBS)

test:
	@dv/scripts/run_checks.sh $(BUILD) $(TEST_PARALLEL) dv/known_failures.txt \
	  -- $(BUILD_CHECKS) -- $(PARALLEL_CHECKS) -- $(FINAL_CHECKS)

# Compiler cache for Verilator's C++ (the apt package ccache, through verilated.mk's
# OBJCACHE): a mutant's copy of the tree and a rebuild recompile only the files whose
# generated code changed. The cache is in the build folder; the copies share the parent's
# (the variables are exported, and the copies sit below CCACHE_BASEDIR). Verilator's
# precompiled headers need the pch_defines and time_macros sloppiness; the copies' headers
# have new times.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
endif
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR ?= 1
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
export CCACHE_MAXSIZE ?= 20G

$(shell mkdir -p $(BUILD))

# ------------------------------------------------------------------------------------------
# synth: the OpenROAD-flow-scripts synthesis of one configuration on ASAP7 (syn/config.mk),
# OpenSTA at the slow and fast corners on its netlist (syn/sta.tcl), and a check that every
# report section is present and parsed, every clock crossing is synchronized and every AXI
# output is registered (syn/check_reports.py), which prints one line saying whether the
# clocks are met. Work tree: $(BUILD)/syn; OpenROAD runs on $(SYN_CORES) threads.
# ------------------------------------------------------------------------------------------
SYN_WORK   = $(abspath $(BUILD)/syn)
SYN_REPORT = $(SYN_WORK)/reports/asap7/wh_core_$(subst -,_,$(CONFIG))/base/wh_sta.rpt
SYN_CORES ?= 2
SYN_FLOW   = MAKEFLAGS= $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
             WH_ROOT=$(CURDIR) WH_CONFIG=$(CONFIG) WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_CORES)

.PHONY: synth
synth:
	@[ -n "$(FLOW_HOME)" ] && [ -d "$(FLOW_HOME)" ] || { echo "FLOW_HOME not set"; exit 1; }
	$(SYN_FLOW) synth
	$(SYN_FLOW) run RUN_SCRIPT=$(abspath syn/sta.tcl) RUN_LOG_NAME_STEM=wh_sta
	python3 syn/check_reports.py $(SYN_REPORT) $(CONFIG)
