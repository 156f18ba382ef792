# Mutants: deliberate test faults, one RTL line each, listed in dv/mutants/mutants.tsv (the
# table explains its columns). Each is a check of `make test` (mutant.<id>): it applies the
# fault to a copy of the repository in $(BUILD)/mutants/<id> and passes only when the listed
# test fails on that copy (dv/scripts/mutant.sh). `make mutants` runs them all.
MUTANT_IDS    := $(shell awk -F'\t' '!/^\#/ && NF >= 8 {print $$1}' dv/mutants/mutants.tsv)
MUTANT_CHECKS := $(addprefix mutant.,$(MUTANT_IDS))
TOP_TESTS     += $(MUTANT_CHECKS)
# MUTANT_TEST_<id>: the catching test of each row (make test orders a mutant after it).
$(foreach r,$(shell awk -F'\t' '!/^\#/ && NF >= 8 {print $$1 "=" $$8}' dv/mutants/mutants.tsv), \
  $(eval MUTANT_TEST_$(r)))

.PHONY: mutants $(MUTANT_CHECKS)
mutants: $(MUTANT_CHECKS)

$(MUTANT_CHECKS): mutant.%:
	@dv/scripts/mutant.sh $*
