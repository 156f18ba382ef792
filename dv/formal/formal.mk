# SymbiYosys proofs of small control blocks. Each proof runs in $(BUILD)/formal/<name>; each is
# one check of `make test` (formal.<name>), and `make formal` runs them all. A proof that ends
# in anything but PASS (a failed property, an error, an undecided proof) fails its check.
#   wh_fifo        synchronous FIFO: occupancy, handshakes, data order (k-induction)
#   wh_rr_arb      round-robin arbiter: one-hot grant, fairness bound (k-induction)
#   wh_async_fifo  dual-clock FIFO, two unrelated clocks: no overflow or underflow, Gray
#                  pointers and their synchronized copies, data order (PDR)
#   wh_age_matrix  age matrix: strict total order, allocation rule, oldest select (k-induction)
FORMAL_PROOFS := wh_fifo wh_rr_arb wh_async_fifo wh_age_matrix
FORMAL_CHECKS := $(addprefix formal.,$(FORMAL_PROOFS))
UNIT_TESTS    += $(FORMAL_CHECKS)

.PHONY: formal $(FORMAL_CHECKS)
formal: $(FORMAL_CHECKS)

$(FORMAL_CHECKS): formal.%:
	@mkdir -p $(BUILD)/formal
	@(cd dv/formal && sby -f -d $(abspath $(BUILD))/formal/$* $*.sby) \
	  > $(BUILD)/formal/$*.log 2>&1; \
	grep -q 'DONE (PASS, rc=0)' $(BUILD)/formal/$*.log \
	  && echo "PASS formal $*" || { echo "FAIL formal $*, see $(BUILD)/formal/$*.log"; exit 1; }
