# Coverage of the RTL over the test suite. Every top-level bench is built with Verilator's
# line coverage (one point per block of statements, and one per branch of each if and case)
# beside its user cover points, and every run writes coverage.dat in its folder. `make
# coverage` merges the databases of every run under $(BUILD) (the top-level programs, random
# seeds, debug and reset runs; the unit benches are not instrumented), prints lines and
# branches hit per unit of rtl/, the test-plan cover points never hit and the covergroup
# bins never hit, and fails when lines or branches are below the requirements' goal or a
# test-plan cover point was never hit. It reads what the other checks of `make test` wrote, so it runs
# last there (FINAL_CHECKS). Exclusions, each with its reason: dv/coverage/exclusions.txt.
COVERAGE_GOAL := 90
COVERAGE_DIR   = $(BUILD)/coverage
FINAL_CHECKS  += coverage

.PHONY: coverage
coverage:
	@mkdir -p $(COVERAGE_DIR)
	@files=$$(find $(BUILD) -name coverage.dat -not -path '*/mutants/*' \
	  -not -path '$(COVERAGE_DIR)/*' | sort); \
	[ -n "$$files" ] || { echo "coverage: no coverage.dat under $(BUILD): run the suite first"; \
	  exit 1; }; \
	echo "coverage: merging $$(echo $$files | wc -w) runs"; \
	verilator_coverage -write $(COVERAGE_DIR)/merged.dat $$files > $(COVERAGE_DIR)/merge.log 2>&1 \
	  || { echo "coverage: verilator_coverage failed, see $(COVERAGE_DIR)/merge.log"; exit 1; }; \
	find $(BUILD) -name bench.log -not -path '*/mutants/*' | xargs grep -h '^COVER ' \
	  > $(COVERAGE_DIR)/cover.log || true; \
	python3 dv/scripts/coverage_report.py $(COVERAGE_DIR)/merged.dat dv/coverage/exclusions.txt \
	  $(COVERAGE_DIR)/cover.log $(COVERAGE_GOAL) | tee $(COVERAGE_DIR)/report.txt; \
	exit $${PIPESTATUS[0]}
