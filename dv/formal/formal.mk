# SymbiYosys proofs of small control blocks. Each proof runs in $(BUILD)/formal/<name>.
FORMAL_PROOFS := wh_fifo wh_rr_arb

.PHONY: formal
formal:
	@mkdir -p $(BUILD)/formal
	@set -e; for p in $(FORMAL_PROOFS); do \
	  (cd dv/formal && sby -f -d $(abspath $(BUILD))/formal/$$p $$p.sby) \
	    > $(BUILD)/formal/$$p.log 2>&1 \
	    && echo "PASS formal $$p" || { echo "FAIL formal $$p, see $(BUILD)/formal/$$p.log"; \
	    exit 1; }; \
	done
