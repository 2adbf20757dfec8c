# SymbiYosys proofs, each failing the target unless it passes. Proofs are
# independent, so make -j runs them side by side.
FORMAL_PROOFS := actuator cfr_search cfr_alloc sequencer ownership

.PHONY: formal $(FORMAL_PROOFS:%=formal-%)
formal: $(FORMAL_PROOFS:%=formal-%)

$(FORMAL_PROOFS:%=formal-%): formal-%:
	mkdir -p $(BUILD)/formal
	(cd dv/formal && sby -f -d ../../$(BUILD)/formal/$* $*.sby) > $(BUILD)/formal/$*.log 2>&1 \
	  || { tail -20 $(BUILD)/formal/$*.log; echo "formal: $* did not pass"; exit 1; }
	@echo "formal: $* passed"
