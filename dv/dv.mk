# Top-level verification targets, included by the top Makefile (which defines CONFIG,
# GROUPING, BUILD, SPIKE, RISCV_PREFIX, VERILATOR, FLIST_* and CONFIG_DEFINES_*).
#
#   make programs            compile the program suite into $(BUILD)/programs
#   make test-model          every program on the reference model alone, checked against Spike
#   make tb                  build the bench for $(CONFIG)
#   make run [ELF=f]         one program on the core, checked by the model and Spike
#   make test-programs       every program on both configurations, model and Spike
#   make test-random         random instruction streams on fixed seeds, checked by the model
#   make random-su.<config>.<seed>   one random privileged program (S and U, interrupts)
#   make test-debug          the debug tests on both configurations (debugger on the JTAG pins)
#   make debug-sim [ELF=f] JTAG_PORT=n   the bench waiting for a debugger on TCP port n
#   make perf                the requirement targets at vision-host with the 100-cycle memory

DV_CC      := $(RISCV_PREFIX)gcc
DV_ARCH    := -march=rv64imac_zicsr_zifencei -mabi=lp64 -mcmodel=medany
DV_LDFLAGS := -nostdlib -nostartfiles -static -Wl,--no-relax
DV_CFLAGS  := $(DV_ARCH) -O2 -ffreestanding -fno-builtin -Wall -Idv/tests/common
DV_PROGS   := $(BUILD)/programs
# The privileged extensions of the design: Sstc, Sscofpmf, Svpbmt and Svadu (menvcfg.ADUE
# resets to 0: a program that wants hardware A/D update sets it, on every platform). PMP: 16
# entries on vision-host, 8 on bringup-min, 4 KiB grain.
SPIKE_ISA  := rv64imac_zicsr_zifencei_zicntr_zihpm_zicbom_zicboz_zicbop_sstc_sscofpmf_svpbmt_svadu
PMP_REGIONS_vision-host := 16
PMP_REGIONS_bringup-min := 8
# Memory: the bench's HTIF window (wh_platform), main memory and the high ROM window.
SPIKE_MEM  := -m0x100000:0x1000,0x80000000:0x80000000,0x100000000:0x10000
SPIKE_OPTS  = --isa=$(SPIKE_ISA) --priv=msu --pmpregions=$(PMP_REGIONS_$(CONFIG)) \
              --pmpgranularity=4096 $(SPIKE_MEM)
SPIKE_TIMEOUT ?= 120
DV_VFLAGS  := --binary --timing --assert -Wno-fatal --build-jobs 2 -Idv/model -Idv/env \
              -Idv/coverage
TB_VFLAGS  := --x-assign unique --x-initial unique
# Simulation speed: a loop of more than 8 iterations stays a loop in the C++ model (unrolling
# the 48-entry loops made the per-cycle code larger than the processor's caches: about 20 %
# slower), and the per-cycle C++ is compiled at -O2 instead of Verilator's -Os (about 20 %
# faster with the smaller code; -O3 was no faster and builds longer; --threads 2 was 3 to 6
# times slower on the shared machine). Measured with `make run` on CRC at vision-host.
TB_VFLAGS  += --unroll-count 8 -MAKEFLAGS OPT_FAST=-O2
# Line and branch coverage of every run (make coverage merges them).
TB_VFLAGS  += --coverage-line

# Debug tests (debug_<name>.S): linked like every program; each runs beside the debugger
# sequence of the bench (+debug_test=<name>, debug_mode: +debug_test=mode) on the JTAG pins,
# through the debug module, which the model alone does not have: they run on the core only.
# Spike cannot halt: the bench log is compared with Spike's up to its first instruction in
# the debug module's region (DEBUG_RANGE, wh_cfg_pkg's DebugBase and DebugSize); the model
# checks the rest. openocd_target.S is the program of the OpenOCD checks (it never ends by
# itself).
DEBUG_CASES := $(sort $(wildcard dv/tests/cases/debug_*.S))
OPENOCD_CASES := $(sort $(wildcard dv/tests/cases/openocd_*.S))
ASM_CASES  := $(filter-out $(DEBUG_CASES) $(OPENOCD_CASES),$(sort $(wildcard dv/tests/cases/*.S)))
C_CASES    := $(sort $(wildcard dv/tests/cases/*.c))
ASM_ELFS   := $(patsubst dv/tests/cases/%.S,$(DV_PROGS)/%.elf,$(ASM_CASES))
DEBUG_ELFS := $(patsubst dv/tests/cases/%.S,$(DV_PROGS)/%.elf,$(DEBUG_CASES))
OPENOCD_ELFS := $(patsubst dv/tests/cases/%.S,$(DV_PROGS)/%.elf,$(OPENOCD_CASES))
# DEBUG_BASE=<decimal address>: the bench is built with the debug region there instead of at
# wh_cfg_pkg's DebugBase (WH_DEBUG_BASE), in a bench directory and run directories of its own;
# the debugbase.bringup-min.<name> checks run every debug test so at DEBUG_BASE_ALT.
DEBUG_BASE ?=
DEBUG_BASE_ALT := 65536
DEBUG_RANGE := $(if $(DEBUG_BASE),$(shell printf '0x%x:0x%x' $(DEBUG_BASE) \
                 $$(($(DEBUG_BASE) + 4095))),0x0:0xfff)
DEBUG_SUFFIX := $(if $(DEBUG_BASE),-debug$(DEBUG_BASE))
# The bench with the debug region moved is also built with the core's AxiNonSecure = 1
# (WH_AXI_NONSECURE), so the AXI checker sees AxPROT[1] = 1 in its runs and 0 in the others.
AXI_NONSECURE = $(if $(DEBUG_BASE),1,0)
# A debug program waits for the debugger forever on Spike: Spike runs this many instructions
# (its interactive mode, `rs`), more than any bench log holds before its first debug entry.
DEBUG_SPIKE_STEPS := 400000
# A debug test that has not ended after this many core cycles fails (its sequence and the
# agent's polls have their own bounds; this one catches a program that is never released).
DEBUG_MAX_CYCLES := 4000000
C_ELFS     := $(patsubst dv/tests/cases/%.c,$(DV_PROGS)/%.elf,$(C_CASES))
SUITE_ELFS := $(ASM_ELFS) $(C_ELFS)
BOOT_ELF   := $(DV_PROGS)/boot.elf
DV_COMMON  := dv/tests/common
C_RUNTIME  := $(DV_COMMON)/crt0.S $(DV_COMMON)/wh_libc.c
DEFAULT_ELF := $(DV_PROGS)/crc.elf

MODEL_SOURCES := rtl/common/wh_cfg_pkg.sv rtl/common/wh_pkg.sv dv/tb/wh_tb_axi_if.sv \
                 dv/tb/wh_tb_irq_if.sv dv/tb/wh_tb_trace_if.sv dv/tb/wh_tb_jtag_if.sv \
                 dv/model/wh_model_pkg.sv dv/env/wh_dv_pkg.sv
MODEL_SOURCES += dv/tb/wh_tb_etrace_if.sv dv/tb/wh_tb_perf_if.sv
MODEL_DEPS    := $(wildcard dv/model/*.sv dv/env/*.sv dv/tb/*.sv dv/coverage/*.sv) \
                 dv/tb/wh_elf_loader.c dv/tb/wh_jtag_rbb.c
TB_MODEL      := $(BUILD)/tb_model/tb_model

# Checks that make test counts: the program suite and the random seeds one check each, per
# configuration; the benches and the programs are built first, in TOP_SERIAL.
PROG_NAMES     = $(basename $(notdir $(SUITE_ELFS)))
TB_CHECKS      = $(addprefix tb.,$(CONFIGS))
PROGRAM_CHECKS = $(foreach c,$(CONFIGS),$(foreach p,$(PROG_NAMES),prog.$(c).$(p)))
# The same programs with grouping off, from random initial state (seed PROGALT_SEED).
PROGALT_CHECKS = $(foreach c,$(CONFIGS),$(foreach p,$(PROG_NAMES),progalt.$(c).$(p)))
# Reset asserted in the middle of AXI traffic, then a program run to completion.
RESET_CHECKS   = $(addprefix reset.,$(CONFIGS))
RESET_PROGRAM  := crc
RESET_AT_CYCLE := 3000
# boot_addr_i with bits 1:0 = <n> (2 or 3), which the core ignores: boot.<config>.<n> runs
# BOOT_PROGRAM and the model and Spike expect the first retirement at the aligned address.
BOOT_LOW_BITS  := 2 3
BOOT_CHECKS    = $(foreach c,$(CONFIGS),$(foreach n,$(BOOT_LOW_BITS),boot.$(c).$(n)))
BOOT_PROGRAM   := alu
RANDOM_CHECKS  = $(foreach c,$(CONFIGS),$(foreach s,$(RANDOM_SEEDS),random.$(c).$(s)))
DEBUG_NAMES    = $(basename $(notdir $(DEBUG_ELFS)))
DEBUG_CHECKS   = $(foreach c,$(CONFIGS),$(foreach p,$(DEBUG_NAMES),debug.$(c).$(p)))
DEBUGBASE_CHECKS = $(foreach p,$(DEBUG_NAMES),debugbase.bringup-min.$(p))
TOP_SERIAL    += programs $(TB_CHECKS) tb-debugbase
TOP_TESTS     += test-model $(PROGRAM_CHECKS) $(PROGALT_CHECKS) $(RANDOM_CHECKS) \
                 $(DEBUG_CHECKS) $(DEBUGBASE_CHECKS) $(RESET_CHECKS) $(BOOT_CHECKS)

# The bench builds against the product file list.
DUT        := rtl
TB_DIR      = $(BUILD)/tb-$(CONFIG)-$(DUT)$(DEBUG_SUFFIX)
TB_BIN      = $(TB_DIR)/tb
TB_PKGS    := dv/model/wh_model_pkg.sv dv/env/wh_dv_pkg.sv
TB_IFS     := dv/tb/wh_tb_axi_if.sv dv/tb/wh_tb_irq_if.sv dv/tb/wh_tb_trace_if.sv \
              dv/tb/wh_tb_jtag_if.sv
TB_IFS     += dv/tb/wh_tb_etrace_if.sv dv/tb/wh_tb_perf_if.sv
TB_SOURCES := dv/tb/wh_tb_axi_chk.sv dv/tb/tb.sv dv/tb/wh_elf_loader.c dv/tb/wh_jtag_rbb.c
# Cover points of the specification's corner cases, bound into wh_core.
TB_COV     := dv/coverage/wh_core_cov.sv dv/coverage/wh_core_cov_bind.sv
# Every unit's bound checker runs in the top-level bench (assertions on).
TB_CHECKERS := $(sort $(wildcard dv/assertions/*/*_chk.sv)) \
               $(sort $(wildcard dv/assertions/*/*_bind.sv))
# Pipeline-view monitor (a Kanata log with +pipeview=<file>), bound into wh_core.
TB_PIPEVIEW := dv/pipeview/wh_pipeview_mon.sv dv/pipeview/wh_pipeview_bind.sv
# Destination values of retiring instructions for the scoreboard (the trace has none).
TB_RDMON    := dv/env/wh_rd_value_mon.sv dv/env/wh_rd_value_mon_bind.sv
# The bench's top-down slot classifier, compared with the counters by the counter check.
TB_RDMON    += dv/env/wh_topdown_mon.sv dv/env/wh_topdown_mon_bind.sv
DEBUG_BASE_DEFINE = $(if $(DEBUG_BASE),+define+WH_DEBUG_BASE=$(DEBUG_BASE)) \
                    +define+WH_AXI_NONSECURE=$(AXI_NONSECURE)
TB_FILES_rtl  = $(CONFIG_DEFINES_$(CONFIG)) $(DEBUG_BASE_DEFINE) -f $(FLIST_$(CONFIG)) \
                $(TB_CHECKERS) $(TB_IFS) $(TB_PKGS) \
                $(TB_COV) $(TB_PIPEVIEW) $(TB_RDMON) $(TB_SOURCES)
AXI_LATENCY ?= 100
RUN_ARGS    ?=
# The AXI slave as an adversary in program runs (off in make perf): random ready/valid
# stalls on every channel, random extra latency per transaction, interleaved R beats, B out
# of order, and the read-before-B memory checker (always on).
AXI_ADVERSARY ?= +axi_stall_pct=20 +axi_jitter=40 +axi_interleave=1
# Initial state: INIT=zero (Verilator's default), or INIT=random with INIT_SEED (Verilator's
# random reset of every variable the design does not reset; the bench is built with
# --x-assign unique --x-initial unique). Each program also runs once with grouping off from
# random initial state, seed PROGALT_SEED; the random streams use their own seed.
INIT        ?= zero
INIT_SEED   ?= 1
PROGALT_SEED := 11
INIT_ARGS    = $(if $(filter random,$(INIT)),+verilator+rand+reset+2 +verilator+seed+$(INIT_SEED))
# PIPEVIEW=1: the run also writes pipeview.log (Kanata format) beside commit.log.
PIPEVIEW    ?= 0
PIPEVIEW_ARGS = $(if $(filter 1,$(PIPEVIEW)),+pipeview=pipeview.log)
RANDOM_SEEDS ?= 1 2 3 4 5 6 7 8

.PHONY: programs test-model model-run tb run test-programs test-random test-debug perf \
        lint-bench

# Verilator -Wall over the bench and the model (waivers with reasons in wh_bench_lint.vlt).
lint-bench:
	$(VERILATOR) --lint-only -Wall --timing -Idv/model -Idv/env -Idv/coverage \
	  --top-module tb_model dv/env/wh_bench_lint.vlt $(MODEL_SOURCES) dv/tb/tb_model.sv

programs: $(SUITE_ELFS) $(DEBUG_ELFS) $(OPENOCD_ELFS) $(BOOT_ELF)

$(DV_PROGS)/%.elf: dv/tests/cases/%.S $(DV_COMMON)/test_macros.h $(DV_COMMON)/sv39.h \
                   $(DV_COMMON)/debug_macros.h $(DV_COMMON)/link.ld
	@mkdir -p $(DV_PROGS)
	$(DV_CC) $(DV_ARCH) $(DV_LDFLAGS) -I$(DV_COMMON) -T $(DV_COMMON)/link.ld $< -o $@

$(DV_PROGS)/%.elf: dv/tests/cases/%.c $(C_RUNTIME) $(DV_COMMON)/wh_perf.h $(DV_COMMON)/link.ld
	@mkdir -p $(DV_PROGS)
	$(DV_CC) $(DV_CFLAGS) $(DV_LDFLAGS) -T $(DV_COMMON)/link.ld $(C_RUNTIME) $< -o $@

# The register header's program: built against sw/include/wh_csr.h, the header software uses,
# and the driver's inline grouping switch (sw/wh_perf.h).
$(DV_PROGS)/csr_header.elf: dv/tests/cases/csr_header.c sw/include/wh_csr.h sw/wh_perf.h \
                            $(C_RUNTIME) $(DV_COMMON)/link.ld
	@mkdir -p $(DV_PROGS)
	$(DV_CC) -Isw $(DV_CFLAGS) $(DV_LDFLAGS) -T $(DV_COMMON)/link.ld $(C_RUNTIME) $< -o $@

$(BOOT_ELF): $(DV_COMMON)/boot.S $(DV_COMMON)/boot_link.ld
	@mkdir -p $(DV_PROGS)
	$(DV_CC) $(DV_ARCH) $(DV_LDFLAGS) -T $(DV_COMMON)/boot_link.ld $< -o $@

# ------------------------------------------------------------------------------------------
# Reference model alone, checked against Spike
# ------------------------------------------------------------------------------------------
$(TB_MODEL): $(MODEL_DEPS)
	@mkdir -p $(BUILD)/tb_model
	$(VERILATOR) $(DV_VFLAGS) -Mdir $(BUILD)/tb_model --top-module tb_model \
	  $(MODEL_SOURCES) dv/tb/tb_model.sv dv/tb/wh_elf_loader.c dv/tb/wh_jtag_rbb.c -o tb_model > \
	  $(BUILD)/tb_model/build.log 2>&1 || (tail -30 $(BUILD)/tb_model/build.log; exit 1)

# Symbols of a program the log comparison needs: tohost, the comparison start (the ELF entry),
# the ranges of asynchronous sections (wh_async_begin<suffix>..wh_async_end<suffix>: interrupt
# handlers, waits), whose lines are left out of the comparison, the instructions whose value
# Spike is known to compute otherwise than the specification (wh_spike_loose*), the context
# word of a program that switches processes (wh_ctx_id), and the code from which on only the
# reference model checks the run (wh_spike_until_begin..wh_spike_until_end: a program with
# bench-injected bus errors, which Spike cannot see), and wh_spike_bounded (Spike never ends
# the program: dv_spike_bound). $(1) = ELF
define dv_elf_syms
  tohost=0x$$($(RISCV_PREFIX)nm $(1) | awk '/ tohost$$/{print $$1}'); \
  entry=$$($(RISCV_PREFIX)readelf -h $(1) | awk '/Entry point/{print $$4}'); \
  async=$$($(RISCV_PREFIX)nm $(1) | awk '/ wh_async_begin/{b[substr($$3,15)]=$$1} \
    / wh_async_end/{e[substr($$3,13)]=$$1} \
    END{for (k in b) if (k in e) {printf "%s0x%s:0x%s", sep, b[k], e[k]; sep=","}}'); \
  loose=$$($(RISCV_PREFIX)nm $(1) | awk '/ wh_spike_loose/{printf "%s0x%s", sep, $$1; sep=","}'); \
  loose=$${loose:+--loose-pc=$$loose}; \
  ctx=$$($(RISCV_PREFIX)nm $(1) | awk '/ wh_ctx_id$$/{print "--ctx=0x" $$1}'); \
  elf_until=$$($(RISCV_PREFIX)nm $(1) | awk '/ wh_spike_until_begin$$/{b=$$1} \
    / wh_spike_until_end$$/{e=$$1} END{if (b != "") print "--until=0x" b ":0x" e}'); \
  bounded=$$($(RISCV_PREFIX)nm $(1) | awk '/ wh_spike_bounded$$/{print "yes"}')
endef

# Spike's options for a program that marks wh_spike_bounded (Spike never ends it: it runs
# BOUNDED_SPIKE_STEPS instructions, its interactive mode's `rs`); $(2) = output directory.
BOUNDED_SPIKE_STEPS := 20000
define dv_spike_bound
  if [ -n "$$bounded" ]; then printf 'rs %d\nq\n' $(BOUNDED_SPIKE_STEPS) > $(2)/spike.cmd; \
    spike_dbg="-d --debug-cmd=$(2)/spike.cmd"; fi
endef

# One program: model run, Spike run, log comparison; prints one RESULT line.
# $(1) = ELF, $(2) = output directory, $(3) = extra model plusargs, $(4) = spike_compare option
define dv_model_one
  mkdir -p $(2); \
  $(call dv_elf_syms,$(1)); \
  model_line=$$($(TB_MODEL) +elf=$(1) +boot=$(BOOT_ELF) +log=$(2)/model.log +config=$(CONFIG) \
    $(3) 2>&1 | \
    grep '^RESULT'); \
  spike_dbg=; $(call dv_spike_bound,$(1),$(2)); \
  spike_rc=0; timeout $(SPIKE_TIMEOUT) $(SPIKE) $(SPIKE_OPTS) $$spike_dbg --log-commits \
    $(1) 2> $(2)/spike.log > /dev/null || spike_rc=$$?; \
  if ! command -v $(SPIKE) > /dev/null; then cmp="spike binary $(SPIKE) not found"; \
  else cmp=$$(python3 dv/scripts/spike_compare.py $(4) $$elf_until $$loose $$ctx $(2)/spike.log \
    $(2)/model.log $$entry $$tohost $$async | head -1); fi; \
  case "$$model_line $$cmp" in \
    "RESULT pass"*SPIKE-MATCH*) echo "$$model_line $$cmp" ;; \
    *) echo "$$model_line $$cmp" | sed 's/^RESULT pass/RESULT fail/'; exit 1 ;; \
  esac
endef

model-run: $(TB_MODEL) $(BOOT_ELF) $(if $(ELF),,$(DEFAULT_ELF))
	@$(call dv_model_one,$(RUN_ELF),$(BUILD)/model-run/$(notdir $(basename $(RUN_ELF))))

test-model: $(TB_MODEL) programs
	@pass=0; fail=0; \
	for elf in $(SUITE_ELFS); do \
	  name=$$(basename $$elf .elf); \
	  if ( $(call dv_model_one,$$elf,$(BUILD)/model-run/$$name) ); then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); fi; \
	done; \
	echo "test-model: $$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# ------------------------------------------------------------------------------------------
# Bench with the core
# ------------------------------------------------------------------------------------------
tb: $(TB_BIN)

$(TB_BIN): $(MODEL_DEPS) \
           $(shell find rtl dv/assertions dv/pipeview -name '*.sv' -o -name '*.f' 2>/dev/null) \
           $(TB_PIPEVIEW)
	@mkdir -p $(TB_DIR)
	$(VERILATOR) $(DV_VFLAGS) $(TB_VFLAGS) --coverage-user -Mdir $(TB_DIR) --top-module tb \
	  $(TB_FILES_$(DUT)) -o tb > $(TB_DIR)/build.log 2>&1 || \
	  (grep -m 20 '%Error' $(TB_DIR)/build.log; exit 1)

# One run on the core: bench (model checks every retirement), then Spike on the same ELF and
# the log comparison. $(1) = ELF or "random:<seed>", $(2) = output directory.
define dv_run_one
  mkdir -p $(2); \
  dbg_args=; \
  case "$(1)" in \
    random:*) prog="+random_seed=$$(echo $(1) | cut -d: -f2)";; \
    */debug_*.elf) prog="+elf=$(abspath $(1))"; \
      dbg_args="+debug_test=$$(basename $(1) .elf | sed 's/^debug_//') +max_cycles=$(DEBUG_MAX_CYCLES)";; \
    *) prog="+elf=$(abspath $(1))";; \
  esac; \
  line=$$(cd $(2) && $(abspath $(TB_BIN)) $$prog +boot=$(abspath $(BOOT_ELF)) \
    +log=commit.log +config=$(CONFIG) +grouping=$(GROUPING) +axi_latency=$(AXI_LATENCY) \
    $(AXI_ADVERSARY) $(INIT_ARGS) $(RUN_ARGS) $(PIPEVIEW_ARGS) $$dbg_args 2>&1 | \
    tee bench.log | grep -E '^(RESULT|PERF)'); \
  echo "$$line" | grep '^PERF' || true; \
  result=$$(echo "$$line" | grep '^RESULT'); \
  [ -n "$$result" ] || result="RESULT fail $(1) config=$(CONFIG) grouping=$(GROUPING) bench crashed"; \
  until=; spike_dbg=; \
  case "$(1)" in \
    */debug_*.elf) until="--until=$(DEBUG_RANGE)"; \
      printf 'rs %d\nq\n' $(DEBUG_SPIKE_STEPS) > $(2)/spike.cmd; \
      spike_dbg="-d --debug-cmd=$(2)/spike.cmd";; \
  esac; \
  case "$(1)" in \
    random:*) cmp="NO-SPIKE generated stream, checked by the model only";; \
    *) if ! command -v $(SPIKE) > /dev/null; then cmp="SPIKE-MISMATCH spike binary $(SPIKE) not found"; \
       else \
         $(call dv_elf_syms,$(1)); \
         $(call dv_spike_bound,$(1),$(2)); \
         timeout $(SPIKE_TIMEOUT) $(SPIKE) $(SPIKE_OPTS) $$spike_dbg --log-commits $(1) \
           2> $(2)/spike.log > /dev/null; \
         cmp=$$(python3 dv/scripts/spike_compare.py $$until $$elf_until $$loose $$ctx \
           $(2)/spike.log \
           $(2)/commit.log $$entry $$tohost $$async | head -1); \
       fi;; \
  esac; \
  case "$(1) $$result $$cmp" in \
    "random:"*"RESULT pass"*NO-SPIKE*) echo "$$result $$cmp";; \
    *"RESULT pass"*SPIKE-MATCH*) echo "$$result $$cmp";; \
    *"RESULT pass"*) echo "$$result no Spike comparison: $$cmp" | sed 's/^RESULT pass/RESULT fail/'; exit 1;; \
    *) echo "$$result $$cmp"; exit 1;; \
  esac
endef

RUN_ELF = $(if $(ELF),$(ELF),$(DEFAULT_ELF))
# RUN_TAG: a suffix of the run directory, for a check that runs a suite program differently.
RUN_TAG ?=

run: $(TB_BIN) $(BOOT_ELF) $(if $(ELF),,$(DEFAULT_ELF))
	@$(call dv_run_one,$(RUN_ELF),$(BUILD)/run/$(CONFIG)-$(GROUPING)$(DEBUG_SUFFIX)/$(notdir $(basename $(RUN_ELF)))$(RUN_TAG))

# Every program on both configurations.
test-programs: programs
	@pass=0; fail=0; \
	for cfg in $(CONFIGS); do \
	  $(MAKE) --no-print-directory tb CONFIG=$$cfg > /dev/null || { echo "RESULT fail bench build config=$$cfg"; fail=$$((fail+1)); continue; }; \
	  for elf in $(SUITE_ELFS) $(DEBUG_ELFS); do \
	    if $(MAKE) --no-print-directory -s run CONFIG=$$cfg ELF=$$elf; then pass=$$((pass+1)); \
	    else fail=$$((fail+1)); fi; \
	  done; \
	done; \
	echo "test-programs: $$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# One check of the suite: prog.<config>.<program>; one random seed: random.<config>.<seed>.
CHECK_WORD = $(word $(1),$(subst ., ,$(2)))

.PHONY: $(TB_CHECKS) $(PROGRAM_CHECKS) $(PROGALT_CHECKS) $(RANDOM_CHECKS) $(DEBUG_CHECKS) \
        $(RESET_CHECKS) $(BOOT_CHECKS)
$(TB_CHECKS): tb.%:
	@$(MAKE) --no-print-directory tb CONFIG=$*

# A suite or debug check: `make run` of program <name> on configuration <config>.
RUN_PROGRAM_CHECK = @$(MAKE) --no-print-directory -s run CONFIG=$(call CHECK_WORD,1,$*) \
                      ELF=$(DV_PROGS)/$(call CHECK_WORD,2,$*).elf

$(PROGRAM_CHECKS): prog.%:
	$(RUN_PROGRAM_CHECK)

$(PROGALT_CHECKS): progalt.%:
	@$(MAKE) --no-print-directory -s run CONFIG=$(call CHECK_WORD,1,$*) GROUPING=off \
	  INIT=random INIT_SEED=$(PROGALT_SEED) ELF=$(DV_PROGS)/$(call CHECK_WORD,2,$*).elf

$(RESET_CHECKS): reset.%:
	@$(MAKE) --no-print-directory -s run CONFIG=$* ELF=$(DV_PROGS)/$(RESET_PROGRAM).elf \
	  RUN_ARGS="+reset_at=$(RESET_AT_CYCLE)"

$(BOOT_CHECKS): boot.%:
	@$(MAKE) --no-print-directory -s run CONFIG=$(call CHECK_WORD,1,$*) \
	  ELF=$(DV_PROGS)/$(BOOT_PROGRAM).elf RUN_ARGS="+boot_addr_low=$(call CHECK_WORD,2,$*)" \
	  RUN_TAG=-boot$(call CHECK_WORD,2,$*)

$(DEBUG_CHECKS): debug.%:
	$(RUN_PROGRAM_CHECK)

# The debug tests with the debug region at DEBUG_BASE_ALT and AxiNonSecure = 1 (the bench of
# bringup-min rebuilt).
.PHONY: tb-debugbase $(DEBUGBASE_CHECKS)
tb-debugbase:
	@$(MAKE) --no-print-directory tb CONFIG=bringup-min DEBUG_BASE=$(DEBUG_BASE_ALT)

$(DEBUGBASE_CHECKS): debugbase.%:
	@$(MAKE) --no-print-directory -s run CONFIG=$(call CHECK_WORD,1,$*) \
	  DEBUG_BASE=$(DEBUG_BASE_ALT) ELF=$(DV_PROGS)/$(call CHECK_WORD,2,$*).elf

$(RANDOM_CHECKS): random.%:
	@$(MAKE) --no-print-directory -s run-random CONFIG=$(call CHECK_WORD,1,$*) \
	  SEED=$(call CHECK_WORD,2,$*) INIT=random INIT_SEED=$(call CHECK_WORD,2,$*)

# Random streams on fixed seeds, both configurations, checked by the model.
run-random: $(TB_BIN) $(BOOT_ELF)
	@$(call dv_run_one,random:$(SEED),$(BUILD)/random/$(CONFIG)-$(SEED))

test-random: $(BOOT_ELF)
	@pass=0; fail=0; \
	for cfg in $(CONFIGS); do \
	  $(MAKE) --no-print-directory tb CONFIG=$$cfg > /dev/null || { echo "RESULT fail bench build config=$$cfg"; fail=$$((fail+1)); continue; }; \
	  for seed in $(RANDOM_SEEDS); do \
	    if $(MAKE) --no-print-directory -s run-random CONFIG=$$cfg SEED=$$seed \
	      INIT=random INIT_SEED=$$seed; then pass=$$((pass+1)); else fail=$$((fail+1)); fi; \
	  done; \
	done; \
	echo "test-random: $$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# Random streams with load/store bursts to a few overlapping addresses (wh_rand_mem_seq, in
# RANDOM_MEM_PCT percent of the draws): forwarding, partial overlaps and ordering violations,
# checked by the model; a run in which the core counted no ordering violation fails (cover
# point CovOrderViolation in bench.log).
RANDOM_MEM_SEEDS  ?= 21 22 23 24
RANDOM_MEM_PCT    := 30
RANDOM_MEM_CHECKS  = $(foreach c,$(CONFIGS),$(foreach s,$(RANDOM_MEM_SEEDS),random-mem.$(c).$(s)))
TOP_TESTS         += $(RANDOM_MEM_CHECKS)

.PHONY: $(RANDOM_MEM_CHECKS) run-random-mem
$(RANDOM_MEM_CHECKS): random-mem.%:
	@$(MAKE) --no-print-directory -s run-random-mem CONFIG=$(call CHECK_WORD,1,$*) \
	  SEED=$(call CHECK_WORD,2,$*) INIT=random INIT_SEED=$(call CHECK_WORD,2,$*) \
	  RUN_ARGS="+random_mem_order=$(RANDOM_MEM_PCT)"

run-random-mem: $(TB_BIN) $(BOOT_ELF)
	@( $(call dv_run_one,random:$(SEED),$(BUILD)/random-mem/$(CONFIG)-$(SEED)) ) && \
	  { grep -q '^COVER CovOrderViolation [1-9]' $(BUILD)/random-mem/$(CONFIG)-$(SEED)/bench.log || \
	    { echo "RESULT fail random-mem seed $(SEED) config=$(CONFIG): no ordering violation"; \
	      exit 1; }; }

# Random privileged programs (wh_rand_priv_program, +random_priv=1): Sv39 page tables with
# 4 KiB, 2 MiB and 1 GiB pages and random permissions and A/D bits, S- and U-mode segments
# entered by MRET and SRET, traps delegated by medeleg and mideleg to handlers in M and S,
# interrupts from the interrupt agent's scheduler at random times and from software (SSIP,
# STIP, Sstc), loops that train MOP pointers, AMO, LR/SC, FENCE.I after code written at run
# time; checked by the model, with the scoreboard's interrupt checks (wh_irq_checker). A run
# fails when one of its cover points (COVER-PRIV lines in bench.log) is not hit, or when no
# pair formed in S or U (the program's exit code). 108,000 to 138,000 retirements a seed, checked
# by the model: the twelve checks hold more than a million.
RANDOM_SU_SEEDS  ?= 31 32 33 34 35 36
RANDOM_SU_CHECKS  = $(foreach c,$(CONFIGS),$(foreach s,$(RANDOM_SU_SEEDS),random-su.$(c).$(s)))
TOP_TESTS        += $(RANDOM_SU_CHECKS)

.PHONY: $(RANDOM_SU_CHECKS) run-random-su
$(RANDOM_SU_CHECKS): random-su.%:
	@$(MAKE) --no-print-directory -s run-random-su CONFIG=$(call CHECK_WORD,1,$*) \
	  SEED=$(call CHECK_WORD,2,$*) INIT=random INIT_SEED=$(call CHECK_WORD,2,$*) \
	  RUN_ARGS="+random_priv=1"

run-random-su: $(TB_BIN) $(BOOT_ELF)
	@$(call dv_run_one,random:$(SEED),$(BUILD)/random-su/$(CONFIG)-$(SEED))

# Debug-mode programs on both configurations, checked by the model.
test-debug: programs
	@pass=0; fail=0; \
	for cfg in $(CONFIGS); do \
	  $(MAKE) --no-print-directory tb CONFIG=$$cfg > /dev/null || { echo "RESULT fail bench build config=$$cfg"; fail=$$((fail+1)); continue; }; \
	  for elf in $(DEBUG_ELFS); do \
	    if $(MAKE) --no-print-directory -s run CONFIG=$$cfg ELF=$$elf; then pass=$$((pass+1)); \
	    else fail=$$((fail+1)); fi; \
	  done; \
	done; \
	echo "test-debug: $$pass passed, $$fail failed"; [ $$fail -eq 0 ]

# ------------------------------------------------------------------------------------------
# Performance targets at vision-host with the 100-cycle memory
# ------------------------------------------------------------------------------------------
# Kernel suite: the four kernels of the target and a second, differently written version of
# each; all run with grouping on and off.
PERF_KERNELS := sort crc list matmul sort2 crc2 list2 matmul2
PERF_GROUPED := perf_chain1 perf_chains4 $(PERF_KERNELS)
PERF_SINGLE  := perf_ldchain perf_stream perf_mispred perf_ldchain_delta perf_recovery
# Memory-system targets: histogram, store stream, memcpy, dense and two-stream loads.
PERF_SINGLE  += perf_histogram perf_memset perf_memcpy perf_stream_dense perf_stream2

perf: programs
	@$(MAKE) --no-print-directory tb CONFIG=vision-host > /dev/null
	@mkdir -p $(BUILD)/perf; rm -f $(BUILD)/perf/results.txt; \
	for p in $(PERF_GROUPED); do for g in on off; do \
	  $(MAKE) --no-print-directory -s run CONFIG=vision-host GROUPING=$$g AXI_ADVERSARY= \
	    ELF=$(DV_PROGS)/$$p.elf | sed "s/^/grouping=$$g /" | tee -a $(BUILD)/perf/results.txt; \
	done; done; \
	for p in $(PERF_SINGLE); do \
	  $(MAKE) --no-print-directory -s run CONFIG=vision-host GROUPING=on AXI_ADVERSARY= \
	    ELF=$(DV_PROGS)/$$p.elf | sed "s/^/grouping=on /" | tee -a $(BUILD)/perf/results.txt; \
	done; \
	$(MAKE) --no-print-directory perf-frontend; \
	python3 dv/scripts/perf_report.py $(BUILD)/perf/results.txt $(BUILD)/perf/frontend.txt

# Front-end report of make perf: the four kernels built again with the region's four counters
# on front-end events (set fe1: fetch bubbles, I-cache misses, mispredict recovery cycles,
# mispredicts; set fe2: FTQ full cycles, decode redirects, direction and target mispredicts),
# run with grouping on. The event numbers are those of doc/registers.rst.
PERF_FE_KERNELS := sort crc list matmul
PERF_FE_EVENTS_fe1 := -DWH_PERF_EVENT3=3 -DWH_PERF_EVENT4=4 -DWH_PERF_EVENT5=39 -DWH_PERF_EVENT6=7
PERF_FE_EVENTS_fe2 := -DWH_PERF_EVENT3=34 -DWH_PERF_EVENT4=8 -DWH_PERF_EVENT5=36 \
                      -DWH_PERF_EVENT6=37
define PERF_FE_RULE
$(DV_PROGS)/$(1)/%.elf: dv/tests/cases/%.c $(C_RUNTIME) $(DV_COMMON)/wh_perf.h $(DV_COMMON)/link.ld
	@mkdir -p $$(@D)
	$(DV_CC) $(DV_CFLAGS) $(PERF_FE_EVENTS_$(1)) $(DV_LDFLAGS) -T $(DV_COMMON)/link.ld \
	  $(C_RUNTIME) $$< -o $$@
endef
$(foreach s,fe1 fe2,$(eval $(call PERF_FE_RULE,$(s))))

.PHONY: perf-frontend
perf-frontend: $(foreach s,fe1 fe2,$(addprefix $(DV_PROGS)/$(s)/,$(PERF_FE_KERNELS:=.elf)))
	@$(MAKE) --no-print-directory tb CONFIG=vision-host > /dev/null
	@mkdir -p $(BUILD)/perf; rm -f $(BUILD)/perf/frontend.txt; \
	for s in fe1 fe2; do for p in $(PERF_FE_KERNELS); do \
	  $(MAKE) --no-print-directory -s run CONFIG=vision-host GROUPING=on AXI_ADVERSARY= \
	    ELF=$(DV_PROGS)/$$s/$$p.elf | sed "s/^/grouping=$$s /" | \
	    tee -a $(BUILD)/perf/frontend.txt; \
	done; done

# ------------------------------------------------------------------------------------------
# Pipeline view: a short program and one with mispredicts run with PIPEVIEW=1 (in their own
# directories), each log checked by dv/scripts/pipeview_check.py (grouping on: pairs present).
# ------------------------------------------------------------------------------------------
PIPEVIEW_PROGS  := perf_chain1 perf_mispred
PIPEVIEW_CHECKS  = pipeview.vision-host
TOP_TESTS       += $(PIPEVIEW_CHECKS)

.PHONY: $(PIPEVIEW_CHECKS) pipeview-check
$(PIPEVIEW_CHECKS): pipeview.%:
	@$(MAKE) --no-print-directory -s pipeview-check CONFIG=$* GROUPING=on PIPEVIEW=1

pipeview-check: $(TB_BIN) $(BOOT_ELF) $(foreach p,$(PIPEVIEW_PROGS),$(DV_PROGS)/$(p).elf)
	@$(foreach p,$(PIPEVIEW_PROGS),( $(call dv_run_one,$(DV_PROGS)/$(p).elf,$(BUILD)/pipeview/$(CONFIG)-$(GROUPING)/$(p)) ) && \
	  python3 dv/scripts/pipeview_check.py $(BUILD)/pipeview/$(CONFIG)-$(GROUPING)/$(p) \
	    $(if $(filter on,$(GROUPING)),$(if $(filter perf_chain1,$(p)),--pairs)) \
	    $(if $(filter perf_mispred,$(p)),--flushes) || exit 1;)

# ------------------------------------------------------------------------------------------
# Debugger on the JTAG pins: make debug-sim ELF=<program> CONFIG=<config> JTAG_PORT=<n> runs
# the bench with the remote_bitbang JTAG server on TCP port n (localhost), waits for the
# debugger and runs until it quits; the reference model checks every retirement meanwhile.
# OpenOCD configuration: dv/tests/cases/openocd_whistler.cfg (doc/integration.rst).
# openocd.<config>: make debug-sim on a free port with openocd_target.S and OpenOCD 0.12 with
# dv/tests/cases/openocd_session.tcl; gdb.<config>: the same bench and GDB (gdb-multiarch)
# with dv/tests/cases/gdb_session.gdb through OpenOCD on a pipe (reset halt, load, hardware
# breakpoint, registers, memory, stepi). dv/scripts/openocd_test.sh checks the debugger's
# output (each step's expected line, in order), its exit status 0 and the bench's RESULT
# line, all within DEBUGGER_TIMEOUT seconds.
# ------------------------------------------------------------------------------------------
JTAG_PORT        ?= 9824
OPENOCD          ?= openocd
GDB              ?= gdb-multiarch
DEBUGGER_TIMEOUT ?= 1200
DEBUG_SIM_ELF     = $(if $(ELF),$(ELF),$(DV_PROGS)/openocd_target.elf)
DEBUG_SIM_ARGS    = +boot=$(abspath $(BOOT_ELF)) +log=commit.log +config=$(CONFIG) \
                    +grouping=$(GROUPING) +axi_latency=$(AXI_LATENCY) +hang_cycles=2000000 \
                    +max_cycles=1000000000
OPENOCD_CHECKS    = $(addprefix openocd.,$(CONFIGS))
# GDB on the small configuration only (the same debug path as the OpenOCD checks, which run
# on both; it saves a slow vision-host run).
GDB_CHECKS        = gdb.bringup-min
TOP_TESTS        += $(OPENOCD_CHECKS) $(GDB_CHECKS)

.PHONY: debug-sim $(OPENOCD_CHECKS) $(GDB_CHECKS) debugger-check
debug-sim: $(TB_BIN) $(BOOT_ELF) $(DEBUG_SIM_ELF)
	@mkdir -p $(BUILD)/debug-sim/$(CONFIG)
	cd $(BUILD)/debug-sim/$(CONFIG) && $(abspath $(TB_BIN)) +elf=$(abspath $(DEBUG_SIM_ELF)) \
	  $(DEBUG_SIM_ARGS) +jtag_port=$(JTAG_PORT)

$(OPENOCD_CHECKS): openocd.%:
	@$(MAKE) --no-print-directory -s debugger-check CONFIG=$* DEBUGGER=openocd

$(GDB_CHECKS): gdb.%:
	@$(MAKE) --no-print-directory -s debugger-check CONFIG=$* DEBUGGER=gdb

debugger-check: $(TB_BIN) $(BOOT_ELF) $(DV_PROGS)/openocd_target.elf
	@OPENOCD=$(OPENOCD) GDB=$(GDB) dv/scripts/openocd_test.sh $(DEBUGGER) $(DEBUGGER_TIMEOUT) \
	  $(BUILD)/$(DEBUGGER)/$(CONFIG) $(DV_PROGS)/openocd_target.elf "$(RISCV_PREFIX)" $(CONFIG) \
	  $(MAKE) --no-print-directory -s debug-sim CONFIG=$(CONFIG) \
	    ELF=$(DV_PROGS)/openocd_target.elf

# Top-down accounting: the program of the sw/ driver (compiled with sw/wh_perf.c) on each
# configuration, and the CRC kernel through the test helpers' window at vision-host. Each
# run's top-down categories must add up to the dispatch width times the window's cycles
# exactly (dv/scripts/perf_report.py --topdown); for the program, the slots per cycle its
# driver derived (aux0) must be that width, the driver's verdict (aux1) must be 1, and so must
# the verdict of its start and stop checks (branches). Each run also compares the counters'
# five slot categories, cycle by cycle, with the bench's own classifier (wh_topdown_mon,
# +topdown_classifier=1).
# ------------------------------------------------------------------------------------------
SW_TOPDOWN_ELF  := $(DV_PROGS)/sw_topdown.elf
TOPDOWN_CHECKS   = $(addprefix topdown.,$(CONFIGS)) topdown-kernel.vision-host
TOP_TESTS       += $(TOPDOWN_CHECKS)

# The test helpers' top-down window (included by test_macros.h and wh_perf.h).
$(ASM_ELFS) $(C_ELFS): $(DV_COMMON)/wh_topdown.h

$(SW_TOPDOWN_ELF): dv/tests/cases/sw_topdown.c sw/wh_perf.c sw/wh_perf.h sw/include/wh_csr.h \
                   $(C_RUNTIME) $(DV_COMMON)/link.ld
	@mkdir -p $(DV_PROGS)
	$(DV_CC) -Isw $(DV_CFLAGS) $(DV_LDFLAGS) -T $(DV_COMMON)/link.ld $(C_RUNTIME) sw/wh_perf.c \
	  $< -o $@

.PHONY: $(TOPDOWN_CHECKS) topdown-run
TOPDOWN_WIDTH_vision-host := 4
TOPDOWN_WIDTH_bringup-min := 2

# `make run` of ELF in a directory of its own (the program checks run the same ELFs).
topdown-run: $(TB_BIN) $(BOOT_ELF)
	@$(call dv_run_one,$(ELF),$(BUILD)/topdown/$(CONFIG)-$(notdir $(basename $(ELF))))

# $(1) = configuration, $(2) = ELF, $(3) = output file, $(4) = extra shell check
define dv_topdown_check
  @mkdir -p $(BUILD)/topdown; rc=0; \
  $(MAKE) --no-print-directory -s topdown-run CONFIG=$(1) ELF=$(2) \
    RUN_ARGS="+topdown_classifier=1" > $(3) || rc=$$?; \
  cat $(3); python3 dv/scripts/perf_report.py --topdown $(3) || rc=1; $(4) \
  [ $$rc -eq 0 ]
endef

$(addprefix topdown.,$(CONFIGS)): topdown.%: $(SW_TOPDOWN_ELF)
	$(call dv_topdown_check,$*,$(SW_TOPDOWN_ELF),$(BUILD)/topdown/sw_topdown-$*.txt,\
	  grep -q ' aux0=$(TOPDOWN_WIDTH_$*) aux1=1 ' $(BUILD)/topdown/sw_topdown-$*.txt || \
	  { echo "topdown: driver width or verdict wrong"; rc=1; }; \
	  grep -q ' branches=1 ' $(BUILD)/topdown/sw_topdown-$*.txt || \
	  { echo "topdown: driver start or stop check failed"; rc=1; };)

topdown-kernel.vision-host: topdown-kernel.%: $(DV_PROGS)/crc.elf
	$(call dv_topdown_check,$*,$(DV_PROGS)/crc.elf,$(BUILD)/topdown/crc-$*.txt,)

# Bench platform device tree (dv/env/wh_bench.dts), one blob per configuration (its number of
# PMP entries), compiled by dtc.
# ------------------------------------------------------------------------------------------
BENCH_DTS := dv/env/wh_bench.dts
BENCH_DTB  = $(BUILD)/dtb/wh_bench-$(CONFIG).dtb

$(BUILD)/dtb/wh_bench-%.dtb: $(BENCH_DTS)
	@mkdir -p $(BUILD)/dtb
	$(DV_CC) -E -P -x assembler-with-cpp -DWH_PMP_REGIONS=$(PMP_REGIONS_$*) $< | \
	  dtc -q -I dts -O dtb -o $@ -

# ------------------------------------------------------------------------------------------
# OpenSBI boot: Debian's opensbi package (fw_jump of the generic platform) at 0x8000_0000 with
# the S-mode payload dv/tests/cases/sbi/sbi_payload.S at 0x8020_0000, in one ELF whose entry is
# a first-stage loader that copies the bench's device tree (a1) into main memory. The core runs it checked by the model; Spike runs the same image with the
# same device tree, and the logs are compared with --warl (OpenSBI probes the hart: the
# divergences on values that legally differ are listed). The check passes only when the
# payload's final message is in the console log. OpenSBI boots in about 6.5 million
# instructions: these checks are not part of make test (see the README).
# ------------------------------------------------------------------------------------------
OPENSBI_DIR    ?= /usr/lib/riscv64-linux-gnu/opensbi/generic
OPENSBI_FW     := $(OPENSBI_DIR)/fw_jump.bin
SBI_DIR        := dv/tests/cases/sbi
SBI_ELF        := $(DV_PROGS)/sbi_payload.elf
SBI_PASS       := WH-SBI-PAYLOAD: PASS
SBI_SPIKE_TIMEOUT ?= 900
# A 20-cycle memory: the boot is long for the bench's speed (the 100-cycle memory is the one
# of the performance figures).
SBI_AXI_LATENCY ?= 20
OPENSBI_CHECKS  = $(addprefix opensbi.,$(CONFIGS))

$(SBI_ELF): $(SBI_DIR)/opensbi_image.S $(SBI_DIR)/fdt_loader.S $(SBI_DIR)/sbi_payload.S \
            $(SBI_DIR)/sbi_payload.ld
	@[ -f $(OPENSBI_FW) ] || { echo "$(OPENSBI_FW) missing: make deps installs Debian's opensbi"; \
	  exit 1; }
	@mkdir -p $(DV_PROGS)
	$(DV_CC) $(DV_ARCH) $(DV_LDFLAGS) -Wl,--no-warn-rwx-segments \
	  -DOPENSBI_FW_JUMP='"$(OPENSBI_FW)"' -T $(SBI_DIR)/sbi_payload.ld \
	  $(SBI_DIR)/opensbi_image.S $(SBI_DIR)/fdt_loader.S $(SBI_DIR)/sbi_payload.S -o $@

.PHONY: $(OPENSBI_CHECKS) opensbi-run opensbi-model
$(OPENSBI_CHECKS): opensbi.%:
	@$(MAKE) --no-print-directory -s opensbi-run CONFIG=$*

opensbi-run: $(TB_BIN) $(BOOT_ELF) $(SBI_ELF) $(BENCH_DTB)
	@d=$(BUILD)/opensbi/$(CONFIG)-$(GROUPING); mkdir -p $$d; \
	result=$$(cd $$d && $(abspath $(TB_BIN)) +elf=$(abspath $(SBI_ELF)) \
	  +boot=$(abspath $(BOOT_ELF)) +dtb=$(abspath $(BENCH_DTB)) +log=commit.log \
	  +config=$(CONFIG) +grouping=$(GROUPING) +axi_latency=$(SBI_AXI_LATENCY) \
	  $(INIT_ARGS) $(RUN_ARGS) 2>&1 | tee bench.log | grep '^RESULT'); \
	[ -n "$$result" ] || result="RESULT fail opensbi config=$(CONFIG) bench crashed"; \
	$(call dv_opensbi_compare,$$d,commit.log); \
	$(call dv_opensbi_verdict,$$d)

# The model alone on the same image (a quick look at the comparison, no core).
opensbi-model: $(TB_MODEL) $(BOOT_ELF) $(SBI_ELF) $(BENCH_DTB)
	@d=$(BUILD)/opensbi/model-$(CONFIG); mkdir -p $$d; \
	result=$$($(TB_MODEL) +elf=$(SBI_ELF) +boot=$(BOOT_ELF) +dtb=$(BENCH_DTB) \
	  +log=$$d/model.log +config=$(CONFIG) +max_instr=20000000 2>&1 | grep '^RESULT'); \
	$(call dv_opensbi_compare,$$d,model.log); \
	echo "$$result $$cmp"; \
	case "$$result $$cmp" in "RESULT pass"*SPIKE-MATCH*) ;; *) exit 1;; esac

# Spike on the OpenSBI image with the bench's device tree, and the comparison with the log
# $(2) in directory $(1); sets cmp to its first line (the divergences go to compare.txt).
define dv_opensbi_compare
  $(call dv_elf_syms,$(SBI_ELF)); \
  if ! command -v $(SPIKE) > /dev/null; then cmp="SPIKE-MISMATCH spike binary $(SPIKE) not found"; \
  else \
    timeout $(SBI_SPIKE_TIMEOUT) $(SPIKE) $(SPIKE_OPTS) --dtb=$(BENCH_DTB) --log-commits \
      $(SBI_ELF) 2> $(1)/spike.log > $(1)/spike-console.log; \
    python3 dv/scripts/spike_compare.py --warl --exit-only $(1)/spike.log $(1)/$(2) $$entry \
      $$tohost $$async > $(1)/compare.txt 2>&1; \
    cmp=$$(head -1 $(1)/compare.txt); \
  fi
endef

# RESULT line of an OpenSBI check: the bench passed, the comparison matched and the payload's
# final message is in the console log.
define dv_opensbi_verdict
  if ! grep -q "$(SBI_PASS)" $(1)/console.log 2> /dev/null; then \
    cmp="$$cmp; no '$(SBI_PASS)' in the console log"; result=$$(echo "$$result" | \
    sed 's/^RESULT pass/RESULT fail/'); fi; \
  echo "$$result $$cmp"; \
  case "$$result $$cmp" in \
    "RESULT pass"*SPIKE-MATCH*) ;; \
    *) exit 1;; \
  esac
endef
