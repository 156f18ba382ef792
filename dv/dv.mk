# Top-level verification targets, included by the top Makefile (which defines CONFIG,
# GROUPING, BUILD, SPIKE, RISCV_PREFIX, VERILATOR, FLIST_* and CONFIG_DEFINES_*).
#
#   make programs            compile the program suite into $(BUILD)/programs
#   make test-model          every program on the reference model alone, checked against Spike
#   make tb                  build the bench for $(CONFIG)
#   make run [ELF=f]         one program on the core, checked by the model and Spike
#   make test-programs       every program on both configurations, model and Spike
#   make test-random         random instruction streams on fixed seeds, checked by the model
#   make perf                the requirement targets at vision-host with the 100-cycle memory

DV_CC      := $(RISCV_PREFIX)gcc
DV_ARCH    := -march=rv64imac_zicsr_zifencei -mabi=lp64 -mcmodel=medany
DV_LDFLAGS := -nostdlib -nostartfiles -static -Wl,--no-relax
DV_CFLAGS  := $(DV_ARCH) -O2 -ffreestanding -fno-builtin -Wall -Idv/tests/common
DV_PROGS   := $(BUILD)/programs
SPIKE_ISA  := rv64imac_zicsr_zifencei_zicntr_zihpm
SPIKE_TIMEOUT ?= 120
DV_VFLAGS  := --binary --timing --assert -Wno-fatal --build-jobs 2 -Idv/model -Idv/env \
              -Idv/coverage

ASM_CASES  := $(sort $(wildcard dv/tests/cases/*.S))
C_CASES    := $(sort $(wildcard dv/tests/cases/*.c))
ASM_ELFS   := $(patsubst dv/tests/cases/%.S,$(DV_PROGS)/%.elf,$(ASM_CASES))
C_ELFS     := $(patsubst dv/tests/cases/%.c,$(DV_PROGS)/%.elf,$(C_CASES))
SUITE_ELFS := $(ASM_ELFS) $(C_ELFS)
BOOT_ELF   := $(DV_PROGS)/boot.elf
DV_COMMON  := dv/tests/common
C_RUNTIME  := $(DV_COMMON)/crt0.S $(DV_COMMON)/wh_libc.c
DEFAULT_ELF := $(DV_PROGS)/crc.elf

MODEL_SOURCES := dv/model/wh_model_pkg.sv dv/env/wh_dv_pkg.sv
MODEL_DEPS    := $(wildcard dv/model/*.sv dv/env/*.sv dv/tb/*.sv dv/coverage/*.sv) \
                 dv/tb/wh_elf_loader.c
TB_MODEL      := $(BUILD)/tb_model/tb_model

TOP_TESTS += test-model test-programs test-random

.PHONY: programs test-model model-run tb run test-programs test-random perf

programs: $(SUITE_ELFS) $(BOOT_ELF)

$(DV_PROGS)/%.elf: dv/tests/cases/%.S $(DV_COMMON)/test_macros.h $(DV_COMMON)/link.ld
	@mkdir -p $(DV_PROGS)
	$(DV_CC) $(DV_ARCH) $(DV_LDFLAGS) -I$(DV_COMMON) -T $(DV_COMMON)/link.ld $< -o $@

$(DV_PROGS)/%.elf: dv/tests/cases/%.c $(C_RUNTIME) $(DV_COMMON)/link.ld
	@mkdir -p $(DV_PROGS)
	$(DV_CC) $(DV_CFLAGS) $(DV_LDFLAGS) -T $(DV_COMMON)/link.ld $(C_RUNTIME) $< -o $@

$(BOOT_ELF): $(DV_COMMON)/boot.S $(DV_COMMON)/boot_link.ld
	@mkdir -p $(DV_PROGS)
	$(DV_CC) $(DV_ARCH) $(DV_LDFLAGS) -T $(DV_COMMON)/boot_link.ld $< -o $@

# ------------------------------------------------------------------------------------------
# Reference model alone, checked against Spike
# ------------------------------------------------------------------------------------------
$(TB_MODEL): $(MODEL_DEPS)
	@mkdir -p $(BUILD)/tb_model
	$(VERILATOR) $(DV_VFLAGS) -Mdir $(BUILD)/tb_model --top-module tb_model \
	  $(MODEL_SOURCES) dv/tb/tb_model.sv dv/tb/wh_elf_loader.c -o tb_model > \
	  $(BUILD)/tb_model/build.log 2>&1 || (tail -30 $(BUILD)/tb_model/build.log; exit 1)

# One program: model run, Spike run, log comparison; prints one RESULT line.
# $(1) = ELF, $(2) = output directory
define dv_model_one
  mkdir -p $(2); \
  tohost=0x$$($(RISCV_PREFIX)nm $(1) | awk '/ tohost$$/{print $$1}'); \
  entry=$$($(RISCV_PREFIX)readelf -h $(1) | awk '/Entry point/{print $$4}'); \
  model_line=$$($(TB_MODEL) +elf=$(1) +boot=$(BOOT_ELF) +log=$(2)/model.log 2>&1 | \
    grep '^RESULT'); \
  spike_rc=0; timeout $(SPIKE_TIMEOUT) $(SPIKE) --isa=$(SPIKE_ISA) --priv=msu --log-commits \
    $(1) 2> $(2)/spike.log > /dev/null || spike_rc=$$?; \
  if ! command -v $(SPIKE) > /dev/null; then cmp="spike binary $(SPIKE) not found"; \
  else cmp=$$(python3 dv/scripts/spike_compare.py $(2)/spike.log $(2)/model.log $$entry \
    $$tohost | head -1); fi; \
  case "$$model_line $$cmp" in \
    "RESULT pass"*SPIKE-MATCH*) echo "$$model_line $$cmp" ;; \
    *) echo "$$model_line $$cmp" | sed 's/^RESULT pass/RESULT fail/'; exit 1 ;; \
  esac
endef

model-run: $(TB_MODEL) $(BOOT_ELF) $(if $(ELF),,$(DEFAULT_ELF))
	@$(call dv_model_one,$(if $(ELF),$(ELF),$(DEFAULT_ELF)),$(BUILD)/model-run/$(notdir $(basename $(if $(ELF),$(ELF),$(DEFAULT_ELF)))))

test-model: $(TB_MODEL) programs
	@pass=0; fail=0; \
	for elf in $(SUITE_ELFS); do \
	  name=$$(basename $$elf .elf); \
	  if ( $(call dv_model_one,$$elf,$(BUILD)/model-run/$$name) ); then pass=$$((pass+1)); \
	  else fail=$$((fail+1)); fi; \
	done; \
	echo "test-model: $$pass passed, $$fail failed"; [ $$fail -eq 0 ]
