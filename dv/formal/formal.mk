# SymbiYosys proofs, each failing the target unless it passes
FORMAL_PROOFS := actuator cfr_search cfr_alloc sequencer ownership

.PHONY: formal
formal:
	mkdir -p $(BUILD)/formal
	set -e; for proof in $(FORMAL_PROOFS); do \
	  (cd dv/formal && sby -f -d ../../$(BUILD)/formal/$$proof $$proof.sby) > $(BUILD)/formal/$$proof.log 2>&1 \
	    || { tail -20 $(BUILD)/formal/$$proof.log; echo "formal: $$proof did not pass"; exit 1; }; \
	  echo "formal: $$proof passed"; \
	done
